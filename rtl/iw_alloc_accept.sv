// Allocator accept of one input
module iw_alloc_accept
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int OUT_W     = $clog2(NUM_OUTS)
) (
    input logic [NUM_OUTS-1:0]                i_grant,
    input logic [NUM_OUTS-1:0][NUM_TIERS-1:0] i_tier,
    input logic [   OUT_W-1:0]                i_ptr,

    output logic [NUM_OUTS-1:0] o_accept
);

  localparam int STAGES = $clog2(NUM_OUTS);
  localparam int NUM_SETS = 2 * NUM_TIERS;

  logic [ NUM_OUTS-1:0]               upper;
  logic [NUM_SETS-1:0][NUM_OUTS-1:0] sets;
  logic [NUM_SETS-1:0][NUM_OUTS-1:0] first;

  // Sort the grants into tiers, each split at the pointer
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      upper[o] = OUT_W'(o) >= i_ptr;
    end
    for (int t = 0; t < NUM_TIERS; t++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        sets[2*t][o]   = i_grant[o] && i_tier[o][t] && upper[o];
        sets[2*t+1][o] = i_grant[o] && i_tier[o][t];
      end
    end
  end

  // Take the lowest grant of each set in parallel
  always_comb begin
    for (int k = 0; k < NUM_SETS; k++) begin
      logic [NUM_OUTS-1:0] seen;
      seen = sets[k];
      for (int s = 0; s < STAGES; s++) begin
        seen = seen | (seen << (1 << s));
      end
      first[k] = sets[k] & ~(seen << 1);
    end
  end

  // Accept from the first set that holds a grant
  always_comb begin
    o_accept = first[NUM_SETS-1];
    for (int k = NUM_SETS - 2; k >= 0; k--) begin
      if (sets[k] != '0) begin
        o_accept = first[k];
      end
    end
  end

  // Output checks
  always_comb begin
    a_accept_granted :
    assert final ($isunknown(
        {i_grant, i_tier, i_ptr}
    ) || ($onehot0(
        o_accept
    ) && ((o_accept & ~i_grant) == '0)))
    else $error("accept %b is not a single grant of %b", o_accept, i_grant);

    a_accept_when_granted :
    assert final ($isunknown({i_grant, i_tier, i_ptr}) || (i_grant == '0) || (o_accept != '0))
    else $error("grants %b but no accept", i_grant);
  end

endmodule
