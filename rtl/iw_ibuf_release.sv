// Input buffer release commands
module iw_ibuf_release
  import iw_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port,

    // Heads to release: window frees, lookup discards and retired heads
    input  logic              i_window_free,
    input  logic [CELL_W-1:0] i_window_head,
    input  logic              i_discard,
    input  logic [CELL_W-1:0] i_discard_head,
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

  logic [1:0]             cmd_push;
  logic [1:0][CELL_W-1:0] cmd_head;

  // Queue window frees and lookup discards, and retired heads in a slot left over
  always_comb begin
    cmd_push    = '0;
    cmd_push[0] = i_window_free;
    cmd_push[1] = i_discard;
    cmd_head[0] = i_window_head;
    cmd_head[1] = i_discard_head;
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

  // Assertions
`ifndef SYNTHESIS
  a_heads_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_free && i_discard |-> i_window_head != i_discard_head)
  else $error("port %0d: head %0d freed and discarded at once", i_port, i_window_head);
`endif

endmodule
