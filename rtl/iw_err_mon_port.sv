// Per-port discard and error counters
module iw_err_mon_port
  import iw_pkg::*;
  import iw_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registered events of this port
    input logic     [     NUM_DISC-1:0] i_disc,
    input logic     [FLUSH_COUNT_W-1:0] i_flush_count,
    input logic                         i_strand_valid,
    input logic     [         CELL_W:0] i_strand_count,
    input logic                         i_local_full,
    input rx_err_t                      i_rx_err,
    input ecc_evt_t                     i_ecc,
    input logic                         i_stage_single,
    input logic                         i_stage_double,
    input logic                         i_rd_underrun,

    // Register read
    input  logic                       i_rd_en,
    input  logic [COUNTER_INDEX_W-1:0] i_index,
    output logic [               31:0] o_rdata
);

  localparam int INC_W = 3;
  localparam int ERR_BASE = 32'(word_of(OFFSET_ERR_COUNT)) - 32'(word_of(OFFSET_DISC_COUNT));
  localparam int RX_ERRS = $bits(rx_err_t);

  logic [NUM_COUNTERS-1:0][    INC_W-1:0] inc;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [            31:0]                rdata_r;
  logic [     RX_ERRS-1:0]                rx_bits;

  // Count every event, so a reason may step by two in one cycle
  // Reason 0 is no discard and has no counter.
  assign rx_bits = i_rx_err;

  always_comb begin
    inc = '0;
    for (int r = 1; r < NUM_DISC; r++) begin
      inc[r] = INC_W'(i_disc[r]);
    end
    inc[DISC_LOCAL_FULL] = INC_W'(i_disc[DISC_LOCAL_FULL]) + INC_W'(i_local_full);
    for (int e = 0; e < RX_ERRS; e++) begin
      inc[ERR_BASE+e] = INC_W'(rx_bits[e]);
    end
    inc[ERR_BASE+ERR_ECC_SINGLE] = INC_W'(i_ecc.table_single) + INC_W'(i_ecc.buf_single)
        + INC_W'(i_ecc.replay_single) + INC_W'(i_ecc.ptr_single) + INC_W'(i_stage_single);
    inc[ERR_BASE+ERR_ECC_DOUBLE] = INC_W'(i_ecc.table_double) + INC_W'(i_ecc.buf_double)
        + INC_W'(i_ecc.replay_double) + INC_W'(i_ecc.fatal) + INC_W'(i_stage_double);
    inc[ERR_BASE+ERR_RD_UNDERRUN] = INC_W'(i_rd_underrun);
  end

  // Add stranded packets of the input buffer and flushed packets of the
  // transmit link, each counted in one step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int c = 1; c < NUM_COUNTERS; c++) begin
        if (inc[c] != '0) begin
          count_r[c] <= count_r[c] + COUNTER_W'(inc[c]);
        end
      end
      if (i_strand_valid) begin
        count_r[DISC_STRANDED] <= count_r[DISC_STRANDED] + COUNTER_W'(inc[DISC_STRANDED])
            + COUNTER_W'(i_strand_count);
      end
      if (i_flush_count != '0) begin
        count_r[DISC_FLUSH] <= count_r[DISC_FLUSH] + COUNTER_W'(inc[DISC_FLUSH])
            + COUNTER_W'(i_flush_count);
      end
    end
  end

  // Select the addressed counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_rd_en) begin
      rdata_r <= (32'(i_index) < NUM_COUNTERS) ? count_r[i_index] : '0;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_reason_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_disc[DISC_NONE])
  else $error("discard event without a reason");

  a_reason_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[0] == '0)
  else $error("counter of reason 0 moved");

  for (genvar c = 1; c < NUM_COUNTERS; c++) begin : g_count_check
    property p_count_step;
      logic [COUNTER_W-1:0] expected;
      (1'b1,
      expected = count_r[c] + COUNTER_W'(inc[c])
          + ((c == int'(DISC_STRANDED) && i_strand_valid) ? COUNTER_W'(i_strand_count) : '0)
          + ((c == int'(DISC_FLUSH)) ? COUNTER_W'(i_flush_count) : '0)
      ) |=> count_r[c] == expected;
    endproperty

    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) p_count_step)
    else $error("counter %0d moved by other than its events", c);
  end
`endif

endmodule
