// Receive link framing
module iw_rx_frame
  import iw_pkg::*;
  import iw_rx_pkg::*;
#(
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,
    input logic i_link_up,

    // Position of this port, for the checks
    input logic [PORT_W-1:0] i_port,

    // PCS receive
    input logic               i_rx_valid,
    input logic               i_rx_start,
    input logic               i_rx_end,
    input logic [BYTES_W-1:0] i_rx_bytes,
    input logic [ BEAT_W-1:0] i_rx_data,

    // Link state
    input link_state_e i_link_state,
    input logic        i_link_restart,

    // Sequence state from the verdict
    input logic             i_activating,
    input logic             i_seq_cut,
    input logic             i_seq_rewind,
    input logic [LSN_W-1:0] i_e_lsn,

    // Released beat, also the buffer write port
    output logic                      o_wr_valid,
    output logic                      o_chk_beat,
    output logic                      o_ctl_beat,
    output logic                      o_start,
    output logic                      o_last,
    output logic  [      BYTES_W-1:0] o_bytes,
    output logic  [      BYTES_W-1:0] o_crc_bytes,
    output logic  [       BEAT_W-1:0] o_data,
    output logic  [  CELL_CODE_W-1:0] o_code,
    output logic  [       LANE_W-1:0] o_lane,
    output logic  [PKT_CREDITS_W-1:0] o_credits,
    output logic  [    RX_IDLE_W-1:0] o_idle,
    output logic                      o_bad_hdr,
    output item_t                     o_item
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

  typedef enum logic {
    MODE_DROP = 1'b0,
    MODE_FWD  = 1'b1
  } mode_e;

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

  // Count the idle cycles of a start beat in the register
  // The input buffer counts the idle cycles of a packet from its first write,
  // which comes only with the second beat, so it takes this count along.
  logic [RX_IDLE_W-1:0] hold_idle_r;

  always_ff @(posedge i_clk) begin
    if (clear || in_valid) begin
      hold_idle_r <= '0;
    end else if (hold_valid_r && hold_start_r && !release_beat
                 && (hold_idle_r <= RX_IDLE_W'(MAX_RX_IDLE))) begin
      hold_idle_r <= hold_idle_r + RX_IDLE_W'(1);
    end
  end

  // Packet context of released beats
  mode_e                     ctx_mode_r;
  logic  [      BEATS_W-1:0] ctx_count_r;
  logic  [      BEATS_W-1:0] ctx_beats_r;
  logic  [      TOTAL_W-1:0] ctx_expect_r;
  logic  [       LANE_W-1:0] ctx_lane_r;
  logic                      ctx_framing_r;
  logic                      ctx_long_r;
  logic                      ctx_over_r;
  logic                      ctx_hdr_bad_r;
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
  logic  [        LSN_W-1:0] s_r;
  logic                      seq_cut;
  logic                      first_inseq;
  logic                      first_cnt;

  // Header of a start beat
  hdr_t                      hdr;
  logic                      is_ctl;
  logic                      ctl_ok;
  logic                      fields_ok;
  logic                      hdr_ok;
  logic                      state_ok;

  assign seq_cut = i_seq_cut;
  assign hdr = hdr_t'(hold_data_r[HDR_W-1:0]);
  assign is_ctl = hdr.kind == KIND_CTL;
  assign state_ok = (i_link_state == LINK_ACTIVE) || ((i_link_state != LINK_DOWN) && i_activating);

  always_comb begin
    ctl_ok = hold_end_r && (hold_bytes_r == CTL_BEAT_BYTES) && (hdr.vl == '0) && (hdr.sl == '0)
        && (hdr.len == CTL_LEN) && (hdr.lsn == '0) && (hdr.dlid == '0) && (hdr.slid == '0);
    fields_ok = ((hdr.vl < VL_W'(NUM_DATA_VLS)) || (hdr.vl == MGMT_VL)) && (hdr.len >= MIN_LEN)
        && (hdr.len <= MAX_LEN) && ((hdr.vl != MGMT_VL) || (hdr.len <= MGMT_MAX_LEN));
    hdr_ok = fields_ok && state_ok;
  end

  // Released beat classification
  logic               rel_wr;
  logic               rel_beat;
  logic               rel_first;
  logic               rel_fwd;
  logic               rel_hdr_bad;
  logic               rel_ctl;
  logic               rel_ctl_bad;
  logic               rel_bad_hdr;
  logic               rel_long;
  logic               rel_over_end;
  logic               rel_len_err;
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

  // With retry a data packet that fails the header checks on an active port
  // still runs through the verdict, never written, so that it takes its place
  // in the sequence. Its LEN is not trusted, so it is held to the largest
  // packet instead.
  always_comb begin
    rel_fwd = hold_start_r ? (!is_ctl && state_ok && (fields_ok || RETRY_EN))
        : (ctx_mode_r == MODE_FWD);
    rel_hdr_bad = hold_start_r ? !fields_ok : ctx_hdr_bad_r;
    rel_ctl = hold_start_r && is_ctl && ctl_ok;
    rel_ctl_bad = hold_start_r && is_ctl && !ctl_ok;
    rel_bad_hdr = hold_start_r && !is_ctl && !hdr_ok;
    rel_index = hold_start_r ? BEATS_W'(1) : ctx_count_r + BEATS_W'(1);
    rel_long = !hold_start_r && (ctx_long_r || (rel_index > BEATS_W'(MAX_PKT_BEATS)));
    rel_limit = !hold_start_r ?
        ctx_beats_r : (fields_ok ? len_beats(hdr.len) : BEATS_W'(MAX_PKT_BEATS));
    rel_expect = hold_start_r ? TOTAL_W'({hdr.len, 2'b00}) : ctx_expect_r;
    rel_lane = hold_start_r ? vl_lane(hdr.vl) : ctx_lane_r;

    // Test the LSN of a first beat; without retry every packet is in sequence
    first_inseq = !RETRY_EN || ((hdr.lsn == s_r) && !seq_cut);
    rel_wr = rel_fwd && (hold_start_r ? (fields_ok && first_inseq) : ctx_wr_r);
    first_cnt = RETRY_EN && rel_fwd && fields_ok && first_inseq && (hdr.vl != MGMT_VL)
        && !i_link_restart;
    rel_total = TOTAL_W'({rel_index - BEATS_W'(1), BEAT_SHIFT'(0)}) + TOTAL_W'(hold_bytes_r);

    // Cut by a new start or a link drop; truncated at LEN's beats when more follow
    rel_cut = !hold_end_r && ((in_valid && i_rx_start) || !i_link_up);
    rel_giant_cut = !hold_end_r && !rel_cut && (rel_index >= rel_limit);
    rel_last = hold_end_r || rel_cut || rel_giant_cut;

    // Close the rest of a packet cut at its LEN's beats, which is always too long
    rel_over_end = !hold_start_r && ctx_over_r && (hold_end_r || rel_cut);
    rel_len_err = rel_over_end || (hold_end_r && !rel_hdr_bad && (rel_total != rel_expect));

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

  // Follow the rest of a packet cut at its LEN's beats until its end
  always_ff @(posedge i_clk) begin
    if (clear || !i_link_up) begin
      ctx_over_r <= 1'b0;
    end else if (rel_beat) begin
      ctx_over_r <= (hold_start_r || rel_fwd) ? (rel_fwd && rel_giant_cut)
          : (ctx_over_r && !rel_over_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_beat) begin
      ctx_count_r   <= rel_index;
      ctx_framing_r <= rel_framing;
      ctx_long_r    <= rel_long;
      if (hold_start_r) begin
        ctx_hdr_bad_r <= rel_hdr_bad;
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
  logic  [  CELL_CODE_W-1:0] r_code;
  logic  [  CELL_CODE_W-1:0] hold_code;
  logic  [       LANE_W-1:0] r_lane;
  logic  [PKT_CREDITS_W-1:0] r_credits;
  logic                      r_bad_hdr;
  logic  [    RX_IDLE_W-1:0] r_idle;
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
    rel_item.hdr_bad     = rel_hdr_bad;
    rel_item.checkable   = rel_end_ok;
    rel_item.rcv_crc     = rel_rcv_crc;
    rel_item.framing     = rel_framing;
    rel_item.cut         = rel_giant_cut;
    rel_item.over        = rel_beat && rel_over_end;
    rel_item.giant       = rel_long || (hold_end_r && (rel_total > TOTAL_W'(MAX_PKT_BYTES)));
    rel_item.runt        = hold_end_r && (rel_total < TOTAL_W'(MIN_PKT_BYTES));
    rel_item.len_err     = rel_len_err;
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
      r_idle     <= '0;
      r_item     <= '0;
    end else begin
      r_wr_valid <= rel_beat && rel_wr;
      r_chk      <= rel_beat && rel_fwd;
      r_ctl      <= rel_beat && rel_ctl;
      r_bad_hdr  <= rel_first && rel_bad_hdr;
      r_idle     <= rel_first ? hold_idle_r : '0;
      r_item     <= rel_item;
    end
  end

  // Encode the held beat for the buffer's cell RAM
  // The check bits are registered beside the data, so the buffer's write data
  // comes straight from a register and not through the encoder.
  for (genvar w = 0; w < BEAT_W / ECC_WORD_W; w++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .i_data(hold_data_r[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(hold_code[w*(ECC_WORD_W+ECC_PAR_W)+:(ECC_WORD_W+ECC_PAR_W)])
    );
  end

  always_ff @(posedge i_clk) begin
    if (rel_beat) begin
      r_start     <= hold_start_r;
      r_last      <= rel_last;
      r_bytes     <= rel_wr_bytes;
      r_crc_bytes <= rel_crc_bytes;
      r_data      <= hold_data_r;
      r_code      <= hold_code;
      r_lane      <= rel_lane;
    end
    if (rel_first) begin
      r_credits <= len_credits(hdr.len);
    end
  end

  assign o_wr_valid  = r_wr_valid;
  assign o_chk_beat  = r_chk;
  assign o_ctl_beat  = r_ctl;
  assign o_start     = r_start;
  assign o_last      = r_last;
  assign o_bytes     = r_bytes;
  assign o_crc_bytes = r_crc_bytes;
  assign o_data      = r_data;
  assign o_code      = r_code;
  assign o_lane      = r_lane;
  assign o_credits   = r_credits;
  assign o_idle      = r_idle;
  assign o_bad_hdr   = r_bad_hdr;
  assign o_item      = r_item;

  // Move S
  always_ff @(posedge i_clk) begin
    if (clear || i_link_restart) begin
      s_r <= '0;
    end else if (i_seq_rewind) begin
      s_r <= i_e_lsn;
    end else if (RETRY_EN && rel_first && rel_fwd && first_inseq) begin
      s_r <= s_r + LSN_W'(1);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (RETRY_EN) begin : g_seq_checks
    a_pending_few :
    assert property (@(posedge i_clk) disable iff (clear) (s_r - i_e_lsn) <= LSN_W'(8))
    else $error("port %0d: %0d packets pending in sequence", i_port, s_r - i_e_lsn);
  end

  a_bad_hdr_not_written :
  assert property (@(posedge i_clk) disable iff (clear) rel_beat && rel_wr |-> !rel_hdr_bad)
  else $error("port %0d: packet that failed the header checks written", i_port);

  a_hold_not_lost :
  assert property (@(posedge i_clk) disable iff (clear) in_valid && hold_valid_r |-> release_beat)
  else $error("port %0d: beat register overwritten", i_port);

  a_fwd_has_beat :
  assert property (@(posedge i_clk) disable iff (clear)
    ctx_mode_r == MODE_FWD |-> hold_valid_r || !i_link_up)
  else $error("port %0d: open packet without a held beat", i_port);

  logic [CELL_CODE_W-1:0] data_code;

  for (genvar w = 0; w < BEAT_W / ECC_WORD_W; w++) begin : g_chk_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_chk_enc (
        .i_data(r_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(data_code[w*(ECC_WORD_W+ECC_PAR_W)+:(ECC_WORD_W+ECC_PAR_W)])
    );
  end

  a_code_matches :
  assert property (@(posedge i_clk) disable iff (clear) r_wr_valid |-> r_code == data_code)
  else $error("port %0d: check bits of the write differ from its data", i_port);
`endif

endmodule
