// Starvation trackers and output reservations
module iw_alloc_starve
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS     = 32,
    parameter  bit RETRY_EN      = 1,
    parameter  int STARVE_ROUNDS = 8,
    parameter  int RES_TIMEOUT   = 4096,
    localparam int NUM_OUTS      = NUM_PORTS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lanes refused for credit or room at the request stage
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0]              i_ref,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][ PORT_W-1:0] i_ref_out,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][ CAND_W-1:0] i_ref_cand,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][CLASS_W-1:0] i_ref_cls,
    input pkt_t [NUM_PORTS-1:0][NUM_LANES-1:0]              i_ref_pkt,

    // Commits and credit refusals at the commit stage
    input logic [NUM_PORTS-1:0]             i_done,
    input logic [NUM_PORTS-1:0]             i_fail,
    input logic [NUM_PORTS-1:0][LANE_W-1:0] i_evt_lane,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] i_evt_slot,
    input logic [NUM_PORTS-1:0][ GEN_W-1:0] i_evt_gen,

    // Window slots
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Input and output state
    input logic [NUM_PORTS-1:0]                              i_in_rst,
    input logic [NUM_PORTS-1:0]                              i_in_avail,
    input logic [ NUM_OUTS-1:0]                              i_out_flush,
    input logic [ NUM_OUTS-1:0]                              i_avail,
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] i_cred_lvl,
    input logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            i_room_lvl,

    // Reservations, registered
    output logic [NUM_OUTS-1:0]              o_res_valid,
    output logic [NUM_OUTS-1:0][ PORT_W-1:0] o_res_in,
    output logic [NUM_OUTS-1:0][ LANE_W-1:0] o_res_lane,
    output logic [NUM_OUTS-1:0][ SLOT_W-1:0] o_res_slot,
    output logic [NUM_OUTS-1:0][  GEN_W-1:0] o_res_gen,
    output logic [NUM_OUTS-1:0][CLASS_W-1:0] o_res_cls,
    output logic [NUM_OUTS-1:0]              o_res_all,

    // Inputs held back while their reserved packet waits to be forced
    output logic [NUM_PORTS-1:0] o_hold_in,

    // Reserved packets armed for a forced match, registered
    output logic [NUM_PORTS-1:0]              o_force,
    output logic [NUM_PORTS-1:0][ PORT_W-1:0] o_force_out,
    output logic [NUM_PORTS-1:0][ LANE_W-1:0] o_force_lane,
    output logic [NUM_PORTS-1:0][ CAND_W-1:0] o_force_cand,
    output logic [NUM_PORTS-1:0][CLASS_W-1:0] o_force_cls,
    output pkt_t [NUM_PORTS-1:0]              o_force_pkt
);

  localparam int IN_W = $clog2(NUM_PORTS);
  localparam int CNT_W = $clog2(STARVE_ROUNDS + 1);
  localparam int AGE_W = $clog2(RES_TIMEOUT + 1);
  localparam int LANE_IDX_W = $clog2(NUM_LANES);

  // Trackers, one per input
  logic [NUM_PORTS-1:0]                 trk_valid_r;
  logic [NUM_PORTS-1:0]                 trk_res_r;
  logic [NUM_PORTS-1:0][    LANE_W-1:0] trk_lane_r;
  logic [NUM_PORTS-1:0][    PORT_W-1:0] trk_out_r;
  logic [NUM_PORTS-1:0][    CAND_W-1:0] trk_cand_r;
  logic [NUM_PORTS-1:0][   CLASS_W-1:0] trk_cls_r;
  pkt_t [NUM_PORTS-1:0]                 trk_pkt_r;
  logic [NUM_PORTS-1:0][     CNT_W-1:0] trk_cnt_r;
  logic [NUM_PORTS-1:0][     AGE_W-1:0] trk_age_r;
  logic [NUM_PORTS-1:0][LANE_IDX_W-1:0] trk_ptr_r;

  logic [NUM_PORTS-1:0]                 clear;
  logic [NUM_PORTS-1:0]                 starving;
  logic [NUM_PORTS-1:0]                 covered;
  logic [NUM_PORTS-1:0]                 force_nxt;
  logic [NUM_PORTS-1:0][ NUM_LANES-1:0] new_pick;
  logic [NUM_PORTS-1:0]                 claimed;
  logic [NUM_PORTS-1:0]                 short_nxt;
  logic [NUM_PORTS-1:0]                 short_r;

  // Claims, one reservation per output
  logic [ NUM_OUTS-1:0][      IN_W-1:0] claim_ptr_r;
  logic [ NUM_OUTS-1:0]                 held;
  logic [ NUM_OUTS-1:0][ NUM_PORTS-1:0] holder;
  logic [ NUM_OUTS-1:0][ NUM_PORTS-1:0] claim_req;
  logic [ NUM_OUTS-1:0][ NUM_PORTS-1:0] claim_grant;

  // Cover test of a packet at an output with the registered levels
  function automatic logic covers(input logic [PORT_W-1:0] out, input logic [CLASS_W-1:0] cls,
                                  input logic [PKT_CREDITS_W-1:0] credits,
                                  input logic [BEATS_W-1:0] beats);
    logic credit_ok;
    logic room_ok;
    credit_ok = 1'b1;
    room_ok   = 1'b1;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if ((out == PORT_W'(o)) && (cls != MGMT_CLASS) &&
          (i_cred_lvl[o][cls[2:0]] < LVL_W'(credits))) begin
        credit_ok = 1'b0;
      end
      if ((out == PORT_W'(o)) && RETRY_EN && (i_room_lvl[o] < ROOM_LVL_W'(beats))) begin
        room_ok = 1'b0;
      end
    end
    return credit_ok && room_ok;
  endfunction

  // Decide what ends each tracker
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic dead;
      logic done_hit;
      logic gone;
      dead = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (trk_lane_r[i] == LANE_W'(l)) begin
          dead = !i_slot_live[i][l][trk_pkt_r[i].slot] ||
              (i_slot_gen[i][l][trk_pkt_r[i].slot] != trk_pkt_r[i].gen);
        end
      end
      done_hit = i_done[i] && (i_evt_lane[i] == trk_lane_r[i]) &&
          (i_evt_slot[i] == trk_pkt_r[i].slot) && (i_evt_gen[i] == trk_pkt_r[i].gen);
      gone = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        gone = gone | ((trk_out_r[i] == PORT_W'(o)) && i_out_flush[o]);
      end
      clear[i] = i_in_rst[i] || (trk_valid_r[i] && (dead || done_hit ||
          (trk_res_r[i] && (gone || (trk_age_r[i] == AGE_W'(RES_TIMEOUT))))));
      starving[i] = trk_valid_r[i] && !trk_res_r[i] && !clear[i] &&
          (trk_cnt_r[i] >= CNT_W'(STARVE_ROUNDS)) && !gone;
      covered[i] = covers(trk_out_r[i], trk_cls_r[i], trk_pkt_r[i].credits, trk_pkt_r[i].beats);
    end
  end

  // Find the reservations that must hold every class at their output: the packet is covered
  // and waits to be forced, or the replay room is short of a largest packet besides it
  // The flag reaches the reservation a cycle late, which only delays the hold.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic room_short;
      room_short = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (RETRY_EN && (trk_out_r[i] == PORT_W'(o))) begin
          room_short = i_room_lvl[o] < ROOM_LVL_W'(trk_pkt_r[i].beats) + ROOM_LVL_W'(MAX_PKT_BEATS);
        end
      end
      short_nxt[i] = covered[i] || room_short;
    end
  end

  // Pick a refused lane to track, rotating over the lanes
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_track_pick
    iw_alloc_pick #(
        .N(NUM_LANES)
    ) u_pick (
        .i_req  (i_ref[i]),
        .i_ptr  (trk_ptr_r[i]),
        .o_grant(new_pick[i])
    );
  end

  // Grant each free output to one starving input in rotating order
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      held[o] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        holder[o][i] = trk_valid_r[i] && trk_res_r[i] && (trk_out_r[i] == PORT_W'(o));
        held[o] = held[o] || holder[o][i];
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        claim_req[o][i] = starving[i] && (trk_out_r[i] == PORT_W'(o)) && !held[o] &&
            !i_out_flush[o];
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_claim
    iw_alloc_pick #(
        .N(NUM_PORTS)
    ) u_pick (
        .i_req  (claim_req[o]),
        .i_ptr  (claim_ptr_r[o]),
        .o_grant(claim_grant[o])
    );
  end

  always_comb begin
    claimed = '0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      claimed = claimed | claim_grant[o];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_ptr_r <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (claim_grant[o][i]) begin
            claim_ptr_r[o] <= (i == NUM_PORTS - 1) ? '0 : IN_W'(i + 1);
          end
        end
      end
    end
  end

  // Arm a reserved packet for a forced match once its credit and room are there
  // The round forces it only when the window offers it, so every commit follows an offer.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic out_avail;
      out_avail = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        out_avail = out_avail | ((trk_out_r[i] == PORT_W'(o)) && i_avail[o]);
      end
      force_nxt[i] = trk_valid_r[i] && trk_res_r[i] && !clear[i] && covered[i] && out_avail &&
          i_in_avail[i];
    end
  end

  // Update the trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= '0;
      trk_res_r   <= '0;
      trk_cnt_r   <= '0;
      trk_age_r   <= '0;
      trk_ptr_r   <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic refused_again;
        refused_again = i_fail[i] && (i_evt_lane[i] == trk_lane_r[i]) &&
            (i_evt_slot[i] == trk_pkt_r[i].slot) && (i_evt_gen[i] == trk_pkt_r[i].gen);
        for (int l = 0; l < NUM_LANES; l++) begin
          if ((trk_lane_r[i] == LANE_W'(l)) && i_ref[i][l] &&
              (i_ref_pkt[i][l].slot == trk_pkt_r[i].slot) &&
              (i_ref_pkt[i][l].gen == trk_pkt_r[i].gen)) begin
            refused_again = 1'b1;
          end
        end
        if (clear[i]) begin
          trk_valid_r[i] <= 1'b0;
          trk_res_r[i]   <= 1'b0;
        end else if (trk_valid_r[i]) begin
          if (refused_again && (trk_cnt_r[i] != CNT_W'(STARVE_ROUNDS))) begin
            trk_cnt_r[i] <= trk_cnt_r[i] + CNT_W'(1);
          end
          if (claimed[i]) begin
            trk_res_r[i] <= 1'b1;
            trk_age_r[i] <= '0;
          end else if (trk_res_r[i] && (trk_age_r[i] != AGE_W'(RES_TIMEOUT))) begin
            trk_age_r[i] <= trk_age_r[i] + AGE_W'(1);
          end
        end else if (i_ref[i] != '0) begin
          trk_valid_r[i] <= 1'b1;
          trk_res_r[i]   <= 1'b0;
          trk_cnt_r[i]   <= CNT_W'(1);
          for (int l = 0; l < NUM_LANES; l++) begin
            if (new_pick[i][l]) begin
              trk_ptr_r[i] <= (l == NUM_LANES - 1) ? '0 : LANE_IDX_W'(l + 1);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!trk_valid_r[i]) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (new_pick[i][l]) begin
            trk_lane_r[i] <= LANE_W'(l);
            trk_out_r[i]  <= i_ref_out[i][l];
            trk_cand_r[i] <= i_ref_cand[i][l];
            trk_cls_r[i]  <= i_ref_cls[i][l];
            trk_pkt_r[i]  <= i_ref_pkt[i][l];
          end
        end
      end
    end
  end

  // Register the reservations and the forced matches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid <= '0;
      o_res_all   <= '0;
      o_hold_in   <= '0;
      o_force     <= '0;
      short_r     <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        logic short_any;
        short_any = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          short_any = short_any | (holder[o][i] && short_r[i]);
        end
        o_res_valid[o] <= held[o];
        o_res_all[o]   <= short_any;
      end
      short_r <= short_nxt;
      for (int i = 0; i < NUM_PORTS; i++) begin
        o_hold_in[i] <= trk_valid_r[i] && trk_res_r[i] && !clear[i] && covered[i];
      end
      o_force <= force_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      if (held[o]) begin
        logic [ PORT_W-1:0] res_in;
        logic [ LANE_W-1:0] res_lane;
        logic [ SLOT_W-1:0] res_slot;
        logic [  GEN_W-1:0] res_gen;
        logic [CLASS_W-1:0] res_cls;
        res_in   = '0;
        res_lane = '0;
        res_slot = '0;
        res_gen  = '0;
        res_cls  = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          res_in   = res_in | ({PORT_W{holder[o][i]}} & PORT_W'(i));
          res_lane = res_lane | ({LANE_W{holder[o][i]}} & trk_lane_r[i]);
          res_slot = res_slot | ({SLOT_W{holder[o][i]}} & trk_pkt_r[i].slot);
          res_gen  = res_gen | ({GEN_W{holder[o][i]}} & trk_pkt_r[i].gen);
          res_cls  = res_cls | ({CLASS_W{holder[o][i]}} & trk_cls_r[i]);
        end
        o_res_in[o]   <= res_in;
        o_res_lane[o] <= res_lane;
        o_res_slot[o] <= res_slot;
        o_res_gen[o]  <= res_gen;
        o_res_cls[o]  <= res_cls;
      end
    end
    o_force_out  <= trk_out_r;
    o_force_lane <= trk_lane_r;
    o_force_cand <= trk_cand_r;
    o_force_cls  <= trk_cls_r;
    o_force_pkt  <= trk_pkt_r;
  end

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    logic [NUM_PORTS-1:0] holders;
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        holders[i] = trk_valid_r[i] && trk_res_r[i] && (trk_out_r[i] == PORT_W'(o));
      end
    end

    a_one_reservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(holders))
    else $error("output %0d reserved for inputs %b at once", o, holders);

    a_claim_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(claim_grant[o]))
    else $error("output %0d claimed by several inputs", o);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_force_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && force_nxt[i] |-> trk_valid_r[i] && trk_res_r[i])
    else $error("input %0d forced without a reservation", i);
  end

endmodule
