// Input buffer unit testbench
module tb_ibuf #(
    parameter bit    RETRY_EN = 0,
    parameter string NAME     = "ibuf"
);
  import iw_pkg::*;

  localparam int NUM_PORTS = 8;
  localparam int PORT = 3;
  localparam int CLOCK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 600_000;

  // Link round trip of an advertised limit, and the receive link's count delay
  localparam int LINK_DELAY = 24;
  localparam int BLOCKS_LAG = CRC_LAT + 1;
  localparam int HISTORY = 64;

  // Cells of the management region released this long after the last event,
  // because the buffer returns cells in the background
  localparam int MGMT_RELEASE = 2000;
  localparam int WINDOW_SLOTS = 4;

  // A dropped packet of n cells, alone in the buffer, has its head freed this
  // long after its verdict at most: the removal, the urgent queue's write and
  // fetch, one cycle for each cell, and the head
  localparam int DROP_SLACK = 8;

  // Retired groups are reported this soon after the drain state begins
  localparam int STRAND_BOUND = 64;

  // A start this long after its packet's first write never underruns when the
  // packet keeps the idle limit
  localparam int SAFE_START = 13;

  // A descriptor is shown this long after its packet's first write at the
  // earliest, because the window and allocator take RESOLVE_LAT plus two
  // cycles to a start, and the start must come 12 cycles after the first write
  localparam int QUEUE_LEAD = MAX_RX_IDLE + VRD_LAT - RESOLVE_LAT - 2;

  // Cells that back no configured credit with retry, because they are kept for
  // packets dropped at their verdicts
  localparam int KEPT_CELLS = RETRY_EN ? 140 : 0;

  // ---------------------------------------------------------------------------
  // Device under test
  logic                                        clk;
  logic                                        rst_n;
  logic                                        port_rst;
  port_cfg_t                                   port_cfg;
  logic      [       TIME_W-1:0]               time_now;
  logic                                        wr_valid;
  logic                                        wr_start;
  logic                                        wr_last;
  logic      [      BYTES_W-1:0]               wr_bytes;
  logic      [       BEAT_W-1:0]               wr_data;
  logic      [  CELL_CODE_W-1:0]               wr_code;
  logic      [       LANE_W-1:0]               wr_lane;
  logic      [PKT_CREDITS_W-1:0]               wr_credits;
  logic      [    RX_IDLE_W-1:0]               wr_idle;
  logic                                        vrd_valid;
  verdict_e                                    vrd;
  logic                                        vrd_rewind;
  logic      [ NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks;
  logic                                        lkp_valid;
  lkp_t                                        lkp;
  logic      [ NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit;
  logic      [    NUM_LANES-1:0]               q_valid;
  desc_t     [    NUM_LANES-1:0]               q_desc;
  logic                                        q_pop;
  logic      [       LANE_W-1:0]               q_pop_lane;
  logic      [    NUM_LANES-1:0]               q_pop_at;
  logic                                        free_valid;
  logic      [       CELL_W-1:0]               free_head;
  start_t                                      start;
  logic                                        xb_valid;
  logic      [       BEAT_W-1:0]               xb_data;
  beat_sb_t                                    xb_sb;
  logic      [      NUM_PORTS:0]               xb_sel;
  logic                                        slow_valid;
  logic      [       CELL_W-1:0]               slow_head;
  logic                                        underrun;
  logic      [     NUM_DISC-1:0]               disc_evt;
  ecc_evt_t                                    ecc;
  logic                                        init_done;
  logic      [    NUM_PORTS-1:0]               drain_mask;
  logic                                        strand_valid;
  logic      [         CELL_W:0]               strand_count;

  // Seed of the run and of each random process
  int                                          seed;
  bit                                          drive_seeded;
  bit                                          check_seeded;

  // Encode the beat, as the receive link does
  for (genvar w = 0; w < BEAT_W / ECC_WORD_W; w++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .i_data(wr_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(wr_code[w*(ECC_WORD_W+ECC_PAR_W)+:(ECC_WORD_W+ECC_PAR_W)])
    );
  end

  // Turn off the buffer's check of the start's lead over the first write,
  // because the allocator model starts packets early on purpose to reach the
  // read engine's underrun path. The lead of the lane queue is checked here.
  // Name the popped lane by its own bit
  assign q_pop_at = q_pop ? NUM_LANES'(1) << q_pop_lane : '0;

  iw_ibuf #(
      .NUM_PORTS      (NUM_PORTS),
      .RETRY_EN       (RETRY_EN),
      .CHECK_READ_LEAD(1'b0)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst    (port_rst),
      .i_port        (PORT_W'(PORT)),
      .i_port_cfg    (port_cfg),
      .i_time        (time_now),
      .i_drain       (drain_mask),
      .i_wr_valid    (wr_valid),
      .i_wr_start    (wr_start),
      .i_wr_last     (wr_last),
      .i_wr_bytes    (wr_bytes),
      .i_wr_code     (wr_code),
      .i_wr_lane     (wr_lane),
      .i_wr_credits  (wr_credits),
      .i_wr_idle     (wr_idle),
      .i_link_restart(1'b0),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_vrd_rewind  (vrd_rewind),
      .i_blocks_rcvd (blocks),
      .i_lkp_valid   (lkp_valid),
      .i_lkp         (lkp),
      .o_limit       (limit),
      .o_q_valid     (q_valid),
      .o_q_desc      (q_desc),
      .i_q_pop       (q_pop_at),
      .i_free_valid  (free_valid),
      .i_free_head   (free_head),
      .i_start       (start),
      .o_xb_valid    (xb_valid),
      .o_xb_data     (xb_data),
      .o_xb_sb       (xb_sb),
      .o_xb_sel      (xb_sel),
      .o_slow_valid  (slow_valid),
      .o_slow_head   (slow_head),
      .o_underrun    (underrun),
      .o_strand_valid(strand_valid),
      .o_strand_count(strand_count),
      .o_disc_evt    (disc_evt),
      .o_ecc         (ecc),
      .o_init_done   (init_done)
  );

  // ---------------------------------------------------------------------------
  // Packets
  class Packet;
    int       id;
    int       lane;
    int       words;
    int       credits;
    int       beats;
    int       written;
    int       last_bytes;
    verdict_e verdict;
    lkp_t     result;
    int       arrival;
    longint   vrd_cycle;
    bit       vrd_seen;
    bit       stored;
    disc_e    drop_reason;
    int       ecc_kind;
    int       ecc_word;
    bit       replay;
    bit       owes;
    bit       out_seq;
    bit       replayed;
    bit       cut;
    bit       underran;
    int       bad_link;
    longint   wcyc        [$];
    longint   wlast;
    int       idle;
    longint   slow_from;
    int       dut_head;
    bit       dut_stored;
    bit       rw_dropped;
    bit       count_later;
    longint   drop_cycle;
    longint   freed_cycle;
  endclass

  Packet pkts[int];
  int next_id;

  // Beat data from a hash of the packet and beat number
  function automatic logic [31:0] mix(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] x;
    x = (a * 32'h9E37_79B1) ^ (b * 32'h85EB_CA77) ^ 32'h1234_5678;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(input int id, input int k);
    logic [BEAT_W-1:0] d;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      d[32*w+:32] = mix(32'(id * 64 + k), 32'(w));
    end
    return d;
  endfunction

  function automatic int beat_bytes(input Packet p, input int k);
    return (k == p.written - 1) ? p.last_bytes : 128;
  endfunction

  // ---------------------------------------------------------------------------
  // Test controls
  longint                                cyc;
  int                                    errors;
  bit                                    send_en;
  int                                    lane_mask;
  int                                    size_mode;
  int                                    p_idle;
  int                                    p_gap;
  int                                    p_bad;
  int                                    p_trunc;
  int                                    p_disc;
  int                                    p_mgmt;
  bit                                    pop_en;
  int                                    pop_mask;
  int                                    hold_lane;
  int                                    p_pop;
  int                                    p_free;
  int                                    p_start;
  int                                    p_long;
  bit                                    start_en;
  bit                                    ignore_credit;
  bit                                    port_rst_req;
  int                                    win_delay;
  Packet                                 force_q        [$];
  Packet                                 replay_q       [$];
  longint                                replay_due     [$];

  // Configuration as the buffer takes it: MGMT_CELLS first, then RESERVED
  // from VL 0 up, each cut to what is left of the cells that back credit
  logic   [NUM_DATA_VLS-1:0][CELL_W-1:0] cfg_reserved;
  logic   [NUM_DATA_VLS-1:0][CELL_W-1:0] cfg_shared_max;
  int                                    cfg_mgmt;

  task automatic fit_config(input int reserved[NUM_DATA_VLS], input int mgmt);
    int left;
    left = POOL_CELLS - KEPT_CELLS;
    cfg_mgmt = (mgmt < left) ? mgmt : left;
    left -= cfg_mgmt;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      cfg_reserved[v] = CELL_W'((reserved[v] < left) ? reserved[v] : left);
      left -= int'(cfg_reserved[v]);
    end
  endtask

  function automatic int pool_size();
    int s;
    s = POOL_CELLS - KEPT_CELLS - cfg_mgmt;
    for (int v = 0; v < NUM_DATA_VLS; v++) s -= cfg_reserved[v];
    return (s < 0) ? 0 : s;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  typedef struct {
    longint due;
    int     id;
  } event_t;

  event_t                                     lkp_q             [           $];
  event_t                                     vrd_q             [           $];
  event_t                                     blk_q             [           $];
  int                                         exp_q             [   NUM_LANES] [$];
  int                                         live              [int];
  int                                         head_id           [int];
  longint                                     first_write_at    [int];
  int                                         queue_lead_checks;
  int                                         win_ids           [           $];
  longint                                     win_due           [           $];
  bit                                         win_free          [           $];
  int                                         alloc_ids         [           $];
  int                                         disc_count        [    NUM_DISC];
  int                                         exp_disc          [    NUM_DISC];
  int                                         ecc_single_count;
  int                                         ecc_double_count;
  int                                         fatal_count;
  int                                         exp_fatal;
  bit                                         fatal_mode;
  int                                         start_only;
  int                                         beat_id;
  bit                                         log_cells;
  int                                         cells_of          [int]          [$];
  int                                         exp_ecc_single;
  int                                         ecc_pointer_count;
  int                                         exp_ecc_pointer;
  int                                         exp_ecc_double;
  int                                         mgmt_used;
  longint                                     mgmt_release_at   [           $];
  int                                         mgmt_release_cells[           $];
  int                                         packets_sent;
  int                                         packets_read;
  int                                         packets_freed;
  int                                         underruns;
  int                                         underrun_pulses;
  int                                         exp_underrun_pulses;
  int                                         vrd_id_at         [longint];
  int                                         close_beats;
  int                                         alone_beats;
  int                                         cut_beats;
  int                                         safe_starts;
  int                                         reset_closes;
  int                                         reset_cancels;
  longint                                     reset_cycle;
  longint                                     halt_cycle;
  int                                         bank_fallbacks;
  int                                         used_max;
  int                                         bank_writes;
  logic   [   NUM_BANKS-1:0][CELL_W-BANK_W:0] counts_prev;
  Packet                                      slow_pkt;
  int                                         slow_marks;

  // Sender
  Packet                                      cur;
  int                                         cur_k;
  int                                         cur_lead;
  bit                                         sending;
  logic   [    CREDIT_W-1:0]                  charged           [NUM_DATA_VLS];
  logic   [NUM_DATA_VLS-1:0][   CREDIT_W-1:0] limit_hist        [     HISTORY];
  logic   [NUM_DATA_VLS-1:0][   CREDIT_W-1:0] blocks_prev;
  logic   [NUM_DATA_VLS-1:0][   CREDIT_W-1:0] limit_prev;
  longint                                     link_cycles;

  // Reader: started packets in start order, the oldest due on the row
  class Started;
    Packet  p;
    int     dest;
    int     vl;
    longint start_cycle;
    bit     ended;
  endclass

  Started rd_q               [           $];
  longint next_start_at;
  int     back_to_back;
  bit     spread_dest;
  int     last_dest;

  // Packets taken out of blocks received at their verdict, and the credit of
  // their replays not yet counted again
  int     rejected;
  int     rewinds;
  int     seq_drops;
  int     admission_misses;
  int     short_cycles;
  int     lent_most;
  int     refused_counted;
  int     replay_owed        [NUM_DATA_VLS];
  int     replay_owed_prev   [NUM_DATA_VLS];
  int     owed_prev          [NUM_DATA_VLS];

  // Packets dropped at their verdicts or at rewinds: never queued and counted at
  // once or at their verdicts, or removed from their lanes, with their heads
  // until the buffer frees them
  int     dropped_head       [int];
  int     watch_head         [int];
  int     drops_now;
  int     drops_later;
  int     later_drops;
  int     removals;
  int     removed_list;
  int     removed_flight;
  int     removed_front;
  longint drop_free_most;

  // Removals in the cycle of an urgent free from the window, apart by whether
  // a lookup discard came in that cycle too
  longint urgent_free_cycle;
  longint discard_cycle;
  int     removal_urgent;
  int     removal_urgent_discard;
  int     urgent_free_id;
  longint urgent_free_at;

  // Cells written since they last returned to a free list
  bit     cell_used          [NUM_CELLS];

  // Stranding
  bit     strand_check;
  longint strand_at;
  int     strand_reported;
  int     strand_reports;
  int     strand_removed;
  int     strand_popped;
  int     strand_covered;
  longint strand_last_report;
  bit     strandable         [int];

  // Sender's view of a VL's credit
  function automatic int credit_seen(input int v);
    logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] seen;
    logic [CREDIT_W-1:0] avail;
    if (link_cycles < LINK_DELAY) return 0;
    seen  = limit_hist[(cyc-LINK_DELAY)%HISTORY];
    avail = seen[v] - charged[v];
    return (avail >= CREDIT_W'(2048)) ? 0 : int'(avail);
  endfunction

  // ---------------------------------------------------------------------------
  // Make a packet
  function automatic Packet make_packet(input int lane, input int words);
    Packet p;
    int    r;
    p = new();
    p.id = next_id++;
    p.lane = lane;
    p.words = words;
    p.credits = (words + 15) / 16;
    p.beats = (words + 31) / 32;
    p.written = p.beats;
    p.last_bytes = words * 4 - 128 * (p.beats - 1);
    p.verdict = VRD_GOOD;
    r = $urandom_range(99);
    if (r < p_bad) begin
      p.verdict = ($urandom_range(1) == 0) ? VRD_BAD : VRD_STOMP;
      if (RETRY_EN && (lane != MGMT_LANE) && ($urandom_range(2) == 0)) begin
        p.verdict = VRD_SEQ;
      end
    end
    if ((p.beats > 1) && ($urandom_range(99) < p_trunc)) begin
      p.written = $urandom_range(p.beats - 1, 1);
      p.last_bytes = 4 * $urandom_range(32, 0);
      p.verdict = VRD_BAD;
    end
    p.result = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      p.result.cand[c].valid = 1'($urandom_range(1));
      p.result.cand[c].port = PORT_W'($urandom_range(NUM_PORTS));
      p.result.cand[c].vl = VL_W'($urandom_range(7));
    end
    p.result.adaptive = 1'($urandom_range(1));
    p.result.block = LID_W'($urandom);
    p.result.disc = DISC_NONE;
    if ($urandom_range(99) < p_disc) begin
      case ($urandom_range(
          3
      ))
        0: p.result.disc = DISC_NO_ROUTE;
        1: p.result.disc = DISC_INVALID;
        2: p.result.disc = DISC_DOWN;
        default: p.result.disc = DISC_LOCAL_DATA;
      endcase
    end
    p.cut      = 1'b0;
    p.owes     = 1'b0;
    p.out_seq  = 1'b0;
    p.replayed = 1'b0;
    if ((p.written == p.beats) && (p.beats < MAX_PKT_BEATS) && ($urandom_range(99) < p_long)) begin
      p.written = p.beats + $urandom_range(2, 1);
      p.last_bytes = 4 * $urandom_range(32, 1);
      p.cut = 1'b1;
    end
    p.stored = 1'b1;
    p.drop_reason = DISC_NONE;
    p.ecc_kind = 0;
    p.ecc_word = 0;
    p.bad_link = -1;
    p.wlast = -1;
    p.idle = 0;
    p.slow_from = -1;
    p.dut_head = -1;
    p.dut_stored = 1'b0;
    p.rw_dropped = 1'b0;
    p.count_later = 1'b0;
    p.drop_cycle = -1;
    p.freed_cycle = -1;
    return p;
  endfunction

  function automatic int random_words(input bit mgmt);
    if (mgmt) return $urandom_range(64, 16);
    case (size_mode)
      1: return $urandom_range(32, 16);
      2: return ($urandom_range(3) == 0) ? $urandom_range(1040, 16) : $urandom_range(96, 16);
      3: return $urandom_range(1040, 769);
      default: return $urandom_range(1040, 16);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drive inputs in the middle of each cycle
  task automatic drive_idle();
    wr_valid   = 1'b0;
    wr_start   = 1'b0;
    wr_last    = 1'b0;
    vrd_valid  = 1'b0;
    vrd_rewind = 1'b0;
    lkp_valid  = 1'b0;
    q_pop      = 1'b0;
    free_valid = 1'b0;
    start      = '0;
  endtask

  // Pick the next packet: a forced one, or a random one that fits the credit seen
  task automatic pick_packet(output Packet p);
    p = null;
    if ((replay_q.size() != 0) && (replay_due[0] <= cyc)) begin
      p = replay_q.pop_front();
      void'(replay_due.pop_front());
      return;
    end
    if (force_q.size() != 0) begin
      if ((force_q[0].lane == MGMT_LANE) || ignore_credit || (credit_seen(
              force_q[0].lane
          ) >= force_q[0].credits)) begin
        p = force_q.pop_front();
      end
      return;
    end
    if (!send_en || ($urandom_range(99) < p_gap)) return;
    for (int tries = 0; tries < 4; tries++) begin
      int lane;
      int words;
      lane = $urandom_range(NUM_LANES - 1);
      if (!lane_mask[lane]) continue;
      if ((lane == MGMT_LANE) && ($urandom_range(99) >= p_mgmt)) continue;
      words = random_words(lane == MGMT_LANE);
      if (lane == MGMT_LANE) begin
        if (mgmt_used + (words + 31) / 32 > cfg_mgmt) continue;
      end else if (credit_seen(lane) < (words + 15) / 16) begin
        continue;
      end
      p = make_packet(lane, words);

      // Some packets spent idle cycles in the receive link after their first
      // beat, which then comes that much later
      if ((p.written > 1) && ($urandom_range(99) < p_idle / 4)) begin
        p.idle = $urandom_range(MAX_RX_IDLE + 1, 1);
      end
      return;
    end
  endtask

  // A verdict that puts later packets out of sequence, as the receive link
  // judges it: a bad packet, or a data packet refused while in sequence
  function automatic bit is_rewind(input Packet p);
    return RETRY_EN && ((p.verdict == VRD_BAD) || (!p.dut_stored && !p.out_seq
                        && (p.lane != MGMT_LANE) && (p.drop_reason == DISC_NO_CREDIT)));
  endfunction

  function automatic bit rewind_due();
    return (vrd_q.size() != 0) && (vrd_q[0].due == cyc) && is_rewind(pkts[vrd_q[0].id]);
  endfunction

  // Replay a packet as the sender does, ahead of new packets and with no new charge
  task automatic replay(input Packet p);
    Packet r;
    r = make_packet(p.lane, p.words);
    r.verdict = VRD_GOOD;
    r.written = r.beats;
    r.last_bytes = r.words * 4 - 128 * (r.beats - 1);
    r.cut = 1'b0;
    r.result = p.result;
    r.replay = 1'b1;
    r.owes = 1'b1;
    replay_q.push_back(r);
    replay_due.push_back(cyc + LINK_DELAY);
    p.replayed = 1'b1;
  endtask

  // Put every packet still waiting for its verdict out of sequence, and replay it
  // No first beat is written in the cycle of a rewind, so the packets waiting
  // are those in the verdict queue and the one still arriving.
  task automatic rewind_pending();
    Packet waiting[$];
    foreach (vrd_q[i]) waiting.push_back(pkts[vrd_q[i].id]);
    if (sending && (cur_k > 0)) waiting.push_back(cur);
    foreach (waiting[i]) begin
      Packet x;
      x = waiting[i];
      x.out_seq = 1'b1;
      if (x.verdict != VRD_BAD) x.verdict = VRD_SEQ;
      if ((x.lane != MGMT_LANE) && x.dut_stored) x.rw_dropped = 1'b1;
      if ((x.lane != MGMT_LANE) && x.dut_stored && !x.replayed) replay(x);
    end
  endtask

  task automatic drive_sender();
    if (!sending) begin
      Packet p;
      if (rewind_due()) return;
      pick_packet(p);
      if (p == null) return;
      cur = p;
      cur_k = 0;
      cur_lead = p.idle;
      sending = 1'b1;
      pkts[p.id] = p;
      packets_sent++;
      if (cur_lead > 0) return;
    end else if (cur_lead > 0) begin
      cur_lead--;
      if (cur_lead > 0) return;

      // Hold the first beat past a rewind, as the receive link does, and count the cycle as idle
      if (rewind_due()) begin
        cur_lead = 1;
        if (cur.idle <= MAX_RX_IDLE) cur.idle++;
        return;
      end
    end else if ($urandom_range(99) < p_idle) begin
      // Mark a stored packet slow on its idle cycle past the limit
      cur.idle++;
      if ((cur.idle == MAX_RX_IDLE + 1) && cur.dut_stored) begin
        cur.slow_from = cyc + 1;
        slow_pkt = cur;
        slow_marks++;
      end
      return;
    end

    // Drive one beat
    cur.wcyc.push_back(cyc);
    if (cur_k == cur.written - 1) cur.wlast = cyc;
    wr_valid   = 1'b1;
    wr_start   = cur_k == 0;
    wr_last    = cur_k == cur.written - 1;
    wr_bytes   = BYTES_W'(beat_bytes(cur, cur_k));
    wr_data    = beat_data(cur.id, cur_k);
    wr_lane    = LANE_W'(cur.lane);
    wr_credits = PKT_CREDITS_W'(cur.credits);
    wr_idle    = (cur_k == 0) ? RX_IDLE_W'(cur.idle) : '0;
    beat_id    = cur.id;
    if (cur_k == 0) begin
      event_t e;
      cur.arrival = int'(time_now);
      e.id = cur.id;
      e.due = cyc + LKP_LAT;
      lkp_q.push_back(e);

      // Predict the admission
      if (!init_done) begin
        cur.stored = 1'b0;
        cur.drop_reason = DISC_RESET;
      end else if (fatal_mode) begin
        cur.stored = 1'b0;
        cur.drop_reason = DISC_NO_CREDIT;
      end else if (cur.lane == MGMT_LANE) begin
        if (mgmt_used + cur.beats > cfg_mgmt) begin
          cur.stored = 1'b0;
          cur.drop_reason = DISC_MGMT_FULL;
        end else begin
          mgmt_used += cur.beats;
        end
      end else if (!(RETRY_EN && cur.replay)) begin
        // A replay uses the credit charged for its first transmission
        int seen_now;
        seen_now = int'(CREDIT_W'(limit[cur.lane] - blocks[cur.lane]));
        if ((seen_now >= 2048) || (seen_now < cur.credits)) begin
          cur.stored = 1'b0;
          cur.drop_reason = DISC_NO_CREDIT;
        end
      end
      if (cur.stored) live[cur.id] = 1;

      // Count blocks as the receive link does
      if (cur.lane != MGMT_LANE) begin
        if (!cur.replay) charged[cur.lane] += CREDIT_W'(cur.credits);
        e.due = cyc + BLOCKS_LAG;
        blk_q.push_back(e);
      end
    end
    if (cur_k == cur.written - 1) begin
      event_t e;
      e.id  = cur.id;
      e.due = cyc + VRD_LAT;
      vrd_q.push_back(e);
      sending = 1'b0;
    end
    cur_k++;
  endtask

  // Release management cells some time after their packet left
  task automatic mgmt_release(input Packet p);
    if ((p.lane == MGMT_LANE) && p.stored) begin
      mgmt_release_at.push_back(cyc + MGMT_RELEASE);
      mgmt_release_cells.push_back(p.beats);
    end
  endtask

  // A packet is bad for the buffer when its verdict is not good or it was cut at its LEN
  function automatic bit is_bad(input Packet p);
    return (p.verdict != VRD_GOOD) || p.cut;
  endfunction

  // Reason of a dropped packet, by its own verdict
  function automatic disc_e drop_reason_of(input Packet p);
    return ((p.verdict == VRD_SEQ) || !is_bad(p)) ? DISC_SEQ : DISC_BAD_PKT;
  endfunction

  // Drop a packet before its descriptor is queued, counted now if its verdict has come
  task automatic drop_unqueued(input Packet p);
    live.delete(p.id);
    mgmt_release(p);
    dropped_head[p.dut_head] = p.id;
    p.drop_cycle = cyc;
    if (p.vrd_seen) begin
      exp_disc[drop_reason_of(p)]++;
      drops_now++;
    end else begin
      p.count_later = 1'b1;
      later_drops++;
      drops_later++;
    end
  endtask

  // Remove a packet judged bad in the cycle before from its lane queue, where it is the tail
  task automatic remove_judged(input Packet p);
    int at;
    if (!p.dut_stored || !is_bad(p) || (p.result.disc != DISC_NONE)) return;
    at = -1;
    foreach (exp_q[p.lane][i]) if (exp_q[p.lane][i] == p.id) at = i;
    if (at < 0) return;
    check(at == exp_q[p.lane].size() - 1, $sformatf(
          "packet %0d judged bad at position %0d of lane %0d, which holds %0d",
          p.id,
          at,
          p.lane,
          exp_q[p.lane].size()
          ));
    exp_q[p.lane].delete(at);
    live.delete(p.id);
    mgmt_release(p);
    dropped_head[p.dut_head] = p.id;
    p.drop_cycle = cyc;
    exp_disc[drop_reason_of(p)]++;
    removals++;
  endtask

  task automatic drive_link_events();
    // Verdicts
    if ((vrd_q.size() != 0) && (vrd_q[0].due == cyc)) begin
      Packet  p;
      event_t e;
      e = vrd_q.pop_front();
      p = pkts[e.id];
      vrd_valid = 1'b1;
      vrd = p.verdict;
      p.vrd_cycle = cyc;
      p.vrd_seen = 1'b1;
      vrd_id_at[cyc] = e.id;

      // Count a packet never queued at its own verdict
      if (p.count_later) begin
        exp_disc[drop_reason_of(p)]++;
        p.count_later = 1'b0;
        later_drops--;
      end

      // Take a dropped packet out of blocks received and replay it, as the retry link does
      // A packet put out of sequence was replayed at its rewind, and a refused
      // packet was never counted and is already being replayed.
      if (RETRY_EN && (p.lane != MGMT_LANE) && ((p.verdict == VRD_BAD) || (p.verdict == VRD_SEQ))
          && p.dut_stored) begin
        blocks[p.lane] = blocks[p.lane] - CREDIT_W'(p.credits);
        replay_owed[p.lane] += p.credits;
        if (!p.replayed) replay(p);
        if (p.verdict == VRD_BAD) rejected++;
        else seq_drops++;
      end
      if (is_rewind(p)) begin
        vrd_rewind = 1'b1;
        rewinds++;
        rewind_pending();
      end
    end

    // Lookup results, after the verdicts of the cycle
    // A packet known to be dropped by its lookup result, at its verdict or at a
    // rewind, is never queued.
    if ((lkp_q.size() != 0) && (lkp_q[0].due == cyc)) begin
      Packet  p;
      event_t e;
      e = lkp_q.pop_front();
      p = pkts[e.id];

      // Follow the buffer where its admission differs from the limit seen
      // Every credit in the limit must be backed by a cell, so a packet within it
      // is never refused. The run goes on with the buffer's decision, and a
      // refused packet is replayed.
      if (RETRY_EN && (p.lane != MGMT_LANE) && !fatal_mode && (p.drop_reason != DISC_RESET)
          && (u_dut.u_wr.arrival_out.stored != p.stored)) begin
        check(!u_dut.u_wr.arrival_out.stored, $sformatf(
              "%s packet %0d on VL %0d of %0d credits: stored without the credit seen",
              p.replay ? "replayed" : "new",
              p.id,
              p.lane,
              p.credits
              ));
        check(u_dut.u_wr.arrival_out.stored, $sformatf(
              "%s packet %0d on VL %0d of %0d credits: refused within the limit seen",
              p.replay ? "replayed" : "new",
              p.id,
              p.lane,
              p.credits
              ));
        if (!u_dut.u_wr.arrival_out.stored) begin
          Packet r;
          r = make_packet(p.lane, p.words);
          r.verdict = p.verdict;
          r.written = p.written;
          r.last_bytes = p.last_bytes;
          r.cut = p.cut;
          r.result = p.result;
          r.replay = 1'b1;
          replay_q.push_back(r);
          replay_due.push_back(cyc + LINK_DELAY);
        end
        admission_misses++;
        if (p.result.disc == DISC_NONE) refused_counted++;
        p.stored = u_dut.u_wr.arrival_out.stored;
        p.drop_reason = p.stored ? DISC_NONE : DISC_NO_CREDIT;
        if (p.stored) live[p.id] = 1;
        else live.delete(p.id);
      end
      lkp_valid = 1'b1;
      lkp = p.result;
      if (p.stored) begin
        if ((p.result.disc == DISC_NONE) && ((p.vrd_seen && is_bad(p)) || p.rw_dropped)) begin
          drop_unqueued(p);
          discard_cycle = cyc;
        end else if (p.result.disc == DISC_NONE) begin
          exp_q[p.lane].push_back(p.id);
        end else begin
          live.delete(p.id);
          mgmt_release(p);
          discard_cycle = cyc;
        end
      end else if (p.result.disc == DISC_NONE) begin
        exp_disc[p.drop_reason]++;
      end
    end

    // Blocks received
    while ((blk_q.size() != 0) && (blk_q[0].due == cyc)) begin
      Packet  p;
      event_t e;
      e = blk_q.pop_front();
      p = pkts[e.id];

      // With retry a refused packet is left out of blocks received
      if (RETRY_EN && !p.dut_stored) continue;
      blocks[p.lane] = blocks[p.lane] + CREDIT_W'(p.credits);
      if (p.owes) replay_owed[p.lane] -= p.credits;
    end

    // Management region
    while ((mgmt_release_at.size() != 0) && (mgmt_release_at[0] <= cyc)) begin
      void'(mgmt_release_at.pop_front());
      mgmt_used -= mgmt_release_cells.pop_front();
    end
  endtask

  // Window: pop a lane head, then free or commit it after a while
  function automatic int window_count(input int lane);
    int n;
    n = 0;
    foreach (win_ids[i]) if (pkts[win_ids[i]].lane == lane) n++;
    return n;
  endfunction

  // Free a window entry, noting the cycle when the packet is bad or not yet judged
  task automatic free_entry(input int i);
    Packet p;
    p = pkts[win_ids[i]];
    free_valid = 1'b1;
    free_head = CELL_W'(head_of(p.id));
    head_id.delete(head_of(p.id));
    live.delete(p.id);
    packets_freed++;
    mgmt_release(p);
    if (!p.vrd_seen || is_bad(p)) urgent_free_cycle = cyc;
    win_ids.delete(i);
    win_due.delete(i);
    win_free.delete(i);
  endtask

  task automatic drive_window();
    int lanes [$];
    bit freed;
    if (pop_en && ($urandom_range(99) < p_pop)) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (q_valid[l] && pop_mask[l] && !((l == hold_lane) && (window_count(
                l
            ) >= WINDOW_SLOTS))) begin
          lanes.push_back(l);
        end
      end
      if (lanes.size() != 0) begin
        q_pop = 1'b1;
        q_pop_lane = LANE_W'(lanes[$urandom_range(lanes.size()-1)]);
      end
    end

    // Free a held entry in the cycle asked for
    freed = 1'b0;
    if ((urgent_free_id >= 0) && (cyc == urgent_free_at)) begin
      foreach (win_ids[i]) begin
        if (!freed && (win_ids[i] == urgent_free_id)) begin
          free_entry(i);
          freed = 1'b1;
        end
      end
      check(freed, $sformatf("packet %0d is not in the window at cycle %0d", urgent_free_id, cyc));
      urgent_free_id = -1;
    end

    // Retire window entries that are due, one free a cycle
    for (int i = 0; i < win_ids.size(); i++) begin
      Packet p;
      p = pkts[win_ids[i]];
      if ((win_due[i] > cyc) || (p.lane == hold_lane)) continue;
      if (win_free[i]) begin
        if (freed) continue;
        freed = 1'b1;
        free_entry(i);
      end else begin
        alloc_ids.push_back(p.id);
        win_ids.delete(i);
        win_due.delete(i);
        win_free.delete(i);
      end
      i--;
    end
  endtask

  function automatic int head_of(input int id);
    foreach (head_id[h]) if (head_id[h] == id) return h;
    return -1;
  endfunction

  // Allocator: start a committed packet once the last start's beats have passed
  task automatic drive_alloc();
    int     i;
    int     dest;
    Packet  p;
    Started e;
    if (!start_en || (start_only < 0) || (cyc < next_start_at) || (alloc_ids.size() == 0)
        || ($urandom_range(
            99
        ) >= p_start)) begin
      return;
    end
    i = $urandom_range(alloc_ids.size() - 1);
    if (start_only > 0) begin
      i = -1;
      foreach (alloc_ids[j]) if (alloc_ids[j] == start_only) i = j;
      if (i < 0) return;
    end
    p = pkts[alloc_ids[i]];
    alloc_ids.delete(i);
    dest = $urandom_range(NUM_PORTS);
    if (spread_dest) begin
      while (dest == last_dest) dest = $urandom_range(NUM_PORTS);
    end
    last_dest     = dest;
    start.valid   = 1'b1;
    start.head    = CELL_W'(head_of(p.id));
    start.beats   = BEATS_W'(p.beats);
    start.port    = PORT_W'(dest);
    start.vl      = VL_W'($urandom_range(NUM_DATA_VLS - 1));
    e             = new();
    e.p           = p;
    e.dest        = dest;
    e.vl          = int'(start.vl);
    e.start_cycle = cyc;
    e.ended       = 1'b0;
    rd_q.push_back(e);
    if ((rd_q.size() > 1) && (cyc == next_start_at)) back_to_back++;
    next_start_at = cyc + p.beats;
    if ((p.idle <= MAX_RX_IDLE) && !p.cut && (p.wcyc.size() != 0) && (cyc >= p.wcyc[0] + SAFE_START)) begin
      safe_starts++;
    end
    live.delete(p.id);
    head_id.delete(head_of(p.id));
  endtask

  always @(negedge clk) begin
    if (!drive_seeded) begin
      process::self().srandom(seed * 16 + 1);
      drive_seeded = 1'b1;
    end
    if (rst_n) begin
      drive_idle();
      time_now = TIME_W'(cyc);
      if (port_rst_req && !port_rst) enter_port_reset();
      if (!port_rst_req && port_rst) leave_port_reset();
      port_rst = port_rst_req;
      if (!port_rst) begin
        drive_sender();
        drive_link_events();
        drive_window();
        drive_alloc();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check outputs at each clock edge
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  task automatic take_pop();
    int    lane;
    int    id;
    Packet p;
    desc_t d;
    bit    exp_bad;
    lane = int'(q_pop_lane);
    d = q_desc[lane];
    if (exp_q[lane].size() == 0) begin
      check(0, $sformatf(
            "lane %0d popped a descriptor the model does not hold: head %0d, %0d credits, arrival %0d",
            lane,
            d.head,
            d.credits,
            d.arrival
            ));
      return;
    end
    // Packets of a retired group leave the queue unseen
    while ((exp_q[lane].size() > 1) && strandable.exists(
        exp_q[lane][0]
    ) && (pkts[exp_q[lane][0]].arrival != int'(d.arrival))) begin
      strand_leave(exp_q[lane].pop_front());
    end
    id = exp_q[lane].pop_front();
    p  = pkts[id];
    if (strandable.exists(id)) begin
      check(cyc <= strand_at + STRAND_BOUND, $sformatf(
            "packet %0d of a drained group popped %0d cycles after the drain", id, cyc - strand_at
            ));
      strandable.delete(id);
      strand_popped++;
    end
    // A packet judged bad is removed from its lane, so a pop never shows one
    exp_bad = 1'b0;
    check(!(is_bad(p) && p.vrd_seen && (p.vrd_cycle < cyc)), $sformatf(
          "packet %0d popped %0d cycles after its bad verdict", id, cyc - p.vrd_cycle));
    check(d.lane == LANE_W'(lane), $sformatf("packet %0d: lane %0d", id, d.lane));
    check(d.beats == BEATS_W'(p.beats), $sformatf(
          "packet %0d: beats %0d, expected %0d", id, d.beats, p.beats));
    check(d.credits == PKT_CREDITS_W'(p.credits), $sformatf(
          "packet %0d: credits %0d, expected %0d", id, d.credits, p.credits));
    check(d.arrival == TIME_W'(p.arrival), $sformatf(
          "packet %0d: arrival %0d, expected %0d", id, d.arrival, p.arrival));
    check(
        (d.cand == p.result.cand) && (d.adaptive == p.result.adaptive) && (d.block == p.result.block),
        $sformatf("packet %0d: lookup fields differ", id));
    check(d.bad == exp_bad, $sformatf(
          "packet %0d: bad %0b, expected %0b (verdict cycle %0d, pop %0d)",
          id,
          d.bad,
          exp_bad,
          p.vrd_cycle,
          cyc
          ));
    check(d.seq == (exp_bad && (p.verdict == VRD_SEQ)), $sformatf(
          "packet %0d: sequence flag %0b with verdict %s (verdict cycle %0d, pop %0d)",
          id,
          d.seq,
          p.verdict.name(),
          p.vrd_cycle,
          cyc
          ));
    check(!head_id.exists(int'(d.head)), $sformatf(
          "packet %0d: head %0d already names packet %0d",
          id,
          d.head,
          head_id.exists(
              int'(d.head)
          ) ? head_id[int'(d.head)] : -1
          ));
    head_id[int'(d.head)] = id;

    // A packet popped in the cycle of its bad verdict is discarded by the window,
    // and one popped earlier may still be started
    win_ids.push_back(id);
    win_due.push_back(cyc + $urandom_range(win_delay, 1));
    win_free.push_back((p.vrd_seen && is_bad(p)) || ($urandom_range(99) < p_free));
  endtask

  task automatic strand_leave(input int id);
    strandable.delete(id);
    live.delete(id);
    mgmt_release(pkts[id]);
    strand_removed++;
  endtask

  // Expected beat on the row in this cycle
  // Beat k of a start in S is due in S + START_LAT + k. Its link is read in
  // S + k and must have been written by then: beat k + 1 of the packet taken two
  // cycles before, or its last beat three cycles before. The verdict of the last
  // beat must have come by S + k. Otherwise the packet ends with a short
  // stomped beat and counts as an underrun. A packet past its LEN is known to
  // be cut once its tail link is written, so it need not wait for its verdict.
  typedef struct {
    bit                valid;
    bit                first;
    bit                last;
    bit                stomp;
    bit                close;
    bit                underrun;
    bit                alone;
    bit                cut;
    int                bytes;
    logic [BEAT_W-1:0] data;
    logic [BEAT_W-1:0] mask;
  } beat_t;

  function automatic beat_t expected_beat(input Started e, input int k);
    beat_t  b;
    Packet  p;
    longint link_at;
    int     stored;
    bit     ready;
    p       = e.p;
    link_at = e.start_cycle + k;
    stored  = (p.written < p.beats) ? p.written : p.beats;
    b       = '{default: 0};
    b.valid = 1'b1;
    b.first = k == 0;
    b.data  = beat_data(p.id, k);
    b.mask  = '1;
    b.bytes = beat_bytes(p, k);
    if ((p.ecc_kind == 2) && (k == 0)) b.mask[p.ecc_word*64+:64] = '0;
    ready = ((k + 1 < stored) && (p.wcyc.size() > k + 1) && (p.wcyc[k+1] <= link_at - 2))
        || ((p.wlast >= 0) && (p.wlast <= link_at - 3));
    if ((halt_cycle >= 0) && (halt_cycle <= e.start_cycle)) begin
      b.alone = 1'b1;
      b.last  = 1'b1;
      b.stomp = 1'b1;
      b.bytes = BEAT_BYTES;
    end else if (((halt_cycle >= 0) && (halt_cycle <= link_at + 1)) || (k == p.bad_link)) begin
      b.close = 1'b1;
    end else if (!ready) begin
      b.close    = 1'b1;
      b.underrun = 1'b1;
    end else if (k == stored - 1) begin
      if (!(p.vrd_seen && (p.vrd_cycle <= link_at)) && !p.cut) begin
        b.close    = 1'b1;
        b.underrun = 1'b1;
      end else begin
        b.last  = 1'b1;
        b.cut   = p.cut;
        b.stomp = (p.verdict != VRD_GOOD) || p.cut || (p.ecc_kind == 2);
        if (p.cut) b.bytes = BEAT_BYTES;
      end
    end
    // A packet ended at its head cell sends that cell whole, so that its header leaves
    if (b.close) begin
      b.last  = 1'b1;
      b.stomp = 1'b1;
      if (k != 0) begin
        b.bytes = 4;
        b.data  = '0;
      end else begin
        b.bytes = BEAT_BYTES;
      end
    end
    return b;
  endfunction

  // Check the row against the started packets
  task automatic check_row();
    Started               e;
    beat_t                b;
    int                   k;
    logic   [NUM_PORTS:0] sel;
    while ((rd_q.size() != 0) && rd_q[0].ended) void'(rd_q.pop_front());
    e = null;
    if ((rd_q.size() != 0) && (rd_q[0].start_cycle + START_LAT <= cyc)) e = rd_q[0];

    // First cycle of a port reset: close the packet under way, cancel the rest
    if (port_rst && (cyc == reset_cycle)) begin
      if ((e != null) && (cyc > e.start_cycle + START_LAT)) begin
        sel = '0;
        sel[e.dest] = 1'b1;
        check(
            xb_valid && !xb_sb.start && xb_sb.last && xb_sb.stomp && (xb_sb.bytes == 8'd4)
              && (xb_data == '0) && (xb_sel == sel) && (int'(xb_sb.vl) == e.vl)
              && (xb_sb.src == PORT_W'(PORT)),
            $sformatf(
            "packet %0d: no short stomped beat in the first cycle of the port reset", e.p.id));
        reset_closes++;
        e.ended = 1'b1;
      end else begin
        check(!xb_valid, "beat of a cancelled start in the first cycle of a port reset");
      end
      foreach (rd_q[i]) begin
        if (!rd_q[i].ended && (rd_q[i].start_cycle + START_LAT >= cyc)) begin
          exp_disc[DISC_RESET]++;
          reset_cancels++;
        end
      end
      rd_q.delete();
      return;
    end

    if (e == null) begin
      check(!xb_valid, "beat on the row with no beat booked");
      return;
    end
    k = int'(cyc - e.start_cycle - START_LAT);
    b = expected_beat(e, k);
    sel = '0;
    sel[e.dest] = 1'b1;
    check(xb_valid, $sformatf("packet %0d beat %0d: no beat in its booked cycle", e.p.id, k));
    if (!xb_valid) begin
      e.ended = b.last;
      return;
    end
    check(xb_sel == sel, $sformatf(
          "packet %0d beat %0d: select %0h, expected column %0d", e.p.id, k, xb_sel, e.dest));
    check(xb_sb.src == PORT_W'(PORT), $sformatf("packet %0d: src %0d", e.p.id, xb_sb.src));
    check(int'(xb_sb.vl) == e.vl, $sformatf(
          "packet %0d: vl %0d, expected %0d", e.p.id, xb_sb.vl, e.vl));
    check(xb_sb.start == b.first, $sformatf("packet %0d beat %0d: start %0b", e.p.id, k, xb_sb.start
          ));
    check(xb_sb.last == b.last, $sformatf(
          "packet %0d beat %0d of %0d (%0d booked): last %0b, expected %0b (close %0b)",
          e.p.id,
          k,
          e.p.written,
          e.p.beats,
          xb_sb.last,
          b.last,
          b.close
          ));
    check(int'(xb_sb.bytes) == b.bytes, $sformatf(
          "packet %0d beat %0d: %0d bytes, expected %0d", e.p.id, k, xb_sb.bytes, b.bytes));
    check(((xb_data ^ b.data) & b.mask) == '0, $sformatf(
          "packet %0d beat %0d: data differs (close %0b)", e.p.id, k, b.close));
    check(xb_sb.stomp == b.stomp, $sformatf(
          "packet %0d beat %0d: stomp %0b, expected %0b (verdict %s, cut %0b, close %0b)",
          e.p.id,
          k,
          xb_sb.stomp,
          b.stomp,
          e.p.verdict.name(),
          e.p.cut,
          b.close
          ));
    if (b.underrun) begin
      underruns++;

      // Expect the underrun to be counted at a good verdict alone
      if ((e.p.verdict == VRD_GOOD) && !e.p.cut) begin
        e.p.underran = 1'b1;
        exp_underrun_pulses++;
      end
      check(!((e.p.idle <= MAX_RX_IDLE) && !e.p.cut && (e.start_cycle >= e.p.wcyc[0] + SAFE_START)),
            $sformatf(
            "packet %0d keeps the idle limit, started %0d cycles after its first write, and underran at beat %0d of %0d (start %0d, writes %p, verdict %0d)",
            e.p.id,
            e.start_cycle - e.p.wcyc[0],
            k,
            e.p.written,
            e.start_cycle,
            e.p.wcyc,
            e.p.vrd_seen ? e.p.vrd_cycle : -1
            ));
    end
    if (b.close) close_beats++;
    if (b.alone) alone_beats++;
    if (b.cut) cut_beats++;
    if (b.last) begin
      e.ended = 1'b1;
      if (!b.close && !b.alone) packets_read++;
      mgmt_release(e.p);
    end
  endtask

  // Bank of every write: never the bank being read, and the one with the most
  // free cells of the others as counted in the cycle before
  task automatic check_banks();
    int wr_bank;
    int rd_bank;
    int most;
    bit reading;
    bit other_ready;
    if (u_dut.u_wr.store) begin
      wr_bank = int'(u_dut.u_wr.wr_cell) / BANK_CELLS;
      rd_bank = int'(u_dut.rd_cell) / BANK_CELLS;
      reading = u_dut.rd_en;
      check(!(reading && (wr_bank == rd_bank)), $sformatf(
            "write to bank %0d, which is being read", wr_bank));
      most = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!(reading && (b == rd_bank)) && (int'(counts_prev[b]) > most))
          most = int'(counts_prev[b]);
      end
      if (int'(counts_prev[wr_bank]) != most) begin
        other_ready = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!(reading && (b == rd_bank)) && (int'(counts_prev[b]) == most)
              && u_dut.u_free.cand_valid_r[b]) begin
            other_ready = 1'b1;
          end
        end
        check(!other_ready, $sformatf(
              "write to bank %0d with %0d free cells, while another bank had %0d",
              wr_bank,
              counts_prev[wr_bank],
              most
              ));
        bank_fallbacks++;
      end
      bank_writes++;
    end
    counts_prev = u_dut.u_free.count_vis_r;
  endtask

  // Slow marking, from the idle cycle past the limit to the verdict
  task automatic check_slow();
    bit exp_slow;
    if (port_rst) begin
      if (cyc > reset_cycle) check(!slow_valid, "slow packet during a port reset");
      return;
    end
    exp_slow = 1'b0;
    if ((slow_pkt != null) && slow_pkt.vrd_seen && (cyc > slow_pkt.vrd_cycle)) slow_pkt = null;
    if (slow_pkt != null) exp_slow = slow_pkt.slow_from <= cyc;
    check(slow_valid == exp_slow, $sformatf("slow flag %0b, expected %0b", slow_valid, exp_slow));
    if (exp_slow) begin
      check(int'(slow_head) == slow_pkt.dut_head, $sformatf(
            "slow head %0d, expected %0d of packet %0d", slow_head, slow_pkt.dut_head, slow_pkt.id
            ));
    end
  endtask

  // Credit promised for new packets, from the limit seen
  // With retry the limit also holds credit owed for dropped packets, which the
  // buffer promises only as their cells return. The owed credit is taken from
  // the buffer, from the cycle the limit was formed in. The replay of a dropped
  // packet can then find its credit used by newer packets, so only the upper
  // bounds are checked.
  task automatic check_credit();
    int total;
    if (!init_done || port_rst) return;
    total = 0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int                  outstanding;
      logic [CREDIT_W-1:0] step;
      outstanding = int'(CREDIT_W'(limit[v] - blocks_prev[v])) - replay_owed_prev[v] - owed_prev[v];
      step = limit[v] - limit_prev[v];
      check(step < CREDIT_W'(2048), $sformatf(
            "VL %0d: limit moved back from %0d to %0d", v, limit_prev[v], limit[v]));
      check(outstanding <= int'(cfg_reserved[v]) + int'(cfg_shared_max[v]), $sformatf(
            "VL %0d: %0d credits promised, past reserved plus shared maximum (limit %0d, blocks %0d, replays %0d, owed %0d)",
            v,
            outstanding,
            limit[v],
            blocks_prev[v],
            replay_owed_prev[v],
            owed_prev[v]
            ));
      check(RETRY_EN || (outstanding >= 0), $sformatf(
            "VL %0d: limit %0d below blocks received %0d", v, limit[v], blocks_prev[v]));
      total += outstanding;
    end
    check(total <= POOL_CELLS - cfg_mgmt, $sformatf(
          "%0d credits promised, more than the pool holds", total));
  endtask

  always @(posedge clk) begin
    if (!check_seeded) begin
      process::self().srandom(seed * 16 + 2);
      check_seeded = 1'b1;
    end
    if (rst_n) begin
      if (q_pop) take_pop();

      // Check an underrun pulse against the verdict of the cycle before
      if (underrun) begin
        underrun_pulses++;
        check(vrd_id_at.exists(cyc - 1) && (pkts[vrd_id_at[cyc-1]].verdict == VRD_GOOD)
              && !pkts[vrd_id_at[cyc-1]].cut,
              "underrun counted with no good verdict in the cycle before");
      end
      // The buffer removes a queued packet in the cycle after its bad verdict
      if (vrd_id_at.exists(cyc - 1) && !port_rst) begin
        int removals_before;
        removals_before = removals;
        remove_judged(pkts[vrd_id_at[cyc-1]]);
        if ((removals != removals_before) && (urgent_free_cycle == cyc)) begin
          if (discard_cycle == cyc) removal_urgent_discard++;
          else removal_urgent++;
        end
      end
      if (vrd_id_at.exists(cyc - 1)) vrd_id_at.delete(cyc - 1);
      if (u_dut.u_laneq.remove_list) removed_list++;
      if (u_dut.u_laneq.remove_flight) removed_flight++;
      if (u_dut.u_laneq.remove_front) removed_front++;

      // Check that every cell returns once for each write
      // The free lists start full again after a port reset.
      if (port_rst) begin
        foreach (cell_used[c]) cell_used[c] = 1'b0;
      end else begin
        for (int f = 0; f < 4; f++) begin
          if (u_dut.free[f]) begin
            check(cell_used[int'(u_dut.free_cell[f])], $sformatf(
                  "cell %0d returned again with no write since it last returned", u_dut.free_cell[f]
                  ));
            cell_used[int'(u_dut.free_cell[f])] = 1'b0;
          end
        end
        if (u_dut.u_wr.store) cell_used[int'(u_dut.u_wr.wr_cell)] = 1'b1;
      end

      // Note when a dropped packet's head returns, and check that none is ever shown
      for (int f = 0; f < 4; f++) begin
        if (u_dut.free[f] && dropped_head.exists(int'(u_dut.free_cell[f]))) begin
          Packet d;
          d = pkts[dropped_head[int'(u_dut.free_cell[f])]];
          d.freed_cycle = cyc;
          if (cyc - d.drop_cycle > drop_free_most) drop_free_most = cyc - d.drop_cycle;
          dropped_head.delete(int'(u_dut.free_cell[f]));
        end
        if (u_dut.free[f] && watch_head.exists(int'(u_dut.free_cell[f]))) begin
          pkts[watch_head[int'(u_dut.free_cell[f])]].freed_cycle = cyc;
          watch_head.delete(int'(u_dut.free_cell[f]));
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (q_valid[l] && dropped_head.exists(int'(q_desc[l].head))) begin
          check(0, $sformatf("lane %0d shows head %0d of packet %0d, which was dropped at cycle %0d",
                             l, q_desc[l].head, dropped_head[int'(q_desc[l].head)],
                             pkts[dropped_head[int'(q_desc[l].head)]].drop_cycle));
        end
      end
      if (ecc.fatal && !fatal_mode) enter_halt();
      if (fatal_mode) check(q_valid == '0, "lane queue offered while halted");
      check_row();
      check_banks();
      check_slow();
      for (int r = 0; r < NUM_DISC; r++) begin
        if (disc_evt[r]) disc_count[r]++;
      end
      if (strand_valid) begin
        check(strand_check && (cyc - strand_at <= STRAND_BOUND), $sformatf(
              "stranded report of %0d packets %0d cycles after the drain",
              strand_count,
              cyc - strand_at
              ));
        strand_reported += int'(strand_count);
        strand_reports++;
        strand_last_report = cyc;
      end
      if (ecc.buf_single) ecc_single_count++;
      if (ecc.ptr_single) ecc_pointer_count++;
      if (ecc.buf_double) ecc_double_count++;
      if (ecc.fatal) fatal_count++;
      check_credit();
      if (NUM_CELLS - free_count() > used_max) used_max = NUM_CELLS - free_count();

      // Check the lead of every descriptor shown over its first write
      for (int l = 0; l < NUM_LANES; l++) begin
        if (q_valid[l] && first_write_at.exists(int'(q_desc[l].head))) begin
          check(cyc >= first_write_at[int'(q_desc[l].head)] + QUEUE_LEAD, $sformatf(
                "lane %0d shows head %0d %0d cycles after its first write, %0d needed",
                l,
                q_desc[l].head,
                cyc - first_write_at[int'(q_desc[l].head)],
                QUEUE_LEAD
                ));
          queue_lead_checks++;
        end
      end

      // Note where each packet starts, and the cells it is written to, in order
      if (u_dut.u_wr.start_beat && u_dut.u_wr.accept) begin
        first_write_at[int'(u_dut.u_wr.wr_cell)] = cyc;
      end
      if (u_dut.u_wr.start_beat) begin
        pkts[beat_id].dut_head   = int'(u_dut.u_wr.wr_cell);
        pkts[beat_id].dut_stored = u_dut.u_wr.accept;

        // Mark a stored packet slow at once when its first beat came past the limit
        if (u_dut.u_wr.accept && (pkts[beat_id].written > 1)
            && (pkts[beat_id].idle > MAX_RX_IDLE)) begin
          pkts[beat_id].slow_from = cyc + 1;
          slow_pkt = pkts[beat_id];
          slow_marks++;
        end
      end

      if (log_cells && u_dut.u_wr.store) cells_of[beat_id].push_back(int'(u_dut.u_wr.wr_cell));
      if (RETRY_EN && (u_dut.u_credit.short_r != '0)) short_cycles++;
      if (RETRY_EN && (int'(u_dut.u_credit.lent_r) > lent_most)) begin
        lent_most = int'(u_dut.u_credit.lent_r);
      end
      limit_hist[cyc%HISTORY] = limit;
      limit_prev = limit;
      blocks_prev = blocks;
      replay_owed_prev = replay_owed;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        owed_prev[v] = RETRY_EN ? int'(u_dut.u_credit.short_r[v]) : 0;
      end
      if (init_done) link_cycles++;
    end
    cyc++;
  end

  // ---------------------------------------------------------------------------
  // Phases
  function automatic int outstanding_work();
    int n;
    n = int'(sending) + lkp_q.size() + vrd_q.size() + blk_q.size() + win_ids.size() + alloc_ids.size()
        + rd_q.size() + force_q.size() + replay_q.size();
    for (int l = 0; l < NUM_LANES; l++) n += exp_q[l].size();
    return n;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_traffic(input int lanes, input int size, input int idle, input int gap,
                             input int bad, input int trunc, input int disc, input int mgmt);
    lane_mask = lanes;
    size_mode = size;
    p_idle = idle;
    p_gap = gap;
    p_bad = bad;
    p_trunc = trunc;
    p_disc = disc;
    p_mgmt = mgmt;
  endtask

  task automatic set_consumer(input int pop, input int free, input int start_p);
    pop_en = 1'b1;
    pop_mask = '1;
    hold_lane = -1;
    start_en = 1'b1;
    p_pop = pop;
    p_free = free;
    p_start = start_p;
  endtask

  function automatic int free_count();
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) n += int'(u_dut.u_free.count_r[b]);
    return n;
  endfunction

  // Stop sending, let every packet leave, then check that every cell came back
  task automatic drain(input string name);
    longint limit_cycle;
    send_en = 1'b0;
    pop_en = 1'b1;
    pop_mask = '1;
    hold_lane = -1;
    start_en = 1'b1;
    if (p_pop < 50) p_pop = 50;
    if (p_start < 50) p_start = 50;
    limit_cycle = cyc + 100_000;
    while ((outstanding_work() != 0) && (cyc < limit_cycle)) @(posedge clk);
    check(outstanding_work() == 0, $sformatf(
          "%s: %0d packets or events still pending", name, outstanding_work()));
    wait_cycles(MGMT_RELEASE + 50);
    check_leak(name);
    check_counts(name);
  endtask

  task automatic check_leak(input string name);
    int free_cells;
    int promised;
    int shared_sum;
    int expect_promised;
    free_cells = free_count();
    check(free_cells == NUM_CELLS, $sformatf("%s: %0d cells free after draining", name, free_cells
          ));
    promised   = 0;
    shared_sum = 0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      promised += int'(CREDIT_W'(limit[v] - blocks[v]));
      shared_sum += cfg_shared_max[v];
    end
    expect_promised = (shared_sum < pool_size()) ? shared_sum : pool_size();
    for (int v = 0; v < NUM_DATA_VLS; v++) expect_promised += cfg_reserved[v];
    check(promised == expect_promised, $sformatf(
          "%s: %0d credits promised when empty, expected %0d", name, promised, expect_promised));
    if (promised != expect_promised) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        $display(
            "tb_ibuf: %s: VL %0d limit %0d, blocks %0d, promised %0d, short %0d, held %0d, spare %0d, early %0d, debt %0d",
            name, v, limit[v], blocks[v], u_dut.u_credit.promised_r[v], u_dut.u_credit.short_r[v],
            u_dut.u_credit.held_r[v], u_dut.u_credit.spare_r[v], u_dut.u_credit.early_r[v],
            u_dut.u_credit.debt_r[v]);
      end
    end
    $display("tb_ibuf: %s drained at cycle %0d: %0d cells free, %0d credits promised", name, cyc,
             free_cells, promised);
  endtask

  task automatic check_counts(input string name);
    for (int r = 0; r < NUM_DISC; r++) begin
      check(disc_count[r] == exp_disc[r], $sformatf(
            "%s: %0d discards of reason %0d, expected %0d", name, disc_count[r], r, exp_disc[r]));
    end
    check(ecc_single_count == exp_ecc_single, $sformatf(
          "%s: %0d single-bit events in data, expected %0d", name, ecc_single_count, exp_ecc_single
          ));
    check(ecc_pointer_count == exp_ecc_pointer, $sformatf(
          "%s: %0d single-bit events in pointers, expected %0d",
          name,
          ecc_pointer_count,
          exp_ecc_pointer
          ));
    check(ecc_double_count == exp_ecc_double, $sformatf(
          "%s: %0d double-bit events, expected %0d", name, ecc_double_count, exp_ecc_double));
    check(fatal_count == exp_fatal, $sformatf(
          "%s: %0d fatal events, expected %0d", name, fatal_count, exp_fatal));
    check(underrun_pulses == exp_underrun_pulses, $sformatf(
          "%s: %0d underruns counted, expected %0d", name, underrun_pulses, exp_underrun_pulses));
    $display(
        "tb_ibuf: %s: %0d sent, %0d read whole, %0d freed, %0d underruns (%0d counted), %0d cut at LEN, errors %0d",
        name, packets_sent, packets_read, packets_freed, underruns, underrun_pulses, cut_beats,
        errors);
  endtask

  // Run for a number of cycles with progress lines
  task automatic run(input string name, input int cycles);
    longint stop;
    stop = cyc + cycles;
    while (cyc < stop) begin
      wait_cycles(1000);
      if ((cyc % 5000) < 1000) begin
        $display("tb_ibuf: %s cycle %0d: %0d sent, %0d read, %0d freed, errors %0d", name, cyc,
                 packets_sent, packets_read, packets_freed, errors);
      end
    end
  endtask

  // Port reset: the receive link, lookup and window reset with the buffer

  task automatic enter_port_reset();
    int held;
    held = live.size();
    exp_disc[DISC_RESET] += held;

    // Packets never queued whose verdicts the reset cuts off count as out of sequence
    exp_disc[DISC_SEQ] += later_drops;
    later_drops = 0;
    foreach (pkts[i]) pkts[i].count_later = 1'b0;
    dropped_head.delete();

    // Drop the underruns whose verdict the reset cuts off
    foreach (pkts[i]) begin
      if (pkts[i].underran && !(pkts[i].vrd_seen && (pkts[i].vrd_cycle < cyc))) begin
        pkts[i].underran = 1'b0;
        exp_underrun_pulses--;
      end
    end
    reset_cycle = cyc;
    $display("tb_ibuf: port reset at cycle %0d with %0d packets held and %0d started", cyc, held,
             rd_q.size());
    sending  = 1'b0;
    slow_pkt = null;
    lkp_q.delete();
    vrd_q.delete();
    blk_q.delete();
    for (int l = 0; l < NUM_LANES; l++) exp_q[l].delete();
    win_ids.delete();
    win_due.delete();
    win_free.delete();
    alloc_ids.delete();
    live.delete();
    head_id.delete();
    force_q.delete();
    replay_q.delete();
    replay_due.delete();
    mgmt_used = 0;
    mgmt_release_at.delete();
    mgmt_release_cells.delete();
  endtask

  // Halt: the read engine ends the packet under way and sends later starts as
  // their head cells alone
  task automatic enter_halt();
    fatal_mode = 1'b1;
    halt_cycle = cyc;
    $display("tb_ibuf: halted at cycle %0d with %0d started", cyc, rd_q.size());
  endtask

  task automatic leave_port_reset();
    fatal_mode = 1'b0;
    halt_cycle = -1;
    check(rd_q.size() == 0, "started packets left after the port reset");
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      blocks[v]      = '0;
      charged[v]     = '0;
      replay_owed[v] = 0;
    end
    link_cycles = 0;
  endtask

  // Change the buffer configuration through an idle port reset
  task automatic reconfigure(input int reserved[NUM_DATA_VLS], input int shared_max[NUM_DATA_VLS],
                             input int mgmt);
    port_rst_req = 1'b1;
    wait_cycles(10);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      port_cfg.reserved[v] = CELL_W'(reserved[v]);
      cfg_shared_max[v]    = CELL_W'(shared_max[v]);
    end
    port_cfg.shared_max = cfg_shared_max;
    port_cfg.mgmt_cells = CELL_W'(mgmt);
    fit_config(reserved, mgmt);
    port_rst_req = 1'b0;
    wait_cycles(2);
    while (!init_done) @(posedge clk);
    wait_cycles(LINK_DELAY + 10);
    $display("tb_ibuf: reconfigured at cycle %0d: reserved %p, shared maximum %p, management %0d",
             cyc, reserved, shared_max, mgmt);
    $write("tb_ibuf: taken as reserved");
    for (int v = 0; v < NUM_DATA_VLS; v++) $write(" %0d", cfg_reserved[v]);
    $display(", management %0d", cfg_mgmt);
  endtask

  // Flip bits of a stored cell between clock edges, through the RAM wrapper
  task automatic flip_cell(input int cell_id, input int bit_a, input int bit_b);
    int index;
    index = cell_id % BANK_CELLS;
    @(negedge clk);
    case (cell_id / BANK_CELLS)
      0: begin
        u_dut.u_wr.g_bank[0].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[0].u_ram.flip_bit(index, bit_b);
      end
      1: begin
        u_dut.u_wr.g_bank[1].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[1].u_ram.flip_bit(index, bit_b);
      end
      2: begin
        u_dut.u_wr.g_bank[2].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[2].u_ram.flip_bit(index, bit_b);
      end
      3: begin
        u_dut.u_wr.g_bank[3].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[3].u_ram.flip_bit(index, bit_b);
      end
      4: begin
        u_dut.u_wr.g_bank[4].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[4].u_ram.flip_bit(index, bit_b);
      end
      5: begin
        u_dut.u_wr.g_bank[5].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[5].u_ram.flip_bit(index, bit_b);
      end
      6: begin
        u_dut.u_wr.g_bank[6].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[6].u_ram.flip_bit(index, bit_b);
      end
      default: begin
        u_dut.u_wr.g_bank[7].u_ram.flip_bit(index, bit_a);
        if (bit_b >= 0) u_dut.u_wr.g_bank[7].u_ram.flip_bit(index, bit_b);
      end
    endcase
  endtask

  // Flip bits of a cell's link between clock edges, in the read engine's copy
  // or in the freer's
  task automatic flip_link(input bit reader, input int cell_id, input int bit_a, input int bit_b);
    @(negedge clk);
    if (reader) begin
      u_dut.u_walk.u_rd_link_ram.flip_bit(cell_id, bit_a);
      if (bit_b >= 0) u_dut.u_walk.u_rd_link_ram.flip_bit(cell_id, bit_b);
    end else begin
      u_dut.u_walk.u_link_ram.flip_bit(cell_id, bit_a);
      if (bit_b >= 0) u_dut.u_walk.u_link_ram.flip_bit(cell_id, bit_b);
    end
  endtask

  // Send a packet of known size and keep it in the window until released
  task automatic send_held(input int lane, input int words, input int kind, output Packet p);
    longint limit_cycle;
    p = make_packet(lane, words);
    p.verdict = VRD_GOOD;
    p.written = p.beats;
    p.cut = 1'b0;
    p.last_bytes = words * 4 - 128 * (p.beats - 1);
    p.result.disc = DISC_NONE;
    p.ecc_kind = kind;
    p.ecc_word = 3;
    hold_lane = lane;
    force_q.push_back(p);
    limit_cycle = cyc + 5000;
    while (head_of(
        p.id
    ) < 0) begin
      @(posedge clk);
      if (cyc > limit_cycle) begin
        check(0, $sformatf("packet %0d never reached the window", p.id));
        return;
      end
    end
  endtask

  // Queue a single-beat packet for a list of candidate outputs
  task automatic send_cands(input int lane, input int ports[$]);
    Packet p;
    p = make_packet(lane, $urandom_range(32, 16));
    p.verdict = VRD_GOOD;
    p.written = p.beats;
    p.cut = 1'b0;
    p.last_bytes = p.words * 4 - 128 * (p.beats - 1);
    p.result.disc = DISC_NONE;
    p.result.adaptive = ports.size() > 1;
    for (int c = 0; c < NUM_CAND; c++) begin
      p.result.cand[c].valid = c < ports.size();
      p.result.cand[c].port  = PORT_W'((c < ports.size()) ? ports[c] : 0);
    end
    force_q.push_back(p);
  endtask

  // A packet strands when each of its candidates is a drained output
  function automatic bit covered(input Packet p, input logic [NUM_PORTS-1:0] mask);
    bit any;
    any = 1'b0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (p.result.cand[c].valid) begin
        if ((int'(p.result.cand[c].port) >= NUM_PORTS) || !mask[p.result.cand[c].port]) return 1'b0;
        any = 1'b1;
      end
    end
    return any;
  endfunction

  // Fill the lane queues from a set of candidate lists, then drain outputs
  typedef int port_list_t[$];

  task automatic strand_event(input string name, input int count, input port_list_t sets[$],
                              input logic [NUM_PORTS-1:0] mask, input bit pop_during);
    longint limit_cycle;
    int     queued;
    send_en = 1'b0;
    pop_en  = 1'b0;
    for (int i = 0; i < count; i++) begin
      int lane;
      lane = (i % 50 == 7) ? MGMT_LANE : $urandom_range(NUM_DATA_VLS - 1);
      send_cands(lane, sets[$urandom_range(sets.size()-1)]);
    end
    limit_cycle = cyc + 50_000;
    while (((force_q.size() != 0) || sending || (lkp_q.size() != 0)) && (cyc < limit_cycle))
      @(posedge clk);
    wait_cycles(20);
    queued = 0;
    strand_covered = 0;
    strand_reported = 0;
    strand_reports = 0;
    strand_removed = 0;
    strand_popped = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      queued += exp_q[l].size();
      foreach (exp_q[l][i]) begin
        if (covered(pkts[exp_q[l][i]], mask)) begin
          strandable[exp_q[l][i]] = 1'b1;
          strand_covered++;
        end
      end
    end

    // Drain in the middle of a cycle
    @(negedge clk);
    drain_mask   = mask;
    strand_at    = cyc;
    strand_check = 1'b1;
    pop_en       = pop_during;
    p_pop        = 100;
    wait_cycles(STRAND_BOUND + 2);
    strand_check = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      int keep[$];
      foreach (exp_q[l][i]) begin
        if (strandable.exists(exp_q[l][i])) strand_leave(exp_q[l][i]);
        else keep.push_back(exp_q[l][i]);
      end
      exp_q[l] = keep;
    end
    $display("tb_ibuf: %s: %0d queued, %0d for drained outputs only, %0d popped first", name,
             queued, strand_covered, strand_popped);
    $display("tb_ibuf: %s: %0d reported in %0d reports, the last %0d cycles after the drain", name,
             strand_reported, strand_reports, strand_last_report - strand_at);
    check(strand_covered > 200, $sformatf("%s: only %0d packets to strand", name, strand_covered));
    check(strand_reported == strand_removed, $sformatf(
          "%s: %0d stranded reported, %0d left the queues unseen",
          name,
          strand_reported,
          strand_removed
          ));
    check(strand_reported + strand_popped == strand_covered, $sformatf(
          "%s: %0d reported and %0d popped of %0d",
          name,
          strand_reported,
          strand_popped,
          strand_covered
          ));
    @(negedge clk);
    drain_mask = '0;
    drain(name);
  endtask

  // Send good packets and then a bad one of a number of beats on a lane that the
  // window does not take
  // With four packets ahead the bad one is the last entry of the lane's list,
  // with one it is the front FIFO's last entry, and a single beat is judged
  // before its descriptor would be queued. With three ahead and a refill, the
  // window takes the lane's head in the cycle before the verdict, so that the
  // bad one is read from the list in the cycle of its verdict. It must be gone
  // from the lane, counted once and its cells freed while the lane is still held.
  task automatic held_drop(input string name, input int lane, input int ahead, input int beats,
                           input bit refill);
    Packet  b;
    longint limit_cycle;
    int     list_before;
    int     flight_before;
    int     front_before;
    int     now_before;
    send_en  = 1'b0;
    pop_en   = 1'b1;
    p_pop    = 100;
    pop_mask = 9'h1FF & ~(1 << lane);
    list_before   = removed_list;
    flight_before = removed_flight;
    front_before  = removed_front;
    now_before   = drops_now;
    for (int i = 0; i < ahead; i++) begin
      Packet g;
      g = make_packet(lane, 16);
      g.verdict = VRD_GOOD;
      g.written = g.beats;
      g.last_bytes = 64;
      g.cut = 1'b0;
      g.result.disc = DISC_NONE;
      force_q.push_back(g);
    end
    b = make_packet(lane, beats * 32);
    b.verdict = VRD_BAD;
    b.written = b.beats;
    b.last_bytes = 128;
    b.cut = 1'b0;
    b.result.disc = DISC_NONE;
    force_q.push_back(b);
    limit_cycle = cyc + 5000;
    if (refill) begin
      while (((b.wlast < 0) || (cyc < b.wlast + VRD_LAT - 1)) && (cyc < limit_cycle)) begin
        @(posedge clk);
        #1;
      end
      pop_mask = '1;
      @(posedge clk);
      #1;
      pop_mask = 9'h1FF & ~(1 << lane);
    end
    while ((b.freed_cycle < 0) && (cyc < limit_cycle)) @(posedge clk);
    wait_cycles(4);
    $display("tb_ibuf: %s: packet %0d of %0d beats judged at cycle %0d, head freed at %0d", name,
             b.id, beats, b.vrd_cycle, b.freed_cycle);
    check(b.freed_cycle >= 0, $sformatf("%s: head of the bad packet never freed", name));
    check(b.freed_cycle - b.vrd_cycle <= beats + DROP_SLACK, $sformatf(
          "%s: head freed %0d cycles after the verdict, more than %0d", name,
          b.freed_cycle - b.vrd_cycle, beats + DROP_SLACK));
    check((disc_count[DISC_BAD_PKT] == exp_disc[DISC_BAD_PKT])
            && (disc_count[DISC_SEQ] == exp_disc[DISC_SEQ]), $sformatf(
          "%s: %0d bad and %0d sequence discards counted, expected %0d and %0d",
          name,
          disc_count[DISC_BAD_PKT],
          disc_count[DISC_SEQ],
          exp_disc[DISC_BAD_PKT],
          exp_disc[DISC_SEQ]
          ));
    check(exp_q[lane].size() >= ahead - int'(refill), $sformatf(
          "%s: the held lane holds %0d packets, %0d sent ahead and %0d taken", name,
          exp_q[lane].size(), ahead, int'(refill)));
    if (beats == 1) begin
      check(drops_now - now_before == 1, $sformatf("%s: %0d packets never queued, expected 1", name,
                                                   drops_now - now_before));
    end else if (refill) begin
      check(removed_flight - flight_before == 1, $sformatf(
            "%s: %0d removals from a refill, expected 1", name, removed_flight - flight_before));
    end else if (ahead > 3) begin
      check(removed_list - list_before == 1, $sformatf(
            "%s: %0d removals from a list, expected 1", name, removed_list - list_before));
    end else begin
      check(removed_front - front_before == 1, $sformatf(
            "%s: %0d removals from a front FIFO, expected 1", name, removed_front - front_before));
    end
    pop_mask = '1;
    drain(name);
  endtask

  // Judge a packet bad while the freer has long ordinary work queued
  // The window holds four packets of 10 beats, which the reserved credit of
  // their VL covers, and then frees them in four cycles, so that the ordinary queue holds their heads, and a bad packet on a
  // lane that the window does not take is judged a few cycles later. Its head
  // must come back before those of the ordinary packets still queued, within
  // the walk under way and its own cells.
  task automatic held_drop_urgent(input string name);
    Packet  big[$];
    Packet  b;
    longint limit_cycle;
    int     left;
    send_en = 1'b0;
    set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
    set_consumer(100, 100, 100);
    hold_lane = 2;
    pop_mask = 9'h1FF & ~(1 << 4);
    for (int i = 0; i < WINDOW_SLOTS; i++) begin
      Packet g;
      g = make_packet(2, 320);
      g.verdict = VRD_GOOD;
      g.written = g.beats;
      g.last_bytes = 128;
      g.cut = 1'b0;
      g.result.disc = DISC_NONE;
      force_q.push_back(g);
      big.push_back(g);
    end
    limit_cycle = cyc + 5000;
    while (((window_count(2) < WINDOW_SLOTS) || !big[WINDOW_SLOTS-1].vrd_seen) && (cyc < limit_cycle))
      @(posedge clk);
    check(window_count(2) == WINDOW_SLOTS, $sformatf("%s: the window holds %0d packets", name,
                                                     window_count(2)));
    foreach (big[i]) watch_head[head_of(big[i].id)] = big[i].id;
    b = make_packet(4, 8 * 32);
    b.verdict = VRD_BAD;
    b.written = b.beats;
    b.last_bytes = 128;
    b.cut = 1'b0;
    b.result.disc = DISC_NONE;
    force_q.push_back(b);
    while ((b.wcyc.size() == 0) && (cyc < limit_cycle)) @(posedge clk);
    #1;
    hold_lane = -1;
    while ((b.freed_cycle < 0) && (cyc < limit_cycle)) @(posedge clk);
    left = 0;
    foreach (big[i]) if (big[i].freed_cycle < 0) left++;
    $display("tb_ibuf: %s: packet %0d judged at cycle %0d, head freed at %0d with %0d of %0d ordinary heads still queued",
             name, b.id, b.vrd_cycle, b.freed_cycle, left, WINDOW_SLOTS);
    check(b.freed_cycle >= 0, $sformatf("%s: head of the bad packet never freed", name));
    check(b.freed_cycle - b.vrd_cycle <= 10 + 8 + DROP_SLACK, $sformatf(
          "%s: head freed %0d cycles after the verdict, more than %0d", name,
          b.freed_cycle - b.vrd_cycle, 10 + 8 + DROP_SLACK));
    check(left >= 2, $sformatf("%s: only %0d ordinary heads left when the urgent one was freed", name,
                               left));
    pop_mask = '1;
    drain(name);
    watch_head.delete();
  endtask

  // Remove a bad packet from its lane in the cycle in which the window frees
  // another bad packet
  // A bad packet of lane 2 stays in the window past its verdict. Then a bad
  // packet queued behind good ones on lane 4, which the window does not take,
  // is judged, and the window frees the first one in the cycle of the removal,
  // so that both heads go to the urgent queue at once. A lookup result can
  // never come in that cycle, because its packet's first beat would fall
  // within the removed packet's beats. A packet that the lookup discards then
  // follows the removed one as closely as the link allows, when asked for.
  task automatic urgent_removal(input string name, input int ahead, input bit discard_after);
    Packet  w;
    Packet  b;
    Packet  d;
    longint limit_cycle;
    longint bound;
    int     met_before;
    int     list_before;
    int     front_before;
    send_en = 1'b0;
    set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
    set_consumer(100, 0, 100);
    hold_lane = 2;
    pop_mask = 9'h1FF & ~(1 << 4);
    met_before = removal_urgent;
    list_before = removed_list;
    front_before = removed_front;

    // Judge a packet bad after the window took it
    w = make_packet(2, 16 * 32);
    w.verdict = VRD_BAD;
    w.written = w.beats;
    w.last_bytes = 128;
    w.cut = 1'b0;
    w.result.disc = DISC_NONE;
    force_q.push_back(w);
    limit_cycle = cyc + 5000;
    while (!(w.vrd_seen && (replay_q.size() == 0) && (force_q.size() == 0) && !sending)
           && (cyc < limit_cycle)) begin
      @(posedge clk);
    end
    wait_cycles(20);
    check(head_of(w.id) >= 0, $sformatf("%s: packet %0d never reached the window", name, w.id));
    if (head_of(w.id) < 0) return;
    watch_head[head_of(w.id)] = w.id;

    // Queue the bad packet behind good ones on the held lane
    for (int i = 0; i < ahead; i++) begin
      Packet g;
      g = make_packet(4, 16);
      g.verdict = VRD_GOOD;
      g.written = g.beats;
      g.last_bytes = 64;
      g.cut = 1'b0;
      g.result.disc = DISC_NONE;
      force_q.push_back(g);
    end
    b = make_packet(4, 8 * 32);
    b.verdict = VRD_BAD;
    b.written = b.beats;
    b.last_bytes = 128;
    b.cut = 1'b0;
    b.result.disc = DISC_NONE;
    force_q.push_back(b);
    if (discard_after) begin
      d = make_packet(0, 64);
      d.verdict = VRD_GOOD;
      d.written = d.beats;
      d.last_bytes = 128;
      d.cut = 1'b0;
      d.result.disc = DISC_NO_ROUTE;
      force_q.push_back(d);
    end

    // Free the held packet in the cycle after the verdict, when the lane removes the bad one
    while ((b.wlast < 0) && (cyc < limit_cycle)) begin
      @(posedge clk);
      #1;
    end
    urgent_free_id = w.id;
    urgent_free_at = b.wlast + VRD_LAT + 1;
    bound = b.wlast + VRD_LAT + w.beats + b.beats + DROP_SLACK;
    while (((b.freed_cycle < 0) || (w.freed_cycle < 0)) && (cyc < limit_cycle)) @(posedge clk);

    // Give a second walk of either head time to show
    wait_cycles(w.beats + b.beats + DROP_SLACK);
    $display("tb_ibuf: %s: packet %0d judged at cycle %0d and packet %0d freed by the window at %0d, heads back at %0d and %0d",
             name, b.id, b.vrd_cycle, w.id, urgent_free_at, b.freed_cycle, w.freed_cycle);
    if (discard_after) begin
      $display("tb_ibuf: %s: lookup discard of packet %0d at cycle %0d, %0d cycles after the removal",
               name, d.id, d.wcyc[0] + LKP_LAT, d.wcyc[0] + LKP_LAT - urgent_free_at);
    end
    check(removal_urgent - met_before == 1, $sformatf(
          "%s: %0d removals met an urgent free from the window, expected 1", name,
          removal_urgent - met_before));
    check((b.freed_cycle >= 0) && (b.freed_cycle <= bound), $sformatf(
          "%s: head of the removed packet back at cycle %0d, bound %0d", name, b.freed_cycle, bound));
    check((w.freed_cycle >= 0) && (w.freed_cycle <= bound), $sformatf(
          "%s: head of the packet freed by the window back at cycle %0d, bound %0d", name,
          w.freed_cycle, bound));
    if (ahead > 3) begin
      check(removed_list - list_before == 1, $sformatf(
            "%s: %0d removals from a list, expected 1", name, removed_list - list_before));
    end else begin
      check(removed_front - front_before == 1, $sformatf(
            "%s: %0d removals from a front FIFO, expected 1", name, removed_front - front_before));
    end
    for (int r = 0; r < NUM_DISC; r++) begin
      check(disc_count[r] == exp_disc[r], $sformatf(
            "%s: %0d discards of reason %0d, expected %0d", name, disc_count[r], r, exp_disc[r]));
    end
    hold_lane = -1;
    pop_mask = '1;
    drain(name);
    watch_head.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_ibuf: seed %0d, retry %0d", seed, RETRY_EN);

    clk = 1'b0;
    rst_n = 1'b0;
    port_rst = 1'b0;
    cyc = 0;
    errors = 0;
    next_id = 1;
    start_only = 0;
    fatal_mode = 1'b0;
    log_cells = 1'b0;
    spread_dest = 1'b0;
    last_dest = -1;
    next_start_at = 0;
    back_to_back = 0;
    close_beats = 0;
    alone_beats = 0;
    cut_beats = 0;
    underruns = 0;
    underrun_pulses = 0;
    exp_underrun_pulses = 0;
    vrd_id_at.delete();
    safe_starts = 0;
    reset_closes = 0;
    reset_cancels = 0;
    reset_cycle = -1;
    halt_cycle = -1;
    bank_fallbacks = 0;
    bank_writes = 0;
    counts_prev = '0;
    slow_pkt = null;
    slow_marks = 0;
    strand_check = 1'b0;
    rejected = 0;
    rewinds = 0;
    seq_drops = 0;
    admission_misses = 0;
    short_cycles = 0;
    lent_most = 0;
    drops_now = 0;
    drops_later = 0;
    later_drops = 0;
    removals = 0;
    removed_list = 0;
    removed_flight = 0;
    removed_front = 0;
    drop_free_most = 0;
    urgent_free_cycle = -1;
    discard_cycle = -1;
    removal_urgent = 0;
    removal_urgent_discard = 0;
    urgent_free_id = -1;
    urgent_free_at = -1;
    foreach (cell_used[c]) cell_used[c] = 1'b0;
    refused_counted = 0;
    win_delay = 12;
    p_long = 0;
    drive_idle();
    blocks = '0;
    time_now = '0;
    drain_mask = '0;
    q_pop_lane = '0;
    free_head = '0;
    vrd = VRD_GOOD;
    lkp = '0;
    wr_bytes = '0;
    wr_data = '0;
    wr_lane = '0;
    wr_credits = '0;
    wr_idle = '0;
    send_en = 1'b0;
    ignore_credit = 1'b0;
    port_rst_req = 1'b0;
    set_traffic('1, 0, 10, 10, 10, 5, 10, 5);
    set_consumer(80, 10, 80);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      charged[v] = '0;
      replay_owed[v] = 0;
      replay_owed_prev[v] = 0;
      owed_prev[v] = 0;
      cfg_reserved[v] = CELL_W'(80);
      cfg_shared_max[v] = CELL_W'(128);
    end
    cfg_mgmt = 16;
    port_cfg = '0;
    port_cfg.reserved = cfg_reserved;
    port_cfg.shared_max = cfg_shared_max;
    port_cfg.mgmt_cells = CELL_W'(cfg_mgmt);
    for (int i = 0; i < HISTORY; i++) limit_hist[i] = '0;
    link_cycles = 0;

    // Global reset
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    $display("tb_ibuf: buffer ready %0d cycles after reset", cyc - 5);
    wait_cycles(LINK_DELAY + 10);

    // Random traffic of every size on every lane
    send_en = 1'b1;
    p_long  = 3;
    set_traffic(9'h1FF, 0, 15, 20, 10, 5, 10, 10);
    set_consumer(70, 10, 70);
    run("random", 30_000);
    drain("random");

    // Single-beat packets started back to back with no gap
    send_en = 1'b1;
    p_long = 0;
    back_to_back = 0;
    set_traffic(9'h0FF, 1, 0, 0, 5, 0, 5, 0);
    set_consumer(100, 5, 100);
    run("short", 10_000);
    drain("short");
    $display("tb_ibuf: short: %0d starts right after the booking before", back_to_back);
    check(back_to_back > 1000, $sformatf("short: only %0d back-to-back starts", back_to_back));

    // Back-to-back packets of mixed sizes, each to another column
    send_en = 1'b1;
    back_to_back = 0;
    spread_dest = 1'b1;
    set_traffic(9'h0FF, 2, 0, 0, 0, 0, 0, 0);
    set_consumer(100, 0, 100);
    run("back to back", 15_000);
    drain("back to back");
    $display("tb_ibuf: back to back: %0d starts right after the booking before", back_to_back);
    check(back_to_back > 500, $sformatf("back to back: only %0d back-to-back starts", back_to_back
          ));
    spread_dest = 1'b0;

    // Mixed sizes with idle cycles, bad packets, discards and frees at once
    send_en = 1'b1;
    set_traffic(9'h1FF, 2, 30, 10, 20, 10, 25, 20);
    set_consumer(60, 30, 50);
    run("pressure", 20_000);
    drain("pressure");

    // Bad packets behind a held lane
    set_consumer(100, 0, 100);
    held_drop("held drop from the list", 4, 4, 8, 1'b0);
    held_drop("held drop from a refill", 4, 3, 8, 1'b1);
    held_drop("held drop from the front FIFO", 4, 1, 8, 1'b0);
    held_drop("held drop before queueing", 4, 1, 1, 1'b0);
    held_drop_urgent("urgent drop");
    urgent_removal("removal beside an urgent free", 1, 1'b0);
    urgent_removal("list removal beside an urgent free", 4, 1'b1);

    // Large bad packets cut through, so that the read engine returns most of
    // their cells before the verdict, each followed by a short packet on the
    // next VL, and short bad packets followed by a large one, whose replay comes
    // before its own verdict. The window stops taking packets at the last
    // verdict, and the sender then uses every credit on every VL.
    if (RETRY_EN) begin
      int    misses_before;
      int    rejected_before;
      int    refused_before;
      Packet last_bad;
      misses_before = admission_misses;
      rejected_before = rejected;
      refused_before = exp_disc[DISC_NO_CREDIT];
      send_en = 1'b0;
      p_long = 0;
      win_delay = 1;
      set_traffic(9'h0FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 0, 100);
      for (int round = 0; round < 3; round++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          Packet p;
          Packet q;
          p = make_packet(v, (round == 1) ? 16 : 1040);
          p.verdict = VRD_BAD;
          force_q.push_back(p);
          q = make_packet((v + 1) % NUM_DATA_VLS, (round == 1) ? 1040 : 16);
          force_q.push_back(q);
          last_bad = p;
        end
        while (!last_bad.vrd_seen) @(posedge clk);
        if (round < 2) begin
          while ((replay_q.size() != 0) || sending) @(posedge clk);
          wait_cycles(200);
        end
      end
      pop_en = 1'b0;
      $display("tb_ibuf: verdict drops: %0d packets dropped at their verdicts, window stopped at cycle %0d",
               rejected - rejected_before, cyc);
      check(rejected - rejected_before == 3 * NUM_DATA_VLS, $sformatf(
            "verdict drops: %0d packets dropped at their verdicts, expected %0d",
            rejected - rejected_before, 3 * NUM_DATA_VLS));
      send_en = 1'b1;
      run("verdict stall", 4_000);
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        $display("tb_ibuf: verdict stall: VL %0d has %0d credits left", v, credit_seen(v));
        check(credit_seen(v) < 65, $sformatf(
              "verdict stall: VL %0d still has %0d credits", v, credit_seen(v)));
      end
      check(admission_misses == misses_before, $sformatf(
            "verdict stall: %0d packets refused within the limit seen",
            admission_misses - misses_before));
      check(exp_disc[DISC_NO_CREDIT] == refused_before, $sformatf(
            "verdict stall: %0d packets counted as DISC_NO_CREDIT",
            exp_disc[DISC_NO_CREDIT] - refused_before));
      win_delay = 12;
      drain("verdict stall");
    end

    // Starts that catch up with a slow writer: underruns and slow packets
    begin
      int underruns_before;
      int slow_before;
      underruns_before = underruns;
      slow_before = slow_marks;
      send_en = 1'b1;
      win_delay = 1;
      set_traffic(9'h0FF, 0, 60, 0, 50, 10, 0, 0);
      set_consumer(100, 0, 100);
      run("underrun", 15_000);
      drain("underrun");
      win_delay = 12;
      $display("tb_ibuf: underrun: %0d underruns, %0d packets marked slow",
               underruns - underruns_before, slow_marks - slow_before);
      check(underruns - underruns_before > 50, "underrun: few packets underran");
      check(slow_marks - slow_before > 50, "underrun: few packets marked slow");
    end

    // Packets longer than their LEN, read once their verdict is in
    begin
      int cut_before;
      cut_before = cut_beats;
      send_en   = 1'b1;
      p_long    = 40;
      win_delay = 40;
      set_traffic(9'h0FF, 2, 0, 0, 0, 0, 0, 0);
      set_consumer(20, 0, 100);
      run("past LEN", 10_000);
      drain("past LEN");
      p_long    = 0;
      win_delay = 12;
      $display("tb_ibuf: past LEN: %0d packets cut at their LEN", cut_beats - cut_before);
      check(cut_beats - cut_before > 20, "past LEN: few packets cut at their LEN");
    end

    // Packets discarded while they still arrive, back to back
    send_en = 1'b1;
    set_traffic(9'h1FF, 2, 0, 0, 20, 10, 50, 5);
    set_consumer(100, 60, 100);
    run("discard", 15_000);
    drain("discard");

    // Management region full: nothing leaves, so the region fills exactly
    begin
      pop_en = 1'b0;
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      for (int i = 0; i < 10; i++) begin
        Packet p;
        p = make_packet(MGMT_LANE, 64);
        p.verdict = VRD_GOOD;
        p.result.disc = DISC_NONE;
        force_q.push_back(p);
      end
      while (force_q.size() != 0) @(posedge clk);
      wait_cycles(50);
      drain("management full");
      check(exp_disc[DISC_MGMT_FULL] == 2, $sformatf(
            "management full: %0d drops expected by the model, not 2", exp_disc[DISC_MGMT_FULL]));
    end

    // Check bits: a corrected beat, a corrected link and an uncorrectable beat
    begin
      Packet p;
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 0, 100);
      send_held(2, 96, 1, p);
      flip_cell(head_of(p.id), 5, -1);
      exp_ecc_single++;
      hold_lane = -1;
      wait_cycles(200);
      send_held(2, 96, 0, p);
      flip_link(1'b1, head_of(p.id), 7, -1);
      exp_ecc_pointer++;
      hold_lane = -1;
      wait_cycles(200);
      send_held(2, 96, 2, p);
      flip_cell(head_of(p.id), 3 * 72 + 10, 3 * 72 + 20);
      exp_ecc_double++;
      hold_lane = -1;
      wait_cycles(200);
      drain("check bits");
    end

    // Port reset in the middle of traffic, with a new configuration
    // The reset comes while one packet is on the row and the next is started
    // but has not reached it.
    begin
      longint limit_cycle;
      int closes_before;
      int cancels_before;
      int reserved[NUM_DATA_VLS];
      closes_before = reset_closes;
      cancels_before = reset_cancels;
      send_en = 1'b1;
      set_traffic(9'h1FF, 0, 0, 10, 10, 0, 10, 10);
      set_consumer(100, 10, 100);
      run("before reset", 5_000);

      // Set the request after the checks of a clock edge, so that the reset
      // reaches the buffer in the cycle now counted
      limit_cycle = cyc + 20_000;
      do begin
        @(posedge clk);
        #1;
      end while (!((rd_q.size() >= 2) && !rd_q[0].ended && (cyc > rd_q[0].start_cycle + START_LAT)
                   && (cyc < rd_q[0].start_cycle + START_LAT + rd_q[0].p.written - 1)
                   && (rd_q[1].start_cycle + START_LAT >= cyc)) && (cyc < limit_cycle));
      check(cyc < limit_cycle, "port reset: no packet under way with another started");
      port_rst_req = 1'b1;
      wait_cycles(20);
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        reserved[v] = 32;
        cfg_shared_max[v] = CELL_W'((v == 7) ? 0 : 512);
        port_cfg.reserved[v] = CELL_W'(32);
      end
      port_cfg.shared_max = cfg_shared_max;
      fit_config(reserved, cfg_mgmt);
      begin
        // A packet in the first cycle out of reset is dropped and counted
        Packet p;
        p = make_packet(MGMT_LANE, 16);
        p.result.disc = DISC_NONE;
        force_q.push_back(p);
      end
      port_rst_req = 1'b0;
      wait_cycles(2);
      while (!init_done) @(posedge clk);
      $display("tb_ibuf: buffer ready again at cycle %0d: %0d packets closed, %0d starts cancelled",
               cyc, reset_closes - closes_before, reset_cancels - cancels_before);
      check(reset_closes - closes_before == 1, $sformatf(
            "port reset: %0d packets closed, expected 1", reset_closes - closes_before));
      check(reset_cancels - cancels_before >= 1, "port reset: no start cancelled");
    end
    wait_cycles(LINK_DELAY + 10);
    wait_cycles(LINK_DELAY + 10);
    begin
      // A packet as soon as there is credit after the reset
      Packet p;
      send_en = 1'b0;
      p = make_packet(0, 64);
      force_q.push_back(p);
      wait_cycles(100);
    end
    drain("after reset");

    // Port reset in the cycle a first beat is due, which cancels its start
    begin
      longint limit_cycle;
      int cancels_before;
      cancels_before = reset_cancels;
      send_en = 1'b1;
      set_traffic(9'h1FF, 2, 0, 10, 10, 0, 10, 10);
      set_consumer(100, 10, 60);
      run("before the second reset", 3_000);
      $display("tb_ibuf: before the second reset: %0d replays waiting, %0d forced, sending %0b, %0d committed",
               replay_q.size(), force_q.size(), sending, alloc_ids.size());
      limit_cycle = cyc + 20_000;
      do begin
        @(posedge clk);
        #1;
      end while (!((rd_q.size() != 0) && (rd_q[rd_q.size()-1].start_cycle + START_LAT == cyc))
                 && (cyc < limit_cycle));
      check(cyc < limit_cycle, $sformatf(
            "second port reset: no start due in the reset cycle (%0d sent, %0d read, %0d started, %0d replays waiting, %0d committed)",
            packets_sent, packets_read, rd_q.size(), replay_q.size(), alloc_ids.size()));
      port_rst_req = 1'b1;
      wait_cycles(20);
      port_rst_req = 1'b0;
      wait_cycles(2);
      while (!init_done) @(posedge clk);
      $display("tb_ibuf: second port reset: %0d starts cancelled", reset_cancels - cancels_before);
      check(reset_cancels - cancels_before == 1, $sformatf(
            "second port reset: %0d starts cancelled, expected 1", reset_cancels - cancels_before));
      wait_cycles(LINK_DELAY + 10);
      drain("after the second reset");
    end

    // A packet beyond the credit of a VL that holds only its reserved cells
    // VL 7 has no shared cells since the reset above.
    // With retry, packets refused against the limit seen are counted apart.
    begin
      Packet p;
      p = make_packet(7, 1040);
      p.verdict = VRD_GOOD;
      p.result.disc = DISC_NONE;
      ignore_credit = 1'b1;
      force_q.push_back(p);
      while (force_q.size() != 0) @(posedge clk);
      ignore_credit = 1'b0;
      wait_cycles(50);
      drain("no credit");
      check(exp_disc[DISC_NO_CREDIT] - refused_counted == 1, $sformatf(
            "no credit: the model expected %0d drops without credit, %0d of them refused against the limit seen",
            exp_disc[DISC_NO_CREDIT],
            refused_counted
            ));
    end

    // One VL held without downstream credit while another drains at full rate
    send_en = 1'b1;
    set_traffic(9'h003, 0, 0, 0, 0, 0, 0, 0);
    set_consumer(100, 0, 100);
    pop_mask  = 9'h003;
    hold_lane = 1;
    run("held VL", 20_000);
    check(exp_disc[DISC_NO_CREDIT] - refused_counted == 1,
          "held VL: a packet with credit was dropped");
    drain("held VL");

    // Every VL bursts to its full credit at once
    send_en = 1'b0;
    pop_en  = 1'b0;
    wait_cycles(LINK_DELAY + 50);
    set_traffic(9'h0FF, 0, 0, 0, 0, 0, 0, 0);
    send_en = 1'b1;
    begin
      int quiet;
      quiet = 0;
      while (quiet < 200) begin
        @(posedge clk);
        quiet = sending ? 0 : quiet + 1;
      end
    end
    send_en = 1'b0;
    $display("tb_ibuf: burst filled %0d cells", NUM_CELLS - free_count());
    drain("burst");

    // One VL holds most of the buffer while another streams
    // The reservations ask for more than the pool, so VL 1 is cut to what is
    // left after the management region and VL 0.
    begin
      int reserved[NUM_DATA_VLS];
      int shared_max[NUM_DATA_VLS];
      int fallbacks_before;
      reserved   = '{96, 880, 0, 0, 0, 0, 0, 0};
      shared_max = '{32, 0, 0, 0, 0, 0, 0, 0};
      reconfigure(reserved, shared_max, 16);
      check(int'(cfg_reserved[1]) == POOL_CELLS - KEPT_CELLS - 16 - 96,
            "bank pressure: VL 1 not cut to the pool");
      fallbacks_before = bank_fallbacks;
      used_max = 0;
      send_en = 1'b1;
      set_traffic(9'h003, 2, 0, 0, 20, 10, 30, 0);
      set_consumer(100, 30, 100);
      pop_mask  = 9'h003;
      hold_lane = 1;
      run("bank pressure", 20_000);
      $display("tb_ibuf: bank pressure: up to %0d cells used, %0d writes off the fullest bank",
               used_max, bank_fallbacks - fallbacks_before);
      check(used_max > 600, $sformatf("bank pressure: only %0d cells used", used_max));
      drain("bank pressure");
    end

    // Hundreds of queued packets whose outputs all drain, in several groups
    begin
      port_list_t sets[$];
      int reserved[NUM_DATA_VLS];
      int shared_max[NUM_DATA_VLS];
      reserved   = '{80, 80, 80, 80, 80, 80, 80, 80};
      shared_max = '{128, 128, 128, 128, 128, 128, 128, 128};
      reconfigure(reserved, shared_max, 16);
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 0, 100);
      sets = '{
          '{1},
          '{2},
          '{5},
          '{1, 1},
          '{1, 2},
          '{2, 5},
          '{1, 5},
          '{1, 2, 5},
          '{5, 2, 1, 1},
          '{6},
          '{5, 6},
          '{1, NUM_PORTS}
      };
      strand_event("stranded", 400, sets, NUM_PORTS'(8'b0010_0110), 1'b0);
      sets = '{'{3}, '{4}, '{0}, '{3, 4}, '{0, 3, 4}, '{4, 0}, '{0, 3}, '{7}, '{0, 7}, '{3, 4, 7}};
      strand_event("stranded while popping", 400, sets, NUM_PORTS'(8'b0001_1001), 1'b1);

      // Use every set of two to four of six outputs, more sets than shared groups
      // Sets past the shared groups join a group that covers them or widen the
      // last one, and every group still lies inside the drained outputs. The two
      // single outputs outside them must never be reported.
      sets = '{};
      for (int m = 1; m < 64; m++) begin
        if (($countones(m) >= 2) && ($countones(m) <= NUM_CAND)) begin
          port_list_t set;
          set = '{};
          for (int b = 0; b < 6; b++) begin
            if (m[b]) set.push_back(b);
          end
          sets.push_back(set);
        end
      end
      sets.push_back('{6});
      sets.push_back('{7});
      strand_event("stranded past the shared groups", 400, sets, NUM_PORTS'(8'b0011_1111), 1'b0);
    end

    // Halt on a double-bit error in a next pointer met by the reader
    // Two pointer bits of the sixth cell's link are flipped in the read engine's
    // copy, so the first five beats go out before the engine reaches it. The
    // packet must then end with a short stomped beat in place of the sixth, a
    // packet started while halted must go out as its head cell alone, and a
    // queued packet must no longer be offered. The specification names no
    // discard reason for an arrival while halted; the model counts it as without
    // credit, as for any packet the buffer does not admit.
    begin
      Packet p;
      Packet q;
      Packet r;
      Packet after;
      longint limit_cycle;
      int link_cell;
      int free_halted;
      int closes_before;
      int alone_before;
      closes_before = close_beats;
      alone_before  = alone_beats;
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 0, 100);
      start_only = -1;
      log_cells  = 1'b1;
      send_held(3, 32, 0, q);
      send_held(2, 512, 0, p);
      pop_mask = 9'h1EF;
      r = make_packet(4, 32);
      r.verdict = VRD_GOOD;
      r.result.disc = DISC_NONE;
      force_q.push_back(r);
      limit_cycle = cyc + 2000;
      while ((exp_q[4].size() == 0) && (cyc < limit_cycle)) @(posedge clk);
      check(exp_q[4].size() == 1, "halt: queued packet never reached its lane queue");
      check(cells_of[p.id].size() == 16, $sformatf(
            "halt: %0d cells logged for a packet of 16 beats", cells_of[p.id].size()));
      link_cell = cells_of[p.id][5];
      flip_link(1'b1, link_cell, 0, 1);
      p.bad_link = 5;
      log_cells  = 1'b0;
      exp_fatal++;
      start_only  = p.id;
      hold_lane   = -1;
      limit_cycle = cyc + 2000;
      while ((fatal_count != exp_fatal) && (cyc < limit_cycle)) @(posedge clk);
      check(fatal_count == exp_fatal,
            "halt: no fatal event after a double-bit error in a next pointer");
      $display("tb_ibuf: reader halted at cycle %0d, %0d closing beats so far", cyc, close_beats);
      start_only = q.id;
      wait_cycles(20);
      free_halted = free_count();
      wait_cycles(200);
      check(rd_q.size() == 0, "halt: started packets not closed");
      check(close_beats - closes_before == 1, $sformatf(
            "halt: %0d closing beats, expected 1", close_beats - closes_before));
      check(alone_beats - alone_before == 1, $sformatf(
            "halt: %0d head cells sent alone, expected 1", alone_beats - alone_before));
      check(free_count() == free_halted, "halt: cells returned while halted");
      after = make_packet(0, 16);
      after.verdict = VRD_GOOD;
      after.result.disc = DISC_NONE;
      force_q.push_back(after);
      while (force_q.size() != 0) @(posedge clk);
      wait_cycles(LKP_LAT + 20);
      check(!after.stored && (exp_disc[DISC_NO_CREDIT] != 0),
            "halt: a packet after the fatal error was not modelled as dropped");
      check(live.size() == 1, $sformatf("halt: %0d packets held, expected 1", live.size()));

      // Recover through a port reset
      port_rst_req = 1'b1;
      wait_cycles(10);
      port_rst_req = 1'b0;
      wait_cycles(2);
      while (!init_done) @(posedge clk);
      start_only = 0;
      pop_mask   = '1;
      wait_cycles(LINK_DELAY + 10);
      send_held(2, 32, 0, p);
      hold_lane = -1;
      drain("reader halt");
    end

    // Halt on a double-bit error in a next pointer met by the freer
    begin
      Packet p;
      longint limit_cycle;
      int free_halted;
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 100, 100);
      send_held(2, 96, 0, p);
      flip_link(1'b0, head_of(p.id), 2, 3);
      exp_fatal++;
      hold_lane   = -1;
      limit_cycle = cyc + 2000;
      while ((fatal_count != exp_fatal) && (cyc < limit_cycle)) @(posedge clk);
      check(fatal_count == exp_fatal,
            "halt: no fatal event after a double-bit error met by the freer");
      $display("tb_ibuf: freer halted at cycle %0d", cyc);
      wait_cycles(20);
      free_halted = free_count();
      check(free_halted < NUM_CELLS, "halt: the packet's cells were freed past the bad pointer");
      wait_cycles(100);
      check(free_count() == free_halted, "halt: cells returned while halted");
      port_rst_req = 1'b1;
      wait_cycles(10);
      port_rst_req = 1'b0;
      wait_cycles(2);
      while (!init_done) @(posedge clk);
      wait_cycles(LINK_DELAY + 10);
      set_consumer(100, 0, 100);
      send_held(2, 32, 0, p);
      hold_lane = -1;
      drain("freer halt");
    end

    // Halt on a double-bit error in a queued descriptor
    // Five packets queue on one lane, so the last two wait in the descriptor RAM.
    // The last one's descriptor is corrupted. Pops then refill the front from the
    // RAM and meet it, while the window frees the packets it took, so the freer
    // must stop with them.
    begin
      Packet p;
      longint limit_cycle;
      int desc_cell;
      int top;
      int free_halted;
      set_traffic(9'h1FF, 0, 0, 0, 0, 0, 0, 0);
      set_consumer(100, 100, 100);
      pop_mask = 9'h1DF;
      for (int i = 0; i < 5; i++) begin
        p = make_packet(5, 64);
        p.verdict = VRD_GOOD;
        p.result.disc = DISC_NONE;
        force_q.push_back(p);
      end
      limit_cycle = cyc + 2000;
      while ((exp_q[5].size() != 5) && (cyc < limit_cycle)) @(posedge clk);
      check(exp_q[5].size() == 5, "halt: packets never reached their lane queue");
      wait_cycles(5);
      desc_cell = int'(u_dut.u_laneq.last_r[5]);
      top = $bits(u_dut.u_laneq.u_desc_ram.o_rd_data) - 1;
      @(negedge clk);
      u_dut.u_laneq.u_desc_ram.flip_bit(desc_cell, 0);
      u_dut.u_laneq.u_desc_ram.flip_bit(desc_cell, top);
      exp_fatal++;
      pop_mask = '1;
      limit_cycle = cyc + 2000;
      while ((fatal_count != exp_fatal) && (cyc < limit_cycle)) @(posedge clk);
      check(fatal_count == exp_fatal,
            "halt: no fatal event after a double-bit error in a descriptor");
      $display("tb_ibuf: descriptor halt at cycle %0d, %0d packets still queued", cyc,
               exp_q[5].size());
      wait_cycles(3);
      free_halted = free_count();
      wait_cycles(100);
      check(free_count() == free_halted, "halt: cells returned while halted");
      check(free_halted <= NUM_CELLS - 4, "halt: every free went through before the halt");
      port_rst_req = 1'b1;
      wait_cycles(10);
      port_rst_req = 1'b0;
      wait_cycles(2);
      while (!init_done) @(posedge clk);
      wait_cycles(LINK_DELAY + 10);
      set_consumer(100, 0, 100);
      send_held(2, 32, 0, p);
      hold_lane = -1;
      drain("descriptor halt");
    end

    check_counts("end");
    $display(
        "tb_ibuf: dropped packets: %0d never queued and counted at once, %0d at their verdicts, %0d removed from lanes (%0d from lists, %0d from refills, %0d from front FIFOs), heads freed up to %0d cycles after the drop",
        drops_now, drops_later, removals, removed_list, removed_flight, removed_front,
        drop_free_most);
    check(removals == removed_list + removed_flight + removed_front, $sformatf(
          "%0d removals expected, the lane queues made %0d", removals,
          removed_list + removed_flight + removed_front));
    check(drops_now > 100, $sformatf("only %0d packets dropped before they were queued", drops_now));
    check(removed_list > 0, "no packet removed from a list");
    check(removed_flight > 0, "no packet removed from a refill");
    check(removed_front > 0, "no packet removed from a front FIFO");
    $display("tb_ibuf: %0d removals in the cycle of an urgent free from the window, %0d of them with a lookup discard",
             removal_urgent + removal_urgent_discard, removal_urgent_discard);
    check(removal_urgent > 0, "no removal came in the cycle of an urgent free from the window");
    if (RETRY_EN) begin
      check(drops_later > 10, $sformatf("only %0d packets dropped at a rewind before their verdicts",
                                        drops_later));
    end
    $display(
        "tb_ibuf: %0d closing beats, %0d head cells alone, %0d starts kept the idle limit and came %0d cycles after the first write",
        close_beats, alone_beats, safe_starts, SAFE_START);
    $display("tb_ibuf: %0d writes, %0d not to the bank with the most free cells", bank_writes,
             bank_fallbacks);
    check(safe_starts > 1000, $sformatf("only %0d starts kept the idle limit", safe_starts));
    $display("tb_ibuf: %0d lane queue heads checked for their lead over the first write",
             queue_lead_checks);
    check(queue_lead_checks > 1000, $sformatf("only %0d lane queue heads checked", queue_lead_checks));
    if (RETRY_EN) begin
      $display(
          "tb_ibuf: %0d packets taken out of blocks received at a bad verdict and %0d out of sequence, %0d rewinds, %0d refused against the limit seen and replayed",
          rejected, seq_drops, rewinds, admission_misses);
      $display("tb_ibuf: %0d cycles with credit in the limit that the verdict reserve could not back",
               short_cycles);
      $display("tb_ibuf: the verdict reserve lent up to %0d of its %0d cells at once", lent_most,
               KEPT_CELLS);
      check(rejected > 100, "retry: few packets dropped at their verdict");
      check(seq_drops > 100, "retry: few packets put out of sequence");
    end
    if (errors == 0) begin
      $display("TEST %s PASSED", NAME);
    end else begin
      $display("tb_ibuf: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);
  end

  initial begin
    forever #CLOCK_HALF clk = !clk;
  end

endmodule
