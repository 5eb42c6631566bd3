// Reset check of the lookup
`timescale 1ns / 1ps

module tb_reset_iw_lookup #(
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

  logic tbl_rd_en;
  logic [FWD_ROW_W-1:0] tbl_rd_row;
  logic lkp_valid;
  lkp_t lkp;
  logic [NUM_DISC-1:0] disc_evt;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_lookup"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // No headers, table reads return invalid entries
  iw_lookup dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_port_rst  (1'b0),
      .i_port      ('0),
      .i_hdr_valid (1'b0),
      .i_hdr       ('0),
      .i_cfg       ('0),
      .i_port_cfg  ('0),
      .i_out_up    ('0),
      .o_tbl_rd_en (tbl_rd_en),
      .o_tbl_rd_row(tbl_rd_row),
      .i_tbl_entry ('0),
      .i_tbl_single('0),
      .i_tbl_double('0),
      .o_lkp_valid (lkp_valid),
      .o_lkp       (lkp),
      .o_disc_evt  (disc_evt)
  );

  // Controls, known in every cycle
  gate_known #("o_tbl_rd_en", 1) u_tbl_rd_en (clk, check, 1'b1, tbl_rd_en);
  gate_known #("o_lkp_valid", 1) u_lkp_valid (clk, check, 1'b1, lkp_valid);
  gate_known #("o_disc_evt", NUM_DISC) u_disc_evt (clk, check, 1'b1, disc_evt);

  // Data, known while its valid is high
  gate_known #("o_tbl_rd_row", FWD_ROW_W) u_tbl_rd_row (clk, check, tbl_rd_en, tbl_rd_row);
  gate_known #("o_lkp", $bits(lkp)) u_lkp (clk, check, lkp_valid, lkp);
endmodule
