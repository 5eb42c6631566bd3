// Iwate-SW switch top
module iw_switch
  import iw_pkg::*;
#(
    parameter int NUM_PORTS = 32,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // PCS receive
    input logic [NUM_PORTS-1:0]              i_rx_valid,
    input logic [NUM_PORTS-1:0]              i_rx_start,
    input logic [NUM_PORTS-1:0]              i_rx_end,
    input logic [NUM_PORTS-1:0][BYTES_W-1:0] i_rx_bytes,
    input logic [NUM_PORTS-1:0][ BEAT_W-1:0] i_rx_data,
    input logic [NUM_PORTS-1:0]              i_link_up,

    // PCS transmit
    output logic [NUM_PORTS-1:0]              o_tx_valid,
    output logic [NUM_PORTS-1:0]              o_tx_start,
    output logic [NUM_PORTS-1:0]              o_tx_end,
    output logic [NUM_PORTS-1:0][BYTES_W-1:0] o_tx_bytes,
    output logic [NUM_PORTS-1:0][ BEAT_W-1:0] o_tx_data,
    input  logic [NUM_PORTS-1:0]              i_tx_ready,

    // APB3
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [19:0] i_paddr,
    input  logic [31:0] i_pwdata,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    output logic o_irq
);


  // Configuration and status
  cfg_t                                                                      cfg;
  port_cfg_t   [  NUM_PORTS-1:0]                                             port_cfg;
  logic        [  NUM_PORTS-1:0]                                             port_rst;
  logic        [  NUM_PORTS-1:0]                                             port_in_rst;
  logic        [  NUM_PORTS-1:0]                                             port_init_done;
  logic                                                                      init_done;
  logic        [  NUM_PORTS-1:0]                                             link_up;
  logic        [  NUM_PORTS-1:0]                                             out_up;
  logic        [  NUM_PORTS-1:0]                                             drain;
  logic        [     TIME_W-1:0]                                             time_now;
  link_state_e [  NUM_PORTS-1:0]                                             link_state;

  // Forwarding-table access
  logic                                                                      ft_wr_en;
  logic        [FWD_INDEX_W-1:0]                                             ft_wr_index;
  fwd_entry_t                                                                ft_wr_entry;
  logic        [  NUM_PORTS-1:0]                                             ft_rd_req;
  logic        [FWD_INDEX_W-1:0]                                             ft_rd_index;
  logic        [  NUM_PORTS-1:0]                                             ft_rd_ack;
  fwd_entry_t  [  NUM_PORTS-1:0]                                             ft_rd_entry;
  logic        [  NUM_PORTS-1:0]                                             ft_rd_single;
  logic        [  NUM_PORTS-1:0]                                             ft_rd_double;

  // Allocator interface
  req_t        [  NUM_PORTS-1:0][    NUM_LANES-1:0]                          req;
  logic        [  NUM_PORTS-1:0][    NUM_LANES-1:0][   SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic        [  NUM_PORTS-1:0][    NUM_LANES-1:0][   SLOTS-1:0]            slot_live;
  commit_t     [  NUM_PORTS-1:0]                                             commit;
  logic        [    NUM_PORTS:0]                                             out_avail;
  charge_t     [  NUM_PORTS-1:0]                                             charge;
  charge_t     [  NUM_PORTS-1:0]                                             refund;
  logic        [  NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][CREDIT_W-1:0]            credit;
  logic        [  NUM_PORTS-1:0][       REPLAY_W:0]                          replay_room;
  logic        [  NUM_PORTS-1:0]                                             out_ready;
  start_t      [  NUM_PORTS-1:0]                                             start;

  // Crossbar rows and columns
  logic        [  NUM_PORTS-1:0]                                             row_valid;
  logic        [  NUM_PORTS-1:0][       BEAT_W-1:0]                          row_data;
  beat_sb_t    [  NUM_PORTS-1:0]                                             row_sb;
  logic        [  NUM_PORTS-1:0][      NUM_PORTS:0]                          row_sel;
  logic        [    NUM_PORTS:0]                                             col_valid;
  logic        [    NUM_PORTS:0][       BEAT_W-1:0]                          col_data;
  beat_sb_t    [    NUM_PORTS:0]                                             col_sb;
  logic        [    NUM_PORTS:0]                                             col_pop;
  logic        [    NUM_PORTS:0][      STAGE_W-1:0]                          stage_occ;
  logic        [    NUM_PORTS:0]                                             stage_single;
  logic        [    NUM_PORTS:0]                                             stage_double;

  // Management transmit
  logic        [  NUM_PORTS-1:0]                                             mtx_valid;
  logic        [            1:0][       BEAT_W-1:0]                          mtx_data;
  logic        [            8:0]                                             mtx_bytes;
  logic        [  NUM_PORTS-1:0]                                             mtx_done;

  // Events
  logic        [  NUM_PORTS-1:0][     NUM_DISC-1:0]                          disc_evt;
  logic        [  NUM_PORTS-1:0][FLUSH_COUNT_W-1:0]                          flush_count;
  rx_err_t     [  NUM_PORTS-1:0]                                             rx_err;
  ecc_evt_t    [  NUM_PORTS-1:0]                                             ecc;
  logic        [  NUM_PORTS-1:0]                                             rx_pkt;
  logic        [  NUM_PORTS-1:0][       LANE_W-1:0]                          rx_pkt_lane;
  logic        [  NUM_PORTS-1:0]                                             tx_pkt;
  logic        [  NUM_PORTS-1:0][       LANE_W-1:0]                          tx_pkt_lane;
  logic                                                                      mrx_drop;
  logic        [     PORT_W-1:0]                                             mrx_drop_port;
  logic                                                                      mrx_nonempty;
  logic                                                                      mtx_done_evt;
  logic        [  NUM_PORTS-1:0]                                             fatal;
  logic        [  NUM_PORTS-1:0]                                             strand_valid;
  logic        [  NUM_PORTS-1:0][         CELL_W:0]                          strand_count;
  logic        [  NUM_PORTS-1:0]                                             rd_underrun;

  // Register access into the error monitor
  logic                                                                      mon_req;
  logic                                                                      mon_write;
  logic        [           19:0]                                             mon_addr;
  logic        [           31:0]                                             mon_wdata;
  logic                                                                      mon_ack;
  logic        [           31:0]                                             mon_rdata;
  logic                                                                      mon_err;

  // Hold a link down until its own port's tables and free lists are ready, and after a fatal error
  // Each port waits for its own lists only, so a port reset leaves the other links up.
  assign init_done = &port_init_done;
  assign link_up   = i_link_up & port_init_done & ~fatal;

  // Offer a reset port as a candidate again as soon as its reset ends
  // Its buffer rebuilds its lists for longer than the specification's 8 cycles
  // allow, and packets queued for it wait for its link to become ACTIVE anyway.
  assign out_up    = i_link_up & ~fatal & ~port_in_rst;

  // Ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    iw_port #(
        .NUM_PORTS  (NUM_PORTS),
        .ADAPTIVE_EN(ADAPTIVE_EN),
        .RETRY_EN   (RETRY_EN)
    ) u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_port_rst    (port_rst[p]),
        .o_port_rst    (port_in_rst[p]),
        .i_port        (PORT_W'(p)),
        .i_rx_valid    (i_rx_valid[p]),
        .i_rx_start    (i_rx_start[p]),
        .i_rx_end      (i_rx_end[p]),
        .i_rx_bytes    (i_rx_bytes[p]),
        .i_rx_data     (i_rx_data[p]),
        .i_link_up     (link_up[p]),
        .o_tx_valid    (o_tx_valid[p]),
        .o_tx_start    (o_tx_start[p]),
        .o_tx_end      (o_tx_end[p]),
        .o_tx_bytes    (o_tx_bytes[p]),
        .o_tx_data     (o_tx_data[p]),
        .i_tx_ready    (i_tx_ready[p]),
        .i_cfg         (cfg),
        .i_port_cfg    (port_cfg),
        .i_own_cfg     (port_cfg[p]),
        .i_out_up      (out_up),
        .i_drain       (drain),
        .i_time        (time_now),
        .o_link_state  (link_state[p]),
        .i_ft_wr_en    (ft_wr_en),
        .i_ft_wr_index (ft_wr_index),
        .i_ft_wr_entry (ft_wr_entry),
        .i_ft_rd_req   (ft_rd_req[p]),
        .i_ft_rd_index (ft_rd_index),
        .o_ft_rd_ack   (ft_rd_ack[p]),
        .o_ft_rd_entry (ft_rd_entry[p]),
        .o_ft_rd_single(ft_rd_single[p]),
        .o_ft_rd_double(ft_rd_double[p]),
        .o_init_done   (port_init_done[p]),
        .o_req         (req[p]),
        .o_slot_gen    (slot_gen[p]),
        .o_slot_live   (slot_live[p]),
        .i_commit      (commit[p]),
        .i_out_avail   (out_avail),
        .i_charge      (charge[p]),
        .i_refund      (refund[p]),
        .o_credit      (credit[p]),
        .o_replay_room (replay_room[p]),
        .o_out_ready   (out_ready[p]),
        .i_start       (start[p]),
        .o_xb_valid    (row_valid[p]),
        .o_xb_data     (row_data[p]),
        .o_xb_sb       (row_sb[p]),
        .o_xb_sel      (row_sel[p]),
        .i_st_valid    (col_valid[p]),
        .i_st_data     (col_data[p]),
        .i_st_sb       (col_sb[p]),
        .o_st_pop      (col_pop[p]),
        .i_mtx_valid   (mtx_valid[p]),
        .i_mtx_data    (mtx_data),
        .i_mtx_bytes   (mtx_bytes),
        .o_mtx_done    (mtx_done[p]),
        .o_disc_evt    (disc_evt[p]),
        .o_flush_count (flush_count[p]),
        .o_rx_err      (rx_err[p]),
        .o_ecc         (ecc[p]),
        .o_rx_pkt      (rx_pkt[p]),
        .o_rx_pkt_lane (rx_pkt_lane[p]),
        .o_tx_pkt      (tx_pkt[p]),
        .o_tx_pkt_lane (tx_pkt_lane[p]),
        .o_strand_valid(strand_valid[p]),
        .o_strand_count(strand_count[p]),
        .o_underrun    (rd_underrun[p])
    );
  end

  // Switch allocator
  iw_sw_alloc #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_sw_alloc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (req),
      .i_slot_gen   (slot_gen),
      .i_slot_live  (slot_live),
      .i_credit     (credit),
      .i_replay_room(replay_room),
      .i_out_ready  (out_ready),
      .i_link_up    (link_up),
      .i_port_rst   (port_in_rst),
      .i_stage_occ  (stage_occ),
      .i_port_cfg   (port_cfg),
      .o_commit     (commit),
      .o_out_avail  (out_avail),
      .o_charge     (charge),
      .o_refund     (refund),
      .o_start      (start)
  );

  // Crossbar and staging
  iw_xbar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_xbar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (row_valid),
      .i_row_data  (row_data),
      .i_row_sb    (row_sb),
      .i_row_sel   (row_sel),
      .o_col_valid (col_valid),
      .o_col_data  (col_data),
      .o_col_sb    (col_sb),
      .i_col_pop   (col_pop),
      .o_stage_occ (stage_occ),
      .o_ecc_single(stage_single),
      .o_ecc_double(stage_double)
  );

  // Registers and management queues
  iw_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_cfg          (cfg),
      .o_port_cfg     (port_cfg),
      .o_port_rst     (port_rst),
      .i_init_done    (init_done),
      .i_link_state   (link_state),
      .i_credit       (credit),
      .o_ft_wr_en     (ft_wr_en),
      .o_ft_wr_index  (ft_wr_index),
      .o_ft_wr_entry  (ft_wr_entry),
      .o_ft_rd_req    (ft_rd_req),
      .o_ft_rd_index  (ft_rd_index),
      .i_ft_rd_ack    (ft_rd_ack),
      .i_ft_rd_entry  (ft_rd_entry),
      .i_ft_rd_single (ft_rd_single),
      .i_ft_rd_double (ft_rd_double),
      .i_rx_pkt       (rx_pkt),
      .i_rx_pkt_lane  (rx_pkt_lane),
      .i_tx_pkt       (tx_pkt),
      .i_tx_pkt_lane  (tx_pkt_lane),
      .i_mrx_valid    (col_valid[NUM_PORTS]),
      .i_mrx_data     (col_data[NUM_PORTS]),
      .i_mrx_sb       (col_sb[NUM_PORTS]),
      .o_mrx_pop      (col_pop[NUM_PORTS]),
      .o_mrx_drop     (mrx_drop),
      .o_mrx_drop_port(mrx_drop_port),
      .o_mrx_nonempty (mrx_nonempty),
      .o_mtx_valid    (mtx_valid),
      .o_mtx_data     (mtx_data),
      .o_mtx_bytes    (mtx_bytes),
      .i_mtx_done     (mtx_done),
      .o_mtx_done_evt (mtx_done_evt),
      .o_mon_req      (mon_req),
      .o_mon_write    (mon_write),
      .o_mon_addr     (mon_addr),
      .o_mon_wdata    (mon_wdata),
      .i_mon_ack      (mon_ack),
      .i_mon_rdata    (mon_rdata),
      .i_mon_err      (mon_err)
  );

  // Error and lifetime monitor
  iw_err_mon #(
      .NUM_PORTS(NUM_PORTS)
  ) u_err_mon (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_link_up      (link_up),
      .i_port_rst     (port_in_rst),
      .i_disc_evt     (disc_evt),
      .i_flush_count  (flush_count),
      .i_strand_valid (strand_valid),
      .i_strand_count (strand_count),
      .i_mrx_drop     (mrx_drop),
      .i_mrx_drop_port(mrx_drop_port),
      .i_rx_err       (rx_err),
      .i_ecc          (ecc),
      .i_stage_single (stage_single),
      .i_stage_double (stage_double),
      .i_rd_underrun  (rd_underrun),
      .i_mrx_nonempty (mrx_nonempty),
      .i_mtx_done     (mtx_done_evt),
      .o_time         (time_now),
      .o_drain        (drain),
      .o_fatal        (fatal),
      .i_reg_req      (mon_req),
      .i_reg_write    (mon_write),
      .i_reg_addr     (mon_addr),
      .i_reg_wdata    (mon_wdata),
      .o_reg_ack      (mon_ack),
      .o_reg_rdata    (mon_rdata),
      .o_reg_err      (mon_err),
      .o_irq          (o_irq)
  );

  // Assertions
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_tx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || port_in_rst[p] || !link_up[p])
      o_tx_valid[p] && !i_tx_ready[p] |=> o_tx_valid[p] && $stable(
        o_tx_data[p]
    ) && $stable(
        o_tx_bytes[p]
    ) && $stable(
        o_tx_start[p]
    ) && $stable(
        o_tx_end[p]
    ));

    a_row_sel_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) row_valid[p] |-> $onehot(row_sel[p]));
  end
`endif

endmodule
