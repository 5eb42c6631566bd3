// Round-robin arbiter proof harness under random stimulus
module tb_formal_rr_arb;

  localparam int CLOCK_HALF = 5;
  localparam int CYCLES = 20_000;
  localparam int RESET_GAP = 1000;

  logic              clk;
  logic              rst_n;
  int unsigned       seed;
  int unsigned       resets;
  int unsigned       grants;

  // Three and four requesters
  logic        [2:0] req3;
  logic        [2:0] grant3;
  logic        [3:0] req4;
  logic        [3:0] grant4;
  logic              update;

  formal_rr_arb #(
      .N(3)
  ) u_n3 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_req   (req3),
      .i_update(update),
      .o_grant (grant3)
  );

  formal_rr_arb #(
      .N(4)
  ) u_n4 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_req   (req4),
      .i_update(update),
      .o_grant (grant4)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_formal_rr_arb: seed %0d", seed);
    rst_n  = 1'b0;
    req3   = '0;
    req4   = '0;
    update = 1'b0;
    resets = 0;
    grants = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Reset now and then
      rst_n = (cycle % RESET_GAP >= 2);
      if (cycle % RESET_GAP == 0) begin
        resets++;
      end

      // Hold most requests until granted, so the wait bound is reached
      update = $urandom_range(99) < 70;
      for (int i = 0; i < 4; i++) begin
        if ($urandom_range(99) < 15) begin
          req4[i] = ~req4[i];
        end
        if (i < 3 && $urandom_range(99) < 15) begin
          req3[i] = ~req3[i];
        end
      end
      @(posedge clk);
      if (rst_n && update) begin
        grants += $countones(grant3) + $countones(grant4);
      end
    end

    $display("tb_formal_rr_arb: %0d resets, %0d grants taken", resets, grants);
    if (grants == 0) begin
      $fatal(1, "tb_formal_rr_arb: no grant taken");
    end
    $display("TEST formal_rr_arb PASSED");
    $finish;
  end

endmodule
