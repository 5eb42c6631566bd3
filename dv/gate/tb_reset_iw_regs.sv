// Reset check of the register file
`timescale 1ns / 1ps

module tb_reset_iw_regs #(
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

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic [NUM_PORTS-1:0] port_rst;
  logic ft_wr_en;
  logic [FWD_INDEX_W-1:0] ft_wr_index;
  fwd_entry_t ft_wr_entry;
  logic [NUM_PORTS-1:0] ft_rd_req;
  logic [FWD_INDEX_W-1:0] ft_rd_index;
  logic mrx_pop;
  logic mrx_drop;
  logic [PORT_W-1:0] mrx_drop_port;
  logic mrx_nonempty;
  logic [NUM_PORTS-1:0] mtx_valid;
  logic [1:0][BEAT_W-1:0] mtx_data;
  logic [8:0] mtx_bytes;
  logic mtx_done_evt;
  logic mon_req;
  logic mon_write;
  logic [ADDR_W-1:0] mon_addr;
  logic [31:0] mon_wdata;

  gate_reset_run #(
      .TEST        ("gate_reset_iw_regs"),
      .RESET_CYCLES(RESET_CYCLES),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_run (
      .o_clk  (clk),
      .o_rst_n(rst_n),
      .o_check(check)
  );

  // APB idle, ports still initializing with their links down
  iw_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (1'b0),
      .i_penable     (1'b0),
      .i_pwrite      (1'b0),
      .i_paddr       ('0),
      .i_pwdata      ('0),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_cfg         (cfg),
      .o_port_cfg    (port_cfg),
      .o_port_rst    (port_rst),
      .i_init_done   (1'b0),
      .i_link_state  ('0),
      .i_credit      ('0),
      .o_ft_wr_en    (ft_wr_en),
      .o_ft_wr_index (ft_wr_index),
      .o_ft_wr_entry (ft_wr_entry),
      .o_ft_rd_req   (ft_rd_req),
      .o_ft_rd_index (ft_rd_index),
      .i_ft_rd_ack   ('0),
      .i_ft_rd_entry ('0),
      .i_ft_rd_single('0),
      .i_ft_rd_double('0),
      .i_rx_pkt      ('0),
      .i_rx_pkt_lane ('0),
      .i_tx_pkt      ('0),
      .i_tx_pkt_lane ('0),
      .i_mrx_valid   (1'b0),
      .i_mrx_data    ('0),
      .i_mrx_sb      ('0),
      .o_mrx_pop     (mrx_pop),
      .o_mrx_drop    (mrx_drop),
      .o_mrx_drop_port(mrx_drop_port),
      .o_mrx_nonempty(mrx_nonempty),
      .o_mtx_valid   (mtx_valid),
      .o_mtx_data    (mtx_data),
      .o_mtx_bytes   (mtx_bytes),
      .i_mtx_done    ('0),
      .o_mtx_done_evt(mtx_done_evt),
      .o_mon_req     (mon_req),
      .o_mon_write   (mon_write),
      .o_mon_addr    (mon_addr),
      .o_mon_wdata   (mon_wdata),
      .i_mon_ack     (1'b0),
      .i_mon_rdata   ('0),
      .i_mon_err     (1'b0)
  );

  // Controls and register contents, known in every cycle
  gate_known #("o_pready", 1) u_pready (clk, check, 1'b1, pready);
  gate_known #("o_pslverr", 1) u_pslverr (clk, check, 1'b1, pslverr);
  gate_known #("o_cfg", $bits(cfg)) u_cfg (clk, check, 1'b1, cfg);
  gate_known #("o_port_cfg", $bits(port_cfg)) u_port_cfg (clk, check, 1'b1, port_cfg);
  gate_known #("o_port_rst", NUM_PORTS) u_port_rst (clk, check, 1'b1, port_rst);
  gate_known #("o_ft_wr_en", 1) u_ft_wr_en (clk, check, 1'b1, ft_wr_en);
  gate_known #("o_ft_rd_req", NUM_PORTS) u_ft_rd_req (clk, check, 1'b1, ft_rd_req);
  gate_known #("o_mrx_pop", 1) u_mrx_pop (clk, check, 1'b1, mrx_pop);
  gate_known #("o_mrx_drop", 1) u_mrx_drop (clk, check, 1'b1, mrx_drop);
  gate_known #("o_mrx_nonempty", 1) u_mrx_nonempty (clk, check, 1'b1, mrx_nonempty);
  gate_known #("o_mtx_valid", NUM_PORTS) u_mtx_valid (clk, check, 1'b1, mtx_valid);
  gate_known #("o_mtx_done_evt", 1) u_mtx_done_evt (clk, check, 1'b1, mtx_done_evt);
  gate_known #("o_mon_req", 1) u_mon_req (clk, check, 1'b1, mon_req);

  // Data, known while its valid is high
  // Read data counts only in an access phase, which the idle bus never has,
  // so o_prdata is not checked.
  gate_known #("o_ft_wr_index,entry", FWD_INDEX_W + $bits(ft_wr_entry))
      u_ft_wr (clk, check, ft_wr_en, {ft_wr_index, ft_wr_entry});
  gate_known #("o_ft_rd_index", FWD_INDEX_W) u_ft_rd_index (clk, check, |ft_rd_req, ft_rd_index);
  gate_known #("o_mrx_drop_port", PORT_W) u_mrx_drop_port (clk, check, mrx_drop, mrx_drop_port);
  gate_known #("o_mtx_data,bytes", $bits(mtx_data) + 9) u_mtx_data (clk, check, |mtx_valid, {mtx_data, mtx_bytes});
  gate_known #("o_mon_write,addr,wdata", 1 + ADDR_W + 32) u_mon (clk, check, mon_req, {mon_write, mon_addr, mon_wdata});
endmodule
