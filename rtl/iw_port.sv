// Per-port datapath group
module iw_port
  import iw_pkg::*;
#(
    parameter int NUM_PORTS = 32,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_port_rst,
    output logic o_port_rst,

    // Position of this port, tied by the parent
    input logic [PORT_W-1:0] i_port,

    // PCS receive
    input logic               i_rx_valid,
    input logic               i_rx_start,
    input logic               i_rx_end,
    input logic [BYTES_W-1:0] i_rx_bytes,
    input logic [ BEAT_W-1:0] i_rx_data,
    input logic               i_link_up,

    // PCS transmit
    output logic               o_tx_valid,
    output logic               o_tx_start,
    output logic               o_tx_end,
    output logic [BYTES_W-1:0] o_tx_bytes,
    output logic [ BEAT_W-1:0] o_tx_data,
    input  logic               i_tx_ready,

    // Configuration and status
    input  cfg_t                        i_cfg,
    input  port_cfg_t   [NUM_PORTS-1:0] i_port_cfg,
    input  port_cfg_t                   i_own_cfg,
    input  logic        [NUM_PORTS-1:0] i_out_up,
    input  logic        [NUM_PORTS-1:0] i_drain,
    input  logic        [   TIME_W-1:0] i_time,
    output link_state_e                 o_link_state,

    // Forwarding-table access
    input  logic                         i_ft_wr_en,
    input  logic       [FWD_INDEX_W-1:0] i_ft_wr_index,
    input  fwd_entry_t                   i_ft_wr_entry,
    input  logic                         i_ft_rd_req,
    input  logic       [FWD_INDEX_W-1:0] i_ft_rd_index,
    output logic                         o_ft_rd_ack,
    output fwd_entry_t                   o_ft_rd_entry,
    output logic                         o_ft_rd_single,
    output logic                         o_ft_rd_double,
    output logic                         o_init_done,

    // Allocator requests
    output req_t    [NUM_LANES-1:0]                       o_req,
    output logic    [NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    output logic    [NUM_LANES-1:0][SLOTS-1:0]            o_slot_live,
    input  commit_t                                       i_commit,
    input  logic    [  NUM_PORTS:0]                       i_out_avail,

    // Allocator charges and output state
    input  charge_t                                  i_charge,
    input  charge_t                                  i_refund,
    output logic    [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_credit,
    output logic    [      REPLAY_W:0]               o_replay_room,
    output logic                                     o_out_ready,

    // Allocator starts
    input start_t i_start,

    // Crossbar row
    output logic                   o_xb_valid,
    output logic     [ BEAT_W-1:0] o_xb_data,
    output beat_sb_t               o_xb_sb,
    output logic     [NUM_PORTS:0] o_xb_sel,

    // Staging column
    input  logic                  i_st_valid,
    input  logic     [BEAT_W-1:0] i_st_data,
    input  beat_sb_t              i_st_sb,
    output logic                  o_st_pop,

    // Management transmit
    input  logic                   i_mtx_valid,
    input  logic [1:0][BEAT_W-1:0] i_mtx_data,
    input  logic [8:0]             i_mtx_bytes,
    output logic                   o_mtx_done,

    // Events
    output logic     [     NUM_DISC-1:0] o_disc_evt,
    output logic     [FLUSH_COUNT_W-1:0] o_flush_count,
    output rx_err_t                      o_rx_err,
    output ecc_evt_t                     o_ecc,
    output logic                         o_rx_pkt,
    output logic     [       LANE_W-1:0] o_rx_pkt_lane,
    output logic                         o_tx_pkt,
    output logic     [       LANE_W-1:0] o_tx_pkt_lane,
    output logic                         o_strand_valid,
    output logic     [         CELL_W:0] o_strand_count,
    output logic                         o_underrun
);

  // Receive link to buffer and lookup
  logic                                          wr_valid;
  logic                                          wr_start;
  logic                                          wr_last;
  logic        [      BYTES_W-1:0]               wr_bytes;
  logic        [       BEAT_W-1:0]               wr_data;
  logic        [  CELL_CODE_W-1:0]               wr_code;
  logic        [       LANE_W-1:0]               wr_lane;
  logic        [PKT_CREDITS_W-1:0]               wr_credits;
  logic        [    RX_IDLE_W-1:0]               wr_idle;
  logic                                          wr_refused;
  logic                                          hdr_valid;
  hdr_t                                          hdr;
  logic                                          vrd_valid;
  verdict_e                                      vrd;
  logic                                          vrd_rewind;
  logic        [ NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_rcvd;

  // Receive link to transmit link
  logic                                          ctl_valid;
  ctl_t                                          ctl;
  logic        [        LSN_W-1:0]               ack_lsn;
  logic                                          nak_req;
  logic        [        LSN_W-1:0]               nak_lsn;
  link_state_e                                   link_state;
  logic                                          link_restart;
  logic                                          link_confirm;
  logic                                          link_active_nxt;

  // Lookup and table
  logic                                          tbl_rd_en;
  logic        [    FWD_ROW_W-1:0]               tbl_rd_row;
  fwd_entry_t  [    FWD_BANKS-1:0]               tbl_entry;
  logic        [    FWD_BANKS-1:0]               tbl_single;
  logic        [    FWD_BANKS-1:0]               tbl_double;
  logic                                          lkp_valid;
  lkp_t                                          lkp;
  logic                                          tbl_ecc_single;
  logic                                          tbl_ecc_double;

  // Buffer to window
  logic        [    NUM_LANES-1:0]               q_valid;
  desc_t       [    NUM_LANES-1:0]               q_desc;
  logic        [    NUM_LANES-1:0]               q_pop;
  logic                                          free_valid;
  logic        [       CELL_W-1:0]               free_head;
  logic        [ NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit;
  logic                                          slow_valid;
  logic        [       CELL_W-1:0]               slow_head;

  // Unit events
  logic        [     NUM_DISC-1:0]               rx_disc;
  logic        [     NUM_DISC-1:0]               lkp_disc;
  logic        [     NUM_DISC-1:0]               buf_disc;
  logic        [     NUM_DISC-1:0]               win_disc;
  ecc_evt_t                                      buf_ecc;
  ecc_evt_t                                      tx_ecc;
  rx_err_t                                       rx_err;
  logic                                          tx_ctl_bad;
  logic                                          buf_init_done;
  logic                                          tbl_init_done;

  // Register the port reset beside the port, in copies
  // The allocator and the error monitor take the first copy, so every unit of the
  // port and the allocator see the reset in the same cycle. The copies split the
  // fan-out of the reset, and must not be merged. Each unit takes one, and the
  // window's requests, live flags and discard outputs take one a lane and one for
  // the discards, because they leave the window one gate after the reset.
  localparam int RST_RX = 0;
  localparam int RST_LOOKUP = 1;
  localparam int RST_BUF = 2;
  localparam int RST_WINDOW = 3;
  localparam int RST_TX = 4;
  localparam int RST_FREE = 5;
  localparam int RST_OFFER = 6;
  localparam int NUM_RST_COPIES = RST_OFFER + NUM_LANES;

  (* keep *) logic [NUM_RST_COPIES-1:0] port_rst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rst_r <= '0;
    end else begin
      port_rst_r <= {NUM_RST_COPIES{i_port_rst}};
    end
  end

  assign o_port_rst = port_rst_r[RST_RX];

  // Receive link layer
  iw_rx_link #(
      .RETRY_EN(RETRY_EN)
  ) u_rx_link (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (port_rst_r[RST_RX]),
      .i_link_up        (i_link_up),
      .i_port           (i_port),
      .i_rx_valid       (i_rx_valid),
      .i_rx_start       (i_rx_start),
      .i_rx_end         (i_rx_end),
      .i_rx_bytes       (i_rx_bytes),
      .i_rx_data        (i_rx_data),
      .i_cfg            (i_cfg),
      .i_link_state     (link_state),
      .i_link_confirm   (link_confirm),
      .i_link_active_nxt(link_active_nxt),
      .i_link_restart   (link_restart),
      .o_wr_valid       (wr_valid),
      .o_wr_start       (wr_start),
      .o_wr_last        (wr_last),
      .o_wr_bytes       (wr_bytes),
      .o_wr_data        (wr_data),
      .o_wr_code        (wr_code),
      .o_wr_lane        (wr_lane),
      .o_wr_credits     (wr_credits),
      .o_wr_idle        (wr_idle),
      .i_wr_refused     (wr_refused),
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
      .o_disc_evt       (rx_disc),
      .o_rx_pkt         (o_rx_pkt),
      .o_rx_pkt_lane    (o_rx_pkt_lane)
  );

  // Lookup
  iw_lookup #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_lookup (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_rst  (port_rst_r[RST_LOOKUP]),
      .i_port      (i_port),
      .i_hdr_valid (hdr_valid),
      .i_hdr       (hdr),
      .i_cfg       (i_cfg),
      .i_port_cfg  (i_port_cfg),
      .i_out_up    (i_out_up),
      .o_tbl_rd_en (tbl_rd_en),
      .o_tbl_rd_row(tbl_rd_row),
      .i_tbl_entry (tbl_entry),
      .i_tbl_single(tbl_single),
      .i_tbl_double(tbl_double),
      .o_lkp_valid (lkp_valid),
      .o_lkp       (lkp),
      .o_disc_evt  (lkp_disc)
  );

  // Forwarding-table copy
  iw_fwd_table u_fwd_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_en        (tbl_rd_en),
      .i_rd_row       (tbl_rd_row),
      .o_rd_entry     (tbl_entry),
      .o_rd_single    (tbl_single),
      .o_rd_double    (tbl_double),
      .i_wr_en        (i_ft_wr_en),
      .i_wr_index     (i_ft_wr_index),
      .i_wr_entry     (i_ft_wr_entry),
      .i_cpu_rd_req   (i_ft_rd_req),
      .i_cpu_rd_index (i_ft_rd_index),
      .o_cpu_rd_ack   (o_ft_rd_ack),
      .o_cpu_rd_entry (o_ft_rd_entry),
      .o_cpu_rd_single(o_ft_rd_single),
      .o_cpu_rd_double(o_ft_rd_double),
      .o_init_done    (tbl_init_done),
      .o_ecc_single   (tbl_ecc_single),
      .o_ecc_double   (tbl_ecc_double)
  );

  // Input buffer
  logic              bad_valid;
  logic              bad_seq;
  logic [CELL_W-1:0] bad_head;

  iw_ibuf #(
      .NUM_PORTS(NUM_PORTS),
      .RETRY_EN (RETRY_EN)
  ) u_ibuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_rst    (port_rst_r[RST_BUF]),
      .i_port        (i_port),
      .i_port_cfg    (i_own_cfg),
      .i_time        (i_time),
      .i_wr_valid    (wr_valid),
      .i_wr_start    (wr_start),
      .i_wr_last     (wr_last),
      .i_wr_bytes    (wr_bytes),
      .i_wr_code     (wr_code),
      .i_wr_lane     (wr_lane),
      .i_wr_credits  (wr_credits),
      .i_wr_idle     (wr_idle),
      .i_link_restart(link_restart),
      .o_wr_refused  (wr_refused),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_vrd_rewind  (vrd_rewind),
      .i_blocks_rcvd (blocks_rcvd),
      .i_lkp_valid   (lkp_valid),
      .i_lkp         (lkp),
      .o_limit       (limit),
      .o_q_valid     (q_valid),
      .o_q_desc      (q_desc),
      .i_q_pop       (q_pop),
      .o_bad_valid   (bad_valid),
      .o_bad_seq     (bad_seq),
      .o_bad_head    (bad_head),
      .i_free_valid  (free_valid),
      .i_free_head   (free_head),
      .i_start       (i_start),
      .o_xb_valid    (o_xb_valid),
      .o_xb_data     (o_xb_data),
      .o_xb_sb       (o_xb_sb),
      .o_xb_sel      (o_xb_sel),
      .o_slow_valid  (slow_valid),
      .o_slow_head   (slow_head),
      .o_underrun    (o_underrun),
      .o_disc_evt    (buf_disc),
      .o_ecc         (buf_ecc),
      .o_init_done   (buf_init_done),
      .i_drain       (i_drain),
      .o_strand_valid(o_strand_valid),
      .o_strand_count(o_strand_count)
  );

  // Ordering window
  iw_order_window #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_order_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_rst  (port_rst_r[RST_WINDOW]),
      .i_offer_rst (port_rst_r[RST_OFFER+:NUM_LANES]),
      .i_free_rst  (port_rst_r[RST_FREE]),
      .i_port      (i_port),
      .i_cfg       (i_cfg),
      .i_time      (i_time),
      .i_q_valid   (q_valid),
      .i_q_desc    (q_desc),
      .o_q_pop     (q_pop),
      .i_slow_valid(slow_valid),
      .i_slow_head (slow_head),
      .i_bad_valid (bad_valid),
      .i_bad_seq   (bad_seq),
      .i_bad_head  (bad_head),
      .o_req       (o_req),
      .o_slot_gen  (o_slot_gen),
      .o_slot_live (o_slot_live),
      .i_commit    (i_commit),
      .i_out_avail (i_out_avail),
      .i_drain     (i_drain),
      .o_free_valid(free_valid),
      .o_free_head (free_head),
      .o_disc_evt  (win_disc)
  );

  // Transmit link layer
  iw_tx_link #(
      .RETRY_EN(RETRY_EN)
  ) u_tx_link (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port           (i_port),
      .i_port_rst       (port_rst_r[RST_TX]),
      .i_link_up        (i_link_up),
      .i_cfg            (i_cfg),
      .i_st_valid       (i_st_valid),
      .i_st_data        (i_st_data),
      .i_st_sb          (i_st_sb),
      .o_st_pop         (o_st_pop),
      .o_tx_valid       (o_tx_valid),
      .o_tx_start       (o_tx_start),
      .o_tx_end         (o_tx_end),
      .o_tx_bytes       (o_tx_bytes),
      .o_tx_data        (o_tx_data),
      .i_tx_ready       (i_tx_ready),
      .i_ctl_valid      (ctl_valid),
      .i_ctl            (ctl),
      .i_ack_lsn        (ack_lsn),
      .i_nak_req        (nak_req),
      .i_nak_lsn        (nak_lsn),
      .i_limit          (limit),
      .i_charge         (i_charge),
      .i_refund         (i_refund),
      .o_credit         (o_credit),
      .o_replay_room    (o_replay_room),
      .o_ready          (o_out_ready),
      .o_link_state     (link_state),
      .o_link_confirm   (link_confirm),
      .o_link_active_nxt(link_active_nxt),
      .o_link_restart   (link_restart),
      .i_mtx_valid      (i_mtx_valid),
      .i_mtx_data       (i_mtx_data),
      .i_mtx_bytes      (i_mtx_bytes),
      .o_mtx_done       (o_mtx_done),
      .o_flush_count    (o_flush_count),
      .o_ecc            (tx_ecc),
      .o_ctl_bad        (tx_ctl_bad),
      .o_tx_pkt         (o_tx_pkt),
      .o_tx_pkt_lane    (o_tx_pkt_lane)
  );

  // Pass the window's and the buffer's DISC_SEQ in a cycle that the receive link leaves free
  // All three units count DISC_SEQ, and the counter takes one event of a reason a cycle. The
  // receive link can count one in many cycles in a row, so the others' events wait in a count.
  // The buffer counts only in cycles without a window discard, so the two never meet.
  localparam int SEQ_OWED_W = CELL_W + 1;

  logic [SEQ_OWED_W-1:0] seq_owed_r;
  logic                  seq_in;
  logic                  seq_pass;
  logic [  NUM_DISC-1:0] win_other;
  logic [  NUM_DISC-1:0] buf_other;

  assign seq_in   = win_disc[DISC_SEQ] || buf_disc[DISC_SEQ];
  assign seq_pass = !rx_disc[DISC_SEQ] && (seq_in || (seq_owed_r != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_owed_r <= '0;
    end else begin
      seq_owed_r <= seq_owed_r + SEQ_OWED_W'(seq_in) - SEQ_OWED_W'(seq_pass);
    end
  end

  always_comb begin
    win_other           = win_disc;
    win_other[DISC_SEQ] = seq_pass;
    buf_other           = buf_disc;
    buf_other[DISC_SEQ] = 1'b0;
  end

  // Merge unit events; each other reason has one source unit at a time
  assign o_disc_evt = rx_disc | lkp_disc | buf_other | win_other;

  // Count ACK or NAK outside the window with bad control beats
  // The transmit link flags a good beat in the cycle the receive link hands
  // it over, so the two never flag one cycle.
  always_comb begin
    o_rx_err         = rx_err;
    o_rx_err.ctl_bad = rx_err.ctl_bad | tx_ctl_bad;
  end

  always_comb begin
    o_ecc = buf_ecc | tx_ecc;
    o_ecc.table_single = o_ecc.table_single | tbl_ecc_single;
    o_ecc.table_double = o_ecc.table_double | tbl_ecc_double;
  end

  assign o_link_state = link_state;
  assign o_init_done  = buf_init_done & tbl_init_done;

  // The buffer takes the beat with its check bits, and the data goes no further
  logic unused_wr_data;
  assign unused_wr_data = ^wr_data;

  // Assertions
`ifndef SYNTHESIS
  a_ctl_bad_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rx_err.ctl_bad && tx_ctl_bad));

  a_disc_sources_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rx_disc & (lkp_disc | buf_other | win_other))
     | (lkp_disc & (buf_disc | win_disc))
     | (buf_disc & win_disc)) == '0);

  a_seq_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&seq_owed_r))
  else $error("port %0d: DISC_SEQ events of the window overflow their count", i_port);
`endif

endmodule
