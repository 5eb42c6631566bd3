// Iwate-SW shared types
package iw_pkg;

  // Beat and packet geometry
  localparam int BEAT_W = 1024;
  localparam int BEAT_BYTES = BEAT_W / 8;
  localparam int BYTES_W = 8;
  localparam int MIN_PKT_BYTES = 64;
  localparam int MAX_PKT_BYTES = 4160;
  localparam int MAX_PKT_BEATS = 33;
  localparam int BEATS_W = 6;
  localparam int MGMT_MAX_BYTES = 256;
  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_STOMP = 32'hFFFF_FFFF;

  // Header field widths
  localparam int VL_W = 4;
  localparam int SL_W = 4;
  localparam int LEN_W = 11;
  localparam int LSN_W = 12;
  localparam int LID_W = 16;
  localparam int HDR_W = 64;

  // Lanes: data VLs 0 to 7 on lanes 0 to 7, the management VL on lane 8
  localparam int NUM_DATA_VLS = 8;
  localparam int NUM_LANES = 9;
  localparam int LANE_W = 4;
  localparam int MGMT_LANE = 8;
  localparam logic [VL_W-1:0] MGMT_VL = 4'd15;

  // Ports: index NUM_PORTS is the local management port
  localparam int MAX_PORTS = 32;
  localparam int PORT_W = 6;

  // Credit in 64-byte blocks
  localparam int CREDIT_W = 12;
  localparam int PKT_CREDITS_W = 7;
  localparam int BLOCK_BYTES = 64;

  // Input buffer
  localparam int NUM_CELLS = 1024;
  localparam int CELL_W = 10;
  localparam int ECC_WORD_W = 64;
  localparam int ECC_PAR_W = 8;
  localparam int CELL_CODE_W = BEAT_W / ECC_WORD_W * (ECC_WORD_W + ECC_PAR_W);

  // Replay buffer
  localparam int REPLAY_BEATS = 512;
  localparam int REPLAY_W = 10;

  // DISC_FLUSH counted by one output in a cycle
  // A replay-buffer flush of up to 511 packets can meet one packet dropped at
  // the staging head and one at the PCS register.
  localparam int FLUSH_COUNT_W = $clog2(REPLAY_BEATS + 2);

  // Forwarding table
  localparam int FWD_ENTRIES = 16384;
  localparam int FWD_INDEX_W = 14;
  localparam int FWD_BANKS = 4;
  localparam int FWD_ROWS = 4096;
  localparam int FWD_ROW_W = 12;
  localparam int FWD_RD_LAT = 2;

  // Adaptivity and ordering window
  localparam int NUM_CAND = 4;
  localparam int CAND_W = 2;
  localparam int SLOTS = 4;
  localparam int PASS_LIMIT = 8;

  // Packets a read engine holds started and not fully issued
  localparam int RD_STARTS = 6;
  localparam int SLOT_W = 2;
  localparam int GEN_W = 4;

  // Time base in ticks of the programmed prescaler
  localparam int TIME_W = 20;

  // Fixed pipeline latencies in cycles
  localparam int CRC_LAT = 3;
  localparam int VRD_LAT = 4;
  localparam int LKP_LAT = 6;
  localparam int ROUND_LAT = 7;

  // Scheduled starts
  localparam int RESOLVE_LAT = 2;
  localparam int START_LAT = 5;
  localparam int XBAR_LAT = 3;
  localparam int STAGE_DEPTH = 64;
  localparam int STAGE_W = 7;
  localparam int MAX_RX_IDLE = 8;
  localparam int RX_IDLE_W = $clog2(MAX_RX_IDLE + 2);

  // Input buffer banks and the credit pool
  localparam int NUM_BANKS = 8;
  localparam int BANK_CELLS = 128;
  localparam int BANK_W = 3;
  localparam int POOL_CELLS = 896;

  // Cells kept with retry for dropped packets, twice the cells of one rewind
  localparam int VERDICT_CELLS = 2 * (2 * MAX_PKT_BEATS + VRD_LAT);

  // Packet kind
  typedef enum logic {
    KIND_DATA = 1'b0,
    KIND_CTL  = 1'b1
  } kind_e;

  // Local header, bytes 0 to 7 of a packet (beat bits 63:0)
  typedef struct packed {
    logic [LID_W-1:0] slid;
    logic [LID_W-1:0] dlid;
    logic [LSN_W-1:0] lsn;
    logic [LEN_W-1:0] len;
    logic [SL_W-1:0]  sl;
    logic [VL_W-1:0]  vl;
    kind_e            kind;
  } hdr_t;

  // Control beat flags
  typedef struct packed {
    logic [1:0] rsvd;
    logic       resync_vld;
    logic       limit_vld;
    logic       nak_vld;
    logic       ack_vld;
    logic       init_ack;
    logic       init;
  } ctl_flags_t;

  // Control beat body, beat bits 64 upward; bytes 60 to 63 hold the CRC
  typedef struct packed {
    logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] sent;
    logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit;
    logic [LSN_W-1:0]                      resync_tag;
    logic [LSN_W-1:0]                      nak_lsn;
    logic [LSN_W-1:0]                      ack_lsn;
    logic [7:0]                            epoch;
    ctl_flags_t                            flags;
  } ctl_t;

  localparam int CTL_OFFSET = HDR_W;
  localparam int CTL_BYTES = 64;

  // Tail verdict of a received packet
  // VRD_SEQ marks a good or stomped packet out of sequence, dropped as DISC_SEQ.
  typedef enum logic [1:0] {
    VRD_GOOD  = 2'd0,
    VRD_BAD   = 2'd1,
    VRD_STOMP = 2'd2,
    VRD_SEQ   = 2'd3
  } verdict_e;

  // Link state of a port
  typedef enum logic [1:0] {
    LINK_DOWN   = 2'd0,
    LINK_INIT   = 2'd1,
    LINK_ACTIVE = 2'd2
  } link_state_e;

  // Discard reasons, one counter each per port
  typedef enum logic [3:0] {
    DISC_NONE       = 4'd0,
    DISC_BAD_PKT    = 4'd1,
    DISC_BAD_HDR    = 4'd2,
    DISC_SEQ        = 4'd3,
    DISC_NO_ROUTE   = 4'd4,
    DISC_INVALID    = 4'd5,
    DISC_DOWN       = 4'd6,
    DISC_LOCAL_DATA = 4'd7,
    DISC_NO_CREDIT  = 4'd8,
    DISC_MGMT_FULL  = 4'd9,
    DISC_HOQ        = 4'd10,
    DISC_LIFETIME   = 4'd11,
    DISC_STRANDED   = 4'd12,
    DISC_FLUSH      = 4'd13,
    DISC_RESET      = 4'd14,
    DISC_LOCAL_FULL = 4'd15
  } disc_e;

  localparam int NUM_DISC = 16;

  // Forwarding table entry
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } fwd_entry_t;

  localparam int FWD_ENTRY_W = $bits(fwd_entry_t);
  localparam int FWD_CODE_W = FWD_ENTRY_W + 5;

  // One candidate output with its mapped VL
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [VL_W-1:0]   vl;
  } cand_t;

  // Lookup result, in header order
  typedef struct packed {
    cand_t [NUM_CAND-1:0] cand;
    logic                 adaptive;
    logic [LID_W-1:0]     block;
    disc_e                disc;
    logic                 corrected;
  } lkp_t;

  // Queued packet descriptor
  typedef struct packed {
    cand_t [NUM_CAND-1:0]     cand;
    logic                     adaptive;
    logic [LID_W-1:0]         block;
    logic [LANE_W-1:0]        lane;
    logic [CELL_W-1:0]        head;
    logic [BEATS_W-1:0]       beats;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [TIME_W-1:0]        arrival;
    logic                     bad;
    logic                     seq;
  } desc_t;

  // Allocator request from one window lane, normal or dependent on a pending packet
  typedef struct packed {
    logic                     valid;
    logic                     dep;
    logic [SLOT_W-1:0]        pred_slot;
    logic [SLOT_W-1:0]        slot;
    logic [GEN_W-1:0]         gen;
    cand_t [NUM_CAND-1:0]     cand;
    logic                     adaptive;
    logic [CELL_W-1:0]        head;
    logic [BEATS_W-1:0]       beats;
    logic [PKT_CREDITS_W-1:0] credits;
  } req_t;

  // Commit returned to a window
  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
    logic [CAND_W-1:0] cand;
  } commit_t;

  // Start of a committed packet at its input
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  head;
    logic [BEATS_W-1:0] beats;
    logic [PORT_W-1:0]  port;
    logic [VL_W-1:0]    vl;
  } start_t;

  // Charge or refund of credit and replay room at one output
  typedef struct packed {
    logic                     valid;
    logic [VL_W-1:0]          vl;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [BEATS_W-1:0]       beats;
  } charge_t;

  // Beat sideband through the crossbar
  typedef struct packed {
    logic               start;
    logic               last;
    logic [BYTES_W-1:0] bytes;
    logic [VL_W-1:0]    vl;
    logic               stomp;
    logic [PORT_W-1:0]  src;
  } beat_sb_t;

  // Receive link error events, one pulse each
  typedef struct packed {
    logic ctl_bad;
    logic stomp_rcvd;
    logic framing;
    logic giant;
    logic runt;
    logic len_err;
    logic crc_err;
  } rx_err_t;

  // ECC events of one port
  // A corrected pointer or descriptor is logged apart from buffer data, so
  // ptr_single sits above the older fields and leaves their bit positions.
  typedef struct packed {
    logic ptr_single;
    logic fatal;
    logic replay_double;
    logic replay_single;
    logic buf_double;
    logic buf_single;
    logic table_double;
    logic table_single;
  } ecc_evt_t;

  // VL arbitration table entry
  typedef struct packed {
    logic [VL_W-1:0] vl;
    logic [7:0]      weight;
  } arb_entry_t;

  // Global configuration
  typedef struct packed {
    logic [1:0]          adaptive_bits;
    logic [TIME_W-1:0]   hoq_limit;
    logic [TIME_W-1:0]   lifetime;
    logic [15:0]         time_prescale;
    logic [15:0]         ctl_interval;
    logic [CREDIT_W-1:0] ctl_threshold;
    logic [15:0]         replay_timeout;
    logic [15:0]         link_quiet;
  } cfg_t;

  // Per-port configuration
  typedef struct packed {
    logic [15:0][VL_W-1:0]               sl2vl;
    logic [NUM_DATA_VLS-1:0]             vl_enable;
    arb_entry_t [15:0]                   arb_high;
    arb_entry_t [15:0]                   arb_low;
    logic [7:0]                          high_limit;
    logic [NUM_DATA_VLS-1:0][CELL_W-1:0] reserved;
    logic [NUM_DATA_VLS-1:0][CELL_W-1:0] shared_max;
    logic [CELL_W-1:0]                   mgmt_cells;
  } port_cfg_t;

  // Blocks of 64 bytes in a packet of LEN words
  function automatic logic [PKT_CREDITS_W-1:0] len_credits(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] words;
    words = {1'b0, len} + (LEN_W + 1)'(15);
    return PKT_CREDITS_W'(words >> 4);
  endfunction

  // Beats of 128 bytes in a packet of LEN words
  function automatic logic [BEATS_W-1:0] len_beats(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] words;
    words = {1'b0, len} + (LEN_W + 1)'(31);
    return BEATS_W'(words >> 5);
  endfunction

  // Lane of a header VL
  function automatic logic [LANE_W-1:0] vl_lane(input logic [VL_W-1:0] vl);
    return (vl == MGMT_VL) ? LANE_W'(MGMT_LANE) : LANE_W'(vl);
  endfunction

  // SECDED check bits for a data width: Hamming bits plus overall parity
  function automatic int secded_par_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

endpackage
