// Reset check of the ordering window
`timescale 1ns / 1ps

module tb_reset_iw_order_window #(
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

  logic q_pop;
  logic [LANE_W-1:0] q_pop_lane;
  req_t [NUM_LANES-1:0] req;
  logic [NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic [NUM_LANES-1:0][SLOTS-1:0] slot_live;
  logic free_valid;
  logic [CELL_W-1:0] free_head;
  logic [NUM_DISC-1:0] disc_evt;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_order_window"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // Empty lane queues, no commits
  iw_order_window dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_port_rst  (1'b0),
      .i_offer_rst ('0),
      .i_free_rst  (1'b0),
      .i_port      ('0),
      .i_cfg       ('0),
      .i_time      ('0),
      .i_slow_valid(1'b0),
      .i_slow_head ('0),
      .i_bad_valid (1'b0),
      .i_bad_seq   (1'b0),
      .i_bad_head  ('0),
      .i_q_valid   ('0),
      .i_q_desc    ('0),
      .o_q_pop     (q_pop),
      .o_q_pop_lane(q_pop_lane),
      .o_req       (req),
      .o_slot_gen  (slot_gen),
      .o_slot_live (slot_live),
      .i_commit    ('0),
      .i_out_avail ('0),
      .i_drain     ('0),
      .o_free_valid(free_valid),
      .o_free_head (free_head),
      .o_disc_evt  (disc_evt)
  );

  // Controls, known in every cycle
  gate_known #("o_q_pop", 1) u_q_pop (clk, check, 1'b1, q_pop);
  gate_known #("o_slot_gen", $bits(slot_gen)) u_slot_gen (clk, check, 1'b1, slot_gen);
  gate_known #("o_slot_live", $bits(slot_live)) u_slot_live (clk, check, 1'b1, slot_live);
  gate_known #("o_free_valid", 1) u_free_valid (clk, check, 1'b1, free_valid);
  gate_known #("o_disc_evt", NUM_DISC) u_disc_evt (clk, check, 1'b1, disc_evt);
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    gate_known #($sformatf("o_req[%0d].valid", lane), 1) u_valid (clk, check, 1'b1, req[lane].valid);
    gate_known #($sformatf("o_req[%0d]", lane), $bits(req_t)) u_req (clk, check, req[lane].valid, req[lane]);
  end

  // Data, known while its valid is high
  gate_known #("o_q_pop_lane", LANE_W) u_q_pop_lane (clk, check, q_pop, q_pop_lane);
  gate_known #("o_free_head", CELL_W) u_free_head (clk, check, free_valid, free_head);
endmodule
