// FIFO proof harness
module formal_fifo #(
    parameter int DEPTH = 3,
    parameter int WIDTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_wdata,
    input logic             i_pop,

    // Word to follow, pushed at most once after each reset
    input logic [WIDTH-1:0] i_tag,

    output logic [WIDTH-1:0] o_rdata,
    output logic             o_empty,
    output logic             o_full,
    output logic             o_token_out
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] count;

  iw_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_wdata(i_wdata),
      .i_pop  (i_pop),
      .o_rdata(o_rdata),
      .o_empty(o_empty),
      .o_full (o_full),
      .o_count(count)
  );

  // Mark the first cycle and keep the last tag
  logic             first_r = 1'b1;
  logic [WIDTH-1:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    tag_last_r <= i_tag;
  end

  // Count the words pushed and not yet popped
  logic [COUNT_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (COUNT_W + 1)'(i_push) - (COUNT_W + 1)'(i_pop);
    end
  end

  // Follow the tag and count the words ahead of it
  logic             tag_push;
  logic             seen_r;
  logic             tracking_r;
  logic [COUNT_W:0] ahead_r;
  logic             token_out;

  assign tag_push  = i_push && (i_wdata == i_tag);
  assign token_out = tracking_r && (ahead_r == '0) && i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r     <= 1'b0;
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (tag_push) begin
      seen_r     <= 1'b1;
      tracking_r <= 1'b1;
      ahead_r    <= held_r - (COUNT_W + 1)'(i_pop);
    end else if (token_out) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - (COUNT_W + 1)'(1);
    end
  end

  assign o_token_out = token_out;

  formal_fifo_checks #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_first    (first_r),
      .i_tag      (i_tag),
      .i_tag_last (tag_last_r),
      .i_push     (i_push),
      .i_tag_push (tag_push),
      .i_pop      (i_pop),
      .i_rdata    (o_rdata),
      .i_empty    (o_empty),
      .i_full     (o_full),
      .i_count    (count),
      .i_held     (held_r),
      .i_seen     (seen_r),
      .i_tracking (tracking_r),
      .i_ahead    (ahead_r),
      .i_token_out(token_out)
  );

endmodule
