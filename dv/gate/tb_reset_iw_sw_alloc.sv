// Reset check of the switch allocator
`timescale 1ns / 1ps

module tb_reset_iw_sw_alloc #(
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

  commit_t [NUM_PORTS-1:0] commit;
  logic [NUM_PORTS:0] out_avail;
  charge_t [NUM_PORTS-1:0] charge;
  charge_t [NUM_PORTS-1:0] refund;
  start_t [NUM_PORTS-1:0] start;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_sw_alloc"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // No requests, outputs down and without credit
  iw_sw_alloc dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        ('0),
      .i_slot_gen   ('0),
      .i_slot_live  ('0),
      .i_credit     ('0),
      .i_replay_room('0),
      .i_out_ready  ('0),
      .i_link_up    ('0),
      .i_port_rst   ('0),
      .i_stage_occ  ('0),
      .i_port_cfg   ('0),
      .o_commit     (commit),
      .o_out_avail  (out_avail),
      .o_charge     (charge),
      .o_refund     (refund),
      .o_start      (start)
  );

  // Output availability, known in every cycle
  gate_known #("o_out_avail", NUM_PORTS + 1) u_out_avail (clk, check, 1'b1, out_avail);

  // Strobes in every cycle, and the rest of each record while its valid is high
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    gate_known #($sformatf("o_commit[%0d].valid", port), 1) u_commit_valid (clk, check, 1'b1, commit[port].valid);
    gate_known #($sformatf("o_charge[%0d].valid", port), 1) u_charge_valid (clk, check, 1'b1, charge[port].valid);
    gate_known #($sformatf("o_refund[%0d].valid", port), 1) u_refund_valid (clk, check, 1'b1, refund[port].valid);
    gate_known #($sformatf("o_start[%0d].valid", port), 1) u_start_valid (clk, check, 1'b1, start[port].valid);
    gate_known #($sformatf("o_commit[%0d]", port), $bits(commit_t))
        u_commit (clk, check, commit[port].valid, commit[port]);
    gate_known #($sformatf("o_charge[%0d]", port), $bits(charge_t))
        u_charge (clk, check, charge[port].valid, charge[port]);
    gate_known #($sformatf("o_refund[%0d]", port), $bits(charge_t))
        u_refund (clk, check, refund[port].valid, refund[port]);
    gate_known #($sformatf("o_start[%0d]", port), $bits(start_t)) u_start (clk, check, start[port].valid, start[port]);
  end
endmodule
