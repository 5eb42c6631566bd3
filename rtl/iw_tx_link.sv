// Transmit link layer
module iw_tx_link
  import iw_pkg::*;
  import iw_tx_pkg::*;
#(
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic i_port_rst,
    input logic i_link_up,
    input cfg_t i_cfg,

    // Staging FIFO head
    input  logic                  i_st_valid,
    input  logic     [BEAT_W-1:0] i_st_data,
    input  beat_sb_t              i_st_sb,
    output logic                  o_st_pop,

    // PCS transmit
    output logic               o_tx_valid,
    output logic               o_tx_start,
    output logic               o_tx_end,
    output logic [BYTES_W-1:0] o_tx_bytes,
    output logic [ BEAT_W-1:0] o_tx_data,
    input  logic               i_tx_ready,

    // From the receive link
    input logic             i_ctl_valid,
    input ctl_t             i_ctl,
    input logic [LSN_W-1:0] i_ack_lsn,
    input logic             i_nak_req,
    input logic [LSN_W-1:0] i_nak_lsn,

    // Limits to advertise, from the input buffer
    input logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_limit,

    // Allocator
    input  charge_t                                  i_charge,
    input  charge_t                                  i_refund,
    output logic    [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_credit,
    output logic    [      REPLAY_W:0]               o_replay_room,
    output logic                                     o_ready,

    // Link state
    output link_state_e o_link_state,
    output logic        o_link_confirm,
    output logic        o_link_active_nxt,
    output logic        o_link_restart,

    // Management transmit
    input  logic                   i_mtx_valid,
    input  logic [1:0][BEAT_W-1:0] i_mtx_data,
    input  logic [8:0]             i_mtx_bytes,
    output logic                   o_mtx_done,

    // Events
    output logic     [FLUSH_COUNT_W-1:0] o_flush_count,
    output ecc_evt_t                     o_ecc,
    output logic                         o_ctl_bad,
    output logic                         o_tx_pkt,
    output logic     [       LANE_W-1:0] o_tx_pkt_lane
);

  localparam int WORD_BYTES = 4;
  localparam int WORD_LSB = $clog2(WORD_BYTES);
  localparam int CTL_W = $bits(ctl_t);
  localparam logic [BYTES_W-1:0] FULL_BEAT = BYTES_W'(BEAT_BYTES);
  localparam logic [BYTES_W-1:0] CRC_BYTES = BYTES_W'(CRC_W / 8);
  localparam logic [BYTES_W-1:0] HDR_CRC_BYTES = BYTES_W'(HDR_W / 8) + CRC_BYTES;
  localparam logic [BYTES_W-1:0] CTL_BEAT_BYTES = BYTES_W'(CTL_BYTES);
  localparam logic [LEN_W-1:0] CTL_LEN = LEN_W'(CTL_BYTES / WORD_BYTES);

  logic        link_ok;
  link_state_e state;
  logic        restart;
  logic        restart_beat;
  logic        active;
  logic        down;

  // The handshake's restart pulse is registered, so counters and the replay
  // buffer clear in the first cycle of INIT or CONFIRM, and the link input
  // stays off their paths.
  assign link_ok = i_link_up && !i_port_rst;
  assign active  = state == LINK_ACTIVE;
  assign down    = state == LINK_DOWN;

  // Sender position
  // A data packet is live when it started while ACTIVE, and is dropped when
  // it started in any other state or the port left ACTIVE under it.
  logic s_data_r;
  logic s_drop_r;
  logic s_mgmt_r;
  logic s_rp_r;
  logic room;
  logic boundary;

  assign boundary = !s_data_r && !s_drop_r && !s_mgmt_r && !s_rp_r;

  // Take refunds a cycle late
  // A refunded packet never reaches the staging FIFO, so a late refund only
  // returns its credit and replay room a cycle later, and the allocator's
  // refund stays off the room and credit sums.
  charge_t refund_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_r <= '0;
    end else begin
      refund_r <= i_refund;
    end
  end

  // Count committed packets not yet at the staging head
  // Every commit reaches the staging FIFO unless a refund cancels it. The
  // packets due when the port leaves ACTIVE belong to the session that ends,
  // and they are discarded when they arrive, also after the port is ACTIVE
  // again. DOWN lasts until none is due.
  localparam int DUE_W = REPLAY_W + 1;

  logic             st_first;
  logic [DUE_W-1:0] due_r;
  logic [DUE_W-1:0] due_nxt;
  logic [DUE_W-1:0] stale_r;
  logic             stale;
  logic             st_take;

  assign st_first = st_take && boundary && i_st_sb.start;
  assign due_nxt  = due_r + DUE_W'(i_charge.valid) - DUE_W'(refund_r.valid) - DUE_W'(st_first);
  assign stale    = stale_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r   <= '0;
      stale_r <= '0;
    end else begin
      due_r <= due_nxt;
      if (!active) begin
        stale_r <= due_nxt;
      end else if (stale && st_first) begin
        stale_r <= stale_r - DUE_W'(1);
      end
    end
  end

  // Replay buffer outputs
  logic               rp_block;
  logic               rp_valid;
  logic               rp_start;
  logic               rp_last;
  logic               rp_stomp;
  logic [BYTES_W-1:0] rp_bytes;
  logic [ BEAT_W-1:0] rp_data;
  logic [  LSN_W-1:0] next_lsn;
  logic               mgmt_charged_r;
  logic               mgmt_ok;

  // Choose the source between packets: control beat, management, data
  logic               ctl_req;
  logic               ctl_hold;
  logic               ctl_issue;
  ctl_t               ctl_body;
  logic               mgmt_issue;
  logic               mgmt_two;
  logic               mgmt_second;
  logic               data_issue;
  logic               data_drop;
  logic               data_abort;
  logic               rp_issue;
  logic               rp_abort;
  logic [   VL_W-1:0] st_vl;
  hdr_t               st_hdr;

  assign mgmt_two = i_mtx_bytes > 9'(BEAT_BYTES);
  assign st_vl    = i_st_sb.vl;
  assign st_hdr   = hdr_t'(i_st_data[HDR_W-1:0]);
  assign mgmt_ok  = i_mtx_valid && active && (!RETRY_EN || mgmt_charged_r);

  // A requested or running replay holds back new packets, management ones too
  always_comb begin
    ctl_issue   = 1'b0;
    mgmt_issue  = 1'b0;
    mgmt_second = 1'b0;
    data_issue  = 1'b0;
    data_drop   = 1'b0;
    data_abort  = 1'b0;
    rp_issue    = 1'b0;
    rp_abort    = 1'b0;
    if (s_mgmt_r) begin
      mgmt_second = room;
    end else if (s_rp_r) begin
      // A restart flushes the rest of a replayed packet, so it is closed
      if (!active || !rp_block) begin
        rp_abort = room;
      end else begin
        rp_issue = rp_valid && room;
      end
    end else if (s_data_r) begin
      if (!active) begin
        data_abort = room;
      end else begin
        data_issue = i_st_valid && room;
      end
    end else if (s_drop_r) begin
      data_drop = i_st_valid;
    end else if (ctl_req && !down) begin
      ctl_issue = room;
    end else if (ctl_hold) begin
      // Wait for the first control beat of ACTIVE
    end else if (rp_block && active) begin
      rp_issue = rp_valid && room;
    end else if (mgmt_ok) begin
      mgmt_issue = room;
    end else if (i_st_valid) begin
      if (!i_st_sb.start) begin
        data_drop = 1'b1;
      end else if (active && !stale) begin
        data_issue = room;
      end else begin
        data_drop = 1'b1;
      end
    end
  end

  assign st_take  = data_issue || data_drop;
  assign o_st_pop = st_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_data_r <= 1'b0;
      s_drop_r <= 1'b0;
      s_mgmt_r <= 1'b0;
      s_rp_r   <= 1'b0;
    end else begin
      if (rp_abort) begin
        s_rp_r <= 1'b0;
      end else if (rp_issue) begin
        s_rp_r <= !rp_last;
      end
      if (data_abort) begin
        s_data_r <= 1'b0;
        s_drop_r <= 1'b1;
      end else if (st_take) begin
        s_data_r <= data_issue && !i_st_sb.last;
        s_drop_r <= data_drop && !i_st_sb.last;
      end
      if (mgmt_issue) begin
        s_mgmt_r <= mgmt_two;
      end else if (mgmt_second) begin
        s_mgmt_r <= 1'b0;
      end
    end
  end

  assign o_mtx_done = (mgmt_issue && !mgmt_two) || mgmt_second;

  // Keep each first transmission in the replay buffer
  // A restart flushes the buffer, so the rest of a packet that it cuts is
  // not kept.
  logic pkt_store_r;
  logic pkt_gone_r;
  logic down_r;
  logic drop_now;
  logic s_store;
  logic s_first_start;
  logic s_more;
  logic flush_now;
  hdr_t rp_hdr;
  logic [LANE_W-1:0] rp_lane_r;

  assign rp_hdr = hdr_t'(rp_data[HDR_W-1:0]);
  assign s_store = RETRY_EN && !restart && !i_port_rst && (mgmt_issue || (data_issue && i_st_sb.start) ||
      ((mgmt_second || data_issue) && pkt_store_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart || i_port_rst) begin
      pkt_store_r <= 1'b0;
    end else if (mgmt_issue || (data_issue && i_st_sb.start)) begin
      pkt_store_r <= RETRY_EN;
    end
  end

  // Flush the replay buffer in the first cycle of DOWN
  // The partner may already hold some of the packets, so the count is an
  // upper bound, but it comes whether or not the link returns, and the flush
  // at the next restart finds the buffer empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r <= 1'b1;
    end else begin
      down_r <= down;
    end
  end

  assign drop_now      = down && !down_r;

  // Mark a packet whose LSN a flush has already counted
  // Its later beats, the closing beat of an abort included, must not count it
  // again at the PCS register.
  assign flush_now     = RETRY_EN && (restart || i_port_rst || drop_now);
  assign s_first_start = mgmt_issue || (data_issue && i_st_sb.start);
  assign s_more        = mgmt_second || (data_issue && !i_st_sb.start) || data_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || s_first_start || (rp_issue && rp_start)) begin
      pkt_gone_r <= 1'b0;
    end else if (flush_now && pkt_store_r) begin
      pkt_gone_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp_issue && rp_start) begin
      rp_lane_r <= vl_lane(rp_hdr.vl);
    end
  end

  // Rewrite and build the beat
  tx_beat_t s_beat;
  hdr_t s_hdr;
  hdr_t ctl_hdr;
  logic [BYTES_W-1:0] s_crc_bytes;

  always_comb begin
    ctl_hdr      = '0;
    ctl_hdr.kind = KIND_CTL;
    ctl_hdr.len  = CTL_LEN;
  end

  always_comb begin
    s_beat = '0;
    if (ctl_issue) begin
      s_beat.start                   = 1'b1;
      s_beat.last                    = 1'b1;
      s_beat.bytes                   = CTL_BEAT_BYTES;
      s_beat.data[HDR_W-1:0]         = ctl_hdr;
      s_beat.data[CTL_OFFSET+:CTL_W] = ctl_body;
    end else if (data_abort || rp_abort) begin
      // Close a packet cut by the link falling, so the CRC and the flush count
      // see its end, and the PCS register drops it
      s_beat.last   = 1'b1;
      s_beat.bytes  = CRC_BYTES;
      s_beat.stomp  = 1'b1;
      s_beat.packet = 1'b1;
    end else if (rp_issue) begin
      s_beat.start  = rp_start;
      s_beat.last   = rp_last;
      s_beat.bytes  = rp_bytes;
      s_beat.stomp  = rp_stomp;
      s_beat.packet = 1'b1;
      s_beat.lane   = rp_start ? vl_lane(rp_hdr.vl) : rp_lane_r;
      s_beat.data   = rp_data;
    end else if (mgmt_issue || mgmt_second) begin
      s_beat.start  = mgmt_issue;
      s_beat.last   = mgmt_second || !mgmt_two;
      s_beat.packet = 1'b1;
      s_beat.lane   = LANE_W'(MGMT_LANE);
      s_beat.data   = i_mtx_data[mgmt_second];
      if (mgmt_second) begin
        s_beat.bytes = BYTES_W'(i_mtx_bytes - 9'(BEAT_BYTES));
      end else begin
        s_beat.bytes = mgmt_two ? FULL_BEAT : BYTES_W'(i_mtx_bytes);
      end
    end else begin
      s_beat.start  = i_st_sb.start;
      s_beat.last   = i_st_sb.last;
      s_beat.bytes  = i_st_sb.bytes;
      s_beat.stomp  = i_st_sb.stomp;
      s_beat.packet = 1'b1;
      s_beat.lane   = vl_lane(st_vl);
      s_beat.data   = i_st_data;
    end

    // Rewrite VL and LSN of a first beat
    // LSN is zero without retry. A replayed packet keeps the header it was
    // first sent with.
    s_hdr = hdr_t'(s_beat.data[HDR_W-1:0]);
    if (mgmt_issue) begin
      s_hdr.kind = KIND_DATA;
      s_hdr.vl   = MGMT_VL;
      s_hdr.lsn  = RETRY_EN ? next_lsn : '0;
    end else if (data_issue && s_beat.start) begin
      s_hdr.vl  = st_vl;
      s_hdr.lsn = RETRY_EN ? next_lsn : '0;
    end
    s_beat.data[HDR_W-1:0] = s_hdr;
    s_beat.stored = s_store;

    // Tag the beats of first transmissions for the flush count
    s_beat.first = s_first_start || s_more;
    s_beat.held = s_store || (data_abort && pkt_store_r && !flush_now);
    s_beat.gone = s_more && (pkt_gone_r || (flush_now && pkt_store_r));

    // Widen a cut-short last beat so it can hold the CRC
    // A single beat keeps its header in front of the CRC, so the receiver
    // still reads the packet's VL and LEN.
    if (s_beat.last && s_beat.start && (s_beat.bytes < HDR_CRC_BYTES)) begin
      s_beat.bytes = HDR_CRC_BYTES;
    end else if (s_beat.last && (s_beat.bytes < CRC_BYTES)) begin
      s_beat.bytes = CRC_BYTES;
    end
    s_crc_bytes = s_beat.last ? s_beat.bytes - CRC_BYTES : FULL_BEAT;
  end

  // Pipeline, CRC and PCS register
  logic                    issue;
  logic                    issue_discard;
  logic                    out_empty;
  logic                    wr_valid;
  tx_beat_t                wr_beat;
  logic                    flush_sender;
  logic                    flush_replay;
  logic     [REPLAY_W-1:0] flush_replay_count;

  assign issue = ctl_issue || mgmt_issue || mgmt_second || data_issue || data_abort || rp_issue ||
      rp_abort;

  // Drop the rest of a packet cut by a restart or a link drop
  // Only control beats are issued outside ACTIVE, so the beat that closes a
  // packet begun in ACTIVE never reaches the PCS.
  assign issue_discard = issue && !ctl_issue && !active;
  assign flush_sender = data_drop && boundary && i_st_sb.start;

  iw_tx_out u_out (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_port              (i_port),
      .i_link_ok           (link_ok),
      .i_down              (down),
      .i_restart           (restart),
      .i_flush             (restart || i_port_rst || drop_now),
      .i_issue             (issue),
      .i_issue_discard     (issue_discard),
      .i_beat              (s_beat),
      .i_crc_bytes         (s_crc_bytes),
      .o_room              (room),
      .o_empty             (out_empty),
      .o_wr_valid          (wr_valid),
      .o_wr_beat           (wr_beat),
      .o_tx_valid          (o_tx_valid),
      .o_tx_start          (o_tx_start),
      .o_tx_end            (o_tx_end),
      .o_tx_bytes          (o_tx_bytes),
      .o_tx_data           (o_tx_data),
      .i_tx_ready          (i_tx_ready),
      .i_flush_sender      (flush_sender),
      .i_flush_replay      (flush_replay),
      .i_flush_replay_count(flush_replay_count),
      .o_flush_count       (o_flush_count),
      .o_tx_pkt            (o_tx_pkt),
      .o_tx_pkt_lane       (o_tx_pkt_lane)
  );

  // Handshake and control beats
  logic                                  drained;
  logic                                  limit_valid;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] sent;
  logic                                  seq_valid;
  logic                                  seq_nak;
  logic [       LSN_W-1:0]               seq_lsn;
  logic                                  rp_fault;

  // DOWN also waits until every packet committed before it has been discarded
  assign drained = out_empty && boundary && !i_st_valid && (due_r == '0);

  iw_tx_ctl #(
      .RETRY_EN(RETRY_EN)
  ) u_ctl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port        (i_port),
      .i_clear       (i_port_rst),
      .i_link_ok     (link_ok),
      .i_drained     (drained),
      .i_fault       (rp_fault),
      .i_cfg         (i_cfg),
      .i_ctl_valid   (i_ctl_valid),
      .i_ctl         (i_ctl),
      .i_limit       (i_limit),
      .i_sent        (sent),
      .i_ack_lsn     (i_ack_lsn),
      .i_nak_req     (i_nak_req),
      .i_resync_tag  (next_lsn),
      .o_state       (state),
      .o_confirm     (o_link_confirm),
      .o_active_nxt  (o_link_active_nxt),
      .o_restart     (restart),
      .o_restart_beat(restart_beat),
      .o_limit_valid (limit_valid),
      .o_limit       (limit),
      .o_seq_valid   (seq_valid),
      .o_seq_nak     (seq_nak),
      .o_seq_lsn     (seq_lsn),
      .o_ctl_req     (ctl_req),
      .i_ctl_issue   (ctl_issue),
      .o_ctl_body    (ctl_body),
      .o_hold_new    (ctl_hold)
  );

  // Credit counters
  iw_tx_credit u_credit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port        (i_port),
      .i_clear       (i_port_rst),
      .i_restart     (restart),
      .i_restart_beat(restart_beat),
      .i_active      (active),
      .i_limit_valid (limit_valid),
      .i_limit       (limit),
      .i_charge      (i_charge),
      .i_refund      (refund_r),
      .i_sent_valid  (data_issue && i_st_sb.start),
      .i_sent_vl     (st_vl),
      .i_sent_credits(len_credits(st_hdr.len)),
      .o_credit      (o_credit),
      .o_sent        (sent)
  );

  assign o_link_state   = state;
  assign o_link_restart = restart;
  assign o_ready        = active && !rp_block;

  if (RETRY_EN) begin : g_replay
    logic               issue_first;
    logic [BEATS_W-1:0] issue_beats;
    logic               pend_dec;
    logic [BEATS_W-1:0] pend_beats;
    logic [BEATS_W-1:0] mgmt_beats;
    logic               mgmt_grant;
    logic               ecc_single;
    logic               ecc_double;
    logic [BEATS_W-1:0] pkt_booked_r;
    logic [BEATS_W-1:0] pkt_sent_r;
    logic [BEATS_W-1:0] pkt_unsent;
    logic [BEATS_W-1:0] ret_beats_r;

    // Charge a management packet once, while it waits
    // The request stays up until the cycle after its last beat, so the
    // packet in progress is not charged again.
    logic               mgmt_wait;
    assign mgmt_wait = i_mtx_valid && active && !mgmt_charged_r && !mgmt_issue && !s_mgmt_r;

    // Charge new packets by LEN, and management packets by their byte count
    assign mgmt_beats  = mgmt_two ? BEATS_W'(2) : BEATS_W'(1);
    assign issue_first = RETRY_EN && !restart && !i_port_rst && s_first_start;
    assign issue_beats = mgmt_issue ? mgmt_beats : len_beats(st_hdr.len);
    assign pend_dec    = st_first;
    assign pend_beats  = len_beats(st_hdr.len);

    // Count the beats of a first transmission against its booking
    always_ff @(posedge i_clk) begin
      if (data_issue && i_st_sb.start) begin
        pkt_booked_r <= len_beats(st_hdr.len);
        pkt_sent_r   <= BEATS_W'(1);
      end else if (data_issue) begin
        pkt_sent_r <= pkt_sent_r + BEATS_W'(1);
      end
    end

    // Return the room of the beats a short packet did not send
    // The packet's LEN charged them, and the return follows its last beat by a
    // cycle. A first beat whose LEN gives no beats returns nothing, because the
    // count would wrap to a whole packet's room that was never charged.
    logic [BEATS_W-1:0] first_beats;

    assign first_beats = len_beats(st_hdr.len);
    assign pkt_unsent = i_st_sb.start ? ((first_beats == '0) ? '0 : first_beats - BEATS_W'(1)) :
        pkt_booked_r - pkt_sent_r - BEATS_W'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ret_beats_r <= '0;
      end else begin
        ret_beats_r <= (s_store && data_issue && i_st_sb.last) ? pkt_unsent : '0;
      end
    end

    iw_tx_replay u_replay (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_port        (i_port),
        .i_clear       (i_port_rst),
        .i_flush       (RETRY_EN && (restart || drop_now)),
        .i_cfg         (i_cfg),
        .i_issue       (s_store),
        .i_issue_first (issue_first),
        .i_issue_beats (issue_beats),
        .i_pend_dec    (pend_dec),
        .i_pend_beats  (pend_beats),
        .i_ret_beats   (ret_beats_r),
        .i_mgmt_issue  (mgmt_issue),
        .i_boundary    (boundary),
        .o_lsn         (next_lsn),
        .o_block       (rp_block),
        .i_wr_valid    (wr_valid),
        .i_wr_start    (wr_beat.start),
        .i_wr_last     (wr_beat.last),
        .i_wr_stomp    (wr_beat.stomp),
        .i_wr_bytes    (wr_beat.bytes),
        .i_wr_data     (wr_beat.data),
        .o_rp_valid    (rp_valid),
        .o_rp_start    (rp_start),
        .o_rp_last     (rp_last),
        .o_rp_stomp    (rp_stomp),
        .o_rp_bytes    (rp_bytes),
        .o_rp_data     (rp_data),
        .i_rp_pop      (rp_issue),
        .i_seq_valid   (seq_valid),
        .i_seq_nak     (seq_nak),
        .i_seq_lsn     (seq_lsn),
        .o_ctl_bad     (o_ctl_bad),
        .i_charge      (i_charge),
        .i_refund      (refund_r),
        .i_mgmt_wait   (mgmt_wait),
        .i_mgmt_beats  (mgmt_beats),
        .o_mgmt_grant  (mgmt_grant),
        .o_mgmt_charged(mgmt_charged_r),
        .o_room        (o_replay_room),
        .o_flush_valid (flush_replay),
        .o_flush_count (flush_replay_count),
        .o_ecc_single  (ecc_single),
        .o_ecc_double  (ecc_double),
        .o_fault       (rp_fault)
    );


    always_comb begin
      o_ecc               = '0;
      o_ecc.replay_single = ecc_single;
      o_ecc.replay_double = ecc_double;
    end

    logic unused_seq;
    assign unused_seq = ^{i_nak_lsn, mgmt_grant};

`ifndef SYNTHESIS
    a_first_beat_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_issue && i_st_sb.start |-> first_beats != '0)
    else $error("port %0d: first beat with no packet length in its header", i_port);

    a_sent_within_booking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_issue && !i_st_sb.start |-> pkt_sent_r < pkt_booked_r)
    else $error("port %0d: packet sent past its LEN", i_port);
`endif
  end else begin : g_no_replay
    // Without retry the replay buffer never limits the allocator
    assign next_lsn           = '0;
    assign rp_block           = 1'b0;
    assign rp_valid           = 1'b0;
    assign rp_start           = 1'b0;
    assign rp_last            = 1'b0;
    assign rp_stomp           = 1'b0;
    assign rp_bytes           = '0;
    assign rp_data            = '0;
    assign rp_fault           = 1'b0;
    assign flush_replay       = 1'b0;
    assign flush_replay_count = '0;
    assign mgmt_charged_r     = 1'b0;
    assign o_ctl_bad          = 1'b0;
    assign o_replay_room      = (REPLAY_W + 1)'(REPLAY_BEATS);
    assign o_ecc              = '0;

    logic unused_seq;
    assign unused_seq = ^{i_nak_lsn, seq_valid, seq_nak, seq_lsn, s_store};
  end

  // Inputs and fields not read here
  logic unused_inputs;
  assign unused_inputs = ^{i_ack_lsn, i_st_sb.src, st_hdr, rp_hdr, wr_valid, wr_beat};

  // Assertions
`ifndef SYNTHESIS
  logic check_on;
  assign check_on = i_rst_n;

  a_inner_full :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_st_valid && !i_st_sb.last |-> i_st_sb.bytes == FULL_BEAT)
  else $error("port %0d: staging beat before the last is not full", i_port);

  a_bytes_words :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_st_valid |-> i_st_sb.bytes[WORD_LSB-1:0] == '0 && i_st_sb.bytes <= FULL_BEAT)
  else $error("port %0d: staging byte count %0d", i_port, i_st_sb.bytes);

  a_start_at_boundary :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_st_valid && boundary |-> i_st_sb.start)
  else $error("port %0d: staging beat outside a packet", i_port);

  a_mgmt_length :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_mtx_valid |-> i_mtx_bytes >= 9'(MIN_PKT_BYTES) && i_mtx_bytes <= 9'(MGMT_MAX_BYTES))
  else $error("port %0d: management packet of %0d bytes", i_port, i_mtx_bytes);

  a_no_new_before_ctl :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (data_issue && i_st_sb.start) || mgmt_issue || (rp_issue && rp_start) |-> !ctl_hold)
  else $error("port %0d: packet started before the first control beat of ACTIVE", i_port);

  a_no_stale_sent :
  assert property (@(posedge i_clk) disable iff (!check_on) data_issue && i_st_sb.start |-> !stale)
  else $error("port %0d: packet of an earlier session started", i_port);

  a_leave_down_drained :
  assert property (@(posedge i_clk) disable iff (!check_on)
    !down && down_r |-> !i_st_valid && boundary && (due_r == '0))
  else $error("port %0d: left DOWN with packets of the session before still due", i_port);

  a_due_not_negative :
  assert property (@(posedge i_clk) disable iff (!check_on)
    due_r + DUE_W'(i_charge.valid) >= DUE_W'(refund_r.valid) + DUE_W'(st_first))
  else $error("port %0d: packet started or refunded with none committed", i_port);

  a_no_data_unless_active :
  assert property (@(posedge i_clk) disable iff (!check_on) data_issue && i_st_sb.start |-> active)
  else $error("port %0d: data packet started outside ACTIVE", i_port);
`endif

endmodule
