// Grant, accept and pick equivalence miter
module pick_miter
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int IN_W      = $clog2(NUM_PORTS),
    localparam int OUT_W     = $clog2(NUM_OUTS)
) (
    input logic i_clk,
    input logic [NUM_PORTS-1:0]              i_req,
    input logic [NUM_PORTS-1:0][CLASS_W-1:0] i_cls,
    input logic [NUM_CLASSES-1:0]            i_class,
    input logic [IN_W-1:0]                   i_gptr,
    input logic [NUM_OUTS-1:0]               i_grant,
    input logic [NUM_OUTS-1:0][LANE_W-1:0]   i_lane,
    input logic [NUM_OUTS-1:0][RANK_W-1:0]   i_rank,
    input logic [NUM_LANES-1:0]              i_tier_lane,
    input logic [OUT_W-1:0]                  i_aptr,
    input logic [NUM_LANES-1:0]              i_lanes,
    input logic [LANE_W-1:0]                 i_lptr
);

  logic [NUM_PORTS-1:0] in_class, grant_a, grant_b;
  logic [NUM_OUTS-1:0][NUM_TIERS-1:0] tier;
  logic [NUM_OUTS-1:0] accept_a, accept_b;
  logic [NUM_LANES-1:0] pick_a, pick_b;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_class[i] = class_bit(i_class, i_cls[i]);
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic favoured;
      favoured = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        favoured = favoured || (i_tier_lane[l] && (i_lane[o] == LANE_W'(l)));
      end
      tier[o] = accept_tier(favoured, i_lane[o] == LANE_W'(MGMT_LANE), i_rank[o] == '0);
    end
  end

  iw_alloc_grant #(.NUM_PORTS(NUM_PORTS)) u_grant_a (.i_req(i_req), .i_in_class(in_class), .i_ptr(i_gptr), .o_grant(grant_a));
  ref_iw_alloc_grant #(.NUM_PORTS(NUM_PORTS)) u_grant_b (.i_req(i_req), .i_cls(i_cls), .i_class(i_class), .i_ptr(i_gptr), .o_grant(grant_b));
  iw_alloc_accept #(.NUM_PORTS(NUM_PORTS)) u_accept_a (.i_grant(i_grant), .i_tier(tier), .i_ptr(i_aptr), .o_accept(accept_a));
  ref_iw_alloc_accept #(.NUM_PORTS(NUM_PORTS)) u_accept_b (.i_grant(i_grant), .i_lane(i_lane), .i_rank(i_rank), .i_tier_lane(i_tier_lane), .i_ptr(i_aptr), .o_accept(accept_b));
  iw_alloc_pick #(.N(NUM_LANES)) u_pick_a (.i_req(i_lanes), .i_ptr(i_lptr), .o_grant(pick_a));
  ref_iw_alloc_pick #(.N(NUM_LANES)) u_pick_b (.i_req(i_lanes), .i_ptr(i_lptr), .o_grant(pick_b));

  pick_miter_checks u_checks (.i_clk(i_clk), .i_same({grant_a, accept_a, pick_a} == {grant_b, accept_b, pick_b}));

endmodule
