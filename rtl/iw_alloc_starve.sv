// Credit starvation trackers and reservations
module iw_alloc_starve
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1,
    localparam int IN_W        = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests of the windows and the lanes the request stage found short of credit
    input req_t [NUM_PORTS-1:0][   NUM_LANES-1:0] i_req,
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_short,

    // Window slots, registered commits and charges
    input logic    [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic    [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,
    input commit_t [NUM_PORTS-1:0]                                      i_commit,
    input charge_t [NUM_PORTS-1:0]                                      i_charge,
    input logic    [NUM_PORTS-1:0][     IN_W-1:0]                       i_charge_src,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_port_rst,

    // Reserved classes of each output, registered
    output logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] o_res_busy,

    // Packet of each input that holds a reservation, registered
    output logic [NUM_PORTS-1:0][NUM_LANES-1:0] o_own_lane,
    output logic [NUM_PORTS-1:0][ NUM_OUTS-1:0] o_own_out,
    output logic [NUM_PORTS-1:0][   SLOT_W-1:0] o_own_slot,
    output logic [NUM_PORTS-1:0][    GEN_W-1:0] o_own_gen
);

  localparam int NC = ADAPTIVE_EN ? NUM_CAND : 1;
  localparam int DATA_LANE_W = $clog2(NUM_DATA_VLS);

  // Trackers, one per input
  logic [NUM_PORTS-1:0]                                    trk_valid_r;
  logic [NUM_PORTS-1:0]                                    trk_hold_r;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  trk_lane_r;
  logic [NUM_PORTS-1:0][      SLOT_W-1:0]                  trk_slot_r;
  logic [NUM_PORTS-1:0][       GEN_W-1:0]                  trk_gen_r;
  logic [NUM_PORTS-1:0][      PORT_W-1:0]                  trk_out_r;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  trk_vl_r;
  logic [NUM_PORTS-1:0][    STARVE_W-1:0]                  trk_count_r;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  track_ptr_r;

  // Short lanes and their requests, one cycle late
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  short_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  short_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  req_dep_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][     SLOT_W-1:0] req_slot_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][      GEN_W-1:0] req_gen_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][     PORT_W-1:0] req_out_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][     PORT_W-1:0] req_out_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][DATA_LANE_W-1:0] req_vl_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][DATA_LANE_W-1:0] req_vl_r;

  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  start_pick;
  logic [NUM_PORTS-1:0]                                    start;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  start_lane;
  logic [NUM_PORTS-1:0][      PORT_W-1:0]                  start_out;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  start_vl;
  logic [NUM_PORTS-1:0]                                    start_dep;
  logic [NUM_PORTS-1:0][      SLOT_W-1:0]                  start_slot;
  logic [NUM_PORTS-1:0][       GEN_W-1:0]                  start_gen;
  logic [NUM_PORTS-1:0]                                    commit_hit;
  logic [NUM_PORTS-1:0]                                    slot_gone;
  logic [NUM_PORTS-1:0]                                    out_rst;
  logic [NUM_PORTS-1:0]                                    out_link_down;
  logic [NUM_PORTS-1:0]                                    expired;
  logic [NUM_PORTS-1:0]                                    ended;
  logic [NUM_PORTS-1:0]                                    clear;
  logic [NUM_PORTS-1:0]                                    ripe;
  logic [NUM_PORTS-1:0]                                    granted;

  // Reservations, one per output and VL
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  res_valid_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] res_in_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] claim_ptr_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][  NUM_PORTS-1:0] claim;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][  NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][  NUM_PORTS-1:0] grant_ok;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  release_now;

  // Take each lane's first candidate and drop lanes that commit or reset
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        req_out_nxt[i][l] = '0;
        req_vl_nxt[i][l]  = '0;
        for (int k = NC - 1; k >= 0; k--) begin
          if (i_req[i][l].cand[k].valid && (i_req[i][l].cand[k].port < PORT_W'(NUM_PORTS))) begin
            req_out_nxt[i][l] = i_req[i][l].cand[k].port;
            req_vl_nxt[i][l]  = i_req[i][l].cand[k].vl[DATA_LANE_W-1:0];
          end
        end
        short_nxt[i][l] = i_short[i][l] && !i_port_rst[i] &&
            !(i_commit[i].valid && (i_commit[i].lane == LANE_W'(l)) &&
              (i_commit[i].slot == i_req[i][l].slot));
      end
    end
  end

  // Register the short lanes
  // The request stage's short flags and the window's requests arrive late in the cycle, so a
  // tracker starts from them one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r    <= '0;
      req_dep_r  <= '0;
      req_slot_r <= '0;
      req_gen_r  <= '0;
      req_out_r  <= '0;
      req_vl_r   <= '0;
    end else begin
      short_r   <= short_nxt;
      req_out_r <= req_out_nxt;
      req_vl_r  <= req_vl_nxt;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int l = 0; l < NUM_DATA_VLS; l++) begin
          req_dep_r[i][l]  <= i_req[i][l].dep;
          req_slot_r[i][l] <= i_req[i][l].slot;
          req_gen_r[i][l]  <= i_req[i][l].gen;
        end
      end
    end
  end

  // Pick the short lane each free tracker takes
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_track_pick
    iw_alloc_pick #(
        .N(NUM_DATA_VLS)
    ) u_track_pick (
        .i_req  (short_r[i]),
        .i_ptr  (track_ptr_r[i]),
        .o_grant(start_pick[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      start_lane[i] = '0;
      start_dep[i]  = 1'b0;
      start_slot[i] = '0;
      start_gen[i]  = '0;
      start_out[i]  = '0;
      start_vl[i]   = '0;
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        if (start_pick[i][l]) begin
          start_lane[i] = DATA_LANE_W'(l);
          start_dep[i]  = req_dep_r[i][l];
          start_slot[i] = req_slot_r[i][l];
          start_gen[i]  = req_gen_r[i][l];
          start_out[i]  = req_out_r[i][l];
          start_vl[i]   = req_vl_r[i][l];
        end
      end
      start[i] = !trk_valid_r[i] && !i_port_rst[i] && (short_r[i] != '0) &&
          !(i_commit[i].valid && (i_commit[i].lane == LANE_W'(start_lane[i])) &&
            (i_commit[i].slot == start_slot[i]));
    end
  end

  // Decide what ends each tracker
  // Discards, port resets and the output's link are left out of the claim and applied to the
  // grant, because they arrive late. The holder's output is the reservation's own, so the
  // release takes the link directly.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      commit_hit[i] = i_commit[i].valid && (i_commit[i].lane == LANE_W'(trk_lane_r[i])) &&
          (i_commit[i].slot == trk_slot_r[i]);
      slot_gone[i] = 1'b1;
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        if (trk_lane_r[i] == DATA_LANE_W'(l)) begin
          slot_gone[i] = !i_slot_live[i][l][trk_slot_r[i]] ||
              (i_slot_gen[i][l][trk_slot_r[i]] != trk_gen_r[i]);
        end
      end
      out_rst[i] = 1'b0;
      out_link_down[i] = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (trk_out_r[i] == PORT_W'(o)) begin
          out_rst[i] = i_port_rst[o];
          out_link_down[i] = !i_link_up[o];
        end
      end
      expired[i] = trk_hold_r[i] && (trk_count_r[i] >= STARVE_W'(RESERVE_CYCLES - 1));
      ended[i] = i_port_rst[i] ||
          (trk_valid_r[i] && (commit_hit[i] || slot_gone[i] || out_rst[i] || expired[i]));
      clear[i] = ended[i] || (trk_valid_r[i] && out_link_down[i]);
      ripe[i] = trk_valid_r[i] && !trk_hold_r[i] && !commit_hit[i] &&
          (trk_count_r[i] >= STARVE_W'(STARVE_CYCLES));
    end
  end

  // Claim each free output and VL, in turn over the inputs
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          claim[o][v][i] = ripe[i] && !res_valid_r[o][v] && (trk_out_r[i] == PORT_W'(o)) &&
              (trk_vl_r[i] == DATA_LANE_W'(v));
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_vl
      iw_alloc_pick #(
          .N(NUM_PORTS)
      ) u_claim_pick (
          .i_req  (claim[o][v]),
          .i_ptr  (claim_ptr_r[o][v]),
          .o_grant(grant[o][v])
      );
    end
  end

  // Drop grants to discarded packets, ports in reset and outputs whose link is down
  always_comb begin
    granted = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        grant_ok[o][v] = grant[o][v] & ~slot_gone & ~i_port_rst &
            {NUM_PORTS{i_link_up[o] && !i_port_rst[o]}};
        granted = granted | grant_ok[o][v];
        release_now[o][v] = !i_link_up[o] || i_port_rst[o];
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (res_in_r[o][v] == IN_W'(i)) begin
            release_now[o][v] = release_now[o][v] || ended[i];
          end
        end
      end
    end
  end

  // Register the trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= '0;
      trk_hold_r  <= '0;
      trk_lane_r  <= '0;
      trk_slot_r  <= '0;
      trk_gen_r   <= '0;
      trk_out_r   <= '0;
      trk_vl_r    <= '0;
      trk_count_r <= '0;
      track_ptr_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (clear[i]) begin
          trk_valid_r[i] <= 1'b0;
          trk_hold_r[i]  <= 1'b0;
        end else if (start[i]) begin
          trk_valid_r[i] <= 1'b1;
          trk_hold_r[i]  <= 1'b0;
          trk_lane_r[i]  <= start_lane[i];
          trk_out_r[i]   <= start_out[i];
          trk_vl_r[i]    <= start_vl[i];
          trk_slot_r[i]  <= start_slot[i];
          trk_gen_r[i]   <= start_gen[i];
          trk_count_r[i] <= '0;
          track_ptr_r[i] <= start_lane[i] + DATA_LANE_W'(1);
        end else if (granted[i]) begin
          trk_hold_r[i]  <= 1'b1;
          trk_count_r[i] <= '0;
        end else if (trk_valid_r[i] && (trk_hold_r[i] ||
                                        (trk_count_r[i] < STARVE_W'(STARVE_CYCLES)))) begin
          trk_count_r[i] <= trk_count_r[i] + STARVE_W'(1);
        end
      end
    end
  end

  // Register the reservations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= '0;
      res_in_r    <= '0;
      claim_ptr_r <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (grant_ok[o][v] != '0) begin
            res_valid_r[o][v] <= 1'b1;
            for (int i = 0; i < NUM_PORTS; i++) begin
              if (grant_ok[o][v][i]) begin
                res_in_r[o][v]    <= IN_W'(i);
                claim_ptr_r[o][v] <= (i == NUM_PORTS - 1) ? '0 : IN_W'(i + 1);
              end
            end
          end else if (release_now[o][v]) begin
            res_valid_r[o][v] <= 1'b0;
          end
        end
      end
    end
  end

  // Hand the request stage the reserved classes and the packets that hold them
  always_comb begin
    o_res_busy = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      o_res_busy[o][NUM_DATA_VLS-1:0] = res_valid_r[o];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        o_own_lane[i][l] = trk_hold_r[i] && (l < NUM_DATA_VLS) &&
            (trk_lane_r[i] == DATA_LANE_W'(l % NUM_DATA_VLS));
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        o_own_out[i][o] = trk_hold_r[i] && (trk_out_r[i] == PORT_W'(o));
      end
      o_own_slot[i] = trk_slot_r[i];
      o_own_gen[i]  = trk_gen_r[i];
    end
  end

  // Assertions
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_track_normal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && start[i] && !clear[i] |-> !start_dep[i])
    else $error("input %0d: tracker started on a dependent request", i);

    a_claim_ripe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && granted[i] |-> trk_valid_r[i] && !trk_hold_r[i] &&
        (trk_count_r[i] >= STARVE_W'(STARVE_CYCLES)))
    else $error("input %0d: claim after %0d cycles of tracking", i, trk_count_r[i]);

    a_holder_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && trk_hold_r[i] |-> trk_valid_r[i] && res_valid_r[trk_out_r[i]][trk_vl_r[i]] &&
        (res_in_r[trk_out_r[i]][trk_vl_r[i]] == IN_W'(i)))
    else $error("input %0d: holds a reservation that names another input", i);

    a_reserve_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && trk_hold_r[i] |-> trk_count_r[i] < STARVE_W'(RESERVE_CYCLES))
    else $error("input %0d: reservation past %0d cycles", i, RESERVE_CYCLES);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_checks
    for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_vl_checks
      a_reservation_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && res_valid_r[o][v] |-> trk_hold_r[res_in_r[o][v]] &&
          (trk_out_r[res_in_r[o][v]] == PORT_W'(o)) &&
          (trk_vl_r[res_in_r[o][v]] == DATA_LANE_W'(v)))
      else $error("output %0d VL %0d: reservation without its tracker", o, v);

      a_release_on_end :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && res_valid_r[o][v] && clear[res_in_r[o][v]] |=> !res_valid_r[o][v])
      else $error("output %0d VL %0d: reservation kept after its packet's end", o, v);

      // Take only the tracked packet from the third cycle of a reservation on
      a_reserved_commit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && res_valid_r[o][v] && $past(
          res_valid_r[o][v], 1
      ) && $past(
          res_valid_r[o][v], 2
      ) && i_charge[o].valid && (i_charge[o].vl == VL_W'(v)) |-> (i_charge_src[o] == res_in_r[o][v])
          && (i_commit[res_in_r[o][v]].lane == LANE_W'(trk_lane_r[res_in_r[o][v]])) &&
          (i_commit[res_in_r[o][v]].slot == trk_slot_r[res_in_r[o][v]]))
      else
        $error(
            "output %0d VL %0d: commit from input %0d while reserved for input %0d",
            o,
            v,
            i_charge_src[o],
            res_in_r[o][v]
        );
    end

    a_release_on_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && (!i_link_up[o] || i_port_rst[o]) |=> res_valid_r[o] == '0)
    else $error("output %0d: reservation kept while its link is down or in reset", o);
  end

endmodule
