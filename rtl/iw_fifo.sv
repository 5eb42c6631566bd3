// First-word fall-through FIFO in flops
module iw_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  // Check the size
  if (DEPTH < 1) begin : g_depth_check
    $error("iw_fifo needs DEPTH of 1 or more, not %0d", DEPTH);
  end

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // Qualify the requests
  // A push into a full FIFO is taken only with a pop, which frees the entry.
  assign pop = i_pop && !o_empty;
  assign push = i_push && (!o_full || pop);

  // Advance the pointers
  assign wr_ptr_nxt = !push ? wr_ptr_r : (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + PTR_W'(1);
  assign rd_ptr_nxt = !pop ? rd_ptr_r : (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + PTR_W'(1);

  // Count the entries
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + COUNT_W'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Store by pointer
  // The pointers never pass LAST_PTR, so a write never names a code without an entry.
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_wdata;
    end
  end

  // Read by pointer when every pointer code has an entry
  // Otherwise compare with each entry, because an index past the array reads
  // an undefined value in synthesis.
  if (DEPTH == 2 ** PTR_W) begin : g_read_index
    assign o_rdata = mem_r[rd_ptr_r];
  end else begin : g_read_compare
    always_comb begin
      o_rdata = mem_r[0];
      for (int e = 1; e < DEPTH; e++) begin
        if (rd_ptr_r == PTR_W'(e)) begin
          o_rdata = mem_r[e];
        end
      end
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // Handshake checks
  // Every check also needs the sampled reset high, because disable iff sees the
  // new reset value at the edge that releases it, while the logic was still in reset.
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown({i_push, i_pop}))
  else $error("i_push or i_pop is unknown");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_push && o_full |-> i_pop)
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_pop |-> !o_empty)
  else $error("pop from an empty FIFO");

  // Occupancy checks
  if (DEPTH < 2 ** COUNT_W - 1) begin : g_count_range_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> count_r <= COUNT_W'(DEPTH))
    else $error("count %0d is past the depth %0d", count_r, DEPTH);
  end

  a_pointer_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !o_empty && !o_full |-> wr_ptr_r != rd_ptr_r)
  else $error("pointers meet with %0d entries", count_r);

  a_pointers_meet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (o_empty || o_full) |-> wr_ptr_r == rd_ptr_r)
  else $error("pointers apart while empty or full");

endmodule
