// Model of the fakeram7_256x256 macro
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_r[256];

  // Write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  // Hold the output until the next read
  // The platform gives no behavior for this macro. The one-port wrapper relies
  // on the held output, so check it against the memory that replaces it.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

  // Flip one stored bit, for fault injection by the testbenches
  task automatic flip(input logic [7:0] addr, input logic [7:0] index);
    mem_r[addr][index] = ~mem_r[addr][index];
  endtask

endmodule
