// Equivalence check
module pick_miter_checks (
    input logic i_clk,
    input logic i_same
);

  always_comb begin
    assert (i_same);
  end

endmodule
