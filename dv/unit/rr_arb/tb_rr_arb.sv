// Round-robin arbiter unit testbench
module tb_rr_arb;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 100_000;
  localparam int CASES = 7;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic [CASES-1:0] done;
  int unsigned errors[CASES];
  int unsigned checks[CASES];

  // Sizes: one requester, odd counts, powers of two and a crossbar column
  tb_rr_arb_case #(
      .N      (1),
      .CASE_ID(0)
  ) size_1 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_rr_arb_case #(
      .N      (2),
      .CASE_ID(1)
  ) size_2 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  tb_rr_arb_case #(
      .N      (3),
      .CASE_ID(2)
  ) size_3 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  tb_rr_arb_case #(
      .N      (4),
      .CASE_ID(3)
  ) size_4 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  tb_rr_arb_case #(
      .N      (5),
      .CASE_ID(4)
  ) size_5 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  tb_rr_arb_case #(
      .N      (8),
      .CASE_ID(5)
  ) size_8 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  tb_rr_arb_case #(
      .N      (33),
      .CASE_ID(6)
  ) size_33 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[6]),
      .o_errors(errors[6]),
      .o_checks(checks[6])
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
    int unsigned total_errors;
    int unsigned total_checks;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_rr_arb: seed %0d", seed);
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
    $display("tb_rr_arb: %0d cycle checks over %0d sizes, %0d errors", total_checks, CASES,
             total_errors);
    if (total_errors != 0) begin
      $fatal(1, "tb_rr_arb: %0d errors", total_errors);
    end
    $display("TEST rr_arb PASSED");
    $finish;
  end

endmodule
