// Link init handshake and control beat scheduling
module iw_tx_ctl
  import iw_pkg::*;
  import iw_tx_pkg::*;
#(
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic i_clear,
    input logic i_link_ok,
    input logic i_drained,
    input logic i_fault,
    input cfg_t i_cfg,

    // Control beats received with a good CRC
    input logic i_ctl_valid,
    input ctl_t i_ctl,

    // Values advertised in our control beats
    input logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_limit,
    input logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_sent,
    input logic [       LSN_W-1:0]               i_ack_lsn,
    input logic                                  i_nak_req,
    input logic [       LSN_W-1:0]               i_resync_tag,

    // Link state
    output link_state_e o_state,
    output logic        o_confirm,
    output logic        o_active_nxt,
    output logic        o_restart,
    output logic        o_restart_beat,

    // Partner limits to the credit counters
    output logic                                  o_limit_valid,
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_limit,

    // Partner ACK or NAK to the replay buffer
    output logic             o_seq_valid,
    output logic             o_seq_nak,
    output logic [LSN_W-1:0] o_seq_lsn,

    // Control beat request, taken by the sender between packets
    output logic o_ctl_req,
    input  logic i_ctl_issue,
    output ctl_t o_ctl_body,

    // New packets wait for the first control beat of ACTIVE
    output logic o_hold_new
);

  // Handshake states; CONFIRM shows as INIT outside this module
  typedef enum logic [1:0] {
    HS_DOWN    = 2'd0,
    HS_INIT    = 2'd1,
    HS_CONFIRM = 2'd2,
    HS_ACTIVE  = 2'd3
  } hs_state_e;

  hs_state_e        state_r;
  hs_state_e        state_nxt;
  logic             restart_r;
  logic             restart_nxt;
  logic             take_limit;
  logic             ctl_init;
  logic             ctl_ack;

  // Quiet time in DOWN with the link up
  // It covers a round trip, so beats sent before the restart by either end
  // have arrived before INIT starts. A LINK_QUIET below QUIET_MIN is taken as
  // QUIET_MIN, because packets committed before the drop still reach the
  // staging FIFO for that long.
  logic      [15:0] quiet_r;
  logic      [15:0] quiet_limit;
  logic             quiet_done;

  assign quiet_limit = (i_cfg.link_quiet < 16'(QUIET_MIN)) ? 16'(QUIET_MIN) : i_cfg.link_quiet;
  assign quiet_done  = quiet_r >= quiet_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_link_ok || (state_r != HS_DOWN)) begin
      quiet_r <= '0;
    end else if (!quiet_done) begin
      quiet_r <= quiet_r + 16'd1;
    end
  end

  assign ctl_init = i_ctl_valid && i_ctl.flags.init;
  assign ctl_ack  = i_ctl_valid && i_ctl.flags.init_ack;

  // Move through the handshake
  // INIT waits for the partner's INIT, so a beat the partner sent while
  // active before its own restart cannot end it. A partner INIT without
  // INIT_ACK in ACTIVE means the partner restarted, and so does this port.
  // The link's fall only overrides the state, so a limit in its cycle is
  // still taken, which is harmless because DOWN zeroes the credit.
  always_comb begin
    state_nxt   = state_r;
    restart_nxt = 1'b0;
    take_limit  = 1'b0;
    case (state_r)
      HS_DOWN: begin
        if (i_drained && quiet_done) begin
          state_nxt   = HS_INIT;
          restart_nxt = 1'b1;
        end
      end
      HS_INIT: begin
        if (ctl_init) begin
          state_nxt  = ctl_ack ? HS_ACTIVE : HS_CONFIRM;
          take_limit = 1'b1;
        end
      end
      HS_CONFIRM: begin
        if (i_ctl_valid) begin
          take_limit = 1'b1;
          if (ctl_ack || !ctl_init) begin
            state_nxt = HS_ACTIVE;
          end
        end
      end
      default: begin
        take_limit = i_ctl_valid;
        if (ctl_init && !ctl_ack) begin
          state_nxt   = HS_CONFIRM;
          restart_nxt = 1'b1;
        end
      end
    endcase
    if (!i_link_ok || i_fault) begin
      state_nxt   = HS_DOWN;
      restart_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r   <= HS_DOWN;
      restart_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      restart_r <= restart_nxt;
    end
  end

  always_comb begin
    case (state_r)
      HS_DOWN:   o_state = LINK_DOWN;
      HS_ACTIVE: o_state = LINK_ACTIVE;
      default:   o_state = LINK_INIT;
    endcase
  end

  assign o_confirm      = state_r == HS_CONFIRM;
  assign o_active_nxt   = state_nxt == HS_ACTIVE;
  assign o_restart      = restart_r;

  // Flag the partner's INIT that restarts an ACTIVE port, without the link
  assign o_restart_beat = (state_r == HS_ACTIVE) && ctl_init && !ctl_ack;
  assign o_limit_valid  = take_limit && i_ctl.flags.limit_vld;
  assign o_limit        = i_ctl.limit;

  // Apply ACK and NAK from beats with INIT_ACK alone, in CONFIRM or ACTIVE
  // A beat in the cycle the link falls still applies, because the port is
  // not yet DOWN, and the flush in the first cycle of DOWN follows it.
  logic seq_beat;

  assign seq_beat = RETRY_EN && !i_fault && ctl_ack && !ctl_init &&
      ((state_r == HS_CONFIRM) || (state_r == HS_ACTIVE));
  assign o_seq_valid = seq_beat && (i_ctl.flags.ack_vld || i_ctl.flags.nak_vld);
  assign o_seq_nak = i_ctl.flags.nak_vld;
  assign o_seq_lsn = i_ctl.flags.nak_vld ? i_ctl.nak_lsn : i_ctl.ack_lsn;

  // Request control beats: on a state change, at the interval, on a limit move,
  // for a NAK and to answer a partner in CONFIRM
  localparam int TIMER_W = 16;
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic [     TIMER_W-1:0]               timer_r;
  logic [     TIMER_W-1:0]               timer_nxt;
  logic                                  due_r;
  logic                                  init_req_r;
  logic                                  answer_r;
  logic [    SETTLE_W-1:0]               settle_r;
  logic                                  moved_r;
  logic                                  issued_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] adv_r;
  logic [NUM_DATA_VLS-1:0]               moved;
  logic                                  nak_pend_r;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      moved[v] = (i_limit[v] - adv_r[v]) > i_cfg.ctl_threshold;
    end
  end

  // Compare the timer with the interval a cycle ahead
  // This keeps the interval register off the paths to the sender's outputs.
  always_comb begin
    timer_nxt = timer_r;
    if (i_ctl_issue) begin
      timer_nxt = '0;
    end else if (timer_r != '1) begin
      timer_nxt = timer_r + TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || (state_r == HS_DOWN)) begin
      due_r <= i_cfg.ctl_interval == '0;
    end else begin
      due_r <= timer_nxt >= i_cfg.ctl_interval;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || (state_r == HS_DOWN)) begin
      timer_r    <= '0;
      init_req_r <= 1'b0;
      answer_r   <= 1'b0;
      moved_r    <= 1'b0;
      issued_r   <= 1'b0;
      adv_r      <= '0;
      nak_pend_r <= 1'b0;
    end else begin
      issued_r <= i_ctl_issue;
      moved_r  <= |moved;
      timer_r  <= timer_nxt;
      if (i_ctl_issue) begin
        adv_r <= i_limit;
      end
      if (state_r != state_nxt) begin
        init_req_r <= 1'b1;
      end else if (i_ctl_issue) begin
        init_req_r <= 1'b0;
      end
      // Answer INIT with INIT_ACK in ACTIVE, a partner still in CONFIRM
      // It needs a beat without INIT to become ACTIVE, and waiting for the
      // interval would hold its data back.
      if (i_ctl_issue) begin
        answer_r <= 1'b0;
      end else if ((state_r == HS_ACTIVE) && ctl_init && ctl_ack) begin
        answer_r <= 1'b1;
      end
      // Keep a NAK request until a beat carries it
      if (state_r != HS_ACTIVE) begin
        nak_pend_r <= 1'b0;
      end else if (i_ctl_issue) begin
        nak_pend_r <= 1'b0;
      end else if (RETRY_EN && i_nak_req) begin
        nak_pend_r <= 1'b1;
      end
    end
  end

  // Hold control beats for a few cycles after a restart
  // Blocks received are zeroed by the registered restart pulse and reach the
  // advertised limit through the input buffer's register, so a beat sent at
  // once would carry the limit of the session before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      settle_r <= '0;
    end else if (restart_nxt) begin
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - SETTLE_W'(1);
    end
  end

  // Hold new packets in ACTIVE until the beat that announces the state has left
  // The beat waits out the settle time after a restart, and a partner in CONFIRM
  // must see it before any data of the new session.
  assign o_hold_new = (state_r == HS_ACTIVE) && init_req_r;

  // The move flag lags its compare by a cycle, so it is ignored just after an issue.
  assign o_ctl_req = (state_r != HS_DOWN) && (settle_r == '0) && (init_req_r || due_r
      || (moved_r && !issued_r) || nak_pend_r || answer_r);

  // Build the control beat body
  // A NAK asked for in the cycle a beat leaves rides on that beat. The request
  // lags its verdict by a cycle, so the beat's ACK_LSN already follows it, and
  // a second NAK beat would only restart the partner's replay.
  logic nak_now;

  assign nak_now = nak_pend_r || i_nak_req;

  always_comb begin
    o_ctl_body                  = '0;
    o_ctl_body.flags.init       = state_r != HS_ACTIVE;
    o_ctl_body.flags.init_ack   = state_r != HS_INIT;
    o_ctl_body.flags.limit_vld  = 1'b1;
    o_ctl_body.flags.resync_vld = state_r == HS_ACTIVE;
    o_ctl_body.limit            = i_limit;
    o_ctl_body.sent             = i_sent;
    if (RETRY_EN && (state_r == HS_ACTIVE)) begin
      o_ctl_body.flags.ack_vld = 1'b1;
      o_ctl_body.flags.nak_vld = nak_now;
      o_ctl_body.ack_lsn       = i_ack_lsn;
      o_ctl_body.nak_lsn       = nak_now ? i_ack_lsn : '0;
      o_ctl_body.resync_tag    = i_resync_tag;
    end
  end

  // Fields not read here
  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_ctl};

  // Assertions
