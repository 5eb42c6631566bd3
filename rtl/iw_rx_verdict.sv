// Receive link verdict
module iw_rx_verdict
  import iw_pkg::*;
  import iw_rx_pkg::*;
#(
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    // Position of this port, for the checks
    input logic [PORT_W-1:0] i_port,

    // Configuration and link state
    input cfg_t        i_cfg,
    input link_state_e i_link_state,
    input logic        i_link_confirm,
    input logic        i_link_active_nxt,
    input logic        i_link_restart,

    // Released beat from the framing
    input logic                i_wr_valid,
    input logic                i_chk_beat,
    input logic                i_ctl_beat,
    input logic                i_start,
    input logic                i_last,
    input logic  [BYTES_W-1:0] i_crc_bytes,
    input logic  [ BEAT_W-1:0] i_data,
    input logic  [ LANE_W-1:0] i_lane,
    input logic                i_bad_hdr,
    input item_t               i_item,
    input logic                i_wr_refused,

    // Sequence state to the framing
    output logic o_activating,
    output logic o_seq_cut,
    output logic o_seq_rewind,

    // Tail verdict, and a verdict that puts later packets out of sequence
    output logic     o_vrd_valid,
    output verdict_e o_vrd,
    output logic     o_vrd_rewind,

    // Credit
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_blocks_rcvd,

    // Control beats and sequence state to the transmit link
    output logic             o_ctl_valid,
    output ctl_t             o_ctl,
    output logic [LSN_W-1:0] o_ack_lsn,
    output logic             o_nak_req,
    output logic [LSN_W-1:0] o_nak_lsn,

    // Events
    output rx_err_t                o_rx_err,
    output logic    [NUM_DISC-1:0] o_disc_evt,
    output logic                   o_rx_pkt,
    output logic    [  LANE_W-1:0] o_rx_pkt_lane
);

  localparam int CTL_W = $bits(ctl_t);

  // Check the verdict pipeline against the package latencies
  if (VRD_LAT != CRC_LAT + 1) begin : g_latency_check
    $error("iw_rx_link needs VRD_LAT = CRC_LAT + 1, got %0d and %0d", VRD_LAT, CRC_LAT);
  end

  logic             clear;
  logic [LSN_W-1:0] e_r;
  logic             bad_now;
  logic             seq_cut;

  assign clear = !i_rst_n || i_port_rst;

  // CRC of forwarded packets and control beats
  logic             crc_rst_n;
  logic             crc_valid;
  logic [CRC_W-1:0] crc_value;

  assign crc_rst_n = !clear;

  iw_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(crc_rst_n),
      .i_valid(i_chk_beat || i_ctl_beat),
      .i_start(i_start),
      .i_end  (i_last),
      .i_bytes(i_crc_bytes),
      .i_data (i_data),
      .o_valid(crc_valid),
      .o_crc  (crc_value)
  );

  // Note a packet that the input buffer refused at its start beat
  // A refused data packet is not acknowledged, so the sender replays it. Its
  // blocks are counted at its first beat and taken out at its verdict, as for
  // any packet dropped there, because the input buffer settles its credit at
  // that verdict. A management packet refused for a full region is dropped and
  // still accepted, because that lane has no credit and a replay would only
  // meet the full region.
  logic pkt_refused_r;
  logic wr_refused;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      pkt_refused_r <= 1'b0;
    end else if (i_wr_valid && i_start) begin
      pkt_refused_r <= i_wr_refused && (i_lane != LANE_W'(MGMT_LANE));
    end
  end

  assign wr_refused = RETRY_EN && i_wr_valid &&
      (i_start ? (i_wr_refused && (i_lane != LANE_W'(MGMT_LANE))) : pkt_refused_r);

  // Delay the items to meet their CRC
  // A link restart cancels the counts in flight, because they belong to the
  // blocks received before the restart.
  item_t [CRC_LAT-1:0] pipe_r;
  ctl_t  [CRC_LAT-1:0] body_r;
  item_t               last_item;
  ctl_t                last_body;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      pipe_r <= '0;
    end else begin
      pipe_r[0]         <= i_item;
      pipe_r[0].refused <= i_item.tail && wr_refused;
      pipe_r[0].inc     <= i_item.inc && !i_link_restart && !wr_refused;
      pipe_r[0].cnt     <= i_item.cnt && !i_link_restart;
      pipe_r[0].inseq   <= i_item.inseq && !seq_cut;
      for (int s = 1; s < CRC_LAT; s++) begin
        pipe_r[s]       <= pipe_r[s-1];
        pipe_r[s].inc   <= pipe_r[s-1].inc && !i_link_restart;
        pipe_r[s].cnt   <= pipe_r[s-1].cnt && !i_link_restart;
        pipe_r[s].inseq <= pipe_r[s-1].inseq && !seq_cut;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctl_beat) begin
      body_r[0] <= ctl_t'(i_data[CTL_OFFSET+:CTL_W]);
    end
    for (int s = 1; s < CRC_LAT; s++) begin
      if (pipe_r[s-1].ctl) begin
        body_r[s] <= body_r[s-1];
      end
    end
  end

  assign last_item = pipe_r[CRC_LAT-1];
  assign last_body = body_r[CRC_LAT-1];

  // Tail verdict and events
  logic    crc_good;
  logic    crc_stomp;
  logic    forced_bad;
  logic    ctl_flagged;
  logic    ctl_good;
  logic    stomp;
  logic    judged_err;
  logic    resync;
  rx_err_t err_nxt;

  assign crc_good = crc_value == last_item.rcv_crc;
  assign crc_stomp = (crc_value ^ CRC_STOMP) == last_item.rcv_crc;
  assign forced_bad = last_item.framing || last_item.giant || last_item.runt || last_item.len_err
      || last_item.cut;
  assign stomp = last_item.tail && last_item.checkable && crc_stomp;

  // Drop a control beat with neither INIT nor INIT_ACK here, so that no part
  // of the link acts on it
  assign ctl_flagged = last_body.flags.init || last_body.flags.init_ack;
  assign ctl_good = last_item.ctl && crc_good && ctl_flagged;
  // Resynchronize only while active and only from an active partner; a
  // restart moves the state out of ACTIVE in the cycle it zeroes the count.
  assign resync     = ctl_good && last_body.flags.resync_vld && !last_body.flags.init
      && (i_link_state == LINK_ACTIVE) && (!RETRY_EN || (last_body.resync_tag == e_r));

  // Count one error per bad packet, the stomp first
  // A packet cut at its LEN's beats is counted once the rest of it has come in.
  assign judged_err = (last_item.tail && !last_item.cut) || last_item.over;

  always_comb begin
    err_nxt = '0;
    err_nxt.stomp_rcvd = stomp;
    err_nxt.framing = (judged_err && !stomp && last_item.framing) || last_item.stray;
    err_nxt.giant = judged_err && !stomp && !last_item.framing && last_item.giant;
    err_nxt.runt = judged_err && !stomp && !last_item.framing && !last_item.giant && last_item.runt;
    err_nxt.len_err    = judged_err && !stomp && !last_item.framing && !last_item.giant
        && !last_item.runt && last_item.len_err;
    err_nxt.crc_err = last_item.tail && !stomp && !forced_bad && !crc_good;
    err_nxt.ctl_bad = (last_item.ctl && !ctl_good) || last_item.ctl_bad;
  end

  logic                  vrd_valid_r;
  logic                  vrd_rewind_r;
  verdict_e              vrd_r;
  logic                  ctl_valid_r;
  ctl_t                  ctl_r;
  rx_err_t               rx_err_r;
  logic                  rx_pkt_r;
  logic     [LANE_W-1:0] rx_pkt_lane_r;

  // Take data behind a control beat that can make the port ACTIVE
  // Such a beat takes effect only at its verdict, and the state reaches this
  // link a cycle later, so a packet right behind it is written on trust and
  // judged against the state at its own verdict. The flags fill the low byte
  // of a control body, INIT in bit 0 and INIT_ACK in bit 1.
  function automatic logic makes_active(input logic init_ack, input logic init);
    return init_ack && (init || i_link_confirm);
  endfunction

  logic activating;

  always_comb begin
    activating = (ctl_valid_r && makes_active(ctl_r.flags.init_ack, ctl_r.flags.init)) ||
        (i_ctl_beat && makes_active(i_data[CTL_OFFSET+1], i_data[CTL_OFFSET]));
    for (int s = 0; s < CRC_LAT; s++) begin
      activating = activating ||
          (pipe_r[s].ctl && makes_active(body_r[s].flags.init_ack, body_r[s].flags.init));
    end
  end

  assign o_activating = activating;

  // Judge the packet's sequence at its verdict
  // A packet out of sequence at its first beat was not written, so it is
  // counted here as DISC_SEQ, bad or not. One that failed the header checks
  // was counted as DISC_BAD_HDR at its first beat instead.
  logic             vrd_bad;
  logic             late_drop;
  logic             drop_bad;
  logic             refused_cut;
  logic             accept;
  logic             seq_drop;
  logic             ahead;
  logic [LSN_W-1:0] ahead_by;
  logic             seq_evt_r;

  assign vrd_bad = !stomp && (forced_bad || !crc_good);
  assign late_drop = last_item.prov && !i_link_active_nxt;
  assign drop_bad = vrd_bad || late_drop;
  assign bad_now = RETRY_EN && last_item.tail && drop_bad;
  assign refused_cut = RETRY_EN && last_item.tail && !drop_bad && last_item.inseq
      && last_item.refused;
  assign seq_cut = bad_now || refused_cut || i_link_restart;
  assign accept      = last_item.tail && !drop_bad
      && (!RETRY_EN || (last_item.inseq && !last_item.refused));
  assign seq_drop    = RETRY_EN && last_item.tail && !drop_bad
      && (!last_item.inseq || last_item.refused);
  assign ahead_by = last_item.lsn - e_r;
  assign ahead = (ahead_by != '0) && !ahead_by[LSN_W-1];

  always_ff @(posedge i_clk) begin
    if (clear) begin
      vrd_valid_r <= 1'b0;
      vrd_rewind_r <= 1'b0;
      ctl_valid_r <= 1'b0;
      rx_err_r    <= '0;
      rx_pkt_r    <= 1'b0;
      seq_evt_r   <= 1'b0;
    end else begin
      vrd_valid_r <= last_item.tail && last_item.wr;
      vrd_rewind_r <= bad_now || refused_cut;
      ctl_valid_r <= ctl_good;
      rx_err_r    <= err_nxt;
      rx_pkt_r    <= (RETRY_EN ? accept : last_item.tail) && !last_item.hdr_bad;
      seq_evt_r   <= RETRY_EN && last_item.tail && !last_item.wr && !last_item.hdr_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_item.tail) begin
      rx_pkt_lane_r <= last_item.lane;
      if (drop_bad) begin
        vrd_r <= VRD_BAD;
      end else if (seq_drop) begin
        vrd_r <= VRD_SEQ;
      end else if (stomp) begin
        vrd_r <= VRD_STOMP;
      end else begin
        vrd_r <= VRD_GOOD;
      end
    end
    if (ctl_good) begin
      ctl_r <= last_body;
    end
  end

  // Move E
  always_ff @(posedge i_clk) begin
    if (clear || i_link_restart) begin
      e_r <= '0;
    end else if (RETRY_EN && accept) begin
      e_r <= e_r + LSN_W'(1);
    end
  end

  assign o_seq_cut    = seq_cut;
  assign o_seq_rewind = bad_now || refused_cut;

  // Send a NAK for a bad or refused packet at once, and for an ahead packet at most once an interval
  // A behind packet is a duplicate of one accepted and causes no NAK.
  localparam int NAK_TIMER_W = 16;

  logic                   nak_state_r;
  logic [NAK_TIMER_W-1:0] nak_timer_r;
  logic                   nak_nxt;
  logic                   nak_r;

  assign nak_nxt = (i_link_state == LINK_ACTIVE) && !i_link_restart && (bad_now || refused_cut ||
      (seq_drop && ahead && (!nak_state_r || (nak_timer_r >= i_cfg.ctl_interval))));

  always_ff @(posedge i_clk) begin
    if (clear || i_link_restart) begin
      nak_state_r <= 1'b0;
      nak_timer_r <= '0;
      nak_r       <= 1'b0;
    end else begin
      nak_r <= nak_nxt;
      if (nak_nxt) begin
        nak_state_r <= 1'b1;
      end else if (RETRY_EN && accept) begin
        nak_state_r <= 1'b0;
      end
      if (nak_nxt) begin
        nak_timer_r <= '0;
      end else if (nak_timer_r != '1) begin
        nak_timer_r <= nak_timer_r + NAK_TIMER_W'(1);
      end
    end
  end

  assign o_vrd_valid   = vrd_valid_r;
  assign o_vrd_rewind  = vrd_rewind_r;
  assign o_vrd         = vrd_r;
  assign o_ctl_valid   = ctl_valid_r;
  assign o_ctl         = ctl_r;
  assign o_rx_err      = rx_err_r;
  assign o_rx_pkt      = rx_pkt_r;
  assign o_rx_pkt_lane = rx_pkt_lane_r;

  // Blocks received per data VL
  // Without retry a packet counts at its first beat. With retry it counts when
  // it is accepted, but the input buffer takes a packet's credit as used when
  // it writes the packet, so the count given to it also holds the packets
  // written and still waiting for their verdict. Otherwise the advertised
  // limit would step back for each packet between its first beat and verdict.
  // A packet that the buffer refuses used no credit there, so it is left out.
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_nxt;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] pend_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] pend_nxt;
  logic                                  judged;
  logic [    VL_IDX_W-1:0]               judged_vl;

  assign judged    = last_item.tail && last_item.cnt && !last_item.refused;
  assign judged_vl = last_item.lane[VL_IDX_W-1:0];

  always_comb begin
    pend_nxt   = pend_r;
    blocks_nxt = blocks_r;
    if (last_item.inc) begin
      blocks_nxt[last_item.inc_vl] = blocks_r[last_item.inc_vl] + CREDIT_W'(last_item.inc_credits);
      pend_nxt[last_item.inc_vl]   = pend_r[last_item.inc_vl] + CREDIT_W'(last_item.inc_credits);
    end
    if (judged) begin
      pend_nxt[judged_vl] = pend_nxt[judged_vl] - CREDIT_W'(last_item.credits);
      if (!accept) begin
        blocks_nxt[judged_vl] = blocks_nxt[judged_vl] - CREDIT_W'(last_item.credits);
      end
    end
    if (resync) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        blocks_nxt[v] = last_body.sent[v] + (RETRY_EN ? pend_nxt[v] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear || i_link_restart) begin
      blocks_r <= '0;
      pend_r   <= '0;
    end else begin
      blocks_r <= blocks_nxt;
      pend_r   <= RETRY_EN ? pend_nxt : '0;
    end
  end

  assign o_blocks_rcvd = blocks_r;

  // Discards
  always_comb begin
    o_disc_evt               = '0;
    o_disc_evt[DISC_BAD_HDR] = i_bad_hdr;
    o_disc_evt[DISC_SEQ]     = seq_evt_r;
  end

  // Sequence state to the transmit link
  assign o_ack_lsn = e_r;
  assign o_nak_req = nak_r;
  assign o_nak_lsn = e_r;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg};

  // Assertions
`ifndef SYNTHESIS
  a_crc_for_items :
  assert property (@(posedge i_clk) disable iff (clear)
    crc_valid == (last_item.tail || last_item.ctl))
  else $error("port %0d: CRC result out of step with the verdict pipeline", i_port);

  if (RETRY_EN) begin : g_seq_checks
    a_accept_in_order :
    assert property (@(posedge i_clk) disable iff (clear) accept |-> last_item.lsn == e_r)
    else $error("port %0d: accepted LSN %0d while expecting %0d", i_port, last_item.lsn, e_r);

    a_refused_not_accepted :
    assert property (@(posedge i_clk) disable iff (clear) last_item.refused |-> !accept)
    else $error("port %0d: accepted LSN %0d that the input buffer refused", i_port, last_item.lsn);

    a_nak_only_active :
    assert property (@(posedge i_clk) disable iff (clear) o_nak_req |-> i_link_state == LINK_ACTIVE)
    else $error("port %0d: NAK outside ACTIVE", i_port);
  end else begin : g_no_seq_checks
    a_no_nak :
    assert property (@(posedge i_clk) disable iff (clear) !o_nak_req)
    else $error("port %0d: NAK without retry", i_port);
  end

  a_ctl_flagged :
  assert property (@(posedge i_clk) disable iff (clear)
    o_ctl_valid |-> o_ctl.flags.init || o_ctl.flags.init_ack)
  else $error("port %0d: control beat with neither INIT nor INIT_ACK passed on", i_port);

  a_pending_blocks :
  assert property (@(posedge i_clk) disable iff (clear) RETRY_EN || (pend_r == '0))
  else $error("port %0d: pending blocks without retry", i_port);
`endif

endmodule
