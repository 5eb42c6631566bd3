// Allocator accept of one input
module iw_alloc_accept
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int OUT_W     = $clog2(NUM_OUTS)
) (
    input logic [ NUM_OUTS-1:0]             i_grant,
    input logic [ NUM_OUTS-1:0][LANE_W-1:0] i_lane,
    input logic [ NUM_OUTS-1:0][RANK_W-1:0] i_rank,
    input logic [NUM_LANES-1:0]             i_tier_lane,
    input logic [    OUT_W-1:0]             i_ptr,

    output logic [NUM_OUTS-1:0] o_accept
);

  localparam int NUM_TIERS = 4;

  logic [NUM_TIERS-1:0][NUM_OUTS-1:0] tier;
  logic [NUM_TIERS-2:0]               tier_any;
  logic [ NUM_OUTS-1:0]               elig;

  // Sort the grants into tiers: favoured lane, management lane, best credit, the rest
  // The favoured lane goes ahead of the management lane, because a management lane that
  // bids every cycle would otherwise keep the input's data lanes out for good.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic mgmt;
      logic favoured;
      mgmt = i_lane[o] == LANE_W'(MGMT_LANE);
      favoured = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        favoured = favoured || (i_tier_lane[l] && (i_lane[o] == LANE_W'(l)));
      end
      tier[0][o] = i_grant[o] && favoured;
      tier[1][o] = i_grant[o] && !favoured && mgmt;
      tier[2][o] = i_grant[o] && !favoured && !mgmt && (i_rank[o] == '0);
      tier[3][o] = i_grant[o] && !favoured && !mgmt && (i_rank[o] != '0);
    end
    for (int t = 0; t < NUM_TIERS - 1; t++) begin
      tier_any[t] = tier[t] != '0;
    end
  end

  // Take the first tier with a grant, then rotate over the outputs
  always_comb begin
    if (tier_any[0]) begin
      elig = tier[0];
    end else if (tier_any[1]) begin
      elig = tier[1];
    end else if (tier_any[2]) begin
      elig = tier[2];
    end else begin
      elig = tier[3];
    end
  end

  iw_alloc_pick #(
      .N(NUM_OUTS)
  ) u_pick (
      .i_req  (elig),
      .i_ptr  (i_ptr),
      .o_grant(o_accept)
  );

  // Output checks
  always_comb begin
    a_accept_granted :
    assert final ($isunknown(
        {i_grant, i_lane, i_rank, i_tier_lane, i_ptr}
    ) || ($onehot0(
        o_accept
    ) && ((o_accept & ~i_grant) == '0)))
    else $error("accept %b is not a single grant of %b", o_accept, i_grant);

    a_accept_when_granted :
    assert final ($isunknown(
        {i_grant, i_lane, i_rank, i_tier_lane, i_ptr}
    ) || (i_grant == '0) || (o_accept != '0))
    else $error("grants %b but no accept", i_grant);
  end

endmodule
