// Switch allocator
module iw_sw_alloc
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter int NUM_PORTS   = 32,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN    = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Windows
    input req_t [NUM_PORTS-1:0][NUM_LANES-1:0]                       i_req,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Transmit links
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,
    input logic [NUM_PORTS-1:0][      REPLAY_W:0]               i_replay_room,
    input logic [NUM_PORTS-1:0]                                 i_out_ready,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_port_rst,

    // Staging occupancy
    input logic [NUM_PORTS:0][STAGE_W-1:0] i_stage_occ,

    // Arbitration tables
    input port_cfg_t [NUM_PORTS-1:0] i_port_cfg,

    // Commits to the windows, availability
    output commit_t [NUM_PORTS-1:0] o_commit,
    output logic    [  NUM_PORTS:0] o_out_avail,

    // Charges and refunds to the transmit links
    output charge_t [NUM_PORTS-1:0] o_charge,
    output charge_t [NUM_PORTS-1:0] o_refund,

    // Starts to the input buffers
    output start_t [NUM_PORTS-1:0] o_start
);

  localparam int NUM_OUTS = NUM_PORTS + 1;
  localparam int IN_W = $clog2(NUM_PORTS);

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("iw_sw_alloc needs NUM_PORTS of 2 to %0d, not %0d", MAX_PORTS, NUM_PORTS);
  end

  // Round
  match_t   [NUM_PORTS-1:0]                                       ahead;
  match_t   [NUM_PORTS-1:0]                                       match;
  logic     [NUM_PORTS-1:0][     NUM_OUTS-1:0]                    match_hot;
  out_req_t [NUM_PORTS-1:0][     NUM_OUTS-1:0]                    round;
  pkt_t     [NUM_PORTS-1:0][    NUM_LANES-1:0]                    pkt;
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    has;
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    waiting;

  // Masks
  logic     [NUM_PORTS-1:0]                                       in_ok;
  logic     [ NUM_OUTS-1:0]                                       out_ok;
  logic     [ NUM_OUTS-1:0][      STAGE_W-1:0]                    stage_room;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][        LVL_W-1:0] cred_lvl;
  logic     [NUM_PORTS-1:0][   ROOM_LVL_W-1:0]                    room_lvl;
  logic     [NUM_PORTS-1:0][    NUM_LANES-1:0][        SLOTS-1:0] committed;

  // VL arbiters
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    out_class;
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    go_now;
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    go_ahead;
  arb_tag_t [ NUM_OUTS-1:0][ NUM_DATA_VLS-1:0]                    tag;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][PKT_CREDITS_W+1:0] infl;
  logic     [NUM_PORTS-1:0][       PASS_W-1:0]                    pass_high;
  logic     [NUM_PORTS-1:0][       PASS_W-1:0]                    pass_low;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                    fresh_high;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                    fresh_low;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                    renew_high;
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                    renew_low;
  logic     [NUM_PORTS-1:0]                                       low_ok;
  logic     [NUM_PORTS-1:0]                                       upd_valid;
  logic     [NUM_PORTS-1:0][      CLASS_W-1:0]                    upd_cls;
  arb_tag_t [NUM_PORTS-1:0]                                       upd_tag;
  logic     [NUM_PORTS-1:0][PKT_CREDITS_W-1:0]                    upd_credits;

  // Commits
  logic     [NUM_PORTS-1:0][         IN_W-1:0]                    charge_src;

  // Credit starvation
  logic     [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                    short;
  logic     [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                    res_busy;
  logic     [NUM_PORTS-1:0][    NUM_LANES-1:0]                    own_lane;
  logic     [NUM_PORTS-1:0][     NUM_OUTS-1:0]                    own_out;
  logic     [NUM_PORTS-1:0][       SLOT_W-1:0]                    own_slot;
  logic     [NUM_PORTS-1:0][        GEN_W-1:0]                    own_gen;

  // Booking checks
  logic     [ NUM_OUTS-1:0][    NUM_PORTS-1:0]                    start_at;
  logic     [NUM_PORTS-1:0][       BOOK_W-1:0]                    in_left_r;
  logic     [ NUM_OUTS-1:0][       BOOK_W-1:0]                    out_left_r;

  logic                                                           unused_local;

  assign unused_local = ^{has[NUM_PORTS], waiting[NUM_PORTS]};

  // Rounds
  iw_alloc_round #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_round (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_req),
      .i_in_ok     (in_ok),
      .i_out_ok    (out_ok),
      .i_stage_room(stage_room),
      .i_cred_lvl  (cred_lvl),
      .i_room_lvl  (room_lvl),
      .i_committed (committed),
      .i_class     (out_class),
      .i_tag       (tag),
      .i_go_now    (go_now),
      .i_go_ahead  (go_ahead),
      .i_res_busy  (res_busy),
      .i_own_lane  (own_lane),
      .i_own_out   (own_out),
      .i_own_slot  (own_slot),
      .i_own_gen   (own_gen),
      .o_ahead     (ahead),
      .o_infl      (infl),
      .o_match     (match),
      .o_match_hot (match_hot),
      .o_round     (round),
      .o_pkt       (pkt),
      .o_has       (has),
      .o_waiting   (waiting),
      .o_short     (short)
  );

  // Starvation trackers and reservations
  iw_alloc_starve #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_starve (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_req),
      .i_short     (short),
      .i_slot_gen  (i_slot_gen),
      .i_slot_live (i_slot_live),
      .i_commit    (o_commit),
      .i_charge    (o_charge),
      .i_charge_src(charge_src),
      .i_link_up   (i_link_up),
      .i_port_rst  (i_port_rst),
      .o_res_busy  (res_busy),
      .o_own_lane  (own_lane),
      .o_own_out   (own_out),
      .o_own_slot  (own_slot),
      .o_own_gen   (own_gen)
  );

  // VL arbiters of the external outputs
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vl_arb
    iw_vl_arb u_vl_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (!i_link_up[o] || i_port_rst[o]),
        .i_high       (i_port_cfg[o].arb_high),
        .i_low        (i_port_cfg[o].arb_low),
        .i_high_limit (i_port_cfg[o].high_limit),
        .i_has        (waiting[o]),
        .i_req_cls    (has[o]),
        .i_infl       (infl[o]),
        .i_upd_valid  (upd_valid[o]),
        .i_upd_cls    (upd_cls[o]),
        .i_upd_tag    (upd_tag[o]),
        .i_upd_credits(upd_credits[o]),
        .o_class      (out_class[o]),
        .o_tag        (tag[o]),
        .o_pass_high  (pass_high[o]),
        .o_pass_low   (pass_low[o]),
        .o_fresh_high (fresh_high[o]),
        .o_fresh_low  (fresh_low[o]),
        .o_renew_high (renew_high[o]),
        .o_renew_low  (renew_low[o]),
        .o_low_ok     (low_ok[o]),
        .o_go_now     (go_now[o]),
        .o_go_ahead   (go_ahead[o])
    );
  end

  // The local port takes any class
  assign out_class[NUM_PORTS] = '1;
  assign go_now[NUM_PORTS] = '1;
  assign go_ahead[NUM_PORTS] = '1;
  assign tag[NUM_PORTS] = '0;

  // Commit
  iw_alloc_commit #(
      .NUM_PORTS(NUM_PORTS),
      .RETRY_EN (RETRY_EN)
  ) u_commit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_match      (match),
      .i_match_hot  (match_hot),
      .i_round      (round),
      .i_pkt        (pkt),
      .i_ahead      (ahead),
      .i_slot_gen   (i_slot_gen),
      .i_slot_live  (i_slot_live),
      .i_credit     (i_credit),
      .i_replay_room(i_replay_room),
      .i_out_ready  (i_out_ready),
      .i_link_up    (i_link_up),
      .i_port_rst   (i_port_rst),
      .i_stage_occ  (i_stage_occ),
      .i_pass_high  (pass_high),
      .i_pass_low   (pass_low),
      .i_fresh_high (fresh_high),
      .i_fresh_low  (fresh_low),
      .i_renew_high (renew_high),
      .i_renew_low  (renew_low),
      .i_low_ok     (low_ok),
      .i_tag        (tag[NUM_PORTS-1:0]),
      .o_in_ok      (in_ok),
      .o_out_ok     (out_ok),
      .o_stage_room (stage_room),
      .o_cred_lvl   (cred_lvl),
      .o_room_lvl   (room_lvl),
      .o_committed  (committed),
      .o_out_avail  (o_out_avail),
      .o_commit     (o_commit),
      .o_start      (o_start),
      .o_charge     (o_charge),
      .o_charge_src (charge_src),
      .o_upd_valid  (upd_valid),
      .o_upd_cls    (upd_cls),
      .o_upd_tag    (upd_tag),
      .o_upd_credits(upd_credits)
  );

  // Refunds of cancelled starts
  iw_alloc_refund #(
      .NUM_PORTS(NUM_PORTS)
  ) u_refund (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_port_rst(i_port_rst),
      .i_charge  (o_charge),
      .i_src     (charge_src),
      .o_refund  (o_refund)
  );

  // Check the bookings apart from the commit's own counts
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        start_at[o][i] = o_start[i].valid && (o_start[i].port == PORT_W'(o));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r  <= '0;
      out_left_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        in_left_r[i] <= o_start[i].valid ? BOOK_W'(o_start[i].beats) - BOOK_W'(1) :
            (in_left_r[i] != '0) ? in_left_r[i] - BOOK_W'(1) : '0;
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        logic [BOOK_W-1:0] beats;
        beats = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          beats = beats | ({BOOK_W{start_at[o][i]}} & BOOK_W'(o_start[i].beats));
        end
        out_left_r[o] <= (start_at[o] != '0) ? beats - BOOK_W'(1) :
            (out_left_r[o] != '0) ? out_left_r[o] - BOOK_W'(1) : '0;
      end
    end
  end

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_col_checks
    a_output_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(start_at[o]))
    else $error("output %0d: starts from inputs %b in one cycle", o, start_at[o]);

    a_output_booking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && (start_at[o] != '0) |-> out_left_r[o] == '0)
    else $error("output %0d: start while booked for %0d more cycles", o, out_left_r[o]);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_start_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
        {o_commit[i].valid, o_start[i].valid}
    ))
    else $error("input %0d: commit or start is unknown", i);

    a_start_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_start[i].valid |-> o_start[i].port <= PORT_W'(NUM_PORTS))
    else $error("input %0d: start to output %0d", i, o_start[i].port);

    a_input_booking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_start[i].valid |-> in_left_r[i] == '0)
    else $error("input %0d: start while booked for %0d more cycles", i, in_left_r[i]);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_checks
    a_charge_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
        {o_charge[o].valid, o_refund[o].valid}
    ))
    else $error("output %0d: charge or refund is unknown", o);

    // Stop allocating to a port within 4 cycles of its link falling
    a_down_stops_within_4 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_up[o] [* 5] |-> !o_charge[o].valid)
    else $error("output %0d: commit 4 cycles after its link fell", o);
  end

endmodule
