// Command queue proof harness under random stimulus
module tb_formal_cmdq;

  import iw_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int CYCLES = 20_000;
  localparam int RESET_GAP = 400;
  localparam int TOKENS_MIN = 20;

  logic                                 clk;
  logic                                 rst_n;
  logic        [       1:0]             push;
  logic        [       1:0][CELL_W-1:0] push_head;
  logic                                 pop;
  logic        [CELL_W-1:0]             tag;
  logic                                 valid;
  logic        [CELL_W-1:0]             head;
  logic                                 token_out;

  int unsigned                          seed;
  int unsigned                          held;
  int unsigned                          tokens;
  int unsigned                          resets;
  logic                                 tag_pushed;

  formal_cmdq u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push),
      .i_push_head(push_head),
      .i_pop      (pop),
      .i_tag      (tag),
      .o_valid    (valid),
      .o_head     (head),
      .o_token_out(token_out)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Pick a head other than the tag
  function automatic logic [CELL_W-1:0] other_head();
    logic [CELL_W-1:0] value;
    value = CELL_W'($urandom());
    return (value == tag) ? value + CELL_W'(1) : value;
  endfunction

  // Drive one cycle within the harness's assumptions
  task automatic drive();
    int unsigned room;
    push = '0;
    pop  = 1'b0;
    room = NUM_CELLS - held;
    if (valid && $urandom_range(99) < 55) begin
      pop = 1'b1;
      room++;
    end
    for (int p = 0; p < 2; p++) begin
      push_head[p] = other_head();
      if (room > 0 && $urandom_range(99) < 45) begin
        push[p] = 1'b1;
        room--;
        if (!tag_pushed && $urandom_range(99) < 10) begin
          push_head[p] = tag;
          tag_pushed   = 1'b1;
        end
      end
    end
    held = NUM_CELLS - room;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_formal_cmdq: seed %0d, %0d cells", seed, NUM_CELLS);
    rst_n = 1'b0;
    push = '0;
    push_head = '0;
    pop = 1'b0;
    tag = '0;
    tokens = 0;
    resets = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Reset now and then, and follow a new tag after each reset
      if (cycle % RESET_GAP < 2) begin
        rst_n = 1'b0;
        push = '0;
        pop = 1'b0;
        held = 0;
        tag_pushed = 1'b0;
        tag = CELL_W'($urandom());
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

    $display("tb_formal_cmdq: %0d resets, %0d followed heads popped", resets, tokens);
    if (tokens < TOKENS_MIN) begin
      $fatal(1, "tb_formal_cmdq: only %0d followed heads popped", tokens);
    end
    $display("TEST formal_cmdq PASSED");
    $finish;
  end

endmodule
