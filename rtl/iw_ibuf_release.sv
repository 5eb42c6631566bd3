// Input buffer release commands
module iw_ibuf_release
  import iw_pkg::*;
#(
    parameter  int PORT       = 0,
    parameter  int DROP_DEPTH = 16,
    localparam int DROP_CNT_W = $clog2(DROP_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Heads to release: window frees, lookup discards, allocator drops and retired heads
    input  logic              i_window_free,
    input  logic [CELL_W-1:0] i_window_head,
    input  logic              i_discard,
    input  logic [CELL_W-1:0] i_discard_head,
    input  logic              i_drop,
    input  logic [CELL_W-1:0] i_drop_head,
    input  logic              i_dead_valid,
    input  logic [CELL_W-1:0] i_dead_head,
    output logic              o_dead_take,

    // Oldest head to free
    output logic              o_valid,
    output logic [CELL_W-1:0] o_head,
    input  logic              i_pop,

    // Check bit events
    output logic o_ecc_single,
    output logic o_ecc_double
);

  // Queue window frees and lookup discards first, allocator drops through a skid
  // Drops come only in bursts of the allocator's committed packets, so the skid
  // drains in any cycle with fewer than two other frees.
  logic                              drop_valid;
  logic [    CELL_W-1:0]             drop_head;
  logic                              drop_take;
  logic                              drop_empty;
  logic                              drop_full;
  logic [DROP_CNT_W-1:0]             drop_count;
  logic [           1:0]             cmd_push;
  logic [           1:0][CELL_W-1:0] cmd_head;

  assign drop_valid = !drop_empty;

  iw_fifo #(
      .DEPTH(DROP_DEPTH),
      .WIDTH(CELL_W)
  ) u_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_drop),
      .i_wdata(i_drop_head),
      .i_pop  (drop_take),
      .o_rdata(drop_head),
      .o_empty(drop_empty),
      .o_full (drop_full),
      .o_count(drop_count)
  );

  always_comb begin
    cmd_push    = '0;
    cmd_head[0] = i_window_head;
    cmd_head[1] = i_discard_head;
    drop_take   = 1'b0;
    cmd_push[0] = i_window_free;
    cmd_push[1] = i_discard;
    if (!i_window_free) begin
      cmd_push[0] = drop_valid;
      cmd_head[0] = drop_head;
      drop_take   = drop_valid;
    end else if (!i_discard) begin
      cmd_push[1] = drop_valid;
      cmd_head[1] = drop_head;
      drop_take   = drop_valid;
    end

    // Retired heads take a command slot left over
    o_dead_take = 1'b0;
    if (!cmd_push[0]) begin
      cmd_push[0] = i_dead_valid;
      cmd_head[0] = i_dead_head;
      o_dead_take = i_dead_valid;
    end else if (!cmd_push[1]) begin
      cmd_push[1] = i_dead_valid;
      cmd_head[1] = i_dead_head;
      o_dead_take = i_dead_valid;
    end
  end

  iw_ibuf_cmdq u_cmdq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (cmd_push),
      .i_push_head (cmd_head),
      .o_valid     (o_valid),
      .o_head      (o_head),
      .i_pop       (i_pop),
      .o_ecc_single(o_ecc_single),
      .o_ecc_double(o_ecc_double)
  );

  // Skid state that no output needs
  logic unused_skid;
  assign unused_skid = ^drop_count;

  // Assertions
`ifndef SYNTHESIS
  a_drop_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> !drop_full || drop_take)
  else $error("port %0d: allocator drops overflow the skid", PORT);
`endif

endmodule
