// Window lane properties
module formal_lane_checks
  import iw_pkg::*;
#(
    parameter int PASS_BOUND   = PASS_LIMIT + SLOTS - 2,
    parameter int URGENT_BOUND = SLOTS - 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,
    input logic i_first,

    input logic [LANE_W-1:0] i_lane,
    input logic              i_fill,
    input desc_t             i_fill_desc,
    input logic              i_has_free,
    input logic              i_commit,
    input logic [SLOT_W-1:0] i_commit_slot,
    input logic [CAND_W-1:0] i_commit_cand,
    input logic [ SLOTS-1:0] i_disc,
    input logic [ SLOTS-1:0] i_disc_req,

    input req_t                        i_req,
    input req_t                        i_req_due,
    input logic [SLOTS-1:0]            i_slot_live,
    input logic [SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [SLOTS-1:0][GEN_W-1:0] i_gen_prev,
    input logic                        i_reset_prev,

    input logic [SLOTS-1:0] i_can_bid,
    input logic [SLOTS-1:0] i_urgent
);

  localparam int COUNT_W = $clog2(PASS_LIMIT + SLOTS + 1);

  // Name the slots chosen and refilled in the cycle before
  // A chosen slot is the one that the registered request names, and a refill
  // steps the slot's generation by one.
  logic [SLOTS-1:0] chosen;
  logic [SLOTS-1:0] refilled;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      chosen[j]   = i_req.valid && (i_req.slot == SLOT_W'(j));
      refilled[j] = (i_slot_gen[j] != i_gen_prev[j]);
    end
  end

  // Count the passes up to the cycle before, all of them and those while urgent
  // A pass is a cycle in which the slot could bid and the request that
  // followed named another slot.
  logic [SLOTS-1:0]              bid_r;
  logic [SLOTS-1:0]              urgent_r;
  logic [SLOTS-1:0][COUNT_W-1:0] passes_r;
  logic [SLOTS-1:0][COUNT_W-1:0] passes;
  logic [SLOTS-1:0][COUNT_W-1:0] urgent_passes_r;
  logic [SLOTS-1:0][COUNT_W-1:0] urgent_passes;
  logic [SLOTS-1:0]              passes_over;
  logic [SLOTS-1:0]              urgent_over;
  logic [SLOTS-1:0]              urgent_wrong;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      if (i_reset_prev || chosen[j] || refilled[j]) begin
        passes[j] = '0;
      end else if (bid_r[j] && (passes_r[j] != '1)) begin
        passes[j] = passes_r[j] + COUNT_W'(1);
      end else begin
        passes[j] = passes_r[j];
      end
      if (i_reset_prev || chosen[j] || refilled[j] || !urgent_r[j]) begin
        urgent_passes[j] = '0;
      end else if (bid_r[j] && (urgent_passes_r[j] != '1)) begin
        urgent_passes[j] = urgent_passes_r[j] + COUNT_W'(1);
      end else begin
        urgent_passes[j] = urgent_passes_r[j];
      end
      passes_over[j]  = (passes[j] > COUNT_W'(PASS_BOUND));
      urgent_over[j]  = (urgent_passes[j] > COUNT_W'(URGENT_BOUND));
      urgent_wrong[j] = i_slot_live[j] && (i_urgent[j] != (passes[j] >= COUNT_W'(PASS_LIMIT)));
    end
  end

  always_ff @(posedge i_clk) begin
    bid_r           <= i_can_bid;
    urgent_r        <= i_urgent;
    passes_r        <= passes;
    urgent_passes_r <= urgent_passes;
  end

  // Environment
  m_reset_first :
  assume property (@(posedge i_clk) !i_first || !i_rst_n);

  // Commit only the request whose outcome is due, on one of its candidates
  m_commit_due :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      !i_commit || (i_req_due.valid && (i_req_due.slot == i_commit_slot) &&
      i_req_due.cand[i_commit_cand].valid && i_slot_live[i_commit_slot] &&
      (i_slot_gen[i_commit_slot] == i_req_due.gen)));

  m_disc_requested :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      ((i_disc & ~i_disc_req) == '0) && ((i_disc & (i_disc - SLOTS'(1))) == '0));

  m_fill_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      !i_fill || ((i_has_free || i_commit) && (i_fill_desc.lane == i_lane)));

  // Bounds
  a_passed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) passes_over == '0)
  else $error("slots %b passed over more than %0d times", $sampled(passes_over), PASS_BOUND);

  a_urgent_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) urgent_over == '0)
  else
    $error("urgent slots %b passed over more than %0d times", $sampled(urgent_over), URGENT_BOUND);

  // A live slot is urgent exactly from the cycle after its count reaches the limit
  a_urgent_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) urgent_wrong == '0)
  else $error("slots %b urgent flag differs from %0d passes", $sampled(urgent_wrong), PASS_LIMIT);

endmodule
