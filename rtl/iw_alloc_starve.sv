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
  logic [NUM_PORTS-1:0]                                    trk_valid_nxt;
  logic [NUM_PORTS-1:0]                                    trk_hold_nxt;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  trk_lane_nxt;
  logic [NUM_PORTS-1:0][      SLOT_W-1:0]                  trk_slot_nxt;
  logic [NUM_PORTS-1:0][       GEN_W-1:0]                  trk_gen_nxt;
  logic [NUM_PORTS-1:0][      PORT_W-1:0]                  trk_out_nxt;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  trk_vl_nxt;
  logic [NUM_PORTS-1:0][    STARVE_W-1:0]                  trk_count_nxt;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  track_ptr_nxt;

  // Output and VL of each tracker, one-hot
  logic [NUM_PORTS-1:0][   NUM_PORTS-1:0]                  trk_out_hot_nxt;
  logic [NUM_PORTS-1:0][   NUM_PORTS-1:0]                  trk_out_hot_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  trk_vl_hot_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  trk_vl_hot_r;

  // Lane and slot of each tracker, one-hot, which select its window slot
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][SLOTS-1:0]       trk_lane_slot_nxt;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][SLOTS-1:0]       trk_lane_slot_r;
  logic [NUM_PORTS-1:0]                                    slot_live;
  logic [NUM_PORTS-1:0][GEN_W-1:0]                         slot_gen;

  // Copies of the trackers for the request stage
  // The slot and generation are kept twice, so that the request stage's load is off the
  // claim's compare with the commit.
  logic [NUM_PORTS-1:0][   NUM_LANES-1:0]                  own_lane_nxt;
  logic [NUM_PORTS-1:0][   NUM_LANES-1:0]                  own_lane_r;
  logic [NUM_PORTS-1:0][    NUM_OUTS-1:0]                  own_out_nxt;
  logic [NUM_PORTS-1:0][    NUM_OUTS-1:0]                  own_out_r;
  logic [NUM_PORTS-1:0][      SLOT_W-1:0]                  own_slot_nxt;
  (* keep *) logic [NUM_PORTS-1:0][SLOT_W-1:0]             own_slot_r;
  logic [NUM_PORTS-1:0][       GEN_W-1:0]                  own_gen_nxt;
  (* keep *) logic [NUM_PORTS-1:0][GEN_W-1:0]              own_gen_r;

  // Copies of the lane and slot for the compare with the commit
  (* keep *) logic [NUM_PORTS-1:0][DATA_LANE_W-1:0]        match_lane_r;
  (* keep *) logic [NUM_PORTS-1:0][SLOT_W-1:0]             match_slot_r;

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

  logic [NUM_PORTS-1:0][2*NUM_DATA_VLS-1:0]                lane_twice;
  logic [NUM_PORTS-1:0][2*NUM_DATA_VLS-1:0]                lane_seen;
  logic [NUM_PORTS-1:0][2*NUM_DATA_VLS-1:0]                lane_first;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  start_pick;
  logic [NUM_PORTS-1:0]                                    start;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  start_lane;
  logic [NUM_PORTS-1:0][      PORT_W-1:0]                  start_out;
  logic [NUM_PORTS-1:0][ DATA_LANE_W-1:0]                  start_vl;
  logic [NUM_PORTS-1:0]                                    start_dep;
  logic [NUM_PORTS-1:0][      SLOT_W-1:0]                  start_slot;
  logic [NUM_PORTS-1:0][       GEN_W-1:0]                  start_gen;
  logic [NUM_PORTS-1:0]                                    start_commit;
  logic [NUM_PORTS-1:0]                                    commit_hit;
  logic [NUM_PORTS-1:0]                                    slot_gone;
  logic [NUM_PORTS-1:0]                                    out_rst;
  logic [NUM_PORTS-1:0]                                    out_link_down;
  logic [NUM_PORTS-1:0]                                    expired;
  logic [NUM_PORTS-1:0]                                    ended;
  logic [NUM_PORTS-1:0]                                    clear;
  logic [NUM_PORTS-1:0]                                    ripe_base;
  logic [NUM_PORTS-1:0]                                    ripe;
  logic [NUM_PORTS-1:0]                                    drop;
  logic [NUM_PORTS-1:0]                                    won;

  // Reservations, one per output and VL
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  res_valid_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] res_in_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] claim_ptr_r;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][  NUM_PORTS-1:0] claim;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  vl_free;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] vl_at;
  logic [NUM_PORTS-1:0]                                    claim_free;
  logic [NUM_PORTS-1:0][       IN_W-1:0]                   claim_at;
  logic [NUM_PORTS-1:0][       IN_W-1:0]                   trk_at_r;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                   from_ptr;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0]                   ahead;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][  NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  take;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] take_in;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][       IN_W-1:0] take_ptr;
  logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0]                  release_now;
  logic [     2**IN_W-1:0]                                 ended_at;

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

  // Pick the short lane each free tracker takes, the first at or after the track pointer
  // The lanes at or after the pointer fill the low half of a doubled vector, so the first set
  // bit of that vector is the pick, with no select between two searches.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        lane_twice[i][l] = short_r[i][l] && (DATA_LANE_W'(l) >= track_ptr_r[i]);
        lane_twice[i][NUM_DATA_VLS+l] = short_r[i][l];
      end
      lane_seen[i] = lane_twice[i];
      for (int s = 1; s < 2 * NUM_DATA_VLS; s = s * 2) begin
        lane_seen[i] = lane_seen[i] | (lane_seen[i] << s);
      end
      lane_first[i] = lane_twice[i] & ~(lane_seen[i] << 1);
      start_pick[i] = lane_first[i][NUM_DATA_VLS-1:0] |
          lane_first[i][2*NUM_DATA_VLS-1:NUM_DATA_VLS];
    end
  end

  // Take the picked lane's request, and hold off a start on a lane that commits now
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      start_lane[i] = '0;
      start_dep[i]  = 1'b0;
      start_slot[i] = '0;
      start_gen[i]  = '0;
      start_out[i]  = '0;
      start_vl[i]   = '0;
      start_commit[i] = 1'b0;
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        start_lane[i] = start_lane[i] | (start_pick[i][l] ? DATA_LANE_W'(l) : '0);
        start_dep[i]  = start_dep[i] | (start_pick[i][l] && req_dep_r[i][l]);
        start_slot[i] = start_slot[i] | (start_pick[i][l] ? req_slot_r[i][l] : '0);
        start_gen[i]  = start_gen[i] | (start_pick[i][l] ? req_gen_r[i][l] : '0);
        start_out[i]  = start_out[i] | (start_pick[i][l] ? req_out_r[i][l] : '0);
        start_vl[i]   = start_vl[i] | (start_pick[i][l] ? req_vl_r[i][l] : '0);
        start_commit[i] = start_commit[i] || (start_pick[i][l] && i_commit[i].valid &&
            (i_commit[i].lane == LANE_W'(l)) && (i_commit[i].slot == req_slot_r[i][l]));
      end
      start[i] = !trk_valid_r[i] && !i_port_rst[i] && (short_r[i] != '0) && !start_commit[i];
    end
  end

  // Decide what ends each tracker
  // Discards, port resets and the output's link are left out of the claim and applied to the
  // grant, because they arrive late. The holder's output is the reservation's own, so the
  // release takes the link directly.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      commit_hit[i] = i_commit[i].valid && (i_commit[i].lane == LANE_W'(match_lane_r[i])) &&
          (i_commit[i].slot == match_slot_r[i]);
      slot_live[i] = 1'b0;
      slot_gen[i]  = '0;
      for (int l = 0; l < NUM_DATA_VLS; l++) begin
        for (int k = 0; k < SLOTS; k++) begin
          slot_live[i] = slot_live[i] | (trk_lane_slot_r[i][l][k] && i_slot_live[i][l][k]);
          slot_gen[i]  = slot_gen[i] | (trk_lane_slot_r[i][l][k] ? i_slot_gen[i][l][k] : '0);
        end
      end
      slot_gone[i] = !slot_live[i] || (slot_gen[i] != trk_gen_r[i]);
      out_rst[i] = (trk_out_hot_r[i] & i_port_rst) != '0;
      out_link_down[i] = (trk_out_hot_r[i] & ~i_link_up) != '0;
      expired[i] = trk_hold_r[i] && (trk_count_r[i] >= STARVE_W'(RESERVE_CYCLES - 1));
      ended[i] = i_port_rst[i] ||
          (trk_valid_r[i] && (commit_hit[i] || slot_gone[i] || out_rst[i] || expired[i]));
      clear[i] = ended[i] || (trk_valid_r[i] && out_link_down[i]);
      ripe_base[i] = trk_valid_r[i] && !trk_hold_r[i] &&
          (trk_count_r[i] >= STARVE_W'(STARVE_CYCLES));
      ripe[i] = ripe_base[i] && !commit_hit[i];
      drop[i] = slot_gone[i] || i_port_rst[i];
    end
  end

  // Claim each free output and VL, in turn over the inputs
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          claim[o][v][i] = ripe[i] && !res_valid_r[o][v] && trk_out_hot_r[i][o] &&
              trk_vl_hot_r[i][v];
        end
      end
    end
  end

  // Find the claims that each claim waits for
  // The pick of an output and VL serves the claims at or after its pointer in turn, then the
  // others in turn. Which claims come ahead of a tracker's own is worked out from registered
  // state, so the commit of the cycle enters only at the end. Each tracker reads its claim
  // pointer from a copy registered a cycle earlier. The copy is stale only in the cycle after
  // a start, when the count is zero, and in the cycle after its output and VL were reserved,
  // when the reservation stands. In neither cycle can the tracker win.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        vl_free[i][v] = 1'b0;
        vl_at[i][v]   = '0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (trk_out_hot_r[i][o]) begin
            vl_free[i][v] = vl_free[i][v] | !res_valid_r[o][v];
            vl_at[i][v]   = vl_at[i][v] | claim_ptr_r[o][v];
          end
        end
      end
      claim_free[i] = 1'b0;
      claim_at[i]   = '0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (trk_vl_hot_r[i][v]) begin
          claim_free[i] = claim_free[i] | vl_free[i][v];
          claim_at[i]   = claim_at[i] | vl_at[i][v];
        end
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        from_ptr[i][j] = IN_W'(j) >= trk_at_r[i];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        ahead[i][j] = ripe_base[j] && (trk_out_r[j] == trk_out_r[i]) &&
            (trk_vl_r[j] == trk_vl_r[i]) &&
            ((j < i) ? (from_ptr[i][j] || !from_ptr[i][i]) :
                       ((j > i) && from_ptr[i][j] && !from_ptr[i][i]));
      end
    end
  end

  // Win the claim unless a claim ahead of it stands
  // The late ends are left out, because a tracker that they clear takes no other step.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      won[i] = ripe[i] && claim_free[i] && ((ahead[i] & ~commit_hit) == '0);
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          grant[o][v][i] = won[i] && trk_out_hot_r[i][o] && trk_vl_hot_r[i][v];
        end
      end
    end
  end

  // Drop grants to discarded packets, ports in reset and outputs whose link is down
  always_comb begin
    ended_at = (2**IN_W)'(ended);
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        take[o][v]     = i_link_up[o] && !i_port_rst[o] && ((grant[o][v] & ~drop) != '0);
        take_in[o][v]  = '0;
        take_ptr[o][v] = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (grant[o][v][i]) begin
            take_in[o][v]  = take_in[o][v] | IN_W'(i);
            take_ptr[o][v] = take_ptr[o][v] | ((i == NUM_PORTS - 1) ? '0 : IN_W'(i + 1));
          end
        end
        release_now[o][v] = !i_link_up[o] || i_port_rst[o] || ended_at[res_in_r[o][v]];
      end
    end
  end

  // Step the trackers
  // A free tracker is cleared only by the reset of its own input, which also holds off a
  // start, so the tracked fields load on the start alone and the late ends reach only the
  // valid flag, the hold flag and the count.
  always_comb begin
    trk_valid_nxt = trk_valid_r;
    trk_hold_nxt  = trk_hold_r;
    trk_lane_nxt  = trk_lane_r;
    trk_slot_nxt  = trk_slot_r;
    trk_gen_nxt   = trk_gen_r;
    trk_out_nxt   = trk_out_r;
    trk_vl_nxt    = trk_vl_r;
    trk_count_nxt = trk_count_r;
    track_ptr_nxt = track_ptr_r;
    trk_out_hot_nxt = trk_out_hot_r;
    trk_vl_hot_nxt  = trk_vl_hot_r;
    trk_lane_slot_nxt = trk_lane_slot_r;
    own_slot_nxt  = own_slot_r;
    own_gen_nxt   = own_gen_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (clear[i]) begin
        trk_valid_nxt[i] = 1'b0;
        trk_hold_nxt[i]  = 1'b0;
      end else if (start[i]) begin
        trk_valid_nxt[i] = 1'b1;
        trk_hold_nxt[i]  = 1'b0;
        trk_count_nxt[i] = '0;
      end else if (won[i]) begin
        trk_hold_nxt[i]  = 1'b1;
        trk_count_nxt[i] = '0;
      end else if (trk_valid_r[i] && (trk_hold_r[i] ||
                                      (trk_count_r[i] < STARVE_W'(STARVE_CYCLES)))) begin
        trk_count_nxt[i] = trk_count_r[i] + STARVE_W'(1);
      end
      if (start[i]) begin
        trk_lane_nxt[i]  = start_lane[i];
        trk_out_nxt[i]   = start_out[i];
        trk_vl_nxt[i]    = start_vl[i];
        trk_slot_nxt[i]  = start_slot[i];
        trk_gen_nxt[i]   = start_gen[i];
        own_slot_nxt[i]  = start_slot[i];
        own_gen_nxt[i]   = start_gen[i];
        track_ptr_nxt[i] = start_lane[i] + DATA_LANE_W'(1);
        for (int o = 0; o < NUM_PORTS; o++) begin
          trk_out_hot_nxt[i][o] = start_out[i] == PORT_W'(o);
        end
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          trk_vl_hot_nxt[i][v] = start_vl[i] == DATA_LANE_W'(v);
        end
        for (int l = 0; l < NUM_DATA_VLS; l++) begin
          for (int k = 0; k < SLOTS; k++) begin
            trk_lane_slot_nxt[i][l][k] = (start_lane[i] == DATA_LANE_W'(l)) &&
                (start_slot[i] == SLOT_W'(k));
          end
        end
      end
    end
  end

  // Decode the holders for the request stage
  // A tracker that holds in the next cycle keeps its lane and output, so the decode reads the
  // registered fields.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        own_lane_nxt[i][l] = trk_hold_nxt[i] && (l < NUM_DATA_VLS) &&
            (trk_lane_r[i] == DATA_LANE_W'(l % NUM_DATA_VLS));
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        own_out_nxt[i][o] = trk_hold_nxt[i] && (trk_out_r[i] == PORT_W'(o));
      end
    end
  end

  // Register the trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= '0;
      trk_hold_r  <= '0;
      track_ptr_r <= '0;
      own_lane_r  <= '0;
      own_out_r   <= '0;
      own_slot_r  <= '0;
      own_gen_r   <= '0;
    end else begin
      trk_valid_r <= trk_valid_nxt;
      trk_hold_r  <= trk_hold_nxt;
      track_ptr_r <= track_ptr_nxt;
      own_lane_r  <= own_lane_nxt;
      own_out_r   <= own_out_nxt;
      own_slot_r  <= own_slot_nxt;
      own_gen_r   <= own_gen_nxt;
    end
  end

  // Register the tracked fields
  // They are read only while their tracker is valid, and its start loads them, so they take
  // no reset and stay off the reset's tree.
  always_ff @(posedge i_clk) begin
    trk_lane_r      <= trk_lane_nxt;
    trk_slot_r      <= trk_slot_nxt;
    trk_gen_r       <= trk_gen_nxt;
    trk_out_r       <= trk_out_nxt;
    trk_vl_r        <= trk_vl_nxt;
    trk_count_r     <= trk_count_nxt;
    trk_out_hot_r   <= trk_out_hot_nxt;
    trk_vl_hot_r    <= trk_vl_hot_nxt;
    trk_lane_slot_r <= trk_lane_slot_nxt;
    trk_at_r        <= claim_at;
    match_lane_r    <= trk_lane_nxt;
    match_slot_r    <= trk_slot_nxt;
  end

  // Register the reservations
  // The holder is loaded in every cycle without a reservation, where it is not read, so that
  // the late ends of the grant reach only the valid flag and the pointer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= '0;
      res_in_r    <= '0;
      claim_ptr_r <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (take[o][v]) begin
            res_valid_r[o][v] <= 1'b1;
            claim_ptr_r[o][v] <= take_ptr[o][v];
          end else if (release_now[o][v]) begin
            res_valid_r[o][v] <= 1'b0;
          end
          if (!res_valid_r[o][v]) begin
            res_in_r[o][v] <= take_in[o][v];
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
  end

  assign o_own_lane = own_lane_r;
  assign o_own_out  = own_out_r;
  assign o_own_slot = own_slot_r;
  assign o_own_gen  = own_gen_r;

  // Assertions
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_track_pick_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0(start_pick[i]) && ((start_pick[i] & ~short_r[i]) == '0) &&
        ((short_r[i] == '0) || (start_pick[i] != '0)))
    else $error("input %0d: lane pick %b for short lanes %b", i, start_pick[i], short_r[i]);

    a_track_normal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && start[i] && !clear[i] |-> !start_dep[i])
    else $error("input %0d: tracker started on a dependent request", i);

    a_claim_ripe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && won[i] |-> trk_valid_r[i] && !trk_hold_r[i] &&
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
      // Pick the claims again in turn, the first at or after the pointer, else the first
      logic [NUM_PORTS-1:0] upper;
      logic [NUM_PORTS-1:0] expected;

      always_comb begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          upper[i] = claim[o][v][i] && (IN_W'(i) >= claim_ptr_r[o][v]);
        end
        expected = '0;
        for (int i = NUM_PORTS - 1; i >= 0; i--) begin
          if (claim[o][v][i]) begin
            expected = NUM_PORTS'(1) << i;
          end
        end
        for (int i = NUM_PORTS - 1; i >= 0; i--) begin
          if (upper[i]) begin
            expected = NUM_PORTS'(1) << i;
          end
        end
      end

      a_grant_in_turn :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[o][v] == expected)
      else $error("output %0d VL %0d: grant %b for claims %b from %0d", o, v, grant[o][v],
                  claim[o][v], claim_ptr_r[o][v]);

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
