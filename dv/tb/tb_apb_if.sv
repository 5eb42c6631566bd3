// APB3 management pins
interface tb_apb_if (
    input logic clk
);
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [19:0] paddr;
  logic   [31:0] pwdata;
  logic   [31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic          irq;
  logic          rst_n;
  longint        cycle;

  // Count edges; every class reads the count before it moves
  always @(posedge clk) cycle <= cycle + 1;

  // Drive known values before the first edge
  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    rst_n   = 1'b0;
    cycle   = 0;
  end
endinterface
