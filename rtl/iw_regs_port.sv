// Per-port configuration and lane counters
module iw_regs_port
  import iw_pkg::*;
  import iw_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic              i_wr_en,
    input  logic              i_rd_en,
    input  logic [WORD_W-1:0] i_word,
    input  logic [      31:0] i_wdata,
    output logic [      31:0] o_rdata,

    // Configuration
    output port_cfg_t o_port_cfg,

    // Status
    input logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,

    // Lane packet events
    input logic              i_rx_pkt,
    input logic [LANE_W-1:0] i_rx_pkt_lane,
    input logic              i_tx_pkt,
    input logic [LANE_W-1:0] i_tx_pkt_lane
);

  // Configuration
  logic       [            15:0][     VL_W-1:0] sl2vl_r;
  logic       [NUM_DATA_VLS-1:0]                vl_enable_r;
  logic       [             7:0]                high_limit_r;
  arb_entry_t [ ARB_ENTRIES-1:0]                arb_high_r;
  arb_entry_t [ ARB_ENTRIES-1:0]                arb_low_r;
  logic       [NUM_DATA_VLS-1:0][   CELL_W-1:0] reserved_r;
  logic       [NUM_DATA_VLS-1:0][   CELL_W-1:0] shared_max_r;
  logic       [      CELL_W-1:0]                mgmt_cells_r;

  // Status and counters
  logic       [NUM_DATA_VLS-1:0][ CREDIT_W-1:0] credit_r;
  logic                                         rx_pkt_r;
  logic       [      LANE_W-1:0]                rx_lane_r;
  logic                                         tx_pkt_r;
  logic       [      LANE_W-1:0]                tx_lane_r;
  logic       [   NUM_LANES-1:0][COUNTER_W-1:0] rx_count_r;
  logic       [   NUM_LANES-1:0][COUNTER_W-1:0] tx_count_r;
  logic       [   NUM_LANES-1:0]                rx_step;
  logic       [   NUM_LANES-1:0]                tx_step;

  // Read path
  localparam int READ_SL2VL_LO = 0;
  localparam int READ_SL2VL_HI = 1;
  localparam int READ_VL_ENABLE = 2;
  localparam int READ_HIGH_LIMIT = 3;
  localparam int READ_ARB_HIGH = 4;
  localparam int READ_ARB_LOW = 5;
  localparam int READ_RESERVED = 6;
  localparam int READ_SHARED_MAX = 7;
  localparam int READ_MGMT_CELLS = 8;
  localparam int READ_RX_PKTS = 9;
  localparam int READ_TX_PKTS = 10;
  localparam int READ_CREDIT = 11;
  localparam int READ_GROUPS = 12;

  logic       [ READ_GROUPS-1:0]                read_sel_nxt;
  logic       [ READ_GROUPS-1:0]                read_sel_r;
  logic       [             3:0]                read_index_nxt;
  logic       [             3:0]                read_index_r;
  logic       [            31:0]                rdata_nxt;
  logic       [            31:0]                rdata_r;

  // Write the configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl2vl_r      <= {SL2VL_RESET, SL2VL_RESET};
      vl_enable_r  <= VL_ENABLE_RESET;
      high_limit_r <= '0;
      arb_high_r   <= '0;
      for (int e = 0; e < ARB_ENTRIES; e++) begin
        arb_low_r[e].vl     <= (e < NUM_DATA_VLS) ? VL_W'(e) : '0;
        arb_low_r[e].weight <= (e < NUM_DATA_VLS) ? ARB_LOW_WEIGHT_RESET : '0;
      end
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        reserved_r[v]   <= CELL_W'(RESERVED_RESET);
        shared_max_r[v] <= CELL_W'(SHARED_MAX_RESET);
      end
      mgmt_cells_r <= CELL_W'(MGMT_CELLS_RESET);
    end else if (i_wr_en) begin
      if (i_word == word_of(OFFSET_SL2VL_LO)) begin
        sl2vl_r[7:0] <= i_wdata;
      end
      if (i_word == word_of(OFFSET_SL2VL_HI)) begin
        sl2vl_r[15:8] <= i_wdata;
      end
      if (i_word == word_of(OFFSET_VL_ENABLE)) begin
        vl_enable_r <= i_wdata[NUM_DATA_VLS-1:0];
      end
      if (i_word == word_of(OFFSET_HIGH_LIMIT)) begin
        high_limit_r <= i_wdata[7:0];
      end
      for (int e = 0; e < ARB_ENTRIES; e++) begin
        if (i_word == word_of(OFFSET_ARB_HIGH) + WORD_W'(e)) begin
          arb_high_r[e].vl     <= i_wdata[VL_W-1:0];
          arb_high_r[e].weight <= i_wdata[15:8];
        end
        if (i_word == word_of(OFFSET_ARB_LOW) + WORD_W'(e)) begin
          arb_low_r[e].vl     <= i_wdata[VL_W-1:0];
          arb_low_r[e].weight <= i_wdata[15:8];
        end
      end
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (i_word == word_of(OFFSET_RESERVED) + WORD_W'(v)) begin
          reserved_r[v] <= i_wdata[CELL_W-1:0];
        end
        if (i_word == word_of(OFFSET_SHARED_MAX) + WORD_W'(v)) begin
          shared_max_r[v] <= i_wdata[CELL_W-1:0];
        end
      end
      if (i_word == word_of(OFFSET_MGMT_CELLS)) begin
        mgmt_cells_r <= i_wdata[CELL_W-1:0];
      end
    end
  end

  assign o_port_cfg.sl2vl      = sl2vl_r;
  assign o_port_cfg.vl_enable  = vl_enable_r;
  assign o_port_cfg.arb_high   = arb_high_r;
  assign o_port_cfg.arb_low    = arb_low_r;
  assign o_port_cfg.high_limit = high_limit_r;
  assign o_port_cfg.reserved   = reserved_r;
  assign o_port_cfg.shared_max = shared_max_r;
  assign o_port_cfg.mgmt_cells = mgmt_cells_r;

  // Register the status and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= '0;
      rx_pkt_r  <= 1'b0;
      rx_lane_r <= '0;
      tx_pkt_r  <= 1'b0;
      tx_lane_r <= '0;
    end else begin
      credit_r  <= i_credit;
      rx_pkt_r  <= i_rx_pkt;
      rx_lane_r <= i_rx_pkt_lane;
      tx_pkt_r  <= i_tx_pkt;
      tx_lane_r <= i_tx_pkt_lane;
    end
  end

  // Count packets per lane
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      rx_step[l] = rx_pkt_r && (rx_lane_r == LANE_W'(l));
      tx_step[l] = tx_pkt_r && (tx_lane_r == LANE_W'(l));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_count_r <= '0;
      tx_count_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (rx_step[l]) begin
          rx_count_r[l] <= rx_count_r[l] + COUNTER_W'(1);
        end
        if (tx_step[l]) begin
          tx_count_r[l] <= tx_count_r[l] + COUNTER_W'(1);
        end
      end
    end
  end

  // Decode the word a cycle ahead of its read
  // The word holds from the decode step through the read, so the read takes a registered
  // select and the address does not fan out to every port in the cycle of the read.
  always_comb begin
    read_sel_nxt   = '0;
    read_index_nxt = '0;
    if (i_word == word_of(OFFSET_SL2VL_LO)) begin
      read_sel_nxt[READ_SL2VL_LO] = 1'b1;
    end else if (i_word == word_of(OFFSET_SL2VL_HI)) begin
      read_sel_nxt[READ_SL2VL_HI] = 1'b1;
    end else if (i_word == word_of(OFFSET_VL_ENABLE)) begin
      read_sel_nxt[READ_VL_ENABLE] = 1'b1;
    end else if (i_word == word_of(OFFSET_HIGH_LIMIT)) begin
      read_sel_nxt[READ_HIGH_LIMIT] = 1'b1;
    end else if (in_array(i_word, OFFSET_ARB_HIGH, ARB_ENTRIES)) begin
      read_sel_nxt[READ_ARB_HIGH] = 1'b1;
      read_index_nxt = 4'(i_word - word_of(OFFSET_ARB_HIGH));
    end else if (in_array(i_word, OFFSET_ARB_LOW, ARB_ENTRIES)) begin
      read_sel_nxt[READ_ARB_LOW] = 1'b1;
      read_index_nxt = 4'(i_word - word_of(OFFSET_ARB_LOW));
    end else if (in_array(i_word, OFFSET_RESERVED, NUM_DATA_VLS)) begin
      read_sel_nxt[READ_RESERVED] = 1'b1;
      read_index_nxt = 4'(i_word - word_of(OFFSET_RESERVED));
    end else if (in_array(i_word, OFFSET_SHARED_MAX, NUM_DATA_VLS)) begin
      read_sel_nxt[READ_SHARED_MAX] = 1'b1;
      read_index_nxt = 4'(i_word - word_of(OFFSET_SHARED_MAX));
    end else if (i_word == word_of(OFFSET_MGMT_CELLS)) begin
      read_sel_nxt[READ_MGMT_CELLS] = 1'b1;
    end else if (in_array(i_word, OFFSET_RX_PKTS, NUM_LANES)) begin
      read_index_nxt = 4'(i_word - word_of(OFFSET_RX_PKTS));
      read_sel_nxt[READ_RX_PKTS] = 32'(read_index_nxt) < NUM_LANES;
    end else if (in_array(i_word, OFFSET_TX_PKTS, NUM_LANES)) begin
      read_index_nxt = 4'(i_word - word_of(OFFSET_TX_PKTS));
      read_sel_nxt[READ_TX_PKTS] = 32'(read_index_nxt) < NUM_LANES;
    end else if (in_array(i_word, OFFSET_CREDIT, NUM_DATA_VLS)) begin
      read_sel_nxt[READ_CREDIT] = 1'b1;
      read_index_nxt = 4'(i_word - word_of(OFFSET_CREDIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_sel_r   <= '0;
      read_index_r <= '0;
    end else begin
      read_sel_r   <= read_sel_nxt;
      read_index_r <= read_index_nxt;
    end
  end

  // Select the addressed word
  always_comb begin
    rdata_nxt = '0;
    if (read_sel_r[READ_SL2VL_LO]) begin
      rdata_nxt = rdata_nxt | sl2vl_r[7:0];
    end
    if (read_sel_r[READ_SL2VL_HI]) begin
      rdata_nxt = rdata_nxt | sl2vl_r[15:8];
    end
    if (read_sel_r[READ_VL_ENABLE]) begin
      rdata_nxt = rdata_nxt | 32'(vl_enable_r);
    end
    if (read_sel_r[READ_HIGH_LIMIT]) begin
      rdata_nxt = rdata_nxt | 32'(high_limit_r);
    end
    if (read_sel_r[READ_ARB_HIGH]) begin
      rdata_nxt = rdata_nxt |
          {16'b0, arb_high_r[read_index_r].weight, 4'b0, arb_high_r[read_index_r].vl};
    end
    if (read_sel_r[READ_ARB_LOW]) begin
      rdata_nxt = rdata_nxt |
          {16'b0, arb_low_r[read_index_r].weight, 4'b0, arb_low_r[read_index_r].vl};
    end
    if (read_sel_r[READ_RESERVED]) begin
      rdata_nxt = rdata_nxt | 32'(reserved_r[read_index_r[2:0]]);
    end
    if (read_sel_r[READ_SHARED_MAX]) begin
      rdata_nxt = rdata_nxt | 32'(shared_max_r[read_index_r[2:0]]);
    end
    if (read_sel_r[READ_MGMT_CELLS]) begin
      rdata_nxt = rdata_nxt | 32'(mgmt_cells_r);
    end
    if (read_sel_r[READ_RX_PKTS]) begin
      rdata_nxt = rdata_nxt | rx_count_r[read_index_r];
    end
    if (read_sel_r[READ_TX_PKTS]) begin
      rdata_nxt = rdata_nxt | tx_count_r[read_index_r];
    end
    if (read_sel_r[READ_CREDIT]) begin
      rdata_nxt = rdata_nxt | 32'(credit_r[read_index_r[2:0]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_rd_en) begin
      rdata_r <= rdata_nxt;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_count_check
    property p_rx_step;
      logic [COUNTER_W-1:0] expected;
      (1'b1,
      expected = rx_count_r[l] + COUNTER_W'(rx_step[l])
      ) |=> rx_count_r[l] == expected;
    endproperty

    property p_tx_step;
      logic [COUNTER_W-1:0] expected;
      (1'b1,
      expected = tx_count_r[l] + COUNTER_W'(tx_step[l])
      ) |=> tx_count_r[l] == expected;
    endproperty

    a_rx_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) p_rx_step)
    else $error("receive count of lane %0d moved by other than its event", l);

    a_tx_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) p_tx_step)
    else $error("transmit count of lane %0d moved by other than its event", l);
  end

  a_rx_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_pkt |-> i_rx_pkt_lane < LANE_W'(NUM_LANES))
  else $error("receive packet event on lane %0d", i_rx_pkt_lane);

  a_tx_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_pkt |-> i_tx_pkt_lane < LANE_W'(NUM_LANES))
  else $error("transmit packet event on lane %0d", i_tx_pkt_lane);

  a_read_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> $past(i_rst_n) && $stable(i_word))
  else $error("read without its word in the cycle before");

  a_write_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en))
  else $error("register write and read in one cycle");
`endif

endmodule
