// Iwate-SW register map
package iw_regs_pkg;

  // Address layout
  localparam int ADDR_W = 20;
  localparam int OFFSET_W = 11;
  localparam int WORD_W = OFFSET_W - 2;
  localparam int PORT_REGION = 1;
  localparam logic [31:0] ID_VALUE = 32'h4957_5357;

  // Global registers, byte offsets
  localparam logic [OFFSET_W-1:0] OFFSET_ID = 11'h000;
  localparam logic [OFFSET_W-1:0] OFFSET_BUILD = 11'h004;
  localparam logic [OFFSET_W-1:0] OFFSET_STATUS = 11'h008;
  localparam logic [OFFSET_W-1:0] OFFSET_CFG = 11'h010;
  localparam logic [OFFSET_W-1:0] OFFSET_TIME_PRESCALE = 11'h014;
  localparam logic [OFFSET_W-1:0] OFFSET_HOQ_LIMIT = 11'h018;
  localparam logic [OFFSET_W-1:0] OFFSET_LIFETIME = 11'h01C;
  localparam logic [OFFSET_W-1:0] OFFSET_CTL_INTERVAL = 11'h020;
  localparam logic [OFFSET_W-1:0] OFFSET_CTL_THRESHOLD = 11'h024;
  localparam logic [OFFSET_W-1:0] OFFSET_REPLAY_TIMEOUT = 11'h028;
  localparam logic [OFFSET_W-1:0] OFFSET_LINK_QUIET = 11'h02C;
  localparam logic [OFFSET_W-1:0] OFFSET_IRQ_STATUS = 11'h030;
  localparam logic [OFFSET_W-1:0] OFFSET_IRQ_ENABLE = 11'h034;
  localparam logic [OFFSET_W-1:0] OFFSET_PORT_RESET = 11'h040;
  localparam logic [OFFSET_W-1:0] OFFSET_LINK_STATE_LO = 11'h044;
  localparam logic [OFFSET_W-1:0] OFFSET_LINK_STATE_HI = 11'h048;
  localparam logic [OFFSET_W-1:0] OFFSET_DRAIN = 11'h04C;
  localparam logic [OFFSET_W-1:0] OFFSET_FATAL = 11'h050;
  localparam logic [OFFSET_W-1:0] OFFSET_FT_INDEX = 11'h100;
  localparam logic [OFFSET_W-1:0] OFFSET_FT_DATA = 11'h104;
  localparam logic [OFFSET_W-1:0] OFFSET_ECC_LOG = 11'h200;
  localparam logic [OFFSET_W-1:0] OFFSET_CRC_LOG = 11'h210;
  localparam logic [OFFSET_W-1:0] OFFSET_MRX_STATUS = 11'h300;
  localparam logic [OFFSET_W-1:0] OFFSET_MRX_POP = 11'h304;
  localparam logic [OFFSET_W-1:0] OFFSET_MTX_CTRL = 11'h308;
  localparam logic [OFFSET_W-1:0] OFFSET_MRX_DATA = 11'h400;
  localparam logic [OFFSET_W-1:0] OFFSET_MTX_DATA = 11'h500;

  // Per-port registers, byte offsets from the port base
  localparam logic [OFFSET_W-1:0] OFFSET_SL2VL_LO = 11'h000;
  localparam logic [OFFSET_W-1:0] OFFSET_SL2VL_HI = 11'h004;
  localparam logic [OFFSET_W-1:0] OFFSET_VL_ENABLE = 11'h008;
  localparam logic [OFFSET_W-1:0] OFFSET_HIGH_LIMIT = 11'h00C;
  localparam logic [OFFSET_W-1:0] OFFSET_ARB_HIGH = 11'h040;
  localparam logic [OFFSET_W-1:0] OFFSET_ARB_LOW = 11'h080;
  localparam logic [OFFSET_W-1:0] OFFSET_RESERVED = 11'h0C0;
  localparam logic [OFFSET_W-1:0] OFFSET_SHARED_MAX = 11'h0E0;
  localparam logic [OFFSET_W-1:0] OFFSET_MGMT_CELLS = 11'h100;
  localparam logic [OFFSET_W-1:0] OFFSET_DISC_COUNT = 11'h180;
  localparam logic [OFFSET_W-1:0] OFFSET_ERR_COUNT = 11'h1C0;
  localparam logic [OFFSET_W-1:0] OFFSET_RX_PKTS = 11'h200;
  localparam logic [OFFSET_W-1:0] OFFSET_TX_PKTS = 11'h240;
  localparam logic [OFFSET_W-1:0] OFFSET_CREDIT = 11'h280;

  // Array sizes
  localparam int ARB_ENTRIES = 16;
  localparam int MGMT_WORDS = 64;
  localparam int MGMT_WORD_W = 6;
  localparam int MRX_SLOTS = 8;
  localparam int MRX_SLOT_W = 3;
  localparam int MRX_COUNT_W = 4;
  localparam int MGMT_LEN_W = 9;
  localparam int NUM_ERR = 10;
  localparam int NUM_COUNTERS = 16 + NUM_ERR;
  localparam int COUNTER_W = 32;
  localparam int COUNTER_INDEX_W = 5;

  // Error counter indices
  localparam int ERR_ECC_SINGLE = 7;
  localparam int ERR_ECC_DOUBLE = 8;
  localparam int ERR_RD_UNDERRUN = 9;

  // Interrupt causes
  localparam int NUM_IRQ = 8;
  localparam int IRQ_ECC_SINGLE = 0;
  localparam int IRQ_ECC_DOUBLE = 1;
  localparam int IRQ_FATAL = 2;
  localparam int IRQ_CRC = 3;
  localparam int IRQ_LINK_DOWN = 4;
  localparam int IRQ_MRX = 5;
  localparam int IRQ_MTX_DONE = 6;
  localparam int IRQ_DISCARD = 7;

  // Error log fields
  localparam int LOG_VALID = 31;
  localparam int LOG_DOUBLE = 30;
  localparam int LOG_SOURCE_LSB = 16;
  localparam int LOG_SOURCE_W = 3;

  // ECC log sources
  localparam logic [LOG_SOURCE_W-1:0] SOURCE_TABLE = 3'd0;
  localparam logic [LOG_SOURCE_W-1:0] SOURCE_BUFFER = 3'd1;
  localparam logic [LOG_SOURCE_W-1:0] SOURCE_REPLAY = 3'd2;
  localparam logic [LOG_SOURCE_W-1:0] SOURCE_POINTER = 3'd3;
  localparam logic [LOG_SOURCE_W-1:0] SOURCE_STAGING = 3'd4;

  // Forwarding-table register fields
  localparam int FT_COPY_LSB = 16;
  localparam int FT_VALID = 31;
  localparam int FT_CORRECTED = 8;
  localparam int FT_UNCORRECTABLE = 9;

  // Management queue register fields
  localparam int MRX_PORT_LSB = 10;
  localparam int MGMT_LEN_LSB = 16;
  localparam int MRX_STOMPED = 31;
  localparam int MTX_GO = 31;
  localparam int MTX_CANCEL = 30;
  localparam int MTX_CANCELLED = 29;
  localparam int MTX_MIN_BYTES = 64;

  // Reset values
  localparam logic [31:0] SL2VL_RESET = 32'h7654_3210;
  localparam logic [7:0] VL_ENABLE_RESET = 8'hFF;
  localparam logic [7:0] ARB_LOW_WEIGHT_RESET = 8'd4;
  localparam int RESERVED_RESET = 80;
  localparam int SHARED_MAX_RESET = 128;
  localparam int MGMT_CELLS_RESET = 16;
  localparam int CTL_INTERVAL_RESET = 256;
  localparam int CTL_INTERVAL_MIN = 16;
  localparam int CTL_THRESHOLD_RESET = 8;
  localparam int REPLAY_TIMEOUT_RESET = 4096;
  localparam int LINK_QUIET_RESET = 64;

  // Word index of a byte offset
  function automatic logic [WORD_W-1:0] word_of(input logic [OFFSET_W-1:0] offset);
    return WORD_W'(offset >> 2);
  endfunction

  // Word inside an array of registers starting at base
  function automatic logic in_array(input logic [WORD_W-1:0] word, input logic [OFFSET_W-1:0] base,
                                    input int count);
    return (32'(word) >= 32'(word_of(base))) && (32'(word) < 32'(word_of(base)) + count);
  endfunction

endpackage
