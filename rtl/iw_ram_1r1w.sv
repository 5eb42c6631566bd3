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

  // Check the size
  if (DEPTH < 2) begin : g_depth_check
    $error("iw_ram_1r1w needs DEPTH of 2 or more, not %0d", DEPTH);
  end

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

  // Flip one stored bit, for fault tests
`ifndef SYNTHESIS
  localparam int INDEX_W = $clog2(WIDTH);

  task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
    mem_r[addr][index] = ~mem_r[addr][index];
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
