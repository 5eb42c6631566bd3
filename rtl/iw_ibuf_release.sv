// Input buffer release commands
module iw_ibuf_release
  import iw_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port,

    // Window frees, urgent when the head is bad or its verdict still to come
    input logic              i_window_free,
    input logic [CELL_W-1:0] i_window_head,
    input logic              i_window_urgent,

    // Lookup discards and packets dropped before they would be queued
    input logic              i_discard,
    input logic [CELL_W-1:0] i_discard_head,

    // Descriptors removed from a lane's tail, held by the source until taken
    input  logic              i_remove_valid,
    input  logic [CELL_W-1:0] i_remove_head,
    output logic              o_remove_take,

    // Retired heads, urgent while the verdict is still to come
    input  logic              i_dead_valid,
    input  logic [CELL_W-1:0] i_dead_head,
    input  logic              i_dead_urgent,
    output logic              o_dead_take,

    // Next head to free, urgent ones first
    output logic              o_valid,
    output logic [CELL_W-1:0] o_head,
    input  logic              i_pop,

    // Check bit events
    output logic o_ecc_single,
    output logic o_ecc_double
);

  localparam int NUM_QUEUES = 2;
  localparam int URGENT = 0;
  localparam int ORDINARY = 1;

  logic [NUM_QUEUES-1:0][       1:0]             push;
  logic [NUM_QUEUES-1:0][       1:0][CELL_W-1:0] push_head;
  logic [NUM_QUEUES-1:0]                         queue_valid;
  logic [NUM_QUEUES-1:0][CELL_W-1:0]             queue_head;
  logic [NUM_QUEUES-1:0]                         queue_pop;
  logic [NUM_QUEUES-1:0]                         queue_single;
  logic [NUM_QUEUES-1:0]                         queue_double;

  // Fill the urgent slots
  // A window free and a discard can come in every cycle, so they always take
  // their slots, and a removal waits for a cycle in which one of them is idle.
  // A retired head whose verdict is still to come can be dropped before it is
  // freed, so it goes to the urgent queue too, in a slot left over after the
  // removal. It waits in its lane queue meanwhile.
  logic                                          window_urgent;
  logic                                          window_ordinary;
  logic                                          dead_urgent;
  logic                                          dead_ordinary;
  logic                                          dead_placed;

  assign window_urgent   = i_window_free && i_window_urgent;
  assign window_ordinary = i_window_free && !i_window_urgent;

  always_comb begin
    push[URGENT]         = '0;
    push_head[URGENT][0] = i_window_head;
    push_head[URGENT][1] = i_discard_head;
    o_remove_take        = 1'b0;
    push[URGENT][0]      = window_urgent;
    push[URGENT][1]      = i_discard;
    if (!window_urgent) begin
      push[URGENT][0]      = i_remove_valid;
      push_head[URGENT][0] = i_remove_head;
      o_remove_take        = i_remove_valid;
    end else if (!i_discard) begin
      push[URGENT][1]      = i_remove_valid;
      push_head[URGENT][1] = i_remove_head;
      o_remove_take        = i_remove_valid;
    end
    dead_placed = 1'b0;
    if (dead_urgent) begin
      if (!push[URGENT][0]) begin
        push[URGENT][0]      = 1'b1;
        push_head[URGENT][0] = i_dead_head;
        dead_placed          = 1'b1;
      end else if (!push[URGENT][1]) begin
        push[URGENT][1]      = 1'b1;
        push_head[URGENT][1] = i_dead_head;
        dead_placed          = 1'b1;
      end
    end
  end

  // Fill the ordinary slots
  assign dead_urgent   = i_dead_valid && i_dead_urgent;
  assign dead_ordinary = i_dead_valid && !i_dead_urgent;

  always_comb begin
    push[ORDINARY][0]      = window_ordinary;
    push_head[ORDINARY][0] = i_window_head;
    push[ORDINARY][1]      = dead_ordinary;
    push_head[ORDINARY][1] = i_dead_head;
  end

  assign o_dead_take = dead_ordinary || dead_placed;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    iw_ibuf_cmdq u_cmdq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (push[q]),
        .i_push_head (push_head[q]),
        .o_valid     (queue_valid[q]),
        .o_head      (queue_head[q]),
        .i_pop       (queue_pop[q]),
        .o_ecc_single(queue_single[q]),
        .o_ecc_double(queue_double[q])
    );
  end

  // Serve the urgent queue first
  assign o_valid             = queue_valid[URGENT] || queue_valid[ORDINARY];
  assign o_head              = queue_valid[URGENT] ? queue_head[URGENT] : queue_head[ORDINARY];
  assign queue_pop[URGENT]   = i_pop && queue_valid[URGENT];
  assign queue_pop[ORDINARY] = i_pop && !queue_valid[URGENT];

  assign o_ecc_single        = |queue_single;
  assign o_ecc_double        = |queue_double;

  // Assertions
`ifndef SYNTHESIS
  // Wait limit of a removal, in cycles
  localparam int REMOVE_WAIT_MAX = 4;

  a_heads_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_free && i_discard |-> i_window_head != i_discard_head)
  else $error("port %0d: head %0d freed and discarded at once", i_port, i_window_head);

  a_remove_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_remove_valid && !o_remove_take |=> i_remove_valid && $stable(
      i_remove_head
  ))
  else
    $error(
        "port %0d: removal of head %0d withdrawn before it was taken", i_port, $past(i_remove_head)
    );

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("port %0d: pop with no head to free", i_port);

  // Count the cycles that a removal has waited
  int unsigned remove_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_remove_valid || o_remove_take) begin
      remove_wait_r <= 0;
    end else begin
      remove_wait_r <= remove_wait_r + 1;
    end
  end

  a_remove_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remove_wait_r <= REMOVE_WAIT_MAX)
  else
    $error("port %0d: removal of head %0d waited %0d cycles", i_port, i_remove_head, remove_wait_r);

  // Track the heads in either queue
  // A head is queued at most once, so neither queue can hold more than NUM_CELLS.
  logic [NUM_CELLS-1:0] queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int slot = 0; slot < 2 * NUM_QUEUES; slot++) begin
        if (push[slot/2][slot%2]) begin
          a_queued_once :
          assert (!queued_r[push_head[slot/2][slot%2]])
          else
            $error(
                "port %0d: head %0d queued while already queued", i_port, push_head[slot/2][slot%2]
            );
          for (int other = slot + 1; other < 2 * NUM_QUEUES; other++) begin
            a_pushes_apart :
            assert (!push[other/2][other%2]
                    || (push_head[other/2][other%2] != push_head[slot/2][slot%2]))
            else
              $error(
                  "port %0d: head %0d queued twice in one cycle", i_port, push_head[slot/2][slot%2]
              );
          end
          queued_r[push_head[slot/2][slot%2]] <= 1'b1;
        end
      end
      if (i_pop) begin
        queued_r[o_head] <= 1'b0;
      end
    end
  end
`endif

endmodule
