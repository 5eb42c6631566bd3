// Staging FIFO properties
module formal_stage_checks
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first,

    input logic [STAGE_W-1:0] i_depth,
    input logic [        2:0] i_tag,
    input logic [        2:0] i_tag_last,
    input logic               i_tag_push,
    input logic               i_pop,
    input logic               i_valid,
    input logic [        2:0] i_word,
    input logic               i_ecc_single,
    input logic               i_ecc_double,
    input logic [STAGE_W-1:0] i_occ,

    input logic [STAGE_W-1:0] i_held_nxt,
    input logic [STAGE_W-1:0] i_held,
    input logic               i_seen,
    input logic               i_tracking,
    input logic [STAGE_W-1:0] i_ahead,
    input logic               i_token_out,
    input logic [        2:0] i_hidden
);

  // Environment
  m_reset_first :
  assume property (@(posedge i_clk) !i_first || !i_rst_n);

  m_tag_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_first || i_tag == i_tag_last);

  m_tag_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_tag_push || !i_seen);

  m_pop_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || i_valid);

  // The allocator admits a beat only with room for it, counted at commit.
  m_held_depth :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_held_nxt <= i_depth);

  // Occupancy
  a_occ_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_occ == i_held)
  else $error("occupancy %0d with %0d beats held", $sampled(i_occ), $sampled(i_held));

  // Order, loss and duplication
  a_token_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_token_out || i_word == i_tag)
  else $error("word %0d popped where %0d was due", $sampled(i_word), $sampled(i_tag));

  a_token_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && i_word == i_tag) || (i_tracking && i_ahead == '0))
  else $error("followed word %0d offered out of its turn", $sampled(i_tag));

  a_code_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ecc_single && !i_ecc_double)
  else $error("check bit event without a fault");

  // Progress
  // A held beat reaches the output within two cycles.
  a_offer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hidden <= 3'd2)
  else $error("beats held but none offered for %0d cycles", $sampled(i_hidden));

endmodule
