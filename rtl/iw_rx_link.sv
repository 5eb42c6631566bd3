// Receive link layer
module iw_rx_link
  import iw_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,
    input logic i_link_up,

    // PCS receive
    input logic               i_rx_valid,
    input logic               i_rx_start,
    input logic               i_rx_end,
    input logic [BYTES_W-1:0] i_rx_bytes,
    input logic [ BEAT_W-1:0] i_rx_data,

    // Configuration and link state
    input cfg_t        i_cfg,
    input link_state_e i_link_state,
    input logic        i_link_confirm,
    input logic        i_link_active_nxt,
    input logic        i_link_restart,

    // Buffer write
    output logic                     o_wr_valid,
    output logic                     o_wr_start,
    output logic                     o_wr_last,
    output logic [      BYTES_W-1:0] o_wr_bytes,
    output logic [       BEAT_W-1:0] o_wr_data,
    output logic [       LANE_W-1:0] o_wr_lane,
    output logic [PKT_CREDITS_W-1:0] o_wr_credits,
    input  logic                     i_wr_refused,

    // Header to lookup
    output logic o_hdr_valid,
    output hdr_t o_hdr,

    // Tail verdict
    output logic     o_vrd_valid,
    output verdict_e o_vrd,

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

  // Packet limits in 4-byte words
  localparam int WORD_BYTES = 4;
  localparam int WORD_BITS = 8 * WORD_BYTES;
  localparam int BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int WORD_LSB = $clog2(WORD_BYTES);
  localparam logic [LEN_W-1:0] MIN_LEN = LEN_W'(MIN_PKT_BYTES / WORD_BYTES);
  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(MAX_PKT_BYTES / WORD_BYTES);
  localparam logic [LEN_W-1:0] MGMT_MAX_LEN = LEN_W'(MGMT_MAX_BYTES / WORD_BYTES);
  localparam logic [LEN_W-1:0] CTL_LEN = LEN_W'(CTL_BYTES / WORD_BYTES);

  // Byte counts of a packet
  localparam int TOTAL_W = BEATS_W + $clog2(BEAT_BYTES);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [BYTES_W-1:0] FULL_BEAT = BYTES_W'(BEAT_BYTES);
  localparam logic [BYTES_W-1:0] CTL_BEAT_BYTES = BYTES_W'(CTL_BYTES);
  localparam logic [BYTES_W-1:0] CRC_BYTES = BYTES_W'(CRC_W / 8);

  localparam int CTL_W = $bits(ctl_t);
  localparam int VL_IDX_W = $clog2(NUM_DATA_VLS);

  // Check the verdict pipeline against the package latencies
  if (VRD_LAT != CRC_LAT + 1) begin : g_latency_check
    $error("iw_rx_link needs VRD_LAT = CRC_LAT + 1, got %0d and %0d", VRD_LAT, CRC_LAT);
  end

  typedef enum logic {
    MODE_DROP = 1'b0,
    MODE_FWD  = 1'b1
  } mode_e;

  // One released beat's share of the tail verdict and events
  typedef struct packed {
    logic                     tail;
    logic                     wr;
    logic                     cnt;
    logic                     inseq;
    logic [LSN_W-1:0]         lsn;
    logic [PKT_CREDITS_W-1:0] credits;
    logic                     ctl;
    logic                     checkable;
    logic [CRC_W-1:0]         rcv_crc;
    logic                     framing;
    logic                     giant;
    logic                     runt;
    logic                     len_err;
    logic [LANE_W-1:0]        lane;
    logic                     stray;
    logic                     ctl_bad;
    logic                     refused;
    logic                     prov;
    logic                     inc;
    logic [VL_IDX_W-1:0]      inc_vl;
    logic [PKT_CREDITS_W-1:0] inc_credits;
  } item_t;

  logic clear;
  assign clear = !i_rst_n || i_port_rst;

  // Input side framing
  logic in_valid;
  logic in_open_r;
  logic in_stray;

  assign in_valid = i_rx_valid && i_link_up;
  assign in_stray = in_valid && !i_rx_start && !in_open_r;

  always_ff @(posedge i_clk) begin
    if (clear || !i_link_up) begin
      in_open_r <= 1'b0;
    end else if (in_valid && !in_stray) begin
      in_open_r <= !i_rx_end;
    end
  end

  // Beat register
  // A beat that does not end its packet stays here until the next beat or a
  // link drop shows whether it must be written as the last one, so a packet
  // cut short never needs an extra beat.
  logic               hold_valid_r;
  logic               hold_start_r;
  logic               hold_end_r;
  logic               hold_stray_r;
  logic [BYTES_W-1:0] hold_bytes_r;
  logic [ BEAT_W-1:0] hold_data_r;
  logic               release_beat;

  assign release_beat = hold_valid_r && (hold_end_r || hold_stray_r || in_valid || !i_link_up);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      hold_valid_r <= 1'b0;
    end else if (in_valid) begin
      hold_valid_r <= 1'b1;
    end else if (release_beat) begin
      hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      hold_start_r <= i_rx_start;
      hold_end_r   <= i_rx_end;
      hold_stray_r <= in_stray;
      hold_bytes_r <= i_rx_bytes;
      hold_data_r  <= i_rx_data;
    end
  end

  // Packet context of released beats
  mode_e                     ctx_mode_r;
  logic  [      BEATS_W-1:0] ctx_count_r;
  logic  [      BEATS_W-1:0] ctx_beats_r;
  logic  [      TOTAL_W-1:0] ctx_expect_r;
  logic  [       LANE_W-1:0] ctx_lane_r;
  logic                      ctx_framing_r;
  logic                      ctx_wr_r;
  logic                      ctx_inseq_r;
  logic                      ctx_prov_r;
  logic                      ctx_cnt_r;
  logic  [        LSN_W-1:0] ctx_lsn_r;
  logic  [PKT_CREDITS_W-1:0] ctx_credits_r;

  // Sequence state
  // S assumes every packet still waiting for its verdict is good, and E counts
  // the packets accepted. A bad verdict marks every pending packet, including
  // one whose first beat is released in that cycle, out of sequence.
  logic  [        LSN_W-1:0] e_r;
  logic  [        LSN_W-1:0] s_r;
  logic                      bad_now;
  logic                      seq_cut;
  logic                      first_inseq;
  logic                      first_cnt;

  // Header of a start beat
  hdr_t                      hdr;
  logic                      is_ctl;
  logic                      ctl_ok;
  logic                      hdr_ok;
  logic                      state_ok;
  logic                      activating;

  assign hdr = hdr_t'(hold_data_r[HDR_W-1:0]);
  assign is_ctl = hdr.kind == KIND_CTL;

  always_comb begin
    ctl_ok = hold_end_r && (hold_bytes_r == CTL_BEAT_BYTES) && (hdr.vl == '0) && (hdr.sl == '0)
        && (hdr.len == CTL_LEN) && (hdr.lsn == '0) && (hdr.dlid == '0) && (hdr.slid == '0);
    hdr_ok = ((hdr.vl < VL_W'(NUM_DATA_VLS)) || (hdr.vl == MGMT_VL)) && (hdr.len >= MIN_LEN)
        && (hdr.len <= MAX_LEN) && ((hdr.vl != MGMT_VL) || (hdr.len <= MGMT_MAX_LEN))
        && state_ok;
  end

  // Released beat classification
  logic               rel_wr;
  logic               rel_beat;
  logic               rel_first;
  logic               rel_fwd;
  logic               rel_ctl;
  logic               rel_ctl_bad;
  logic               rel_bad_hdr;
  logic [BEATS_W-1:0] rel_index;
  logic [BEATS_W-1:0] rel_limit;
  logic [TOTAL_W-1:0] rel_expect;
  logic [TOTAL_W-1:0] rel_total;
  logic [ LANE_W-1:0] rel_lane;
  logic               rel_cut;
  logic               rel_giant_cut;
  logic               rel_last;
  logic               rel_inner_bad;
  logic               rel_end_ok;
  logic               rel_framing;
  logic [BYTES_W-1:0] rel_wr_bytes;
  logic [BYTES_W-1:0] rel_crc_bytes;
  logic [  CRC_W-1:0] rel_rcv_crc;

  assign rel_beat  = release_beat && !hold_stray_r;
  assign rel_first = rel_beat && hold_start_r;

  always_comb begin
    rel_fwd = hold_start_r ? (!is_ctl && hdr_ok) : (ctx_mode_r == MODE_FWD);
    rel_ctl = hold_start_r && is_ctl && ctl_ok;
    rel_ctl_bad = hold_start_r && is_ctl && !ctl_ok;
    rel_bad_hdr = hold_start_r && !is_ctl && !hdr_ok;
    rel_index = hold_start_r ? BEATS_W'(1) : ctx_count_r + BEATS_W'(1);
    rel_limit = hold_start_r ? len_beats(hdr.len) : ctx_beats_r;
    rel_expect = hold_start_r ? TOTAL_W'({hdr.len, 2'b00}) : ctx_expect_r;
    rel_lane = hold_start_r ? vl_lane(hdr.vl) : ctx_lane_r;

    // Test the LSN of a first beat; without retry every packet is in sequence
    first_inseq = !RETRY_EN || ((hdr.lsn == s_r) && !seq_cut);
    rel_wr = rel_fwd && (hold_start_r ? first_inseq : ctx_wr_r);
    first_cnt = RETRY_EN && rel_fwd && first_inseq && (hdr.vl != MGMT_VL) && !i_link_restart;
    rel_total = TOTAL_W'({rel_index - BEATS_W'(1), BEAT_SHIFT'(0)}) + TOTAL_W'(hold_bytes_r);

    // Cut by a new start or a link drop; truncated at LEN's beats when more follow
    rel_cut = !hold_end_r && ((in_valid && i_rx_start) || !i_link_up);
    rel_giant_cut = !hold_end_r && !rel_cut && (rel_index >= rel_limit);
    rel_last = hold_end_r || rel_cut || rel_giant_cut;

    // Byte count rules
    rel_inner_bad = !hold_end_r && (hold_bytes_r != FULL_BEAT);
    rel_end_ok    = hold_end_r && (hold_bytes_r >= CRC_BYTES) && (hold_bytes_r <= FULL_BEAT)
        && (hold_bytes_r[WORD_LSB-1:0] == '0);
    rel_framing   = (!hold_start_r && ctx_framing_r) || rel_inner_bad
        || (hold_end_r && !rel_end_ok) || rel_cut;
    rel_wr_bytes = (hold_end_r && rel_end_ok) ? hold_bytes_r : FULL_BEAT;
    rel_crc_bytes = !rel_last ? FULL_BEAT : (rel_end_ok ? hold_bytes_r - CRC_BYTES : '0);
  end

  // Pick the received CRC, the last 4 bytes of the end beat
  always_comb begin
    rel_rcv_crc = '0;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      if (hold_bytes_r[BYTES_W-1:WORD_LSB] == (BYTES_W - WORD_LSB)'(w + 1)) begin
        rel_rcv_crc = hold_data_r[w*WORD_BITS+:WORD_BITS];
      end
    end
  end

  // Advance the packet context
  always_ff @(posedge i_clk) begin
    if (clear || !i_link_up) begin
      ctx_mode_r <= MODE_DROP;
    end else if (rel_beat && (hold_start_r || (ctx_mode_r == MODE_FWD))) begin
      ctx_mode_r <= (rel_fwd && !rel_last) ? MODE_FWD : MODE_DROP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_beat) begin
      ctx_count_r   <= rel_index;
      ctx_framing_r <= rel_framing;
      if (hold_start_r) begin
        ctx_beats_r   <= rel_limit;
        ctx_expect_r  <= rel_expect;
        ctx_lane_r    <= rel_lane;
        ctx_wr_r      <= rel_wr;
        ctx_lsn_r     <= hdr.lsn;
        ctx_prov_r    <= i_link_state != LINK_ACTIVE;
        ctx_credits_r <= len_credits(hdr.len);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      ctx_inseq_r <= 1'b0;
      ctx_cnt_r   <= 1'b0;
    end else begin
      if (rel_first) begin
        ctx_inseq_r <= first_inseq;
      end else if (seq_cut) begin
        ctx_inseq_r <= 1'b0;
      end
      if (rel_first) begin
        ctx_cnt_r <= first_cnt;
      end else if (i_link_restart) begin
        ctx_cnt_r <= 1'b0;
      end
    end
  end

  // Release register, also the buffer write port
  logic                      r_wr_valid;
  logic                      r_chk;
  logic                      r_ctl;
  logic                      r_start;
  logic                      r_last;
  logic  [      BYTES_W-1:0] r_bytes;
  logic  [      BYTES_W-1:0] r_crc_bytes;
  logic  [       BEAT_W-1:0] r_data;
  logic  [       LANE_W-1:0] r_lane;
  logic  [PKT_CREDITS_W-1:0] r_credits;
  logic                      r_bad_hdr;
  item_t                     r_item;
  item_t                     rel_item;

  always_comb begin
    rel_item             = '0;
    rel_item.tail        = rel_beat && rel_fwd && rel_last;
    rel_item.wr          = rel_wr;
    rel_item.cnt         = hold_start_r ? first_cnt : (ctx_cnt_r && !i_link_restart);
    rel_item.inseq       = hold_start_r ? first_inseq : (ctx_inseq_r && !seq_cut);
    rel_item.prov        = hold_start_r ? (i_link_state != LINK_ACTIVE) : ctx_prov_r;
    rel_item.lsn         = hold_start_r ? hdr.lsn : ctx_lsn_r;
    rel_item.credits     = hold_start_r ? len_credits(hdr.len) : ctx_credits_r;
    rel_item.ctl         = rel_beat && rel_ctl;
    rel_item.checkable   = rel_end_ok;
    rel_item.rcv_crc     = rel_rcv_crc;
    rel_item.framing     = rel_framing;
    rel_item.giant       = rel_giant_cut || (hold_end_r && (rel_total > TOTAL_W'(MAX_PKT_BYTES)));
    rel_item.runt        = hold_end_r && (rel_total < TOTAL_W'(MIN_PKT_BYTES));
    rel_item.len_err     = hold_end_r && (rel_total != rel_expect);
    rel_item.lane        = rel_lane;
    rel_item.stray       = release_beat && hold_stray_r;
    rel_item.ctl_bad     = rel_first && rel_ctl_bad;
    rel_item.inc         = rel_first && rel_wr && (hdr.vl != MGMT_VL) && !i_link_restart;
    rel_item.inc_vl      = hdr.vl[VL_IDX_W-1:0];
    rel_item.inc_credits = len_credits(hdr.len);
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      r_wr_valid <= 1'b0;
      r_chk      <= 1'b0;
      r_ctl      <= 1'b0;
      r_bad_hdr  <= 1'b0;
      r_item     <= '0;
    end else begin
      r_wr_valid <= rel_beat && rel_wr;
      r_chk      <= rel_beat && rel_fwd;
      r_ctl      <= rel_beat && rel_ctl;
      r_bad_hdr  <= rel_first && rel_bad_hdr;
      r_item     <= rel_item;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_beat) begin
      r_start     <= hold_start_r;
      r_last      <= rel_last;
      r_bytes     <= rel_wr_bytes;
      r_crc_bytes <= rel_crc_bytes;
      r_data      <= hold_data_r;
      r_lane      <= rel_lane;
    end
    if (rel_first) begin
      r_credits <= len_credits(hdr.len);
    end
  end

  assign o_wr_valid   = r_wr_valid;
  assign o_wr_start   = r_start;
  assign o_wr_last    = r_last;
  assign o_wr_bytes   = r_bytes;
  assign o_wr_data    = r_data;
  assign o_wr_lane    = r_lane;
  assign o_wr_credits = r_credits;
  assign o_hdr_valid  = r_wr_valid && r_start;
  assign o_hdr        = hdr_t'(r_data[HDR_W-1:0]);

  // CRC of forwarded packets and control beats
  logic             crc_rst_n;
  logic             crc_valid;
  logic [CRC_W-1:0] crc_value;

  assign crc_rst_n = !clear;

  iw_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(crc_rst_n),
      .i_valid(r_chk || r_ctl),
      .i_start(r_start),
      .i_end  (r_last),
      .i_bytes(r_crc_bytes),
      .i_data (r_data),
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
    end else if (r_wr_valid && r_start) begin
      pkt_refused_r <= i_wr_refused && (r_lane != LANE_W'(MGMT_LANE));
    end
  end

  assign wr_refused = RETRY_EN && r_wr_valid &&
      (r_start ? (i_wr_refused && (r_lane != LANE_W'(MGMT_LANE))) : pkt_refused_r);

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
      pipe_r[0]         <= r_item;
      pipe_r[0].refused <= r_item.tail && wr_refused;
      pipe_r[0].inc     <= r_item.inc && !i_link_restart && !wr_refused;
      pipe_r[0].cnt     <= r_item.cnt && !i_link_restart;
      pipe_r[0].inseq   <= r_item.inseq && !seq_cut;
      for (int s = 1; s < CRC_LAT; s++) begin
        pipe_r[s]       <= pipe_r[s-1];
        pipe_r[s].inc   <= pipe_r[s-1].inc && !i_link_restart;
        pipe_r[s].cnt   <= pipe_r[s-1].cnt && !i_link_restart;
        pipe_r[s].inseq <= pipe_r[s-1].inseq && !seq_cut;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_ctl) begin
      body_r[0] <= ctl_t'(r_data[CTL_OFFSET+:CTL_W]);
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
  logic    ctl_good;
  logic    stomp;
  logic    resync;
  rx_err_t err_nxt;

  assign crc_good = crc_value == last_item.rcv_crc;
  assign crc_stomp = (crc_value ^ CRC_STOMP) == last_item.rcv_crc;
  assign forced_bad = last_item.framing || last_item.giant || last_item.runt || last_item.len_err;
  assign stomp = last_item.checkable && crc_stomp;
  assign ctl_good = last_item.ctl && crc_good;
  // Resynchronize only while active and only from an active partner; a
  // restart moves the state out of ACTIVE in the cycle it zeroes the count.
  assign resync     = ctl_good && last_body.flags.resync_vld && !last_body.flags.init
      && (i_link_state == LINK_ACTIVE) && (!RETRY_EN || (last_body.resync_tag == e_r));

  // Count one error per bad packet, the stomp first
  always_comb begin
    err_nxt = '0;
    err_nxt.stomp_rcvd = last_item.tail && stomp;
    err_nxt.framing = (last_item.tail && !stomp && last_item.framing) || last_item.stray;
    err_nxt.giant = last_item.tail && !stomp && !last_item.framing && last_item.giant;
    err_nxt.runt       = last_item.tail && !stomp && !last_item.framing && !last_item.giant
        && last_item.runt;
    err_nxt.len_err    = last_item.tail && !stomp && !last_item.framing && !last_item.giant
        && !last_item.runt && last_item.len_err;
    err_nxt.crc_err = last_item.tail && !stomp && !forced_bad && !crc_good;
    err_nxt.ctl_bad = (last_item.ctl && !crc_good) || last_item.ctl_bad;
  end

  logic                  vrd_valid_r;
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

  always_comb begin
    activating = (ctl_valid_r && makes_active(ctl_r.flags.init_ack, ctl_r.flags.init)) ||
        (r_ctl && makes_active(r_data[CTL_OFFSET+1], r_data[CTL_OFFSET]));
    for (int s = 0; s < CRC_LAT; s++) begin
      activating = activating ||
          (pipe_r[s].ctl && makes_active(body_r[s].flags.init_ack, body_r[s].flags.init));
    end
    state_ok = (i_link_state == LINK_ACTIVE) || ((i_link_state != LINK_DOWN) && activating);
  end

  // Judge the packet's sequence at its verdict
  // A packet out of sequence at its first beat was not written, so it is
  // counted here as DISC_SEQ, bad or not.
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
      ctl_valid_r <= 1'b0;
      rx_err_r    <= '0;
      rx_pkt_r    <= 1'b0;
      seq_evt_r   <= 1'b0;
    end else begin
      vrd_valid_r <= last_item.tail && last_item.wr;
      ctl_valid_r <= ctl_good;
      rx_err_r    <= err_nxt;
      rx_pkt_r    <= RETRY_EN ? accept : last_item.tail;
      seq_evt_r   <= RETRY_EN && last_item.tail && !last_item.wr;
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

  // Move E and S
  always_ff @(posedge i_clk) begin
    if (clear || i_link_restart) begin
      e_r <= '0;
      s_r <= '0;
    end else begin
      if (RETRY_EN && accept) begin
        e_r <= e_r + LSN_W'(1);
      end
      if (bad_now || refused_cut) begin
        s_r <= e_r;
      end else if (RETRY_EN && rel_first && rel_fwd && first_inseq) begin
        s_r <= s_r + LSN_W'(1);
      end
    end
  end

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
    o_disc_evt[DISC_BAD_HDR] = r_bad_hdr;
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
  logic               chk_open_r;
  logic [BEATS_W-1:0] chk_beats_r;
  logic [BEATS_W-1:0] chk_limit_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      chk_open_r <= 1'b0;
    end else if (o_wr_valid) begin
      chk_open_r <= !o_wr_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_valid) begin
      chk_beats_r <= o_wr_start ? BEATS_W'(1) : chk_beats_r + BEATS_W'(1);
      if (o_wr_start) begin
        chk_limit_r <= len_beats(o_hdr.len);
      end
    end
  end

  a_wr_start_closed :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && o_wr_start |-> !chk_open_r)
  else $error("port %0d: o_wr_start while the previous packet has no o_wr_last", PORT);

  a_wr_beat_open :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && !o_wr_start |-> chk_open_r)
  else $error("port %0d: o_wr beat outside a packet", PORT);

  a_wr_beats_in_len :
  assert property (@(posedge i_clk) disable iff (clear)
    o_wr_valid && !o_wr_start |-> chk_beats_r < chk_limit_r)
  else $error("port %0d: more beats written than LEN allows", PORT);

  a_wr_single_in_len :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && o_wr_start |-> len_beats(
      o_hdr.len
  ) >= BEATS_W'(1))
  else $error("port %0d: start beat with a LEN of no beats", PORT);

  a_vrd_latency :
  assert property (@(posedge i_clk) disable iff (clear)
    o_wr_valid && o_wr_last |-> ##VRD_LAT o_vrd_valid)
  else $error("port %0d: no verdict VRD_LAT cycles after o_wr_last", PORT);

  a_vrd_cause :
  assert property (@(posedge i_clk) disable iff (clear) o_vrd_valid |-> $past(
      o_wr_valid && o_wr_last, VRD_LAT
  ))
  else $error("port %0d: verdict without an o_wr_last VRD_LAT cycles before", PORT);

  a_crc_for_items :
  assert property (@(posedge i_clk) disable iff (clear)
    crc_valid == (last_item.tail || last_item.ctl))
  else $error("port %0d: CRC result out of step with the verdict pipeline", PORT);

  if (RETRY_EN) begin : g_seq_checks
    a_accept_in_order :
    assert property (@(posedge i_clk) disable iff (clear) accept |-> last_item.lsn == e_r)
    else $error("port %0d: accepted LSN %0d while expecting %0d", PORT, last_item.lsn, e_r);

    a_refused_not_accepted :
    assert property (@(posedge i_clk) disable iff (clear) last_item.refused |-> !accept)
    else $error("port %0d: accepted LSN %0d that the input buffer refused", PORT, last_item.lsn);

    a_pending_few :
    assert property (@(posedge i_clk) disable iff (clear) (s_r - e_r) <= LSN_W'(8))
    else $error("port %0d: %0d packets pending in sequence", PORT, s_r - e_r);

    a_nak_only_active :
    assert property (@(posedge i_clk) disable iff (clear) o_nak_req |-> i_link_state == LINK_ACTIVE)
    else $error("port %0d: NAK outside ACTIVE", PORT);
  end else begin : g_no_seq_checks
    a_no_nak :
    assert property (@(posedge i_clk) disable iff (clear) !o_nak_req)
    else $error("port %0d: NAK without retry", PORT);
  end

  a_pending_blocks :
  assert property (@(posedge i_clk) disable iff (clear) RETRY_EN || (pend_r == '0))
  else $error("port %0d: pending blocks without retry", PORT);

  a_hold_not_lost :
  assert property (@(posedge i_clk) disable iff (clear) in_valid && hold_valid_r |-> release_beat)
  else $error("port %0d: beat register overwritten", PORT);

  a_fwd_has_beat :
  assert property (@(posedge i_clk) disable iff (clear)
    ctx_mode_r == MODE_FWD |-> hold_valid_r || !i_link_up)
  else $error("port %0d: open packet without a held beat", PORT);
`endif

endmodule
