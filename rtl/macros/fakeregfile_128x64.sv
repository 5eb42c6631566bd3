// Model of the fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem_r[128];

  // Write only the bits of the mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word on a collision, hold the output until the next read
  // The platform gives no behavior for this macro. The two-port wrapper relies
  // on both, so check them against the memory that replaces it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

  // Flip one stored bit, for fault injection by the testbenches
  // A flip while the clock is high waits for the falling edge, because a
  // masked write at the rising edge reads back the whole word and would undo a
  // flip made beside it.
  task automatic flip(input logic [6:0] addr, input logic [5:0] index);
    if (wclk) @(negedge wclk);
    mem_r[addr][index] = ~mem_r[addr][index];
  endtask

endmodule
