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
  // Each bit is written alone, so the bits outside the mask are never written
  // back, and a testbench flip of one of them in the same time step is kept.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int b = 0; b < 64; b++) begin
        if (wmask_in[b]) begin
          mem_r[waddr_in][b] <= wdata_in[b];
        end
      end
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
  task automatic flip(input logic [6:0] addr, input logic [5:0] index);
    mem_r[addr][index] = ~mem_r[addr][index];
  endtask

endmodule
