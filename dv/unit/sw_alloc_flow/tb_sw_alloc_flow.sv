// Switch allocator single-flow test
module tb_sw_alloc_flow;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000;
  localparam int CASES = 2;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic [CASES-1:0] done;
  int unsigned errors[CASES];

  // One flow of single-beat packets, which must commit every cycle
  tb_sw_alloc_case #(
      .NUM_PORTS (32),
      .CASE_ID   (0),
      .MODE      (1),
      .FLOW_BEATS(1)
  ) single (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  // One flow of 2-beat packets, which must commit every other cycle
  tb_sw_alloc_case #(
      .NUM_PORTS (32),
      .CASE_ID   (1),
      .MODE      (1),
      .FLOW_BEATS(2)
  ) double (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[1]),
      .o_errors(errors[1])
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
        $fatal(1, "watchdog: %0d cycles, done %b", cycle, done);
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_sw_alloc_flow: seed %0d", seed);
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (&done === 1'b1);
    if (errors[0] + errors[1] != 0) begin
      $fatal(1, "tb_sw_alloc_flow: %0d errors", errors[0] + errors[1]);
    end
    $display("TEST sw_alloc_flow PASSED");
    $finish;
  end

endmodule
