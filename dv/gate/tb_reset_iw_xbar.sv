// Reset check of the crossbar and its staging FIFOs
`timescale 1ns / 1ps

module tb_reset_iw_xbar #(
    parameter int NUM_PORTS    = 32,
    parameter bit ADAPTIVE_EN  = 1,
    parameter bit RETRY_EN     = 1,
    parameter int RESET_CYCLES = 1,
    parameter int CHECK_CYCLES = 5000
);
  import iw_pkg::*;

  logic clk;
  logic rst_n;
  logic check;

  logic [NUM_PORTS:0] col_valid;
  logic [NUM_PORTS:0][BEAT_W-1:0] col_data;
  beat_sb_t [NUM_PORTS:0] col_sb;
  logic [NUM_PORTS:0][STAGE_W-1:0] stage_occ;
  logic [NUM_PORTS:0] ecc_single;
  logic [NUM_PORTS:0] ecc_double;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_xbar"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // No rows, no pops
  iw_xbar dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_row_valid ('0),
      .i_row_data  ('0),
      .i_row_sb    ('0),
      .i_row_sel   ('0),
      .o_col_valid (col_valid),
      .o_col_data  (col_data),
      .o_col_sb    (col_sb),
      .i_col_pop   ('0),
      .o_stage_occ (stage_occ),
      .o_ecc_single(ecc_single),
      .o_ecc_double(ecc_double)
  );

  // Controls and occupancy, known in every cycle
  gate_known #("o_col_valid", NUM_PORTS + 1) u_col_valid (clk, check, 1'b1, col_valid);
  gate_known #("o_stage_occ", $bits(stage_occ)) u_stage_occ (clk, check, 1'b1, stage_occ);
  gate_known #("o_ecc_single", NUM_PORTS + 1) u_ecc_single (clk, check, 1'b1, ecc_single);
  gate_known #("o_ecc_double", NUM_PORTS + 1) u_ecc_double (clk, check, 1'b1, ecc_double);

  // Column beats, known while their valid is high
  // The sideband's start and last flags belong to the beat, as on the PCS pins.
  for (genvar column = 0; column <= NUM_PORTS; column++) begin : g_column
    gate_known #($sformatf("o_col_data[%0d],o_col_sb[%0d]", column, column), BEAT_W + $bits(beat_sb_t))
        u_beat (clk, check, col_valid[column], {col_data[column], col_sb[column]});
  end
endmodule
