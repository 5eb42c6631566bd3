// Input buffer start queue
module iw_ibuf_start
  import iw_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init_done,
    input logic i_halt,

    // Packet start
    input  start_t              i_start,
    output logic                o_start_valid,
    output logic   [CELL_W-1:0] o_start_head,
    output logic                o_start_run,

    // Walker
    input  logic   i_walk_idle,
    output start_t o_walk_start,

    // Starts given while halted, answered once the read engine is idle
    input  logic i_rd_busy,
    output logic o_halt_done,
    output logic o_halt_busy
);

  localparam int START_DEPTH = RD_STARTS;
  localparam int HALT_STARTS_W = $clog2(RD_STARTS + 1);

  start_t start;
  logic   start_run;
  logic   start_halt;

  always_comb begin
    start       = i_start;
    start.valid = i_start.valid && i_rst_n && i_init_done;
  end

  assign start_run  = start.valid && !i_halt;
  assign start_halt = start.valid && i_halt;

  // Hold started packets until the walker is free, in start order
  // A start goes straight to an idle walker, so the queue adds no cycle.
  start_t                             walk_start;
  start_t                             start_head;
  logic                               start_held;
  logic                               start_empty;
  logic                               start_full;
  logic                               start_take;
  logic   [$clog2(START_DEPTH+1)-1:0] start_count;

  assign start_take = !start_empty && i_walk_idle && !i_halt;
  assign start_held = start_run && !(start_empty && i_walk_idle);

  always_comb begin
    walk_start       = start_empty ? start : start_head;
    walk_start.valid = (start_run || !start_empty) && i_walk_idle && !i_halt;
  end

  iw_fifo #(
      .DEPTH(START_DEPTH),
      .WIDTH($bits(start_t))
  ) u_starts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (start_held),
      .i_wdata(start),
      .i_pop  (start_take),
      .o_rdata(start_head),
      .o_empty(start_empty),
      .o_full (start_full),
      .o_count(start_count)
  );

  // Answer starts given while halted
  // Each reports done with no beat, one a cycle after the packets started
  // before the halt, so the allocator's count stays exact. The packet stays
  // held and is discarded at the port reset.
  logic [HALT_STARTS_W-1:0] halt_starts_r;
  logic                     halt_done;

  assign halt_done = (halt_starts_r != '0) && !i_rd_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_starts_r <= '0;
    end else begin
      halt_starts_r <= halt_starts_r + HALT_STARTS_W'(start_halt) - HALT_STARTS_W'(halt_done);
    end
  end

  // Outputs
  logic unused_count;

  assign unused_count  = ^start_count;
  assign o_start_valid = start.valid;
  assign o_start_head  = start.head;
  assign o_start_run   = start_run;
  assign o_walk_start  = walk_start;
  assign o_halt_done   = halt_done;
  assign o_halt_busy   = halt_starts_r != '0;

  // Assertions
`ifndef SYNTHESIS
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_held |-> !start_full)
  else $error("port %0d: more starts waiting than the walker queue holds", PORT);

  a_halt_starts_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_halt |-> halt_starts_r != '1)
  else $error("port %0d: too many starts while halted", PORT);
`endif

endmodule
