// RAM wrapper checks at one size
module tb_ram_case #(
    parameter int DEPTH = 20,
    parameter int WIDTH = 16,
    parameter bit TWO_PORT = 1'b0,
    parameter int CASE_ID = 0
) (
    input  logic        i_clk,
    input  logic        i_start,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 20_000;
  localparam int PHASE_CYCLES = 500;

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  logic [ADDR_W-1:0] read_addr;
  int unsigned collisions;
  int unsigned held_over_write;
  int unsigned flips;
  int unsigned flip_addr;
  int unsigned flip_index;
  event flip_req;
  event flip_done;

  // Both wrappers take the same traffic; the one-port one never sees a read and a write together
  if (TWO_PORT) begin : g_two_port
    iw_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );

    always @(flip_req) begin
      dut.flip_bit(flip_addr, flip_index);
      ->flip_done;
    end
  end else begin : g_one_port
    iw_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .i_clk  (i_clk),
        .i_en   (wr_en || rd_en),
        .i_we   (wr_en),
        .i_addr (wr_en ? wr_addr : rd_addr),
        .i_wdata(wr_data),
        .o_rdata(rd_data)
    );

    always @(flip_req) begin
      dut.flip_bit(flip_addr, flip_index);
      ->flip_done;
    end
  end

  // Random data word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b++) begin
      word[b] = 1'($urandom());
    end
    return word;
  endfunction

  // Check the held read data, then apply the sampled accesses to the model
  task automatic check_and_update();
    if (expected_known) begin
      o_checks++;
      if (rd_data !== expected) begin
        o_errors++;
        $error("ram %0dx%0d two-port %0d: read data %h, expected %h", DEPTH, WIDTH, TWO_PORT,
               rd_data, expected);
      end
    end
    if (rd_en === 1'b1) begin
      expected = model[rd_addr];
      read_addr = rd_addr;
      expected_known = written[rd_addr];
      if (wr_en === 1'b1 && wr_addr == rd_addr && expected_known) begin
        collisions++;
      end
    end else if (wr_en === 1'b1 && expected_known && wr_addr == read_addr) begin
      held_over_write++;
    end
    if (wr_en === 1'b1) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
  endtask

  initial begin
    int unsigned write_percent;
    int unsigned read_percent;
    bit do_write;
    bit do_read;
    logic [ADDR_W-1:0] next_write;

    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    collisions = 0;
    held_over_write = 0;
    flips = 0;
    expected_known = 1'b0;
    expected = '0;
    foreach (written[a]) begin
      written[a] = 1'b0;
    end
    read_addr = '0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (i_start === 1'b1);
    process::self().srandom(i_seed * 16 + CASE_ID);
    write_percent = 90;
    read_percent  = 10;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge i_clk);
      check_and_update();

      // Flip a stored bit now and then, away from this edge's accesses to avoid a race
      if ($urandom_range(99) < 2) begin
        int unsigned addr;
        int unsigned index;
        addr  = $urandom_range(DEPTH - 1);
        index = $urandom_range(WIDTH - 1);
        if (written[addr] && !(wr_en === 1'b1 && wr_addr == addr) &&
            !(rd_en === 1'b1 && rd_addr == addr)) begin
          flip_addr  = addr;
          flip_index = index;
          ->flip_req;
          @(flip_done);
          model[addr][index] = ~model[addr][index];
          flips++;
        end
      end

      // Change the traffic mix from phase to phase
      if (cycle > 0 && cycle % PHASE_CYCLES == 0) begin
        write_percent = $urandom_range(10, 90);
        read_percent  = $urandom_range(10, 90);
      end

      // Pick accesses, often to one address
      do_write   = ($urandom_range(99) < write_percent);
      do_read    = ($urandom_range(99) < read_percent) && (TWO_PORT || !do_write);
      next_write = ADDR_W'($urandom_range(DEPTH - 1));

      // Aim some writes without a read at the address last read, because at the larger
      // depths a random address meets it too rarely to reach the hold case at every seed
      if (do_write && !do_read && $urandom_range(99) < 5) begin
        next_write = read_addr;
      end

      wr_en   <= do_write;
      wr_addr <= next_write;
      wr_data <= random_word();
      rd_en   <= do_read;
      rd_addr <= ($urandom_range(99) < 30) ? next_write : ADDR_W'($urandom_range(DEPTH - 1));
    end

    @(posedge i_clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    $display(
        "tb_ram: depth %0d width %0d two-port %0d: %0d checks, %0d same-address reads, %0d holds over a write, %0d flips, %0d errors",
        DEPTH, WIDTH, TWO_PORT, o_checks, collisions, held_over_write, flips, o_errors);
    if ((TWO_PORT && collisions == 0) || held_over_write == 0 || flips == 0) begin
      o_errors++;
      $error("ram %0dx%0d two-port %0d: stimulus missed a case", DEPTH, WIDTH, TWO_PORT);
    end
    o_done = 1'b1;
  end

endmodule
