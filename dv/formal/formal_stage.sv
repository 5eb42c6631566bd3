// Staging FIFO proof harness
module formal_stage
  import iw_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beat whose low bits are free, with a free sideband
    input logic           i_valid,
    input logic     [2:0] i_word,
    input beat_sb_t       i_sb,
    input logic           i_pop,

    // Word to follow, pushed at most once after each reset
    input logic [2:0] i_tag,

    output logic       o_valid,
    output logic [2:0] o_word,
    output logic       o_token_out
);

  logic     [ BEAT_W-1:0] data;
  beat_sb_t               sb;
  logic     [STAGE_W-1:0] occ;
  logic                   ecc_single;
  logic                   ecc_double;

  iw_stage #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_data      (BEAT_W'(i_word)),
      .i_sb        (i_sb),
      .o_valid     (o_valid),
      .o_data      (data),
      .o_sb        (sb),
      .i_pop       (i_pop),
      .o_occ       (occ),
      .o_ecc_single(ecc_single),
      .o_ecc_double(ecc_double)
  );

  assign o_word = data[2:0];

  // Mark the first cycle and keep the last tag
  logic       first_r = 1'b1;
  logic [2:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    tag_last_r <= i_tag;
  end

  // Count the beats written and not yet popped
  logic [STAGE_W-1:0] held_r;
  logic [STAGE_W-1:0] held_nxt;

  assign held_nxt = held_r + STAGE_W'(i_valid) - STAGE_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  // Follow the tag and count the beats ahead of it
  logic               tag_push;
  logic               seen_r;
  logic               tracking_r;
  logic [STAGE_W-1:0] ahead_r;
  logic               token_out;

  assign tag_push  = i_valid && (i_word == i_tag);
  assign token_out = tracking_r && (ahead_r == '0) && i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r     <= 1'b0;
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (tag_push) begin
      seen_r     <= 1'b1;
      tracking_r <= 1'b1;
      ahead_r    <= held_r - STAGE_W'(i_pop);
    end else if (token_out) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - STAGE_W'(1);
    end
  end

  // Count the cycles in which beats are held and none is offered
  logic [2:0] hidden_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || held_r == '0 || o_valid) begin
      hidden_r <= '0;
    end else if (hidden_r != '1) begin
      hidden_r <= hidden_r + 3'(1);
    end
  end

  assign o_token_out = token_out;

  formal_stage_checks u_checks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_first     (first_r),
      .i_depth     (STAGE_W'(DEPTH)),
      .i_tag       (i_tag),
      .i_tag_last  (tag_last_r),
      .i_tag_push  (tag_push),
      .i_pop       (i_pop),
      .i_valid     (o_valid),
      .i_word      (o_word),
      .i_ecc_single(ecc_single),
      .i_ecc_double(ecc_double),
      .i_occ       (occ),
      .i_held_nxt  (held_nxt),
      .i_held      (held_r),
      .i_seen      (seen_r),
      .i_tracking  (tracking_r),
      .i_ahead     (ahead_r),
      .i_token_out (token_out),
      .i_hidden    (hidden_r)
  );

endmodule
