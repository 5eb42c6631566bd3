// Reset check of the input buffer
`timescale 1ns / 1ps

module tb_reset_iw_ibuf #(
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

  logic wr_refused;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit;
  logic [NUM_LANES-1:0] q_valid;
  desc_t [NUM_LANES-1:0] q_desc;
  logic bad_valid;
  logic bad_seq;
  logic [CELL_W-1:0] bad_head;
  logic xb_valid;
  logic [BEAT_W-1:0] xb_data;
  beat_sb_t xb_sb;
  logic [NUM_PORTS:0] xb_sel;
  logic slow_valid;
  logic [CELL_W-1:0] slow_head;
  logic underrun;
  logic strand_valid;
  logic [CELL_W:0] strand_count;
  logic [NUM_DISC-1:0] disc_evt;
  ecc_evt_t ecc;
  logic init_done;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_ibuf"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // No beats, verdicts, lookups, pops or starts
  iw_ibuf dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst    (1'b0),
      .i_port        ('0),
      .i_port_cfg    ('0),
      .i_time        ('0),
      .i_drain       ('0),
      .i_wr_valid    (1'b0),
      .i_wr_start    (1'b0),
      .i_wr_last     (1'b0),
      .i_wr_bytes    ('0),
      .i_wr_data     ('0),
      .i_wr_lane     ('0),
      .i_wr_credits  ('0),
      .i_wr_idle     ('0),
      .o_wr_refused  (wr_refused),
      .i_link_restart(1'b0),
      .i_vrd_valid   (1'b0),
      .i_vrd         ('0),
      .i_vrd_rewind  (1'b0),
      .i_blocks_rcvd ('0),
      .i_lkp_valid   (1'b0),
      .i_lkp         ('0),
      .o_limit       (limit),
      .o_q_valid     (q_valid),
      .o_q_desc      (q_desc),
      .i_q_pop       (1'b0),
      .i_q_pop_lane  ('0),
      .o_bad_valid   (bad_valid),
      .o_bad_seq     (bad_seq),
      .o_bad_head    (bad_head),
      .i_free_valid  (1'b0),
      .i_free_head   ('0),
      .i_start       ('0),
      .o_xb_valid    (xb_valid),
      .o_xb_data     (xb_data),
      .o_xb_sb       (xb_sb),
      .o_xb_sel      (xb_sel),
      .o_slow_valid  (slow_valid),
      .o_slow_head   (slow_head),
      .o_underrun    (underrun),
      .o_strand_valid(strand_valid),
      .o_strand_count(strand_count),
      .o_disc_evt    (disc_evt),
      .o_ecc         (ecc),
      .o_init_done   (init_done)
  );

  // Controls and limits, known in every cycle
  gate_known #("o_wr_refused", 1) u_wr_refused (clk, check, 1'b1, wr_refused);
  gate_known #("o_limit", $bits(limit)) u_limit (clk, check, 1'b1, limit);
  gate_known #("o_q_valid", NUM_LANES) u_q_valid (clk, check, 1'b1, q_valid);
  gate_known #("o_bad_valid", 1) u_bad_valid (clk, check, 1'b1, bad_valid);
  gate_known #("o_xb_valid", 1) u_xb_valid (clk, check, 1'b1, xb_valid);
  gate_known #("o_slow_valid", 1) u_slow_valid (clk, check, 1'b1, slow_valid);
  gate_known #("o_underrun", 1) u_underrun (clk, check, 1'b1, underrun);
  gate_known #("o_strand_valid", 1) u_strand_valid (clk, check, 1'b1, strand_valid);
  gate_known #("o_disc_evt", NUM_DISC) u_disc_evt (clk, check, 1'b1, disc_evt);
  gate_known #("o_ecc", $bits(ecc)) u_ecc (clk, check, 1'b1, ecc);
  gate_known #("o_init_done", 1) u_init_done (clk, check, 1'b1, init_done);

  // Data, known while its valid is high
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    gate_known #($sformatf("o_q_desc[%0d]", lane), $bits(desc_t)) u_q_desc (clk, check, q_valid[lane], q_desc[lane]);
  end
  gate_known #("o_bad_seq,head", 1 + CELL_W) u_bad (clk, check, bad_valid, {bad_seq, bad_head});
  gate_known #("o_xb_data,sb,sel", BEAT_W + $bits(xb_sb) + NUM_PORTS + 1)
      u_xb_beat (clk, check, xb_valid, {xb_data, xb_sb, xb_sel});
  gate_known #("o_slow_head", CELL_W) u_slow_head (clk, check, slow_valid, slow_head);
  gate_known #("o_strand_count", CELL_W + 1) u_strand_count (clk, check, strand_valid, strand_count);
endmodule
