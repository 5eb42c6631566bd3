// Receive link types
package iw_rx_pkg;
  import iw_pkg::*;

  localparam int VL_IDX_W = $clog2(NUM_DATA_VLS);

  // One released beat's share of the tail verdict and events
  typedef struct packed {
    logic                     tail;
    logic                     wr;
    logic                     cnt;
    logic                     inseq;
    logic [LSN_W-1:0]         lsn;
    logic [PKT_CREDITS_W-1:0] credits;
    logic                     ctl;
    logic                     hdr_bad;
    logic                     checkable;
    logic [CRC_W-1:0]         rcv_crc;
    logic                     framing;
    logic                     cut;
    logic                     over;
    logic                     giant;
    logic                     runt;
    logic                     len_err;
    logic [LANE_W-1:0]        lane;
    logic                     stray;
    logic                     ctl_bad;
    logic                     refused;
    logic                     prov;
    logic                     inc;
    logic [VL_IDX_W-1:0]      inc_vl;
    logic [PKT_CREDITS_W-1:0] inc_credits;
  } item_t;

endpackage
