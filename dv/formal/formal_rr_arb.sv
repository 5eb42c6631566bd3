// Round-robin arbiter proof harness
module formal_rr_arb #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [N-1:0] i_req,
    input logic         i_update,

    output logic [N-1:0] o_grant
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1);

  logic [IDX_W-1:0] grant_idx;

  iw_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_update   (i_update),
      .o_grant    (o_grant),
      .o_grant_idx(grant_idx)
  );

  // Mark the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Count the grants that others took while each requester kept requesting
  // A grant counts only with i_update, which is when the arbiter moves on.
  logic [N-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || (i_update && o_grant[i])) begin
        wait_r[i] <= '0;
      end else if (i_update && o_grant != '0 && wait_r[i] != '1) begin
        wait_r[i] <= wait_r[i] + WAIT_W'(1);
      end
    end
  end

  formal_rr_arb_checks #(
      .N(N)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_first    (first_r),
      .i_req      (i_req),
      .i_grant    (o_grant),
      .i_grant_idx(grant_idx),
      .i_wait     (wait_r)
  );

endmodule
