// FIFO checks at one size
module tb_fifo_case #(
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 8,
    parameter int CASE_ID = 0
) (
    input  logic        i_clk,
    input  logic        i_start,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 20_000;
  localparam int PHASE_CYCLES = 500;
  localparam int RESET_PERCENT_X10 = 2;

  logic rst_n;
  logic push;
  logic pop;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int unsigned push_when_full;
  int unsigned pop_to_empty;
  int unsigned fill_to_full;
  int unsigned resets;

  iw_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_wdata(wdata),
      .i_pop  (pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // Random data word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b++) begin
      word[b] = 1'($urandom());
    end
    return word;
  endfunction

  // Compare the outputs with the model
  task automatic check_outputs();
    o_checks++;
    if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH) ||
        count !== COUNT_W'(model.size())) begin
      o_errors++;
      $error("fifo %0dx%0d: empty %b full %b count %0d, model holds %0d", DEPTH, WIDTH, empty,
             full, count, model.size());
    end else if (model.size() > 0 && rdata !== model[0]) begin
      o_errors++;
      $error("fifo %0dx%0d: head %h, expected %h", DEPTH, WIDTH, rdata, model[0]);
    end
  endtask

  // Apply the sampled requests to the model
  task automatic update_model();
    if (rst_n !== 1'b1) begin
      model.delete();
      return;
    end
    if (push === 1'b1 && pop === 1'b1 && model.size() == DEPTH) begin
      push_when_full++;
    end
    if (pop === 1'b1) begin
      void'(model.pop_front());
      if (model.size() == 0 && push !== 1'b1) begin
        pop_to_empty++;
      end
    end
    if (push === 1'b1) begin
      model.push_back(wdata);
      if (model.size() == DEPTH) begin
        fill_to_full++;
      end
    end
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    bit do_pop;
    bit do_push;

    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    push_when_full = 0;
    pop_to_empty = 0;
    fill_to_full = 0;
    resets = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    wait (i_start === 1'b1);
    process::self().srandom(i_seed * 16 + CASE_ID);
    repeat (2) @(posedge i_clk);
    push_percent = 50;
    pop_percent  = 50;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      if (rst_n === 1'b1) begin
        check_outputs();
      end
      update_model();

      // Change the traffic mix from phase to phase
      if (cycle % PHASE_CYCLES == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 95;
            pop_percent  = 95;
          end
          default: begin
            push_percent = $urandom_range(100);
            pop_percent  = $urandom_range(100);
          end
        endcase
      end

      // Reset now and then, with requests still arriving
      if (rst_n === 1'b1 && $urandom_range(999) < RESET_PERCENT_X10) begin
        rst_n <= 1'b0;
        push  <= 1'($urandom());
        pop   <= 1'($urandom());
        wdata <= random_word();
        resets++;
        continue;
      end
      rst_n <= 1'b1;

      // Pick legal requests, with a push in the first cycle after reset
      do_pop  = (model.size() > 0) && ($urandom_range(99) < pop_percent);
      do_push = (model.size() < DEPTH || do_pop) && ($urandom_range(99) < push_percent);
      if (rst_n !== 1'b1) begin
        do_pop  = 1'b0;
        do_push = 1'b1;
      end
      push  <= do_push;
      pop   <= do_pop;
      wdata <= random_word();
    end

    @(posedge i_clk);
    push <= 1'b0;
    pop  <= 1'b0;
    $display(
        "tb_fifo: depth %0d width %0d: %0d checks, %0d fills, %0d push-pop when full, %0d drains, %0d resets, %0d errors",
        DEPTH, WIDTH, o_checks, fill_to_full, push_when_full, pop_to_empty, resets, o_errors);
    if (fill_to_full == 0 || push_when_full == 0 || pop_to_empty == 0 || resets == 0) begin
      o_errors++;
      $error("fifo %0dx%0d: stimulus missed a case", DEPTH, WIDTH);
    end
    o_done = 1'b1;
  end

endmodule
