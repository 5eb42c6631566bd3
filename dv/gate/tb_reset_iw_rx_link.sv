// Reset check of the receive link layer
`timescale 1ns / 1ps

module tb_reset_iw_rx_link #(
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

  logic wr_valid;
  logic wr_start;
  logic wr_last;
  logic [BYTES_W-1:0] wr_bytes;
  logic [BEAT_W-1:0] wr_data;
  logic [LANE_W-1:0] wr_lane;
  logic [PKT_CREDITS_W-1:0] wr_credits;
  logic [RX_IDLE_W-1:0] wr_idle;
  logic hdr_valid;
  hdr_t hdr;
  logic vrd_valid;
  logic [1:0] vrd;
  logic vrd_rewind;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_rcvd;
  logic ctl_valid;
  ctl_t ctl;
  logic [LSN_W-1:0] ack_lsn;
  logic nak_req;
  logic [LSN_W-1:0] nak_lsn;
  rx_err_t rx_err;
  logic [NUM_DISC-1:0] disc_evt;
  logic rx_pkt;
  logic [LANE_W-1:0] rx_pkt_lane;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_rx_link"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // Link down, no beats
  iw_rx_link dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_port_rst       (1'b0),
      .i_link_up        (1'b0),
      .i_port           ('0),
      .i_rx_valid       (1'b0),
      .i_rx_start       (1'b0),
      .i_rx_end         (1'b0),
      .i_rx_bytes       ('0),
      .i_rx_data        ('0),
      .i_cfg            ('0),
      .i_link_state     ('0),
      .i_link_confirm   (1'b0),
      .i_link_active_nxt(1'b0),
      .i_link_restart   (1'b0),
      .o_wr_valid       (wr_valid),
      .o_wr_start       (wr_start),
      .o_wr_last        (wr_last),
      .o_wr_bytes       (wr_bytes),
      .o_wr_data        (wr_data),
      .o_wr_lane        (wr_lane),
      .o_wr_credits     (wr_credits),
      .o_wr_idle        (wr_idle),
      .i_wr_refused     (1'b0),
      .o_hdr_valid      (hdr_valid),
      .o_hdr            (hdr),
      .o_vrd_valid      (vrd_valid),
      .o_vrd            (vrd),
      .o_vrd_rewind     (vrd_rewind),
      .o_blocks_rcvd    (blocks_rcvd),
      .o_ctl_valid      (ctl_valid),
      .o_ctl            (ctl),
      .o_ack_lsn        (ack_lsn),
      .o_nak_req        (nak_req),
      .o_nak_lsn        (nak_lsn),
      .o_rx_err         (rx_err),
      .o_disc_evt       (disc_evt),
      .o_rx_pkt         (rx_pkt),
      .o_rx_pkt_lane    (rx_pkt_lane)
  );

  // Controls, known in every cycle
  gate_known #("o_wr_valid", 1) u_wr_valid (clk, check, 1'b1, wr_valid);
  gate_known #("o_hdr_valid", 1) u_hdr_valid (clk, check, 1'b1, hdr_valid);
  gate_known #("o_vrd_valid", 1) u_vrd_valid (clk, check, 1'b1, vrd_valid);
  gate_known #("o_blocks_rcvd", $bits(blocks_rcvd)) u_blocks_rcvd (clk, check, 1'b1, blocks_rcvd);
  gate_known #("o_ctl_valid", 1) u_ctl_valid (clk, check, 1'b1, ctl_valid);
  gate_known #("o_ack_lsn", LSN_W) u_ack_lsn (clk, check, 1'b1, ack_lsn);
  gate_known #("o_nak_req", 1) u_nak_req (clk, check, 1'b1, nak_req);
  gate_known #("o_rx_err", $bits(rx_err)) u_rx_err (clk, check, 1'b1, rx_err);
  gate_known #("o_disc_evt", NUM_DISC) u_disc_evt (clk, check, 1'b1, disc_evt);
  gate_known #("o_rx_pkt", 1) u_rx_pkt (clk, check, 1'b1, rx_pkt);

  // Data, known while its valid is high
  // The write beat's start and last flags follow the beat rule of the PCS
  // interface, which ignores them while valid is low.
  gate_known #("o_wr_start,last,bytes,data,lane,credits,idle",
               2 + BYTES_W + BEAT_W + LANE_W + PKT_CREDITS_W + RX_IDLE_W)
      u_wr_beat (clk, check, wr_valid, {wr_start, wr_last, wr_bytes, wr_data, wr_lane, wr_credits, wr_idle});
  gate_known #("o_hdr", $bits(hdr)) u_hdr (clk, check, hdr_valid, hdr);
  gate_known #("o_vrd,o_vrd_rewind", $bits(vrd) + 1) u_vrd (clk, check, vrd_valid, {vrd, vrd_rewind});
  gate_known #("o_ctl", $bits(ctl)) u_ctl (clk, check, ctl_valid, ctl);
  gate_known #("o_nak_lsn", LSN_W) u_nak_lsn (clk, check, nak_req, nak_lsn);
  gate_known #("o_rx_pkt_lane", LANE_W) u_rx_pkt_lane (clk, check, rx_pkt, rx_pkt_lane);
endmodule
