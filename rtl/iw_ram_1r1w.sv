// One-read, one-write RAM wrapper
module iw_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Arrays up to this size stay in flops
  localparam int FLOP_BITS = 4096;

  // Macro tiling: narrow entries share a 64-bit macro word under the write
  // mask, wide ones take several columns of macros
  localparam int MACRO_WIDTH = 64;
  localparam int SLOTS = (WIDTH > MACRO_WIDTH / 2) ? 1 : (WIDTH > MACRO_WIDTH / 4) ? 2 :
      (WIDTH > MACRO_WIDTH / 8) ? 4 : 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WORDS = (DEPTH + SLOTS - 1) / SLOTS;
  localparam int MACRO_DEPTH = (WORDS <= 64) ? 64 : 128;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_INDEX_W = $clog2(MACRO_WIDTH);
  localparam int INDEX_W = $clog2(WIDTH);
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (SLOTS > 1) ? 1 : (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  // Check the size
  if (DEPTH < 2) begin : g_depth_check
    $error("iw_ram_1r1w needs DEPTH of 2 or more, not %0d", DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_store

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Read the old word when both ports name one address, held until the next read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
    task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
      mem_r[addr][index] = ~mem_r[addr][index];
    endtask
`endif

  end else begin : g_store

    logic [       ROW_W-1:0] wr_row;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [       PAD_W-1:0] wr_data_pad;
    logic [       PAD_W-1:0] wr_mask;
    logic [       ROW_W-1:0] rd_row;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [       PAD_W-1:0] rd_out      [2**ROW_W];
    logic [       ROW_W-1:0] rd_row_r;

    // Split each address into row, macro word and slot
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(i_wr_addr >> (SLOT_W + MACRO_ADDR_W));
      assign rd_row = ROW_W'(i_rd_addr >> (SLOT_W + MACRO_ADDR_W));
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end
    assign wr_word = MACRO_ADDR_W'(i_wr_addr >> SLOT_W);
    assign rd_word = MACRO_ADDR_W'(i_rd_addr >> SLOT_W);

    // Place the entry in its slot under the write mask
    if (SLOTS > 1) begin : g_slots
      logic [SLOT_W-1:0] wr_slot;
      logic [SLOT_W-1:0] rd_slot_r;

      assign wr_slot = SLOT_W'(i_wr_addr);

      always_comb begin
        wr_data_pad = '0;
        wr_mask     = '0;
        for (int s = 0; s < SLOTS; s++) begin
          wr_data_pad[s*WIDTH+:WIDTH] = i_wr_data;
          wr_mask[s*WIDTH+:WIDTH]     = {WIDTH{wr_slot == SLOT_W'(s)}};
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_slot_r <= SLOT_W'(i_rd_addr);
        end
      end

      assign o_rd_data = rd_out[rd_row_r][rd_slot_r*WIDTH+:WIDTH];

    end else begin : g_wide
      assign wr_data_pad = PAD_W'(i_wr_data);
      assign wr_mask     = '1;
      assign o_rd_data   = WIDTH'(rd_out[rd_row_r]);
    end

`ifndef SYNTHESIS
    logic [ADDR_W-1:0] flip_addr;
    logic [INDEX_W-1:0] flip_index;
    event flip_now;
    event flip_landed;

    // Hand the flip to the macro that holds the bit, and wait for it
    task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
      flip_addr  = addr;
      flip_index = index;
      ->flip_now;
      @(flip_landed);
    endtask

    // Place of the flipped bit among the macros
    function automatic int unsigned flip_row();
      return 32'(flip_addr) >> (SLOT_W + MACRO_ADDR_W);
    endfunction

    function automatic int unsigned flip_col();
      return (SLOTS > 1) ? 0 : 32'(flip_index) >> MACRO_INDEX_W;
    endfunction

    function automatic logic [MACRO_ADDR_W-1:0] flip_word();
      return MACRO_ADDR_W'(flip_addr >> SLOT_W);
    endfunction

    function automatic logic [MACRO_INDEX_W-1:0] flip_bit_of_word();
      return (SLOTS > 1) ? MACRO_INDEX_W'((32'(flip_addr) & (SLOTS - 1)) * WIDTH + 32'(flip_index)) :
          MACRO_INDEX_W'(flip_index);
    endfunction
`endif

    // Write only the addressed row, and read only the addressed row so the others hold
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (i_wr_en && wr_row == ROW_W'(r)),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (i_clk),
              .ren_in   (i_rd_en && rd_row == ROW_W'(r)),
              .raddr_in (rd_word),
              .rdata_out(rd_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
`ifndef SYNTHESIS
          always @(flip_now) begin
            if (flip_row() == r && flip_col() == c) begin
              u_macro.flip(flip_word(), flip_bit_of_word());
              ->flip_landed;
            end
          end
`endif
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (i_wr_en && wr_row == ROW_W'(r)),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (i_clk),
              .ren_in   (i_rd_en && rd_row == ROW_W'(r)),
              .raddr_in (rd_word),
              .rdata_out(rd_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
`ifndef SYNTHESIS
          always @(flip_now) begin
            if (flip_row() == r && flip_col() == c) begin
              u_macro.flip(flip_word(), flip_bit_of_word());
              ->flip_landed;
            end
          end
`endif
        end
      end
    end

    // Tie the outputs of rows past the last, so every row index reads a value
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_unused_row
      assign rd_out[r] = '0;
    end

    // Remember the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

  end

`ifndef SYNTHESIS
  // Flip one stored bit, for the testbenches' fault injection
  task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
    g_store.flip_bit(addr, index);
  endtask
`endif

  // Access checks
  a_write_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr))
  else $error("i_wr_addr is unknown while enabled");

  a_read_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("i_rd_addr is unknown while enabled");

  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_write_addr_range :
    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < ADDR_W'(DEPTH))
    else $error("i_wr_addr %0d is past the depth %0d", i_wr_addr, DEPTH);

    a_read_addr_range :
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr < ADDR_W'(DEPTH))
    else $error("i_rd_addr %0d is past the depth %0d", i_rd_addr, DEPTH);
  end

endmodule
