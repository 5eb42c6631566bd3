// Reset check of one port
`timescale 1ns / 1ps

module tb_reset_iw_port #(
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

  logic port_rst;
  logic tx_valid;
  logic tx_start;
  logic tx_end;
  logic [BYTES_W-1:0] tx_bytes;
  logic [BEAT_W-1:0] tx_data;
  logic [1:0] link_state;
  logic ft_rd_ack;
  fwd_entry_t ft_rd_entry;
  logic ft_rd_single;
  logic ft_rd_double;
  logic init_done;
  req_t [NUM_LANES-1:0] req;
  logic [NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic [NUM_LANES-1:0][SLOTS-1:0] slot_live;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit;
  logic [REPLAY_W:0] replay_room;
  logic out_ready;
  logic xb_valid;
  logic [BEAT_W-1:0] xb_data;
  beat_sb_t xb_sb;
  logic [NUM_PORTS:0] xb_sel;
  logic st_pop;
  logic mtx_done;
  logic [NUM_DISC-1:0] disc_evt;
  logic [FLUSH_COUNT_W-1:0] flush_count;
  rx_err_t rx_err;
  ecc_evt_t ecc;
  logic rx_pkt;
  logic [LANE_W-1:0] rx_pkt_lane;
  logic tx_pkt;
  logic [LANE_W-1:0] tx_pkt_lane;
  logic strand_valid;
  logic [CELL_W:0] strand_count;
  logic underrun;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_port"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // Port 0 with its link down, every other input idle
  iw_port dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst    (1'b0),
      .o_port_rst    (port_rst),
      .i_port        ('0),
      .i_rx_valid    (1'b0),
      .i_rx_start    (1'b0),
      .i_rx_end      (1'b0),
      .i_rx_bytes    ('0),
      .i_rx_data     ('0),
      .i_link_up     (1'b0),
      .o_tx_valid    (tx_valid),
      .o_tx_start    (tx_start),
      .o_tx_end      (tx_end),
      .o_tx_bytes    (tx_bytes),
      .o_tx_data     (tx_data),
      .i_tx_ready    (1'b0),
      .i_cfg         ('0),
      .i_port_cfg    ('0),
      .i_own_cfg     ('0),
      .i_out_up      ('0),
      .i_drain       ('0),
      .i_time        ('0),
      .o_link_state  (link_state),
      .i_ft_wr_en    (1'b0),
      .i_ft_wr_index ('0),
      .i_ft_wr_entry ('0),
      .i_ft_rd_req   (1'b0),
      .i_ft_rd_index ('0),
      .o_ft_rd_ack   (ft_rd_ack),
      .o_ft_rd_entry (ft_rd_entry),
      .o_ft_rd_single(ft_rd_single),
      .o_ft_rd_double(ft_rd_double),
      .o_init_done   (init_done),
      .o_req         (req),
      .o_slot_gen    (slot_gen),
      .o_slot_live   (slot_live),
      .i_commit      ('0),
      .i_out_avail   ('0),
      .i_charge      ('0),
      .i_refund      ('0),
      .o_credit      (credit),
      .o_replay_room (replay_room),
      .o_out_ready   (out_ready),
      .i_start       ('0),
      .o_xb_valid    (xb_valid),
      .o_xb_data     (xb_data),
      .o_xb_sb       (xb_sb),
      .o_xb_sel      (xb_sel),
      .i_st_valid    (1'b0),
      .i_st_data     ('0),
      .i_st_sb       ('0),
      .o_st_pop      (st_pop),
      .i_mtx_valid   (1'b0),
      .i_mtx_data    ('0),
      .i_mtx_bytes   ('0),
      .o_mtx_done    (mtx_done),
      .o_disc_evt    (disc_evt),
      .o_flush_count (flush_count),
      .o_rx_err      (rx_err),
      .o_ecc         (ecc),
      .o_rx_pkt      (rx_pkt),
      .o_rx_pkt_lane (rx_pkt_lane),
      .o_tx_pkt      (tx_pkt),
      .o_tx_pkt_lane (tx_pkt_lane),
      .o_strand_valid(strand_valid),
      .o_strand_count(strand_count),
      .o_underrun    (underrun)
  );

  // Controls, counts and state, known in every cycle
  gate_known #("o_port_rst", 1) u_port_rst (clk, check, 1'b1, port_rst);
  gate_known #("o_tx_valid", 1) u_tx_valid (clk, check, 1'b1, tx_valid);
  gate_known #("o_tx_start", 1) u_tx_start (clk, check, 1'b1, tx_start);
  gate_known #("o_tx_end", 1) u_tx_end (clk, check, 1'b1, tx_end);
  gate_known #("o_link_state", $bits(link_state)) u_link_state (clk, check, 1'b1, link_state);
  gate_known #("o_ft_rd_ack", 1) u_ft_rd_ack (clk, check, 1'b1, ft_rd_ack);
  gate_known #("o_ft_rd_single", 1) u_ft_rd_single (clk, check, 1'b1, ft_rd_single);
  gate_known #("o_ft_rd_double", 1) u_ft_rd_double (clk, check, 1'b1, ft_rd_double);
  gate_known #("o_init_done", 1) u_init_done (clk, check, 1'b1, init_done);
  gate_known #("o_slot_gen", $bits(slot_gen)) u_slot_gen (clk, check, 1'b1, slot_gen);
  gate_known #("o_slot_live", $bits(slot_live)) u_slot_live (clk, check, 1'b1, slot_live);
  gate_known #("o_credit", $bits(credit)) u_credit (clk, check, 1'b1, credit);
  gate_known #("o_replay_room", REPLAY_W + 1) u_replay_room (clk, check, 1'b1, replay_room);
  gate_known #("o_out_ready", 1) u_out_ready (clk, check, 1'b1, out_ready);
  gate_known #("o_xb_valid", 1) u_xb_valid (clk, check, 1'b1, xb_valid);
  gate_known #("o_st_pop", 1) u_st_pop (clk, check, 1'b1, st_pop);
  gate_known #("o_mtx_done", 1) u_mtx_done (clk, check, 1'b1, mtx_done);
  gate_known #("o_disc_evt", NUM_DISC) u_disc_evt (clk, check, 1'b1, disc_evt);
  gate_known #("o_flush_count", FLUSH_COUNT_W) u_flush_count (clk, check, 1'b1, flush_count);
  gate_known #("o_rx_err", $bits(rx_err)) u_rx_err (clk, check, 1'b1, rx_err);
  gate_known #("o_ecc", $bits(ecc)) u_ecc (clk, check, 1'b1, ecc);
  gate_known #("o_rx_pkt", 1) u_rx_pkt (clk, check, 1'b1, rx_pkt);
  gate_known #("o_tx_pkt", 1) u_tx_pkt (clk, check, 1'b1, tx_pkt);
  gate_known #("o_strand_valid", 1) u_strand_valid (clk, check, 1'b1, strand_valid);
  gate_known #("o_underrun", 1) u_underrun (clk, check, 1'b1, underrun);
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    gate_known #($sformatf("o_req[%0d].valid", lane), 1) u_valid (clk, check, 1'b1, req[lane].valid);
    gate_known #($sformatf("o_req[%0d]", lane), $bits(req_t)) u_req (clk, check, req[lane].valid, req[lane]);
  end

  // Data, known while its valid is high
  // A row's select is ignored while its valid is low, as the crossbar's rule says.
  gate_known #("o_tx_bytes,data", BYTES_W + BEAT_W) u_tx_beat (clk, check, tx_valid, {tx_bytes, tx_data});
  gate_known #("o_ft_rd_entry", $bits(ft_rd_entry)) u_ft_rd_entry (clk, check, ft_rd_ack, ft_rd_entry);
  gate_known #("o_xb_data,sb,sel", BEAT_W + $bits(xb_sb) + NUM_PORTS + 1)
      u_xb_beat (clk, check, xb_valid, {xb_data, xb_sb, xb_sel});
  gate_known #("o_rx_pkt_lane", LANE_W) u_rx_pkt_lane (clk, check, rx_pkt, rx_pkt_lane);
  gate_known #("o_tx_pkt_lane", LANE_W) u_tx_pkt_lane (clk, check, tx_pkt, tx_pkt_lane);
  gate_known #("o_strand_count", CELL_W + 1) u_strand_count (clk, check, strand_valid, strand_count);
endmodule
