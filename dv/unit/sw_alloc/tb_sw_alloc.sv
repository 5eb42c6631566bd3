// Switch allocator unit testbench
module tb_sw_alloc;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam int CASES = 3;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic [CASES-1:0] done;
  int unsigned errors[CASES];

  // Default build at full size
  tb_sw_alloc_case #(
      .NUM_PORTS    (32),
      .ADAPTIVE_EN  (1),
      .RETRY_EN     (1),
      .CASE_ID      (0),
      .RANDOM_CYCLES(4_000),
      .RUN_RESETS   (1)
  ) full (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  // Base build, eight ports
  tb_sw_alloc_case #(
      .NUM_PORTS    (8),
      .ADAPTIVE_EN  (0),
      .RETRY_EN     (0),
      .CASE_ID      (1),
      .RANDOM_CYCLES(12_000),
      .RUN_RESETS   (1)
  ) base (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  // Default build, eight ports
  tb_sw_alloc_case #(
      .NUM_PORTS    (8),
      .ADAPTIVE_EN  (1),
      .RETRY_EN     (1),
      .CASE_ID      (2),
      .RANDOM_CYCLES(12_000),
      .RUN_RESETS   (1)
  ) edges (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[2]),
      .o_errors(errors[2])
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
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_sw_alloc: seed %0d", seed);
    void'($urandom(seed));
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (&done === 1'b1);
    total = 0;
    for (int c = 0; c < CASES; c++) begin
      total += errors[c];
    end
    if (total != 0) begin
      $fatal(1, "tb_sw_alloc: %0d errors", total);
    end
    $display("TEST sw_alloc PASSED");
    $finish;
  end

endmodule
