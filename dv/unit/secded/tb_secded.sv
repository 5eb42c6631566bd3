// SECDED unit testbench
module tb_secded;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int CASES = 8;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic [CASES-1:0] done;
  int unsigned errors[CASES];
  longint unsigned checks[CASES];

  // Widths: table entries, buffer words and descriptors
  tb_secded_case #(
      .DATA_W (7),
      .CASE_ID(0)
  ) width_7 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_secded_case #(
      .DATA_W (8),
      .CASE_ID(1)
  ) width_8 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  tb_secded_case #(
      .DATA_W (11),
      .CASE_ID(2)
  ) width_11 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  tb_secded_case #(
      .DATA_W (12),
      .CASE_ID(3)
  ) width_12 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  tb_secded_case #(
      .DATA_W (26),
      .CASE_ID(4)
  ) width_26 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  tb_secded_case #(
      .DATA_W (39),
      .CASE_ID(5)
  ) width_39 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  tb_secded_case #(
      .DATA_W (57),
      .CASE_ID(6)
  ) width_57 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[6]),
      .o_errors(errors[6]),
      .o_checks(checks[6])
  );

  tb_secded_case #(
      .DATA_W (64),
      .CASE_ID(7)
  ) width_64 (
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[7]),
      .o_errors(errors[7]),
      .o_checks(checks[7])
  );

  // Clock for the watchdog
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
    int unsigned total_errors;
    longint unsigned total_checks;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_secded: seed %0d", seed);
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (&done === 1'b1);

    total_errors = 0;
    total_checks = 0;
    for (int c = 0; c < CASES; c++) begin
      total_errors += errors[c];
      total_checks += checks[c];
    end
    $display("tb_secded: %0d checks over %0d widths, %0d errors", total_checks, CASES,
             total_errors);
    if (total_errors != 0) begin
      $fatal(1, "tb_secded: %0d errors", total_errors);
    end
    $display("TEST secded PASSED");
    $finish;
  end

endmodule
