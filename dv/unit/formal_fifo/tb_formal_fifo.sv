// FIFO proof harness under random stimulus
module tb_formal_fifo;

  localparam int CLOCK_HALF = 5;
  localparam int CYCLES = 20_000;
  localparam int RESET_GAP = 200;
  localparam int TOKENS_MIN = 20;
  localparam int WIDTH = 3;

  logic                         clk;
  logic                         rst_n;
  int unsigned                  seed;
  int unsigned                  resets;
  int unsigned                  tokens     [2];

  // Depth 3 reads by compare, depth 4 by index
  logic        [1:0]            push;
  logic        [1:0][WIDTH-1:0] wdata;
  logic        [1:0]            pop;
  logic        [1:0][WIDTH-1:0] tag;
  logic        [1:0][WIDTH-1:0] rdata;
  logic        [1:0]            empty;
  logic        [1:0]            full;
  logic        [1:0]            token_out;
  logic        [1:0]            tag_pushed;

  formal_fifo #(
      .DEPTH(3),
      .WIDTH(WIDTH)
  ) u_depth3 (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push[0]),
      .i_wdata    (wdata[0]),
      .i_pop      (pop[0]),
      .i_tag      (tag[0]),
      .o_rdata    (rdata[0]),
      .o_empty    (empty[0]),
      .o_full     (full[0]),
      .o_token_out(token_out[0])
  );

  formal_fifo #(
      .DEPTH(4),
      .WIDTH(WIDTH)
  ) u_depth4 (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push[1]),
      .i_wdata    (wdata[1]),
      .i_pop      (pop[1]),
      .i_tag      (tag[1]),
      .o_rdata    (rdata[1]),
      .o_empty    (empty[1]),
      .o_full     (full[1]),
      .o_token_out(token_out[1])
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Drive one cycle of one FIFO within the harness's assumptions
  task automatic drive(input int f);
    pop[f]   = !empty[f] && $urandom_range(99) < 50;
    push[f]  = (!full[f] || pop[f]) && $urandom_range(99) < 50;
    wdata[f] = WIDTH'($urandom());
    if (wdata[f] == tag[f]) begin
      wdata[f] = wdata[f] + WIDTH'(1);
    end
    if (push[f] && !tag_pushed[f] && $urandom_range(99) < 15) begin
      wdata[f]      = tag[f];
      tag_pushed[f] = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_formal_fifo: seed %0d", seed);
    rst_n = 1'b0;
    push = '0;
    pop = '0;
    wdata = '0;
    tag = '0;
    resets = 0;
    tokens = '{0, 0};

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Reset now and then, and follow new tags after each reset
      if (cycle % RESET_GAP < 2) begin
        rst_n = 1'b0;
        push = '0;
        pop = '0;
        tag_pushed = '0;
        tag = {WIDTH'($urandom()), WIDTH'($urandom())};
        if (cycle % RESET_GAP == 0) begin
          resets++;
        end
      end else begin
        rst_n = 1'b1;
        drive(0);
        drive(1);
      end
      @(posedge clk);
      for (int f = 0; f < 2; f++) begin
        if (rst_n && token_out[f]) begin
          tokens[f]++;
        end
      end
    end

    $display("tb_formal_fifo: %0d resets, %0d and %0d followed words popped at depths 3 and 4",
             resets, tokens[0], tokens[1]);
    if (tokens[0] < TOKENS_MIN || tokens[1] < TOKENS_MIN) begin
      $fatal(1, "tb_formal_fifo: only %0d and %0d followed words popped", tokens[0], tokens[1]);
    end
    $display("TEST formal_fifo PASSED");
    $finish;
  end

endmodule
