// Forwarding lookup
module iw_lookup
  import iw_pkg::*;
#(
    parameter int NUM_PORTS   = 32,
    parameter bit ADAPTIVE_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    // Position of this port, for the checks
    input logic [PORT_W-1:0] i_port,

    // Header from the receive link
    input logic i_hdr_valid,
    input hdr_t i_hdr,

    // Configuration and output state
    input cfg_t                      i_cfg,
    input port_cfg_t [NUM_PORTS-1:0] i_port_cfg,
    input logic      [NUM_PORTS-1:0] i_out_up,

    // Table read
    output logic                       o_tbl_rd_en,
    output logic       [FWD_ROW_W-1:0] o_tbl_rd_row,
    input  fwd_entry_t [FWD_BANKS-1:0] i_tbl_entry,
    input  logic       [FWD_BANKS-1:0] i_tbl_single,
    input  logic       [FWD_BANKS-1:0] i_tbl_double,

    // Result
    output logic                o_lkp_valid,
    output lkp_t                o_lkp,
    output logic [NUM_DISC-1:0] o_disc_evt
);

  localparam int TABLE_BANK_W = $clog2(FWD_BANKS);
  localparam int PORT_SLOTS = 2 ** PORT_W;
  localparam logic [PORT_W-1:0] LOCAL_PORT = PORT_W'(NUM_PORTS);
  localparam logic [1:0] A_MAX = 2'd2;

  // Check the fixed timing
  // The table row is read from stage 1 and its data meets stage 3.
  if (LKP_LAT != 6 || FWD_RD_LAT != 2) begin : g_latency_check
    $error("iw_lookup is built for LKP_LAT 6 and FWD_RD_LAT 2");
  end

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("iw_lookup needs NUM_PORTS of 2 to %0d, not %0d", MAX_PORTS, NUM_PORTS);
  end

  // Stage 1: header
  logic                                    s1_valid_r;
  logic       [     LID_W-1:0]             s1_dlid_r;
  logic       [      SL_W-1:0]             s1_sl_r;
  logic                                    s1_mgmt_r;
  logic       [           1:0]             s1_abits_r;
  logic       [           1:0]             abits;

  // Stage 1 decode
  logic       [           1:0]             low_mask;
  logic                                    own_entry;
  logic                                    in_range;
  logic       [ FWD_BANKS-1:0]             read_used;
  logic       [ FWD_BANKS-1:0][TABLE_BANK_W-1:0] read_bank;

  // Stage 2: entry layout
  logic                                    s2_valid_r;
  logic                                    s2_mgmt_r;
  logic       [      SL_W-1:0]             s2_sl_r;
  logic                                    s2_no_route_r;
  logic                                    s2_adaptive_r;
  logic       [     LID_W-1:0]             s2_block_r;
  logic       [ FWD_BANKS-1:0]             s2_used_r;
  logic       [ FWD_BANKS-1:0][TABLE_BANK_W-1:0] s2_bank_r;

  // Stage 2 output state for this SL
  logic       [ NUM_PORTS-1:0][  VL_W-1:0] map_vl;
  logic       [ NUM_PORTS-1:0]             map_ok;

  // Stage 3: output state meets the table data
  logic                                    s3_valid_r;
  logic                                    s3_mgmt_r;
  logic                                    s3_no_route_r;
  logic                                    s3_adaptive_r;
  logic       [     LID_W-1:0]             s3_block_r;
  logic       [ FWD_BANKS-1:0]             s3_used_r;
  logic       [ FWD_BANKS-1:0][TABLE_BANK_W-1:0] s3_bank_r;
  logic       [ NUM_PORTS-1:0][  VL_W-1:0] s3_vl_r;
  logic       [ NUM_PORTS-1:0]             s3_vl_ok_r;
  logic       [ NUM_PORTS-1:0]             s3_up_r;

  // Stage 3 candidate checks
  logic       [PORT_SLOTS-1:0][  VL_W-1:0] port_vl;
  logic       [PORT_SLOTS-1:0]             port_vl_ok;
  logic       [PORT_SLOTS-1:0]             port_up;
  fwd_entry_t [  NUM_CAND-1:0]             entry;
  cand_t      [  NUM_CAND-1:0]             cand;
  disc_e      [  NUM_CAND-1:0]             cand_disc;
  logic                                    corrected;

  // Stage 4: candidates
  logic                                    s4_valid_r;
  logic                                    s4_no_route_r;
  logic                                    s4_adaptive_r;
  logic       [     LID_W-1:0]             s4_block_r;
  cand_t      [  NUM_CAND-1:0]             s4_cand_r;
  disc_e                                   s4_first_disc_r;
  logic                                    s4_corrected_r;

  // Stage 5: result
  logic                                    s5_valid_r;
  lkp_t                                    s5_lkp_r;
  lkp_t                                    result;

  // Fields the lookup does not use
  logic                                    unused_inputs;

  // Stage 6: outputs
  logic                                    s6_valid_r;
  lkp_t                                    s6_lkp_r;
  logic       [  NUM_DISC-1:0]             s6_disc_evt_r;

  // Mark the header fields, settings and later candidate reasons left unread
  assign unused_inputs = ^{i_hdr, i_cfg, cand_disc};

  // Take A from the configuration, 3 as 2
  always_comb begin
    abits = '0;
    if (ADAPTIVE_EN) begin
      abits = (i_cfg.adaptive_bits > A_MAX) ? A_MAX : i_cfg.adaptive_bits;
    end
  end

  // Register the header
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_hdr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) begin
      s1_dlid_r  <= i_hdr.dlid;
      s1_sl_r    <= i_hdr.sl;
      s1_mgmt_r  <= (i_hdr.vl == MGMT_VL);
      s1_abits_r <= abits;
    end
  end

  // Read the row of the aligned block
  assign in_range     = (s1_dlid_r[LID_W-1:FWD_INDEX_W] == '0);
  assign o_tbl_rd_en  = s1_valid_r && in_range;
  assign o_tbl_rd_row = s1_dlid_r[FWD_INDEX_W-1:TABLE_BANK_W];

  // Choose own entry or the whole block
  assign low_mask     = 2'((3'b001 << s1_abits_r) - 3'b001);
  assign own_entry    = s1_mgmt_r || ((s1_dlid_r[1:0] & low_mask) == 2'b00);

  always_comb begin
    for (int k = 0; k < FWD_BANKS; k++) begin
      if (own_entry) begin
        read_used[k] = (k == 0);
        read_bank[k] = s1_dlid_r[TABLE_BANK_W-1:0];
      end else begin
        read_used[k] = ((TABLE_BANK_W'(k) & low_mask) == TABLE_BANK_W'(k));
        read_bank[k] = (s1_dlid_r[TABLE_BANK_W-1:0] & ~low_mask) | TABLE_BANK_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_mgmt_r     <= s1_mgmt_r;
      s2_sl_r       <= s1_sl_r;
      s2_no_route_r <= !in_range;
      s2_adaptive_r <= !own_entry && in_range;
      s2_block_r    <= s1_dlid_r & ~LID_W'(low_mask);
      s2_used_r     <= read_used;
      s2_bank_r     <= read_bank;
    end
  end

  // Map the SL on every output
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      map_vl[p] = i_port_cfg[p].sl2vl[s2_sl_r];
      map_ok[p] = !map_vl[p][VL_W-1] && i_port_cfg[p].vl_enable[map_vl[p][VL_W-2:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_mgmt_r     <= s2_mgmt_r;
      s3_no_route_r <= s2_no_route_r;
      s3_adaptive_r <= s2_adaptive_r;
      s3_block_r    <= s2_block_r;
      s3_used_r     <= s2_used_r;
      s3_bank_r     <= s2_bank_r;
      s3_vl_r       <= map_vl;
      s3_vl_ok_r    <= map_ok;
      s3_up_r       <= i_out_up;
    end
  end

  // Widen the output state to every port number an entry can hold
  always_comb begin
    port_vl    = '0;
    port_vl_ok = '0;
    port_up    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_vl[p]    = s3_vl_r[p];
      port_vl_ok[p] = s3_vl_ok_r[p];
      port_up[p]    = s3_up_r[p];
    end
  end

  // Check every candidate against its entry and output
  always_comb begin
    corrected = 1'b0;
    for (int k = 0; k < NUM_CAND; k++) begin
      entry[k]     = i_tbl_entry[s3_bank_r[k]];
      cand[k]      = '0;
      cand_disc[k] = DISC_NONE;
      if (s3_used_r[k]) begin
        corrected = corrected || i_tbl_single[s3_bank_r[k]];
        if (i_tbl_double[s3_bank_r[k]] || !entry[k].valid || entry[k].port > LOCAL_PORT) begin
          cand_disc[k] = DISC_INVALID;
        end else if (entry[k].port == LOCAL_PORT) begin
          if (s3_mgmt_r) begin
            cand[k] = '{valid: 1'b1, port: entry[k].port, vl: MGMT_VL};
          end else begin
            cand_disc[k] = DISC_LOCAL_DATA;
          end
        end else if (!port_up[entry[k].port]) begin
          cand_disc[k] = DISC_DOWN;
        end else if (s3_mgmt_r) begin
          cand[k] = '{valid: 1'b1, port: entry[k].port, vl: MGMT_VL};
        end else if (!port_vl_ok[entry[k].port]) begin
          cand_disc[k] = DISC_DOWN;
        end else begin
          cand[k] = '{valid: 1'b1, port: entry[k].port, vl: port_vl[entry[k].port]};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_no_route_r   <= s3_no_route_r;
      s4_adaptive_r   <= s3_adaptive_r;
      s4_block_r      <= s3_block_r;
      s4_cand_r       <= s3_no_route_r ? '0 : cand;
      s4_first_disc_r <= cand_disc[0];
      s4_corrected_r  <= !s3_no_route_r && corrected;
    end
  end

  // Give the reason of the first candidate when none is left
  always_comb begin
    result.cand      = s4_cand_r;
    result.adaptive  = s4_adaptive_r;
    result.block     = s4_block_r;
    result.corrected = s4_corrected_r;
    result.disc      = DISC_NONE;
    if (s4_no_route_r) begin
      result.disc = DISC_NO_ROUTE;
    end else if (s4_cand_r[0].valid == 1'b0 && s4_cand_r[1].valid == 1'b0 &&
                 s4_cand_r[2].valid == 1'b0 && s4_cand_r[3].valid == 1'b0) begin
      result.disc = s4_first_disc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_lkp_r <= result;
    end
  end

  // Register the outputs and the discard event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      s6_valid_r    <= 1'b0;
      s6_lkp_r      <= '0;
      s6_disc_evt_r <= '0;
    end else begin
      s6_valid_r    <= s5_valid_r;
      s6_lkp_r      <= s5_lkp_r;
      s6_disc_evt_r <= '0;
      if (s5_valid_r && s5_lkp_r.disc != DISC_NONE) begin
        s6_disc_evt_r[s5_lkp_r.disc] <= 1'b1;
      end
    end
  end

  // Offer nothing in the first cycle of a port reset
  assign o_lkp_valid = s6_valid_r && !i_port_rst;
  assign o_lkp       = s6_lkp_r;
  assign o_disc_evt  = i_port_rst ? '0 : s6_disc_evt_r;

  // Assertions
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_hdr_valid |-> ##LKP_LAT o_lkp_valid)
  else $error("port %0d: lookup result missing LKP_LAT cycles after its header", i_port);

  a_no_extra_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) o_lkp_valid |-> $past(
      i_hdr_valid, LKP_LAT
  ))
  else $error("port %0d: lookup result without a header", i_port);

  a_disc_matches_cands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      o_lkp_valid |-> ((o_lkp.disc == DISC_NONE) ==
                       (o_lkp.cand[0].valid || o_lkp.cand[1].valid ||
                        o_lkp.cand[2].valid || o_lkp.cand[3].valid)))
  else $error("port %0d: discard reason disagrees with the candidates", i_port);

  a_disc_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      o_disc_evt != '0 |-> $onehot(
      o_disc_evt
  ) && o_lkp_valid && o_lkp.disc != DISC_NONE)
  else $error("port %0d: discard event without a discarded result", i_port);

  a_lookup_reasons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      o_lkp_valid |-> o_lkp.disc inside {DISC_NONE, DISC_NO_ROUTE, DISC_INVALID, DISC_DOWN,
                                         DISC_LOCAL_DATA})
  else $error("port %0d: lookup raised a reason it does not own", i_port);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      o_tbl_rd_en |-> s1_dlid_r < LID_W'(FWD_ENTRIES))
  else $error("port %0d: table read for a DLID without a route", i_port);

  for (genvar k = 0; k < NUM_CAND; k++) begin : g_cand_check
    a_cand_vl :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        o_lkp_valid && o_lkp.cand[k].valid |->
        (o_lkp.cand[k].vl == MGMT_VL) || (o_lkp.cand[k].vl < VL_W'(NUM_DATA_VLS)))
    else $error("port %0d: candidate %0d with an unmapped VL", i_port, k);

    a_cand_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        o_lkp_valid && o_lkp.cand[k].valid |-> o_lkp.cand[k].port <= LOCAL_PORT)
    else $error("port %0d: candidate %0d names a port that does not exist", i_port, k);

    if (!ADAPTIVE_EN && k > 0) begin : g_single
      a_one_cand :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
          o_lkp_valid |-> !o_lkp.cand[k].valid && !o_lkp.adaptive)
      else $error("port %0d: adaptive candidate in a build without adaptive routing", i_port);
    end
  end

endmodule
