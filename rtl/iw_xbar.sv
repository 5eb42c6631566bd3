// Crossbar and output staging
module iw_xbar
  import iw_pkg::*;
#(
    parameter int NUM_PORTS   = 32,
    parameter int STAGE_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rows, one per input
    input logic     [NUM_PORTS-1:0]             i_row_valid,
    input logic     [NUM_PORTS-1:0][BEAT_W-1:0] i_row_data,
    input beat_sb_t [NUM_PORTS-1:0]             i_row_sb,
    input logic     [NUM_PORTS-1:0][PORT_W-1:0] i_row_dest,

    // Columns whose output is being flushed
    input logic [NUM_PORTS:0] i_col_flush,

    // Room in each column for a beat issued in this cycle
    output logic [NUM_PORTS:0] o_col_ready,

    // Inputs whose packet a flushed column discarded
    output logic [NUM_PORTS-1:0] o_discard,

    // Staging FIFO heads, one per column
    output logic     [NUM_PORTS:0]             o_col_valid,
    output logic     [NUM_PORTS:0][BEAT_W-1:0] o_col_data,
    output beat_sb_t [NUM_PORTS:0]             o_col_sb,
    input  logic     [NUM_PORTS:0]             i_col_pop
);

  localparam int NUM_COLS = NUM_PORTS + 1;
  localparam int GROUP = 8;
  localparam int NUM_GROUPS = (NUM_PORTS + GROUP - 1) / GROUP;
  localparam int BEAT_SB_W = $bits(beat_sb_t);
  localparam int LANE_BITS = BEAT_W + BEAT_SB_W;
  localparam int OCC_W = $clog2(STAGE_DEPTH + 1);

  typedef logic [LANE_BITS-1:0] lane_t;

  // Row register
  logic  [NUM_PORTS-1:0]                row_valid_r;
  lane_t [NUM_PORTS-1:0]                row_bits_r;
  logic  [ NUM_COLS-1:0][NUM_PORTS-1:0] row_sel_r;
  logic  [ NUM_COLS-1:0]                row_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
      row_sel_r   <= '0;
      row_flush_r <= '0;
    end else begin
      row_valid_r <= i_row_valid;
      row_flush_r <= i_col_flush;
      for (int c = 0; c < NUM_COLS; c++) begin
        for (int r = 0; r < NUM_PORTS; r++) begin
          row_sel_r[c][r] <= i_row_valid[r] && (i_row_dest[r] == PORT_W'(c));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_PORTS; r++) begin
      if (i_row_valid[r]) begin
        row_bits_r[r] <= {i_row_sb[r], i_row_data[r]};
      end
    end
  end

  // Group mux stage, AND-OR over one-hot selects
  logic  [NUM_COLS-1:0][NUM_GROUPS-1:0] group_valid_nxt;
  lane_t [NUM_COLS-1:0][NUM_GROUPS-1:0] group_bits_nxt;
  logic  [NUM_COLS-1:0][NUM_GROUPS-1:0] group_valid_r;
  lane_t [NUM_COLS-1:0][NUM_GROUPS-1:0] group_bits_r;
  logic  [NUM_COLS-1:0]                 group_flush_r;

  always_comb begin
    for (int c = 0; c < NUM_COLS; c++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_valid_nxt[c][g] = 1'b0;
        group_bits_nxt[c][g]  = '0;
        for (int r = g * GROUP; r < (g + 1) * GROUP && r < NUM_PORTS; r++) begin
          group_valid_nxt[c][g] = group_valid_nxt[c][g] | row_sel_r[c][r];
          group_bits_nxt[c][g]  = group_bits_nxt[c][g] | (row_bits_r[r] & {LANE_BITS{row_sel_r[c][r]}});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= '0;
      group_flush_r <= '0;
    end else begin
      group_valid_r <= group_valid_nxt;
      group_flush_r <= row_flush_r;
    end
  end

  always_ff @(posedge i_clk) begin
    group_bits_r <= group_bits_nxt;
  end

  // Final mux into each staging FIFO
  logic  [NUM_COLS-1:0] push;
  lane_t [NUM_COLS-1:0] push_bits;
  logic  [NUM_COLS-1:0] discard;
  logic  [NUM_COLS-1:0] stage_push;

  always_comb begin
    for (int c = 0; c < NUM_COLS; c++) begin
      push[c]      = |group_valid_r[c];
      push_bits[c] = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        push_bits[c] = push_bits[c] | (group_bits_r[c][g] & {LANE_BITS{group_valid_r[c][g]}});
      end
    end
  end

  // Discard whole packets whose start beat was issued to a flushed column
  // The flush state travels with the beat, so a packet from before a link fall is
  // discarded even after the link is back up.
  logic [NUM_COLS-1:0]             discarding_r;
  logic [NUM_COLS-1:0]             col_start;
  logic [NUM_COLS-1:0]             col_last;
  logic [NUM_COLS-1:0][PORT_W-1:0] col_src;

  always_comb begin
    o_discard = '0;
    for (int c = 0; c < NUM_COLS; c++) begin
      // Only start, last and src steer the discard; the rest is carried
      /* verilator lint_off UNUSEDSIGNAL */
      beat_sb_t sb;
      /* verilator lint_on UNUSEDSIGNAL */
      sb            = beat_sb_t'(push_bits[c][LANE_BITS-1:BEAT_W]);
      col_start[c]  = sb.start;
      col_last[c]   = sb.last;
      col_src[c]    = sb.src;
      discard[c]    = push[c] && (col_start[c] ? group_flush_r[c] : discarding_r[c]);
      stage_push[c] = push[c] && !discard[c];
      for (int r = 0; r < NUM_PORTS; r++) begin
        if (discard[c] && col_start[c] && (col_src[c] == PORT_W'(r))) begin
          o_discard[r] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discarding_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COLS; c++) begin
        if (push[c]) begin
          discarding_r[c] <= discard[c] && !col_last[c];
        end
      end
    end
  end

  // Column occupancy: beats in the pipeline plus beats staged
  logic [NUM_COLS-1:0][OCC_W-1:0] occ_r;
  logic [NUM_COLS-1:0]            issue;

  always_comb begin
    for (int c = 0; c < NUM_COLS; c++) begin
      issue[c] = 1'b0;
      for (int r = 0; r < NUM_PORTS; r++) begin
        issue[c] = issue[c] | (i_row_valid[r] && (i_row_dest[r] == PORT_W'(c)));
      end
      o_col_ready[c] = occ_r[c] < OCC_W'(STAGE_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COLS; c++) begin
        occ_r[c] <= occ_r[c] + OCC_W'(issue[c]) - OCC_W'(i_col_pop[c] && o_col_valid[c])
            - OCC_W'(discard[c]);
      end
    end
  end

  // Staging FIFOs
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col
    lane_t                             head_bits;
    logic  [$clog2(STAGE_DEPTH+1)-1:0] count;
    logic                              empty;
    logic                              full;

    iw_fifo #(
        .DEPTH(STAGE_DEPTH),
        .WIDTH(LANE_BITS)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (stage_push[c]),
        .i_wdata(push_bits[c]),
        .i_pop  (i_col_pop[c] && !empty),
        .o_rdata(head_bits),
        .o_empty(empty),
        .o_full (full),
        .o_count(count)
    );

    assign o_col_valid[c] = !empty;
    assign o_col_data[c]  = head_bits[BEAT_W-1:0];
    assign o_col_sb[c]    = beat_sb_t'(head_bits[LANE_BITS-1:BEAT_W]);

    // Column source inside a packet
    logic                  in_packet_r;
    logic     [PORT_W-1:0] source_r;
    // Only start, last and src are checked here; the rest is carried
    /* verilator lint_off UNUSEDSIGNAL */
    beat_sb_t              push_sb;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                  push_start;
    logic                  push_last;
    logic     [PORT_W-1:0] push_src;

    assign push_sb    = beat_sb_t'(push_bits[c][LANE_BITS-1:BEAT_W]);
    assign push_start = push_sb.start;
    assign push_last  = push_sb.last;
    assign push_src   = push_sb.src;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_packet_r <= 1'b0;
        source_r    <= '0;
      end else if (push[c]) begin
        in_packet_r <= !push_last;
        if (push_start) begin
          source_r <= push_src;
        end
      end
    end

`ifndef SYNTHESIS
    a_one_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(row_sel_r[c]));

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_push[c] |-> !full || i_col_pop[c]);

    a_occupancy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occ_r[c] <= OCC_W'(STAGE_DEPTH) && occ_r[c] >= OCC_W'(count));

    a_source_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push[c] && in_packet_r |-> !push_start && push_src == source_r);

    a_packet_starts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push[c] && !in_packet_r |-> push_start);
`endif
  end

  // Assertions
`ifndef SYNTHESIS
  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue & ~o_col_ready) == '0);

  a_row_valid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      row_valid_r
  ) == $countones(
      row_sel_r
  ));
`endif

endmodule
