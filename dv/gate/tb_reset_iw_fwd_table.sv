// Reset check of the forwarding table
`timescale 1ns / 1ps

module tb_reset_iw_fwd_table #(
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

  fwd_entry_t [FWD_BANKS-1:0] rd_entry;
  logic [FWD_BANKS-1:0] rd_single;
  logic [FWD_BANKS-1:0] rd_double;
  logic cpu_rd_ack;
  fwd_entry_t cpu_rd_entry;
  logic cpu_rd_single;
  logic cpu_rd_double;
  logic init_done;
  logic ecc_single;
  logic ecc_double;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_fwd_table"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // No lookups, writes or register reads
  iw_fwd_table dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_en        (1'b0),
      .i_rd_row       ('0),
      .o_rd_entry     (rd_entry),
      .o_rd_single    (rd_single),
      .o_rd_double    (rd_double),
      .i_wr_en        (1'b0),
      .i_wr_index     ('0),
      .i_wr_entry     ('0),
      .i_cpu_rd_req   (1'b0),
      .i_cpu_rd_index ('0),
      .o_cpu_rd_ack   (cpu_rd_ack),
      .o_cpu_rd_entry (cpu_rd_entry),
      .o_cpu_rd_single(cpu_rd_single),
      .o_cpu_rd_double(cpu_rd_double),
      .o_init_done    (init_done),
      .o_ecc_single   (ecc_single),
      .o_ecc_double   (ecc_double)
  );

  // Controls, known in every cycle
  gate_known #("o_cpu_rd_ack", 1) u_cpu_rd_ack (clk, check, 1'b1, cpu_rd_ack);
  gate_known #("o_init_done", 1) u_init_done (clk, check, 1'b1, init_done);
  gate_known #("o_ecc_single", 1) u_ecc_single (clk, check, 1'b1, ecc_single);
  gate_known #("o_ecc_double", 1) u_ecc_double (clk, check, 1'b1, ecc_double);

  // Data, known while its valid is high
  // The lookup's read result and its ECC flags answer a read of the cycle
  // before and have no valid of their own, so with no read they are not checked.
  gate_known #("o_cpu_rd_entry,single,double", $bits(cpu_rd_entry) + 2)
      u_cpu_rd (clk, check, cpu_rd_ack, {cpu_rd_entry, cpu_rd_single, cpu_rd_double});
endmodule