`ifndef SYNTHESIS
  logic check_on;
  assign check_on = i_rst_n && !i_clear;

  a_issue_requested :
  assert property (@(posedge i_clk) disable iff (!check_on) i_ctl_issue |-> o_ctl_req)
  else $error("port %0d: control beat issued without a request", i_port);

  a_restart_leaves_active :
  assert property (@(posedge i_clk) disable iff (!check_on)
    o_restart |-> (state_r == HS_INIT) || (state_r == HS_CONFIRM))
  else $error("port %0d: restart pulse outside INIT and CONFIRM", i_port);

  if (RETRY_EN) begin : g_nak_check
    a_nak_kept :
    assert property (@(posedge i_clk) disable iff (!check_on)
      i_nak_req && !i_ctl_issue && (state_r == HS_ACTIVE) && (state_nxt == HS_ACTIVE) |=> nak_pend_r)
    else $error("port %0d: NAK request lost", i_port);
  end

  a_answer_kept :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (state_r == HS_ACTIVE) && (state_nxt == HS_ACTIVE) && ctl_init && ctl_ack && !i_ctl_issue
      |=> answer_r && (o_ctl_req || (settle_r != '0)))
  else $error("port %0d: INIT with INIT_ACK in ACTIVE left without a control beat request", i_port);

  a_down_without_link :
  assert property (@(posedge i_clk) disable iff (!check_on) !i_link_ok |=> o_state == LINK_DOWN)
  else $error("port %0d: link state not DOWN after the link fell", i_port);
`endif

endmodule
