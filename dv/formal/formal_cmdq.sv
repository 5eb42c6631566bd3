// Command queue proof harness
module formal_cmdq
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0]             i_push,
    input logic [1:0][CELL_W-1:0] i_push_head,
    input logic                   i_pop,

    // Head to follow, pushed at most once after each reset
    input logic [CELL_W-1:0] i_tag,

    output logic              o_valid,
    output logic [CELL_W-1:0] o_head,
    output logic              o_token_out
);

  localparam int HELD_W = $clog2(NUM_CELLS + 1) + 1;

  logic ecc_single;
  logic ecc_double;

  iw_ibuf_cmdq u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_head (i_push_head),
      .o_valid     (o_valid),
      .o_head      (o_head),
      .i_pop       (i_pop),
      .o_ecc_single(ecc_single),
      .o_ecc_double(ecc_double)
  );

  // Mark the first cycle and keep the last tag
  logic              first_r = 1'b1;
  logic [CELL_W-1:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    tag_last_r <= i_tag;
  end

  // Count the heads queued and not yet popped
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;

  assign held_nxt = held_r + HELD_W'(i_push[0]) + HELD_W'(i_push[1]) - HELD_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  // Follow the tag and count the heads queued ahead of it
  // A head pushed on port 1 goes behind a push on port 0 in the same cycle.
  logic [       1:0] tag_push;
  logic              seen_r;
  logic              tracking_r;
  logic [HELD_W-1:0] ahead_r;
  logic              token_out;

  assign tag_push[0] = i_push[0] && (i_push_head[0] == i_tag);
  assign tag_push[1] = i_push[1] && (i_push_head[1] == i_tag);
  assign token_out   = tracking_r && (ahead_r == '0) && i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r     <= 1'b0;
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (tag_push != '0) begin
      seen_r     <= 1'b1;
      tracking_r <= 1'b1;
      ahead_r    <= held_r - HELD_W'(i_pop) + HELD_W'(tag_push[1] && i_push[0]);
    end else if (token_out) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - HELD_W'(1);
    end
  end

  // Count the cycles in which heads are held and none is offered
  logic [2:0] hidden_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || held_r == '0 || o_valid) begin
      hidden_r <= '0;
    end else if (hidden_r != '1) begin
      hidden_r <= hidden_r + 3'(1);
    end
  end

  assign o_token_out = token_out;

  formal_cmdq_checks u_checks (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_first      (first_r),
      .i_tag        (i_tag),
      .i_tag_last   (tag_last_r),
      .i_tag_push   (tag_push),
      .i_pop        (i_pop),
      .i_valid      (o_valid),
      .i_head       (o_head),
      .i_ecc_single (ecc_single),
      .i_ecc_double (ecc_double),
      .i_held_nxt   (held_nxt),
      .i_held       (held_r),
      .i_seen       (seen_r),
      .i_tracking   (tracking_r),
      .i_ahead      (ahead_r),
      .i_token_out  (token_out),
      .i_hidden     (hidden_r),
      .i_count_nxt  (u_dut.count_nxt),
      .i_count      (u_dut.count_r),
      .i_fetch_valid(u_dut.fetch_valid_r),
      .i_out_count  (u_dut.out_count),
      .i_out_full   (u_dut.out_full)
  );

endmodule
