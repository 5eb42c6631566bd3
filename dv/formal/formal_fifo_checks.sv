// FIFO properties
module formal_fifo_checks #(
    parameter int DEPTH = 3,
    parameter int WIDTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first,

    input logic [WIDTH-1:0] i_tag,
    input logic [WIDTH-1:0] i_tag_last,
    input logic             i_push,
    input logic             i_tag_push,
    input logic             i_pop,
    input logic [WIDTH-1:0] i_rdata,
    input logic             i_empty,
    input logic             i_full,

    input logic [$clog2(DEPTH+1)-1:0] i_count,
    input logic [  $clog2(DEPTH+1):0] i_held,
    input logic                       i_seen,
    input logic                       i_tracking,
    input logic [  $clog2(DEPTH+1):0] i_ahead,
    input logic                       i_token_out
);

  // Environment
  m_reset_first :
  assume property (@(posedge i_clk) !i_first || !i_rst_n);

  m_tag_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_first || i_tag == i_tag_last);

  m_tag_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_tag_push || !i_seen);

  m_pop_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || !i_empty);

  m_push_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && i_full) || i_pop);

  // Occupancy
  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == i_held)
  else
    $error(
        "FIFO count %0d with %0d words pushed and not popped", $sampled(i_count), $sampled(i_held)
    );

  a_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (i_count == '0))
  else $error("empty %b with count %0d", $sampled(i_empty), $sampled(i_count));

  a_full_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (i_count == DEPTH))
  else $error("full %b with count %0d", $sampled(i_full), $sampled(i_count));

  // Order, loss and duplication
  a_token_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_token_out || i_rdata == i_tag)
  else
    $error("word %h popped where the followed word %h was due", $sampled(i_rdata), $sampled(i_tag));

  a_token_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_empty || i_rdata != i_tag || (i_tracking && i_ahead == '0))
  else $error("followed word %h offered out of its turn", $sampled(i_tag));

endmodule
