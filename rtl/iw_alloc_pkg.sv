// Switch allocator types
package iw_alloc_pkg;
  import iw_pkg::*;

  // Arbitration classes: data VLs 0 to 7, then the management lane
  localparam int NUM_CLASSES = NUM_DATA_VLS + 1;
  localparam int CLASS_W = 4;
  localparam logic [CLASS_W-1:0] MGMT_CLASS = CLASS_W'(NUM_DATA_VLS);

  // Credit and replay-room levels seen by the request stage
  // A level is exact below 128, so it decides coverage of any packet exactly.
  localparam int LVL_W = 8;
  localparam logic [LVL_W-1:0] LVL_MAX = '1;
  localparam int ROOM_LVL_W = 7;
  localparam int RANK_W = 2;

  // Accept tiers: the favoured lane, the management lane, the candidates best by credit, the rest
  localparam int NUM_TIERS = 4;

  // Booking counts, cycles until a port is free
  localparam int BOOK_W = BEATS_W;

  // Credit starvation: cycles a tracked packet waits before it claims a reservation, and the
  // longest reservation
  localparam int STARVE_CYCLES = 256;
  localparam int RESERVE_CYCLES = 512;
  localparam int STARVE_W = $clog2(RESERVE_CYCLES + 1);

  // VL arbiter table and pass number
  localparam int PASS_W = 3;
  localparam int ARB_ENTRIES = 16;
  localparam int ALLOW_W = 12;

  typedef enum logic [1:0] {
    TBL_NONE = 2'd0,
    TBL_HIGH = 2'd1,
    TBL_LOW  = 2'd2
  } arb_tbl_e;

  typedef struct packed {
    arb_tbl_e          tbl;
    logic [PASS_W-1:0] pass;
  } arb_tag_t;

  // Packet fields held from the request to the commit
  typedef struct packed {
    logic                     dep;
    logic [SLOT_W-1:0]        pred_slot;
    logic [SLOT_W-1:0]        slot;
    logic [GEN_W-1:0]         gen;
    logic [CELL_W-1:0]        head;
    logic [BEATS_W-1:0]       beats;
    logic [PKT_CREDITS_W-1:0] credits;
  } pkt_t;

  // Request of one input at one output, after the lane choice
  typedef struct packed {
    logic               valid;
    logic [LANE_W-1:0]  lane;
    logic [CAND_W-1:0]  cand;
    logic [CLASS_W-1:0] cls;
    logic [RANK_W-1:0]  rank;
  } out_req_t;

  // Match of one input in an iteration
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  out;
    logic [LANE_W-1:0]  lane;
    logic [CAND_W-1:0]  cand;
    logic [CLASS_W-1:0] cls;
    arb_tag_t           tag;
    pkt_t               pkt;
  } match_t;

  // Credit level: exact below 128, then steps of 16 up to 2,160
  function automatic logic [LVL_W-1:0] credit_level(input logic [CREDIT_W-1:0] credit);
    logic [CREDIT_W-5:0] coarse;
    if (credit[CREDIT_W-1:7] == '0) begin
      return {1'b0, credit[6:0]};
    end
    coarse = credit[CREDIT_W-1:4] - (CREDIT_W - 4)'(8);
    return {1'b1, (coarse > (CREDIT_W - 4)'(127)) ? 7'h7F : coarse[6:0]};
  endfunction

  // Replay-room level, saturated at 127 beats
  function automatic logic [ROOM_LVL_W-1:0] room_level(input logic [REPLAY_W:0] room);
    return (room > (REPLAY_W + 1)'(127)) ? '1 : room[ROOM_LVL_W-1:0];
  endfunction

  // Pick one class's bit without indexing past the set
  function automatic logic class_bit(input logic [NUM_CLASSES-1:0] set,
                                     input logic [CLASS_W-1:0] cls);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      hit = hit | (set[c] && (cls == CLASS_W'(c)));
    end
    return hit;
  endfunction

  // One-hot accept tier of a grant
  function automatic logic [NUM_TIERS-1:0] accept_tier(input logic favoured, input logic mgmt,
                                                       input logic best);
    return {!favoured && !mgmt && !best, !favoured && !mgmt && best, !favoured && mgmt, favoured};
  endfunction

  // Wire VL of a class
  function automatic logic [VL_W-1:0] class_vl(input logic [CLASS_W-1:0] cls);
    return (cls == MGMT_CLASS) ? MGMT_VL : VL_W'(cls);
  endfunction

endpackage
