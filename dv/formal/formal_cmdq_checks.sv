// Command queue properties
module formal_cmdq_checks
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first,

    input logic [CELL_W-1:0] i_tag,
    input logic [CELL_W-1:0] i_tag_last,
    input logic [       1:0] i_tag_push,
    input logic              i_pop,
    input logic              i_valid,
    input logic [CELL_W-1:0] i_head,
    input logic              i_ecc_single,
    input logic              i_ecc_double,

    input logic [$clog2(NUM_CELLS+1):0] i_held_nxt,
    input logic [$clog2(NUM_CELLS+1):0] i_held,
    input logic                         i_seen,
    input logic                         i_tracking,
    input logic [$clog2(NUM_CELLS+1):0] i_ahead,
    input logic                         i_token_out,
    input logic [                  2:0] i_hidden,

    input logic [$clog2(NUM_CELLS):0] i_count_nxt,
    input logic [$clog2(NUM_CELLS):0] i_count,
    input logic                       i_fetch_valid,
    input logic [                1:0] i_out_count,
    input logic                       i_out_full
);

  // Environment
  m_reset_first :
  assume property (@(posedge i_clk) !i_first || !i_rst_n);

  m_tag_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_first || i_tag == i_tag_last);

  m_tag_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_push == '0 || (!i_seen && i_tag_push != 2'b11));

  m_pop_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || i_valid);

  // A queued head names a packet that holds cells, so no more than NUM_CELLS are held.
  m_held_cells :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_held_nxt <= NUM_CELLS);

  // Capacity
  a_slots_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count_nxt <= NUM_CELLS)
  else $error("count %0d past %0d slots", $sampled(i_count_nxt), NUM_CELLS);

  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fetch_valid || !i_out_full || i_pop)
  else $error("fetched head finds the output FIFO full");

  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_count + i_fetch_valid + i_out_count == i_held)
  else $error("queue and harness disagree on %0d held heads", $sampled(i_held));

  // Order, loss and duplication
  a_token_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_token_out || i_head == i_tag)
  else
    $error(
        "head %0d popped where the followed head %0d was due", $sampled(i_head), $sampled(i_tag)
    );

  a_token_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && i_head == i_tag) || (i_tracking && i_ahead == '0))
  else $error("followed head %0d offered out of its turn", $sampled(i_tag));

  a_code_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ecc_single && !i_ecc_double)
  else $error("check bit event without a fault");

  // Progress
  // A held head reaches the output within two cycles.
  a_offer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hidden <= 3'd2)
  else $error("heads held but none offered for %0d cycles", $sampled(i_hidden));

endmodule
