// Transmit link types
package iw_tx_pkg;
  import iw_pkg::*;

  // Shortest quiet time in cycles, whatever LINK_QUIET holds
  localparam int QUIET_MIN = 48;

  // Beats between the sender and the PCS register
  localparam int TX_DEPTH = CRC_LAT + 3;
  localparam int TX_COUNT_W = $clog2(TX_DEPTH + 1);

  // Beat in flight to the PCS
  // A first transmission's beats are marked for the flush count: held while
  // its LSN waits in the replay window, gone once a flush has counted it.
  typedef struct packed {
    logic               start;
    logic               last;
    logic [BYTES_W-1:0] bytes;
    logic               stomp;
    logic               packet;
    logic               stored;
    logic               first;
    logic               held;
    logic               gone;
    logic [LANE_W-1:0]  lane;
    logic [BEAT_W-1:0]  data;
  } tx_beat_t;

endpackage
