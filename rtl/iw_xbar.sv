// Crossbar and output staging
module iw_xbar
  import iw_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rows, registered by the read engines
    input logic     [NUM_PORTS-1:0]              i_row_valid,
    input logic     [NUM_PORTS-1:0][ BEAT_W-1:0] i_row_data,
    input beat_sb_t [NUM_PORTS-1:0]              i_row_sb,
    input logic     [NUM_PORTS-1:0][NUM_PORTS:0] i_row_sel,

    // Staging FIFO heads, one per column
    output logic     [NUM_PORTS:0]             o_col_valid,
    output logic     [NUM_PORTS:0][BEAT_W-1:0] o_col_data,
    output beat_sb_t [NUM_PORTS:0]             o_col_sb,
    input  logic     [NUM_PORTS:0]             i_col_pop,

    // Staging occupancy and ECC events
    output logic [NUM_PORTS:0][STAGE_W-1:0] o_stage_occ,
    output logic [NUM_PORTS:0]              o_ecc_single,
    output logic [NUM_PORTS:0]              o_ecc_double
);

  localparam int NUM_COLS = NUM_PORTS + 1;
  localparam int GROUP = 8;
  localparam int NUM_GROUPS = (NUM_PORTS + GROUP - 1) / GROUP;
  localparam int SB_W = $bits(beat_sb_t);
  localparam int LANE_BITS = BEAT_W + SB_W;

  typedef logic [LANE_BITS-1:0] lane_t;

  // The pipeline has one stage of groups and one of columns ahead of the staging write
  if (XBAR_LAT != 3) begin : g_latency_check
    $error("iw_xbar builds a pipeline of 3 cycles, not XBAR_LAT %0d", XBAR_LAT);
  end

  // Qualify the selects
  logic  [ NUM_COLS-1:0][NUM_PORTS-1:0] col_rows;
  lane_t [NUM_PORTS-1:0]                row_lane;

  always_comb begin
    for (int r = 0; r < NUM_PORTS; r++) begin
      row_lane[r] = {i_row_sb[r], i_row_data[r]};
      for (int c = 0; c < NUM_COLS; c++) begin
        col_rows[c][r] = i_row_valid[r] && i_row_sel[r][c];
      end
    end
  end

  // Gather each group of rows
  logic  [NUM_COLS-1:0][NUM_GROUPS-1:0] group_valid_nxt;
  lane_t [NUM_COLS-1:0][NUM_GROUPS-1:0] group_lane_nxt;
  logic  [NUM_COLS-1:0][NUM_GROUPS-1:0] group_valid_r;
  lane_t [NUM_COLS-1:0][NUM_GROUPS-1:0] group_lane_r;

  always_comb begin
    for (int c = 0; c < NUM_COLS; c++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_valid_nxt[c][g] = 1'b0;
        group_lane_nxt[c][g]  = '0;
        for (int r = g * GROUP; r < (g + 1) * GROUP && r < NUM_PORTS; r++) begin
          group_valid_nxt[c][g] = group_valid_nxt[c][g] | col_rows[c][r];
          group_lane_nxt[c][g] = group_lane_nxt[c][g] | (row_lane[r] & {LANE_BITS{col_rows[c][r]}});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= '0;
    end else begin
      group_valid_r <= group_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    group_lane_r <= group_lane_nxt;
  end

  // Gather the groups of each column
  logic  [NUM_COLS-1:0] col_valid_nxt;
  lane_t [NUM_COLS-1:0] col_lane_nxt;
  logic  [NUM_COLS-1:0] col_valid_r;
  lane_t [NUM_COLS-1:0] col_lane_r;

  always_comb begin
    for (int c = 0; c < NUM_COLS; c++) begin
      col_valid_nxt[c] = |group_valid_r[c];
      col_lane_nxt[c]  = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        col_lane_nxt[c] = col_lane_nxt[c] | (group_lane_r[c][g] & {LANE_BITS{group_valid_r[c][g]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_valid_r <= '0;
    end else begin
      col_valid_r <= col_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    col_lane_r <= col_lane_nxt;
  end

  // Staging FIFOs
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    iw_stage #(
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (col_valid_r[c]),
        .i_data      (col_lane_r[c][BEAT_W-1:0]),
        .i_sb        (beat_sb_t'(col_lane_r[c][LANE_BITS-1:BEAT_W])),
        .o_valid     (o_col_valid[c]),
        .o_data      (o_col_data[c]),
        .o_sb        (o_col_sb[c]),
        .i_pop       (i_col_pop[c]),
        .o_occ       (o_stage_occ[c]),
        .o_ecc_single(o_ecc_single[c]),
        .o_ecc_double(o_ecc_double[c])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col_check
    a_one_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(col_rows[c]))
    else $error("column %0d selected by rows %b", c, col_rows[c]);
  end

  for (genvar r = 0; r < NUM_PORTS; r++) begin : g_row_check
    a_one_column :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid[r] |-> $onehot(
        i_row_sel[r]
    ))
    else $error("row %0d valid with select %b", r, i_row_sel[r]);
  end
`endif

endmodule
