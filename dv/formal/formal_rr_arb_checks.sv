// Round-robin arbiter properties
module formal_rr_arb_checks #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first,

    input logic [                        N-1:0]                    i_req,
    input logic [                        N-1:0]                    i_grant,
    input logic [((N > 1) ? $clog2(N) : 1)-1:0]                    i_grant_idx,
    input logic [                        N-1:0][$clog2(N + 1)-1:0] i_wait
);

  // Environment
  m_reset_first :
  assume property (@(posedge i_clk) !i_first || !i_rst_n);

  // Grants
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & (i_grant - N'(1))) == '0)
  else $error("grant %b is not one-hot", $sampled(i_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~i_req) == '0)
  else $error("grant %b without a request %b", $sampled(i_grant), $sampled(i_req));

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req == '0 || i_grant != '0)
  else $error("requests %b but no grant", $sampled(i_req));

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant == '0 || i_grant[i_grant_idx])
  else $error("grant %b does not match index %0d", $sampled(i_grant), $sampled(i_grant_idx));

  // Progress
  // A requester that keeps requesting is granted within N-1 grants to others.
  logic [N-1:0] wait_over;

  always_comb begin
    for (int r = 0; r < N; r++) begin
      wait_over[r] = i_wait[r] > N - 1;
    end
  end

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_over == '0)
  else $error("requesters %b passed over by N or more grants", $sampled(wait_over));

endmodule
