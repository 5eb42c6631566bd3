// Reset check of the transmit link layer
`timescale 1ns / 1ps

module tb_reset_iw_tx_link #(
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

  logic st_pop;
  logic tx_valid;
  logic tx_start;
  logic tx_end;
  logic [BYTES_W-1:0] tx_bytes;
  logic [BEAT_W-1:0] tx_data;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit;
  logic [REPLAY_W:0] replay_room;
  logic ready;
  logic [1:0] link_state;
  logic link_confirm;
  logic link_active_nxt;
  logic link_restart;
  logic mtx_done;
  logic [FLUSH_COUNT_W-1:0] flush_count;
  ecc_evt_t ecc;
  logic ctl_bad;
  logic tx_pkt;
  logic [LANE_W-1:0] tx_pkt_lane;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_tx_link"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // Link down, empty staging FIFO, PCS not ready
  iw_tx_link dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_port           ('0),
      .i_port_rst       (1'b0),
      .i_link_up        (1'b0),
      .i_cfg            ('0),
      .i_st_valid       (1'b0),
      .i_st_data        ('0),
      .i_st_sb          ('0),
      .o_st_pop         (st_pop),
      .o_tx_valid       (tx_valid),
      .o_tx_start       (tx_start),
      .o_tx_end         (tx_end),
      .o_tx_bytes       (tx_bytes),
      .o_tx_data        (tx_data),
      .i_tx_ready       (1'b0),
      .i_ctl_valid      (1'b0),
      .i_ctl            ('0),
      .i_ack_lsn        ('0),
      .i_nak_req        (1'b0),
      .i_nak_lsn        ('0),
      .i_limit          ('0),
      .i_charge         ('0),
      .i_refund         ('0),
      .o_credit         (credit),
      .o_replay_room    (replay_room),
      .o_ready          (ready),
      .o_link_state     (link_state),
      .o_link_confirm   (link_confirm),
      .o_link_active_nxt(link_active_nxt),
      .o_link_restart   (link_restart),
      .i_mtx_valid      (1'b0),
      .i_mtx_data       ('0),
      .i_mtx_bytes      ('0),
      .o_mtx_done       (mtx_done),
      .o_flush_count    (flush_count),
      .o_ecc            (ecc),
      .o_ctl_bad        (ctl_bad),
      .o_tx_pkt         (tx_pkt),
      .o_tx_pkt_lane    (tx_pkt_lane)
  );

  // Controls, counts and link state, known in every cycle
  gate_known #("o_st_pop", 1) u_st_pop (clk, check, 1'b1, st_pop);
  gate_known #("o_tx_valid", 1) u_tx_valid (clk, check, 1'b1, tx_valid);
  gate_known #("o_tx_start", 1) u_tx_start (clk, check, 1'b1, tx_start);
  gate_known #("o_tx_end", 1) u_tx_end (clk, check, 1'b1, tx_end);
  gate_known #("o_credit", $bits(credit)) u_credit (clk, check, 1'b1, credit);
  gate_known #("o_replay_room", REPLAY_W + 1) u_replay_room (clk, check, 1'b1, replay_room);
  gate_known #("o_ready", 1) u_ready (clk, check, 1'b1, ready);
  gate_known #("o_link_state", 2) u_link_state (clk, check, 1'b1, link_state);
  gate_known #("o_link_confirm", 1) u_link_confirm (clk, check, 1'b1, link_confirm);
  gate_known #("o_link_active_nxt", 1) u_link_active_nxt (clk, check, 1'b1, link_active_nxt);
  gate_known #("o_link_restart", 1) u_link_restart (clk, check, 1'b1, link_restart);
  gate_known #("o_mtx_done", 1) u_mtx_done (clk, check, 1'b1, mtx_done);
  gate_known #("o_flush_count", FLUSH_COUNT_W) u_flush_count (clk, check, 1'b1, flush_count);
  gate_known #("o_ecc", $bits(ecc)) u_ecc (clk, check, 1'b1, ecc);
  gate_known #("o_ctl_bad", 1) u_ctl_bad (clk, check, 1'b1, ctl_bad);
  gate_known #("o_tx_pkt", 1) u_tx_pkt (clk, check, 1'b1, tx_pkt);

  // Data, known while its valid is high
  gate_known #("o_tx_bytes,data", BYTES_W + BEAT_W) u_tx_beat (clk, check, tx_valid, {tx_bytes, tx_data});
  gate_known #("o_tx_pkt_lane", LANE_W) u_tx_pkt_lane (clk, check, tx_pkt, tx_pkt_lane);
endmodule
