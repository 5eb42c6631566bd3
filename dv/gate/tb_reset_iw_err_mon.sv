// Reset check of the error and lifetime monitor
`timescale 1ns / 1ps

module tb_reset_iw_err_mon #(
    parameter int NUM_PORTS    = 32,
    parameter bit ADAPTIVE_EN  = 1,
    parameter bit RETRY_EN     = 1,
    parameter int RESET_CYCLES = 1,
    parameter int CHECK_CYCLES = 5000
);
  import iw_pkg::*;
  import iw_regs_pkg::*;

  logic clk;
  logic rst_n;
  logic check;

  logic [TIME_W-1:0] time_now;
  logic [NUM_PORTS-1:0] drain;
  logic [NUM_PORTS-1:0] fatal;
  logic reg_ack;
  logic [31:0] reg_rdata;
  logic reg_err;
  logic irq;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_err_mon"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // Links down, no events, no register access
  iw_err_mon dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          ('0),
      .i_link_up      ('0),
      .i_port_rst     ('0),
      .i_disc_evt     ('0),
      .i_flush_count  ('0),
      .i_strand_valid ('0),
      .i_strand_count ('0),
      .i_mrx_drop     (1'b0),
      .i_mrx_drop_port('0),
      .i_rx_err       ('0),
      .i_ecc          ('0),
      .i_stage_single ('0),
      .i_stage_double ('0),
      .i_rd_underrun  ('0),
      .i_mrx_nonempty (1'b0),
      .i_mtx_done     (1'b0),
      .o_time         (time_now),
      .o_drain        (drain),
      .o_fatal        (fatal),
      .i_reg_req      (1'b0),
      .i_reg_write    (1'b0),
      .i_reg_addr     ('0),
      .i_reg_wdata    ('0),
      .o_reg_ack      (reg_ack),
      .o_reg_rdata    (reg_rdata),
      .o_reg_err      (reg_err),
      .o_irq          (irq)
  );

  // Controls and the time base, known in every cycle
  gate_known #("o_time", TIME_W) u_time (clk, check, 1'b1, time_now);
  gate_known #("o_drain", NUM_PORTS) u_drain (clk, check, 1'b1, drain);
  gate_known #("o_fatal", NUM_PORTS) u_fatal (clk, check, 1'b1, fatal);
  gate_known #("o_reg_ack", 1) u_reg_ack (clk, check, 1'b1, reg_ack);
  gate_known #("o_reg_err", 1) u_reg_err (clk, check, 1'b1, reg_err);
  gate_known #("o_irq", 1) u_irq (clk, check, 1'b1, irq);

  // Data, known while its valid is high
  gate_known #("o_reg_rdata", 32) u_reg_rdata (clk, check, reg_ack, reg_rdata);
endmodule
