// RAM wrapper unit testbench
module tb_ram;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 100_000;
  localparam int CASES = 10;

  logic clk;
  logic start;
  int unsigned seed;
  longint unsigned cycle;
  logic [CASES-1:0] done;
  int unsigned errors[CASES];
  int unsigned checks[CASES];

  // Sizes in flops: an odd depth and a power of two for each wrapper
  tb_ram_case #(
      .DEPTH   (20),
      .WIDTH   (16),
      .TWO_PORT(1'b0),
      .CASE_ID (0)
  ) one_port_20 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_ram_case #(
      .DEPTH   (64),
      .WIDTH   (72),
      .TWO_PORT(1'b0),
      .CASE_ID (1)
  ) one_port_64 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  tb_ram_case #(
      .DEPTH   (20),
      .WIDTH   (16),
      .TWO_PORT(1'b1),
      .CASE_ID (2)
  ) two_port_20 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  tb_ram_case #(
      .DEPTH   (64),
      .WIDTH   (72),
      .TWO_PORT(1'b1),
      .CASE_ID (3)
  ) two_port_64 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  // Sizes on macros: several rows and columns, a part-filled last row, and
  // entries that share a macro word two, four and eight to one
  tb_ram_case #(
      .DEPTH   (600),
      .WIDTH   (300),
      .TWO_PORT(1'b0),
      .CASE_ID (4)
  ) one_port_600 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  tb_ram_case #(
      .DEPTH   (300),
      .WIDTH   (110),
      .TWO_PORT(1'b1),
      .CASE_ID (5)
  ) two_port_300 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  tb_ram_case #(
      .DEPTH   (1000),
      .WIDTH   (20),
      .TWO_PORT(1'b1),
      .CASE_ID (6)
  ) two_port_1000 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[6]),
      .o_errors(errors[6]),
      .o_checks(checks[6])
  );

  tb_ram_case #(
      .DEPTH   (700),
      .WIDTH   (7),
      .TWO_PORT(1'b1),
      .CASE_ID (7)
  ) two_port_700 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[7]),
      .o_errors(errors[7]),
      .o_checks(checks[7])
  );

  tb_ram_case #(
      .DEPTH   (16),
      .WIDTH   (1024),
      .TWO_PORT(1'b1),
      .CASE_ID (8)
  ) two_port_16 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[8]),
      .o_errors(errors[8]),
      .o_checks(checks[8])
  );

  tb_ram_case #(
      .DEPTH   (2000),
      .WIDTH   (12),
      .TWO_PORT(1'b1),
      .CASE_ID (9)
  ) two_port_2000 (
      .i_clk   (clk),
      .i_start (start),
      .i_seed  (seed),
      .o_done  (done[9]),
      .o_errors(errors[9]),
      .o_checks(checks[9])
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
    $display("tb_ram: seed %0d", seed);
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
    $display("tb_ram: %0d cycle checks over %0d sizes, %0d errors", total_checks, CASES,
             total_errors);
    if (total_errors != 0) begin
      $fatal(1, "tb_ram: %0d errors", total_errors);
    end
    $display("TEST ram PASSED");
    $finish;
  end

endmodule
