// Pipelined CRC-32
module iw_crc32
  import iw_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic               i_start,
    input  logic               i_end,
    input  logic [BYTES_W-1:0] i_bytes,
    input  logic [ BEAT_W-1:0] i_data,
    output logic               o_valid,
    output logic [  CRC_W-1:0] o_crc
);

  // Reflected IEEE 802.3 polynomial, as zlib uses it
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam logic [CRC_W-1:0] CRC_XOROUT = '1;
  localparam int ROW_W = $clog2(CRC_W);

  // Beat geometry in 4-byte words
  localparam int WORD_BYTES = 4;
  localparam int WORD_BITS = 8 * WORD_BYTES;
  localparam int BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int WORDS_W = $clog2(BEAT_WORDS + 1);
  localparam int WORD_LSB = $clog2(WORD_BYTES);

  // Pipeline split
  localparam int GROUPS = 4;
  localparam int GROUP_W = BEAT_W / GROUPS;
  localparam int SHIFT_STEPS = WORDS_W;
  localparam int LOW_STEPS = 3;
  localparam int HIGH_STEPS = SHIFT_STEPS - LOW_STEPS;

  // Advance a CRC state by one zero bit
  function automatic logic [CRC_W-1:0] shift_forward(input logic [CRC_W-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC_POLY : '0);
  endfunction

  // Take a CRC state back by one zero bit
  function automatic logic [CRC_W-1:0] shift_back(input logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] prior;
    prior = state[CRC_W-1] ? (((state ^ CRC_POLY) << 1) | CRC_W'(1)) : (state << 1);
    return prior;
  endfunction

  // Build one row of the data matrix
  // The matrix gives the data term of a full beat taken back by its 1,024 bits, where bit p
  // adds shift_back^p(1). The covered length then acts on the 32-bit state alone, so the
  // data needs no alignment.
  function automatic logic [BEAT_W-1:0] data_row(input logic [ROW_W-1:0] row);
    logic [ CRC_W-1:0] column;
    logic [BEAT_W-1:0] bits;
    column = CRC_W'(1);
    for (int p = 0; p < BEAT_W; p++) begin
      bits[p] = column[row];
      column  = shift_back(column);
    end
    return bits;
  endfunction

  // Collect all data matrix rows
  function automatic logic [CRC_W-1:0][BEAT_W-1:0] data_matrix();
    logic [CRC_W-1:0][BEAT_W-1:0] rows;
    for (int j = 0; j < CRC_W; j++) begin
      rows[j] = data_row(ROW_W'(j));
    end
    return rows;
  endfunction

  // Square a matrix held as columns
  function automatic logic [CRC_W-1:0][CRC_W-1:0] square_columns(
      input logic [CRC_W-1:0][CRC_W-1:0] columns);
    logic [CRC_W-1:0][CRC_W-1:0] product;
    for (int q = 0; q < CRC_W; q++) begin
      product[q] = '0;
      for (int k = 0; k < CRC_W; k++) begin
        if (columns[q][k]) begin
          product[q] ^= columns[k];
        end
      end
    end
    return product;
  endfunction

  // Build the rows of shift_forward^(32 << i) for every step i
  function automatic logic [SHIFT_STEPS-1:0][CRC_W-1:0][CRC_W-1:0] shift_matrices();
    logic [SHIFT_STEPS-1:0][CRC_W-1:0][CRC_W-1:0] rows;
    logic [CRC_W-1:0][CRC_W-1:0] columns;
    for (int q = 0; q < CRC_W; q++) begin
      columns[q] = CRC_W'(1) << q;
      for (int k = 0; k < WORD_BITS; k++) begin
        columns[q] = shift_forward(columns[q]);
      end
    end
    for (int i = 0; i < SHIFT_STEPS; i++) begin
      for (int j = 0; j < CRC_W; j++) begin
        for (int q = 0; q < CRC_W; q++) begin
          rows[i][j][q] = columns[q][j];
        end
      end
      columns = square_columns(columns);
    end
    return rows;
  endfunction

  // Multiply a state by a constant matrix
  function automatic logic [CRC_W-1:0] matrix_apply(input logic [CRC_W-1:0][CRC_W-1:0] rows,
                                                    input logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] product;
    for (int j = 0; j < CRC_W; j++) begin
      product[j] = ^(rows[j] & state);
    end
    return product;
  endfunction

  localparam logic [CRC_W-1:0][BEAT_W-1:0] DATA_ROWS = data_matrix();
  localparam logic [SHIFT_STEPS-1:0][CRC_W-1:0][CRC_W-1:0] SHIFT_ROWS = shift_matrices();

  // Check the fixed pipeline depth
  if (CRC_LAT != 3) begin : g_latency_check
    $error("iw_crc32 has three stages but CRC_LAT is %0d", CRC_LAT);
  end

  logic [WORDS_W-1:0] words;
  logic [BEAT_W-1:0] covered;
  logic [GROUPS-1:0][CRC_W-1:0] partial;

  logic s1_valid_r;
  logic s1_start_r;
  logic s1_end_r;
  logic [WORDS_W-1:0] s1_words_r;
  logic [GROUPS-1:0][CRC_W-1:0] s1_partial_r;

  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] beat_state;
  logic [CRC_W-1:0] tail_state;
  logic [CRC_W-1:0] acc_nxt;
  logic [CRC_W-1:0] acc_r;

  logic s2_valid_r;
  logic [HIGH_STEPS-1:0] s2_words_r;
  logic [CRC_W-1:0] s2_state_r;

  logic [CRC_W-1:0] final_state;
  logic o_valid_r;
  logic [CRC_W-1:0] o_crc_r;

  // Stage 1: zero the uncovered words
  assign words = i_bytes[BYTES_W-1:WORD_LSB];

  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      covered[w*WORD_BITS+:WORD_BITS] = (WORDS_W'(w) < words) ? i_data[w*WORD_BITS+:WORD_BITS] : '0;
    end
  end

  // Stage 1: reduce each group of the beat
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < CRC_W; j++) begin
        partial[g][j] = ^(covered[g*GROUP_W+:GROUP_W] & DATA_ROWS[j][g*GROUP_W+:GROUP_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_start_r <= 1'b0;
      s1_end_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_start_r <= i_valid & i_start;
      s1_end_r   <= i_valid & i_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_words_r   <= words;
      s1_partial_r <= partial;
    end
  end

  // Stage 2: merge the groups and fold in the running state
  always_comb begin
    data_term = '0;
    for (int g = 0; g < GROUPS; g++) begin
      data_term ^= s1_partial_r[g];
    end
  end

  assign beat_state = (s1_start_r ? CRC_INIT : acc_r) ^ data_term;

  // Stage 2: advance a full beat for the next one
  assign acc_nxt = matrix_apply(SHIFT_ROWS[SHIFT_STEPS-1], beat_state);

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      acc_r <= acc_nxt;
    end
  end

  // Stage 2: apply the low bits of the last beat length
  always_comb begin
    tail_state = beat_state;
    for (int i = 0; i < LOW_STEPS; i++) begin
      if (s1_words_r[i]) begin
        tail_state = matrix_apply(SHIFT_ROWS[i], tail_state);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r & s1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_end_r) begin
      s2_words_r <= s1_words_r[WORDS_W-1:LOW_STEPS];
      s2_state_r <= tail_state;
    end
  end

  // Stage 3: apply the high bits of the last beat length
  always_comb begin
    final_state = s2_state_r;
    for (int i = 0; i < HIGH_STEPS; i++) begin
      if (s2_words_r[i]) begin
        final_state = matrix_apply(SHIFT_ROWS[LOW_STEPS+i], final_state);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
    end else begin
      o_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      o_crc_r <= final_state ^ CRC_XOROUT;
    end
  end

  assign o_valid = o_valid_r;
  assign o_crc   = o_crc_r;

  // Track an open packet for the beat order checks
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_valid) begin
      open_r <= !i_end;
    end
  end

  // Beat checks
  // Every check also needs the sampled reset high, because disable iff sees the
  // new reset value at the edge that releases it, while the logic was still in reset.
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(i_valid))
  else $error("i_valid is unknown");

  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> !$isunknown(
      {i_start, i_end, i_bytes}
  ))
  else $error("beat control is unknown");

  a_bytes_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |-> (i_bytes <= BYTES_W'(BEAT_BYTES)) && (i_bytes[WORD_LSB-1:0] == '0))
  else $error("i_bytes %0d is not a multiple of 4 up to 128", i_bytes);

  a_full_inner_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !i_end |-> i_bytes == BYTES_W'(BEAT_BYTES))
  else $error("a beat before the end covers %0d bytes", i_bytes);

  a_start_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && i_start |-> !open_r)
  else $error("start beat inside an open packet");

  a_beat_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !i_start |-> open_r)
  else $error("beat without a start beat");

  // Result checks
  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && i_end |-> ##CRC_LAT o_valid)
  else $error("no result CRC_LAT cycles after the end beat");

  a_result_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid |-> $past(
      i_rst_n && i_valid && i_end, CRC_LAT
  ))
  else $error("result without an end beat CRC_LAT cycles before");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_valid |-> !$isunknown(
      o_crc
  ))
  else $error("o_crc is unknown");

endmodule
