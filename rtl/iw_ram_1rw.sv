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

  // Check the size
  if (DEPTH < 2) begin : g_depth_check
    $error("iw_ram_1rw needs DEPTH of 2 or more, not %0d", DEPTH);
  end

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

  // Flip one stored bit, for fault tests
`ifndef SYNTHESIS
  localparam int INDEX_W = $clog2(WIDTH);

  task automatic flip_bit(input logic [ADDR_W-1:0] addr, input logic [INDEX_W-1:0] index);
    mem_r[addr][index] = ~mem_r[addr][index];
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
