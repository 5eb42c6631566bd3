// One-port RAM wrapper
module iw_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Arrays up to this size stay in flops
  localparam int FLOP_BITS = 4096;

  // Macro tiling: fakeram7_256x256 in rows of depth and columns of width
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_INDEX_W = $clog2(MACRO_WIDTH);
  localparam int INDEX_W = $clog2(WIDTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  // Check the size
  if (DEPTH < 2) begin : g_depth_check
    $error("iw_ram_1rw needs DEPTH of 2 or more, not %0d", DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_store

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    // Read, held until the next read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

`ifndef SYNTHESIS
    task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
      mem_r[addr][index] = ~mem_r[addr][index];
    endtask
`endif

  end else begin : g_store

    logic [       ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] rd_out     [2**ROW_W];
    logic [       ROW_W-1:0] rd_row_r;

    // Split the address into row and macro word
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_pad  = PAD_W'(i_wdata);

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
`endif

    // Enable only the addressed row, so the others hold their outputs
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && row == ROW_W'(r)),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rd_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );

`ifndef SYNTHESIS
        always @(flip_now) begin
          if (32'(flip_addr) >> MACRO_ADDR_W == r && 32'(flip_index) >> MACRO_INDEX_W == c) begin
            u_macro.flip(MACRO_ADDR_W'(flip_addr), MACRO_INDEX_W'(flip_index));
            ->flip_landed;
          end
        end
`endif
      end
    end

    // Tie the outputs of rows past the last, so every row index reads a value
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_unused_row
      assign rd_out[r] = '0;
    end

    // Remember the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_row_r <= row;
      end
    end

    assign o_rdata = WIDTH'(rd_out[rd_row_r]);

  end

`ifndef SYNTHESIS
  // Flip one stored bit, for the testbenches' fault injection
  task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
    g_store.flip_bit(addr, index);
  endtask
`endif

  // Access checks
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("i_we or i_addr is unknown while enabled");

  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH))
    else $error("i_addr %0d is past the depth %0d", i_addr, DEPTH);
  end

endmodule
