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
    input req_t [NUM_PORTS-1:0]                                      i_exp,
    input logic [NUM_PORTS-1:0][   LANE_W-1:0]                       i_exp_lane,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Transmit links
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,
    input logic [NUM_PORTS-1:0][      REPLAY_W:0]               i_replay_room,
    input logic [NUM_PORTS-1:0]                                 i_out_ready,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_port_rst,

    // Read engines, the beats they issue, and packets the crossbar discarded
    input logic [NUM_PORTS-1:0]             i_rd_done,
    input logic [NUM_PORTS-1:0]             i_row_valid,
    input logic [NUM_PORTS-1:0][PORT_W-1:0] i_row_dest,
    input logic [NUM_PORTS-1:0]             i_col_discard,

    // Arbitration tables
    input port_cfg_t [NUM_PORTS-1:0] i_port_cfg,

    // Commits to the windows, availability
    output commit_t [NUM_PORTS-1:0] o_commit,
    output logic    [  NUM_PORTS:0] o_out_avail,

    // Charges and refunds to the transmit links
    output charge_t [NUM_PORTS-1:0] o_charge,
    output charge_t [NUM_PORTS-1:0] o_refund,

    // Starts and flushes to the input buffers
    output start_t [NUM_PORTS-1:0]             o_start,
    output logic   [NUM_PORTS-1:0]             o_drop_valid,
    output logic   [NUM_PORTS-1:0][CELL_W-1:0] o_drop_head,
    output logic   [NUM_PORTS-1:0]             o_disc_flush,

    // Columns each input owns, and columns being flushed
    output logic [NUM_PORTS-1:0][NUM_PORTS:0] o_col_turn,
    output logic [  NUM_PORTS:0]              o_col_flush
);

  localparam int NUM_OUTS = NUM_PORTS + 1;

  // Queue depths
  // A round predicts room with the matches it already knows of, so an output queue
  // holds the packets of the rounds in flight as well as the next few to start.
  localparam int IN_DEPTH = 2;
  localparam int OUT_DEPTH = 12;
  // Express commits stop short of a full output queue to leave room for rounds
  localparam int EXP_DEPTH = 9;
  // Refusals for credit before an output and VL are reserved, and the reservation limit
  localparam int STARVE_ROUNDS = 8;
  localparam int RES_TIMEOUT = 4096;

  localparam int IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("iw_sw_alloc needs NUM_PORTS of 2 to %0d, not %0d", MAX_PORTS, NUM_PORTS);
  end

  // Registered port state
  logic       [NUM_PORTS-1:0]                                                  link_up_r;
  logic       [NUM_PORTS-1:0]                                                  port_rst_r;
  logic       [NUM_PORTS-1:0]                                                  out_ready_r;
  logic       [ NUM_OUTS-1:0]                                                  out_down;
  logic       [ NUM_OUTS-1:0]                                                  out_flush;

  // Registered window slots
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0][        SLOTS-1:0][GEN_W-1:0] slot_gen_r;
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0][        SLOTS-1:0]            slot_live_r;

  // Registered levels and availability for the request stage
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][        LVL_W-1:0]            cred_lvl_r;
  logic       [NUM_PORTS-1:0][   ROOM_LVL_W-1:0]                               room_lvl_r;
  logic       [ NUM_OUTS-1:0]                                                  avail_r;
  logic       [NUM_PORTS-1:0]                                                  in_avail_r;

  // Round
  match_t     [NUM_PORTS-1:0]                                                  match;
  logic       [ NUM_OUTS-1:0]                                                  round_at_out;
  logic       [NUM_PORTS-1:0][              1:0]                               infl_in;
  logic       [ NUM_OUTS-1:0][              1:0]                               infl_out;
  logic       [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                               has;
  logic       [ NUM_OUTS-1:0][ NUM_DATA_VLS-1:0][PKT_CREDITS_W+1:0]            infl_vl;
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0]                               ref_valid;
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0][       PORT_W-1:0]            ref_out;
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0][       CAND_W-1:0]            ref_cand;
  logic       [NUM_PORTS-1:0][    NUM_LANES-1:0][      CLASS_W-1:0]            ref_cls;
  pkt_t       [NUM_PORTS-1:0][    NUM_LANES-1:0]                               ref_pkt;

  // VL arbiters
  logic       [ NUM_OUTS-1:0][  NUM_CLASSES-1:0][  NUM_CLASSES-1:0]            class_order;
  logic       [ NUM_OUTS-1:0][  NUM_CLASSES-1:0]                               class_prefer;
  arb_tag_t   [ NUM_OUTS-1:0][ NUM_DATA_VLS-1:0]                               tag;
  logic       [NUM_PORTS-1:0][       PASS_W-1:0]                               pass_high;
  logic       [NUM_PORTS-1:0][       PASS_W-1:0]                               pass_low;
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                               fresh_high;
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                               fresh_low;
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                               renew_high;
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                               renew_low;
  logic       [NUM_PORTS-1:0]                                                  low_ok;
  logic       [NUM_PORTS-1:0][  NUM_CLASSES-1:0]                               exp_ok;
  arb_tag_t   [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0]                               exp_tag;

  // Commit
  logic       [NUM_PORTS-1:0]                                                  in_push;
  in_entry_t  [NUM_PORTS-1:0]                                                  in_entry;
  logic       [ NUM_OUTS-1:0]                                                  out_push;
  out_entry_t [ NUM_OUTS-1:0]                                                  out_entry;
  logic       [NUM_PORTS-1:0]                                                  upd_valid;
  logic       [NUM_PORTS-1:0][      CLASS_W-1:0]                               upd_cls;
  arb_tag_t   [NUM_PORTS-1:0]                                                  upd_tag;
  logic       [NUM_PORTS-1:0][PKT_CREDITS_W-1:0]                               upd_credits;
  logic       [NUM_PORTS-1:0]                                                  evt_done;
  logic       [NUM_PORTS-1:0]                                                  evt_fail;
  logic       [NUM_PORTS-1:0][       LANE_W-1:0]                               evt_lane;
  logic       [NUM_PORTS-1:0][       SLOT_W-1:0]                               evt_slot;
  logic       [NUM_PORTS-1:0][        GEN_W-1:0]                               evt_gen;
  logic       [NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][     CREDIT_W-1:0]            credit_left;
  logic       [NUM_PORTS-1:0][       REPLAY_W:0]                               room_left;

  // Queues
  logic       [NUM_PORTS-1:0][     IN_CNT_W-1:0]                               in_count;
  logic       [ NUM_OUTS-1:0][    OUT_CNT_W-1:0]                               out_count;
  logic       [ NUM_OUTS-1:0]                                                  out_usable;
  logic       [NUM_PORTS-1:0]                                                  in_rst_now;

  // Reservations
  logic       [ NUM_OUTS-1:0]                                                  res_valid;
  logic       [ NUM_OUTS-1:0][       PORT_W-1:0]                               res_in;
  logic       [ NUM_OUTS-1:0][       LANE_W-1:0]                               res_lane;
  logic       [ NUM_OUTS-1:0][       SLOT_W-1:0]                               res_slot;
  logic       [ NUM_OUTS-1:0][        GEN_W-1:0]                               res_gen;
  logic       [ NUM_OUTS-1:0][      CLASS_W-1:0]                               res_cls;
  logic       [ NUM_OUTS-1:0]                                                  res_all;
  logic       [NUM_PORTS-1:0]                                                  hold_in;
  logic       [NUM_PORTS-1:0]                                                  force_valid;
  logic       [NUM_PORTS-1:0][       PORT_W-1:0]                               force_out;
  logic       [NUM_PORTS-1:0][       LANE_W-1:0]                               force_lane;
  logic       [NUM_PORTS-1:0][       CAND_W-1:0]                               force_cand;
  logic       [NUM_PORTS-1:0][      CLASS_W-1:0]                               force_cls;
  pkt_t       [NUM_PORTS-1:0]                                                  force_pkt;

  logic                                                                        unused_cfg;

  assign unused_cfg = ^{i_port_cfg, has[NUM_PORTS], infl_vl[NUM_PORTS]};

  // Register the port state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= '0;
      port_rst_r  <= '1;
      out_ready_r <= '0;
    end else begin
      link_up_r   <= i_link_up;
      port_rst_r  <= i_port_rst;
      out_ready_r <= i_out_ready;
    end
  end

  assign out_down = {1'b0, ~link_up_r | port_rst_r};

  // Register the window slots for the commit checks and the trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r <= '0;
    end else begin
      slot_live_r <= i_slot_live;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_gen_r <= i_slot_gen;
  end

  // Register the credit and room levels of the request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cred_lvl_r <= '0;
      room_lvl_r <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          cred_lvl_r[o][v] <= credit_level(credit_left[o][v]);
        end
        room_lvl_r[o] <= room_level(room_left[o]);
      end
    end
  end

  // Predict queue room when a round starting now commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r    <= '0;
      in_avail_r <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        avail_r[o] <= !out_flush[o] && ((o == NUM_PORTS) || out_ready_r[o%NUM_PORTS]) &&
            ((OUT_CNT_W + 2)'(out_count[o]) + (OUT_CNT_W + 2)'(infl_out[o]) +
             (OUT_CNT_W + 2)'(out_push[o]) < (OUT_CNT_W + 2)'(OUT_DEPTH));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        in_avail_r[i] <= !port_rst_r[i] &&
            ((IN_CNT_W + 2)'(in_count[i]) + (IN_CNT_W + 2)'(infl_in[i]) +
             (IN_CNT_W + 2)'(in_push[i]) < (IN_CNT_W + 2)'(IN_DEPTH));
      end
    end
  end

  assign o_out_avail = avail_r;
  assign o_col_flush = out_flush;

  // Outputs the commit stage may use: not flushing now, and not down in the next cycle
  // The commit reaches the queues a cycle after its decision, so the link and reset inputs
  // of the decision cycle are checked here to keep pushes off a flushing output.
  assign out_usable  = ~out_flush & {1'b1, i_link_up & ~i_port_rst};
  assign in_rst_now  = port_rst_r | i_port_rst;

  // Rounds
  iw_alloc_round #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_round (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (i_req),
      .i_in_ok       (in_avail_r & ~hold_in),
      .i_avail       (avail_r),
      .i_cred_lvl    (cred_lvl_r),
      .i_room_lvl    (room_lvl_r),
      .i_res_valid   (res_valid),
      .i_res_cls     (res_cls),
      .i_res_short   (res_all),
      .i_res_in      (res_in),
      .i_res_lane    (res_lane),
      .i_force       (force_valid),
      .i_force_out   (force_out),
      .i_force_lane  (force_lane),
      .i_force_cand  (force_cand),
      .i_force_cls   (force_cls),
      .i_force_pkt   (force_pkt),
      .i_before      (class_order),
      .i_prefer      (class_prefer),
      .i_tag         (tag),
      .o_match       (match),
      .o_round_at_out(round_at_out),
      .o_infl_in     (infl_in),
      .o_infl_out    (infl_out),
      .o_has         (has),
      .o_infl_vl     (infl_vl),
      .o_ref         (ref_valid),
      .o_ref_out     (ref_out),
      .o_ref_cand    (ref_cand),
      .o_ref_cls     (ref_cls),
      .o_ref_pkt     (ref_pkt)
  );

  // VL arbiters of the external outputs
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vl_arb
    iw_vl_arb u_vl_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (out_down[o]),
        .i_high       (i_port_cfg[o].arb_high),
        .i_low        (i_port_cfg[o].arb_low),
        .i_high_limit (i_port_cfg[o].high_limit),
        .i_has        (has[o]),
        .i_open       (avail_r[o]),
        .i_infl       (infl_vl[o]),
        .i_upd_valid  (upd_valid[o]),
        .i_upd_cls    (upd_cls[o]),
        .i_upd_tag    (upd_tag[o]),
        .i_upd_credits(upd_credits[o]),
        .o_before     (class_order[o]),
        .o_prefer     (class_prefer[o]),
        .o_tag        (tag[o]),
        .o_pass_high  (pass_high[o]),
        .o_pass_low   (pass_low[o]),
        .o_fresh_high (fresh_high[o]),
        .o_fresh_low  (fresh_low[o]),
        .o_renew_high (renew_high[o]),
        .o_renew_low  (renew_low[o]),
        .o_low_ok     (low_ok[o]),
        .o_exp_ok     (exp_ok[o]),
        .o_exp_tag    (exp_tag[o])
    );
  end

  // The local port takes management packets in arrival order
  always_comb begin
    class_order[NUM_PORTS] = '0;
    for (int u = 0; u < NUM_CLASSES; u++) begin
      for (int v = 0; v < NUM_CLASSES; v++) begin
        class_order[NUM_PORTS][u][v] = (u == int'(MGMT_CLASS)) ? (v != u) :
            ((v != int'(MGMT_CLASS)) && (u < v));
      end
    end
    tag[NUM_PORTS] = '0;
    class_prefer[NUM_PORTS] = '1;
  end

  // Commit stage
  iw_alloc_commit #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN),
      .IN_DEPTH   (IN_DEPTH),
      .OUT_DEPTH  (OUT_DEPTH),
      .EXP_DEPTH  (EXP_DEPTH)
  ) u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_match       (match),
      .i_round_at_out(round_at_out),
      .i_exp         (i_exp),
      .i_exp_lane    (i_exp_lane),
      .i_slot_gen    (slot_gen_r),
      .i_slot_live   (slot_live_r),
      .i_credit      (i_credit),
      .i_replay_room (i_replay_room),
      .i_in_rst      (in_rst_now),
      .i_in_count    (in_count),
      .i_out_count   (out_count),
      .i_out_usable  (out_usable),
      .i_pass_high   (pass_high),
      .i_pass_low    (pass_low),
      .i_fresh_high  (fresh_high),
      .i_fresh_low   (fresh_low),
      .i_renew_high  (renew_high),
      .i_renew_low   (renew_low),
      .i_low_ok      (low_ok),
      .i_exp_ok      (exp_ok),
      .i_exp_tag     (exp_tag),
      .i_res_valid   (res_valid),
      .i_res_in      (res_in),
      .i_res_lane    (res_lane),
      .i_res_slot    (res_slot),
      .i_res_gen     (res_gen),
      .i_res_cls     (res_cls),
      .i_res_short   (res_all),
      .o_commit      (o_commit),
      .o_in_push     (in_push),
      .o_in_entry    (in_entry),
      .o_out_push    (out_push),
      .o_out_entry   (out_entry),
      .o_charge      (o_charge),
      .o_credit_left (credit_left),
      .o_room_left   (room_left),
      .o_upd_valid   (upd_valid),
      .o_upd_cls     (upd_cls),
      .o_upd_tag     (upd_tag),
      .o_upd_credits (upd_credits),
      .o_done        (evt_done),
      .o_fail        (evt_fail),
      .o_evt_lane    (evt_lane),
      .o_evt_slot    (evt_slot),
      .o_evt_gen     (evt_gen)
  );

  // Commit queues and starts
  iw_alloc_queues #(
      .NUM_PORTS(NUM_PORTS),
      .IN_DEPTH (IN_DEPTH),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_queues (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_in_push    (in_push),
      .i_in_entry   (in_entry),
      .i_out_push   (out_push),
      .i_out_entry  (out_entry),
      .i_rd_done    (i_rd_done),
      .i_in_rst     (port_rst_r | i_port_rst),
      .i_in_rst_r   (port_rst_r),
      .i_out_down   (out_down),
      .i_row_valid  (i_row_valid),
      .i_row_dest   (i_row_dest),
      .i_col_discard(i_col_discard),
      .o_start      (o_start),
      .o_drop_valid (o_drop_valid),
      .o_drop_head  (o_drop_head),
      .o_disc_flush (o_disc_flush),
      .o_col_turn   (o_col_turn),
      .o_refund     (o_refund),
      .o_in_count   (in_count),
      .o_out_count  (out_count),
      .o_out_flush  (out_flush)
  );

  // Starvation trackers and reservations
  iw_alloc_starve #(
      .NUM_PORTS    (NUM_PORTS),
      .RETRY_EN     (RETRY_EN),
      .STARVE_ROUNDS(STARVE_ROUNDS),
      .RES_TIMEOUT  (RES_TIMEOUT)
  ) u_starve (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ref       (ref_valid),
      .i_ref_out   (ref_out),
      .i_ref_cand  (ref_cand),
      .i_ref_cls   (ref_cls),
      .i_ref_pkt   (ref_pkt),
      .i_done      (evt_done),
      .i_fail      (evt_fail),
      .i_evt_lane  (evt_lane),
      .i_evt_slot  (evt_slot),
      .i_evt_gen   (evt_gen),
      .i_slot_gen  (slot_gen_r),
      .i_slot_live (slot_live_r),
      .i_in_rst    (port_rst_r),
      .i_in_avail  (in_avail_r),
      .i_out_flush (out_flush),
      .i_avail     (avail_r),
      .i_cred_lvl  (cred_lvl_r),
      .i_room_lvl  (room_lvl_r),
      .o_res_valid (res_valid),
      .o_res_in    (res_in),
      .o_res_lane  (res_lane),
      .o_res_slot  (res_slot),
      .o_res_gen   (res_gen),
      .o_res_cls   (res_cls),
      .o_res_all   (res_all),
      .o_hold_in   (hold_in),
      .o_force     (force_valid),
      .o_force_out (force_out),
      .o_force_lane(force_lane),
      .o_force_cand(force_cand),
      .o_force_cls (force_cls),
      .o_force_pkt (force_pkt)
  );


  // Assertions
  a_stop_on_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n |-> ((out_push & out_flush) == '0))
  else $error("commit to a downed or flushing output");

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_start_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
        {o_commit[i].valid, o_start[i].valid, o_drop_valid[i]}
    ))
    else $error("input %0d: commit, start or drop is unknown", i);

    a_start_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_start[i].valid |-> o_start[i].port <= PORT_W'(NUM_PORTS))
    else $error("input %0d: start to output %0d", i, o_start[i].port);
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
        !i_link_up[o] [* 5] |-> !out_push[o] && !o_charge[o].valid)
    else $error("output %0d: commit 4 cycles after its link fell", o);
  end

endmodule
