// Rotating priority pick
module iw_alloc_pick #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_req,
    input  logic [IDX_W-1:0] i_ptr,
    output logic [    N-1:0] o_grant
);

  localparam int STAGES = (N > 1) ? $clog2(N) : 1;

  if (N < 1) begin : g_size_check
    $error("iw_alloc_pick needs N of 1 or more, not %0d", N);
  end

  logic [N-1:0] upper;
  logic [N-1:0] seen_upper;
  logic [N-1:0] seen_all;

  // Prefer requests at or above the pointer
  always_comb begin
    for (int n = 0; n < N; n++) begin
      upper[n] = i_req[n] && (IDX_W'(n) >= i_ptr);
    end
  end

  // Find the lowest set bit above the pointer and overall at once, through log-depth prefix ORs
  // Both are ready when the test for a request above the pointer is, so the choice between them
  // adds one level and not a second prefix.
  always_comb begin
    seen_upper = upper;
    seen_all   = i_req;
    for (int s = 0; s < STAGES; s++) begin
      seen_upper = seen_upper | (seen_upper << (1 << s));
      seen_all   = seen_all | (seen_all << (1 << s));
    end
  end

  assign o_grant = (upper != '0) ? (upper & ~(seen_upper << 1)) : (i_req & ~(seen_all << 1));

  // Output checks
  always_comb begin
    a_grant_onehot :
    assert final ($isunknown({i_req, i_ptr}) || ($onehot0(o_grant) && ((o_grant & ~i_req) == '0)))
    else $error("pick %b is not one of the requests %b", o_grant, i_req);

    a_grant_when_requested :
    assert final ($isunknown({i_req, i_ptr}) || (i_req == '0) || (o_grant != '0))
    else $error("requests %b but no pick", i_req);
  end

endmodule
