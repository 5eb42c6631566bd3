// Allocator grant of one output
module iw_alloc_grant
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int IN_W      = $clog2(NUM_PORTS)
) (
    input logic [NUM_PORTS-1:0] i_req,
    input logic [NUM_PORTS-1:0] i_in_class,
    input logic [     IN_W-1:0] i_ptr,

    output logic [NUM_PORTS-1:0] o_grant
);

  localparam int STAGES = $clog2(NUM_PORTS);

  logic [NUM_PORTS-1:0]      in_class;
  logic [NUM_PORTS-1:0]      upper;
  logic [3:0][NUM_PORTS-1:0] sets;
  logic [3:0][NUM_PORTS-1:0] first;

  // Find the requests on the chosen class, and those at or above the pointer
  always_comb begin
    in_class = i_req & i_in_class;
    for (int i = 0; i < NUM_PORTS; i++) begin
      upper[i] = IN_W'(i) >= i_ptr;
    end
  end

  // Take the lowest request of each set in parallel
  // The sets in order of preference are the chosen class at or above the pointer, the chosen
  // class, any class at or above the pointer, and any class.
  always_comb begin
    sets = {i_req, i_req & upper, in_class, in_class & upper};
    for (int k = 0; k < 4; k++) begin
      logic [NUM_PORTS-1:0] seen;
      seen = sets[k];
      for (int s = 0; s < STAGES; s++) begin
        seen = seen | (seen << (1 << s));
      end
      first[k] = sets[k] & ~(seen << 1);
    end
  end

  // Grant from the first set that holds a request
  always_comb begin
    if (sets[0] != '0) begin
      o_grant = first[0];
    end else if (sets[1] != '0) begin
      o_grant = first[1];
    end else if (sets[2] != '0) begin
      o_grant = first[2];
    end else begin
      o_grant = first[3];
    end
  end

  // Output checks
  always_comb begin
    a_grant_requested :
    assert final ($isunknown(
        {i_req, i_in_class, i_ptr}
    ) || ($onehot0(
        o_grant
    ) && ((o_grant & ~i_req) == '0)))
    else $error("grant %b is not a single request of %b", o_grant, i_req);

    a_grant_when_requested :
    assert final ($isunknown({i_req, i_in_class, i_ptr}) || (i_req == '0) || (o_grant != '0))
    else $error("requests %b but no grant", i_req);
  end

endmodule
