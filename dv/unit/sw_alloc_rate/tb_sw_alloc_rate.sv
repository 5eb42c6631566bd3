// Switch allocator throughput test
module tb_sw_alloc_rate;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic done;
  int unsigned errors;

  // Default build at full size, uniform 256-byte traffic at 400 Gb/s
  tb_sw_alloc_case #(
      .NUM_PORTS  (32),
      .CASE_ID    (0),
      .MODE       (2),
      .RATE_WARMUP(1_000),
      .RATE_CYCLES(10_000)
  ) full (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done),
      .o_errors(errors)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_sw_alloc_rate: seed %0d", seed);
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (done === 1'b1);
    if (errors != 0) begin
      $fatal(1, "tb_sw_alloc_rate: %0d errors", errors);
    end
    $display("TEST sw_alloc_rate PASSED");
    $finish;
  end

endmodule
