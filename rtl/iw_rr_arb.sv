// Round-robin arbiter
module iw_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_update,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // Check the size
  if (N < 1) begin : g_size_check
    $error("iw_rr_arb needs N of 1 or more, not %0d", N);
  end

  logic [N-1:0] upper_r;
  logic [N-1:0] upper_nxt;
  logic [N-1:0] upper_req;
  logic [N-1:0] pick;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  // Prefer requests at or above the pointer
  // The pointer is kept as the mask of the indices at or above it, so no decoder sits on the path.
  assign upper_req = i_req & upper_r;
  assign pick = (upper_req != '0) ? upper_req : i_req;

  // Take the lowest set bit
  assign grant = pick & (~pick + N'(1));

  // Encode the grant
  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx = grant_idx | IDX_W'(i);
      end
    end
  end

  // Move the pointer one past the grant
  // A grant of the top index leaves an empty mask, which acts as index 0.
  assign upper_nxt = ~((grant - N'(1)) | grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= '1;
    end else if (i_update && (grant != '0)) begin
      upper_r <= upper_nxt;
    end
  end

  assign o_grant = grant;
  assign o_grant_idx = grant_idx;

  // Grant checks
  // Every check also needs the sampled reset high, because disable iff sees the
  // new reset value at the edge that releases it, while the logic was still in reset.
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
      {i_req, i_update}
  ))
  else $error("i_req or i_update is unknown");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(o_grant))
  else $error("grant %b is not one-hot", o_grant);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> (o_grant & ~i_req) == '0)
  else $error("grant %b without a request %b", o_grant, i_req);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && (i_req != '0) |-> o_grant != '0)
  else $error("requests %b but no grant", i_req);

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (o_grant != '0) |-> o_grant[o_grant_idx])
  else $error("grant %b does not match index %0d", o_grant, o_grant_idx);

  a_pointer_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |-> (~upper_r & (~upper_r + N'(1))) == '0)
  else $error("pointer mask %b is not contiguous from the top", upper_r);

endmodule
