// Clock, reset and verdict of a reset check
`timescale 1ns / 1ps

module gate_reset_run #(
    parameter string TEST         = "",
    parameter int    RESET_CYCLES = 1,
    parameter int    CHECK_CYCLES = 5000
) (
    output logic o_clk,
    output logic o_rst_n,
    output logic o_check
);
  localparam realtime HALF_PERIOD = 1.111ns;

  initial begin
    o_clk = 1'b0;
    forever #(HALF_PERIOD) o_clk = ~o_clk;
  end

  initial begin
    o_rst_n = 1'b0;
    o_check = 1'b0;
    $display("gate_reset: %s, reset for %0d cycles, then %0d cycles checked", TEST, RESET_CYCLES,
             CHECK_CYCLES);

    // Hold the reset, then release it a quarter period after the last reset edge
    // The outputs are first sampled on the falling edge that follows, so the
    // state left by the reset is checked too.
    repeat (RESET_CYCLES) @(posedge o_clk);
    #(HALF_PERIOD / 2);
    o_rst_n = 1'b1;
    o_check = 1'b1;

    // Count the cycles after reset
    repeat (CHECK_CYCLES) begin
      @(posedge o_clk);
      gate_reset_pkg::cycle++;
    end
    #(HALF_PERIOD + HALF_PERIOD / 2);
    o_check = 1'b0;

    if (gate_reset_pkg::samples == 0) begin
      $error("gate_reset: no output was sampled");
      $display("TEST %s FAILED with 1 errors", TEST);
    end else if (gate_reset_pkg::unknown > 0) begin
      $error("gate_reset: %0d samples held x or z", gate_reset_pkg::unknown);
      $display("TEST %s FAILED with %0d errors", TEST, gate_reset_pkg::unknown);
    end else begin
      $display("gate_reset: %0d samples, all known", gate_reset_pkg::samples);
      $display("TEST %s PASSED", TEST);
    end
    $finish;
  end
endmodule
