// Staging FIFO proof harness under random stimulus
module tb_formal_stage;

  import iw_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int CYCLES = 20_000;
  localparam int RESET_GAP = 300;
  localparam int TOKENS_MIN = 20;
  localparam int DEPTH = 4;

  logic              clk;
  logic              rst_n;
  logic              valid;
  logic        [2:0] word;
  beat_sb_t          sb;
  logic              pop;
  logic        [2:0] tag;
  logic              out_valid;
  logic        [2:0] out_word;
  logic              token_out;

  int unsigned       seed;
  int unsigned       held;
  int unsigned       tokens;
  int unsigned       resets;
  logic              tag_pushed;

  formal_stage #(
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (valid),
      .i_word     (word),
      .i_sb       (sb),
      .i_pop      (pop),
      .i_tag      (tag),
      .o_valid    (out_valid),
      .o_word     (out_word),
      .o_token_out(token_out)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Drive one cycle within the harness's assumptions
  task automatic drive();
    pop = out_valid && $urandom_range(99) < 45;
    if (pop) begin
      held--;
    end
    valid = held < DEPTH && $urandom_range(99) < 50;
    word  = 3'($urandom());
    if (word == tag) begin
      word = word + 3'(1);
    end
    if (valid && !tag_pushed && $urandom_range(99) < 10) begin
      word = tag;
      tag_pushed = 1'b1;
    end
    sb = beat_sb_t'($urandom());
    if (valid) begin
      held++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_formal_stage: seed %0d, depth %0d, %0d-bit beats", seed, DEPTH, BEAT_W);
    rst_n = 1'b0;
    valid = 1'b0;
    word = '0;
    sb = '0;
    pop = 1'b0;
    tag = '0;
    tokens = 0;
    resets = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Reset now and then, and follow a new tag after each reset
      if (cycle % RESET_GAP < 2) begin
        rst_n = 1'b0;
        valid = 1'b0;
        pop = 1'b0;
        held = 0;
        tag_pushed = 1'b0;
        tag = 3'($urandom());
        if (cycle % RESET_GAP == 0) begin
          resets++;
        end
      end else begin
        rst_n = 1'b1;
        drive();
      end
      @(posedge clk);
      if (rst_n && token_out) begin
        tokens++;
      end
    end

    $display("tb_formal_stage: %0d resets, %0d followed words popped", resets, tokens);
    if (tokens < TOKENS_MIN) begin
      $fatal(1, "tb_formal_stage: only %0d followed words popped", tokens);
    end
    $display("TEST formal_stage PASSED");
    $finish;
  end

endmodule
