// Known-value check of one output group
`timescale 1ns / 1ps

module gate_known #(
    parameter string NAME = "",
    parameter int    W    = 1
) (
    input logic         i_clk,
    input logic         i_check,
    input logic         i_when,
    input logic [W-1:0] i_value
);
  int unsigned samples = 0;
  int unsigned unknown = 0;

  // Sample on the falling edge, half a cycle after the outputs change
  always @(negedge i_clk) begin
    if (i_check && i_when === 1'b1) begin
      samples++;
      gate_reset_pkg::samples++;
      if ($isunknown(i_value)) begin
        unknown++;
        gate_reset_pkg::note_unknown(NAME);
      end
    end
  end

  final gate_reset_pkg::tabulate(NAME, samples, unknown);
endmodule
