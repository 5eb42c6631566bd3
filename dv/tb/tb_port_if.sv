// Switch port pins
interface tb_port_if (
    input logic clk
);
  import iw_pkg::*;

  logic               rx_valid;
  logic               rx_start;
  logic               rx_end;
  logic [BYTES_W-1:0] rx_bytes;
  logic [ BEAT_W-1:0] rx_data;
  logic               link_up;
  logic               tx_valid;
  logic               tx_start;
  logic               tx_end;
  logic [BYTES_W-1:0] tx_bytes;
  logic [ BEAT_W-1:0] tx_data;
  logic               tx_ready;

  // Drive known values before the first edge
  initial begin
    rx_valid = 1'b0;
    rx_start = 1'b0;
    rx_end   = 1'b0;
    rx_bytes = '0;
    rx_data  = '0;
    link_up  = 1'b0;
    tx_ready = 1'b0;
  end
endinterface
