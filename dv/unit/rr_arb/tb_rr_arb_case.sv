// Round-robin arbiter checks at one size
module tb_rr_arb_case #(
    parameter int N = 4,
    parameter int CASE_ID = 0
) (
    input  logic        i_clk,
    input  logic        i_start,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 20_000;
  localparam int PHASE_CYCLES = 400;
  localparam int RESET_PERCENT_X10 = 2;

  logic rst_n;
  logic [N-1:0] req;
  logic update;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  int pointer;
  logic [N-1:0] consumed;
  int unsigned wraps;
  int unsigned resets;
  int unsigned grants[N];

  iw_rr_arb #(
      .N(N)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_update   (update),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // Find the first request at or after the pointer
  function automatic int expected_winner();
    for (int step = 0; step < N; step++) begin
      if (req[(pointer+step)%N] === 1'b1) begin
        return (pointer + step) % N;
      end
    end
    return -1;
  endfunction

  // Compare the grant with the model and move the model pointer
  task automatic check_and_update();
    int winner;
    logic [N-1:0] expected;
    consumed = '0;
    if (rst_n !== 1'b1) begin
      pointer = 0;
      return;
    end
    winner   = expected_winner();
    expected = (winner < 0) ? '0 : (N'(1) << winner);
    o_checks++;
    if (grant !== expected) begin
      o_errors++;
      $error("arb %0d: requests %b pointer %0d: grant %b, expected %b", N, req, pointer, grant,
             expected);
    end else if (winner >= 0 && grant_idx !== IDX_W'(winner)) begin
      o_errors++;
      $error("arb %0d: grant index %0d, expected %0d", N, grant_idx, winner);
    end
    if (update === 1'b1 && winner >= 0) begin
      grants[winner]++;
      consumed[winner] = 1'b1;
      if (winner == N - 1) begin
        wraps++;
      end
      pointer = (winner + 1) % N;
    end
  endtask

  initial begin
    int unsigned density;
    int unsigned update_percent;
    bit held;
    logic [N-1:0] next_req;

    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    wraps = 0;
    resets = 0;
    pointer = 0;
    consumed = '0;
    foreach (grants[i]) begin
      grants[i] = 0;
    end
    rst_n = 1'b0;
    req = '0;
    update = 1'b0;
    wait (i_start === 1'b1);
    process::self().srandom(i_seed * 16 + CASE_ID);
    repeat (2) @(posedge i_clk);
    density = 50;
    update_percent = 50;
    held = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      check_and_update();

      // Change the request density from phase to phase
      if (cycle % PHASE_CYCLES == 0) begin
        density = $urandom_range(3) == 0 ? 100 : $urandom_range(5, 95);
        update_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(10, 90);
        held = 1'($urandom());
      end

      // Reset now and then, with requests still arriving
      if (rst_n === 1'b1 && $urandom_range(999) < RESET_PERCENT_X10) begin
        rst_n <= 1'b0;
        resets++;
      end else begin
        rst_n <= 1'b1;
      end

      // Draw new requests, or hold each one until it is granted
      for (int i = 0; i < N; i++) begin
        if (held) begin
          next_req[i] = (req[i] && !consumed[i]) || ($urandom_range(99) < density / 4);
        end else begin
          next_req[i] = ($urandom_range(99) < density);
        end
      end
      req <= next_req;
      update <= ($urandom_range(99) < update_percent);
    end

    @(posedge i_clk);
    req <= '0;
    update <= 1'b0;
    $display("tb_rr_arb: n %0d: %0d checks, %0d wraps, %0d resets, %0d errors", N, o_checks, wraps,
             resets, o_errors);
    for (int i = 0; i < N; i++) begin
      if (grants[i] == 0) begin
        o_errors++;
        $error("arb %0d: requester %0d never granted", N, i);
      end
    end
    if ((N > 1 && wraps == 0) || resets == 0) begin
      o_errors++;
      $error("arb %0d: stimulus missed a case", N);
    end
    o_done = 1'b1;
  end

endmodule
