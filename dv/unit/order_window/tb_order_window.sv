// Ordering window testbench
module tb_order_window;
  import iw_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter bit ADAPTIVE_EN = 1;
  parameter int CYCLES = 60_000;
  parameter string NAME = "order_window";

  localparam int CLOCK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int IDS = 2 ** CELL_W;
  localparam int MAX_LIVE_IDS = IDS - 64;
  localparam int HIST = 16;
  localparam int DOOM_BOUND = NUM_LANES * SLOTS + RESOLVE_LAT + 4;
  localparam longint NEVER = -1000;
  localparam int TIME_START = 2 ** TIME_W - 3000;
  localparam int NONE = -1;
  localparam int BLOCKED = -2;
  localparam int FLOW_WARMUP = 100;
  localparam int FLOW_CYCLES = 400;
  // Lane choice
  localparam int PASS_BOUND = PASS_LIMIT + SLOTS - 2;

  // Time bounds of the cases with packets without credit at the head of a lane
  // The three head packets never leave, so the packets behind pass one at a time through the
  // fourth slot. The slot is refilled in the cycle of the previous commit, and the new packet is
  // in the window and can bid one cycle later. It is passed over in at most PASS_BOUND cycles, so
  // it is presented within 1 + PASS_BOUND cycles of that commit and commits RESOLVE_LAT + 1
  // cycles after its presentation, 14 cycles in all. The first packet behind is popped
  // STUCK_HEAD cycles into the case, after the head packets.
  localparam int STUCK_HEAD = 3;
  localparam int STUCK_BEHIND = 12;
  localparam int PACKET_CYCLES = 1 + PASS_BOUND + 1 + RESOLVE_LAT;
  localparam int STUCK_BOUND = STUCK_HEAD + STUCK_BEHIND * PACKET_CYCLES;

  // Urgent case: three packets of one flow and a fourth behind them, all without credit
  // A packet that fails can bid again RESOLVE_LAT cycles after its presentation, so the fourth
  // packet is presented at most PASS_BOUND + RESOLVE_LAT + 1 cycles after its previous one.
  localparam int URGENT_LANE = 1;
  localparam int URGENT_CYCLES = 300;
  localparam int URGENT_GAP = PASS_BOUND + RESOLVE_LAT + 1;

  // Sparse case: four packets without credit for four outputs, available by a fixed table
  // The table is printed by sparse_pattern.py in this folder. Urgent packets taken oldest first
  // pass the youngest over in 12 cycles in which it can bid, and the order of urgency decides at
  // least one choice. Bit 3 of an entry is the oldest packet's output.
  localparam int SPARSE_LANE = 6;
  localparam int SPARSE_LEN = 47;
  localparam logic [SLOTS-1:0] SPARSE_AVAIL[SPARSE_LEN] = '{
      4'b0111, 4'b0000, 4'b1011, 4'b0111, 4'b0000, 4'b0000, 4'b1111, 4'b0000, 4'b0000, 4'b1111,
      4'b0000, 4'b0000, 4'b1111, 4'b0000, 4'b0000, 4'b1111, 4'b0000, 4'b0000, 4'b1111, 4'b1011,
      4'b0000, 4'b0000, 4'b1110, 4'b0000, 4'b0000, 4'b1110, 4'b1101, 4'b0000, 4'b0000, 4'b1110,
      4'b0000, 4'b0000, 4'b1110, 4'b0000, 4'b0000, 4'b1110, 4'b0000, 4'b0000, 4'b1110, 4'b0000,
      4'b0000, 4'b1110, 4'b0111, 4'b0000, 4'b1010, 4'b0110, 4'b0011
  };

  // Due case: a younger packet without credit fails while the older one cannot bid
  // The older packet's output becomes available in a cycle in which the younger one's outcome is
  // due, and the younger one must be presented again first.
  localparam int DUE_LANE = 7;
  localparam int DUE_OPEN_AFTER = 10;
  localparam int DUE_CYCLES = 60;

  // Case of outputs whose availability changes with the state of the lane
  localparam int STARVE_LANE = 5;
  localparam int STARVE_CYCLES = 300;
  localparam int HELD_PACKETS = 12;
  localparam int HELD_LANE = 4;
  localparam int HELD_BOUND = 400;

  // Port reset rounds
  // Outputs from RESET_STUCK_FROM up give no credit, so the packets for them pass each other over
  // and turn urgent. A round waits at most RESET_WAIT cycles for its trigger and then resets
  // anyway.
  localparam int RESET_ROUNDS = 90;
  localparam int RESET_STUCK_FROM = NUM_PORTS / 2;
  localparam int RESET_WAIT = 300;
  localparam int RESET_TAIL = 60;
  localparam int RK_TURN = 0;
  localparam int RK_NEAR = 1;
  localparam int RK_DUE = 2;
  localparam int RK_DISCARD = 3;
  localparam int RK_PASSED = 4;
  localparam int RK_URGENT = 5;
  localparam int RK_KINDS = 6;

  // Packet states
  localparam int ST_FREE = 0;
  localparam int ST_QUEUED = 1;
  localparam int ST_WINDOW = 2;
  localparam int ST_COMMITTED = 3;

  // Where a packet was when its bad verdict reached the window
  localparam int VK_NONE = 0;
  localparam int VK_QUEUED = 1;
  localparam int VK_POPPED = 2;
  localparam int VK_WAITING = 3;
  localparam int VK_SHOWN = 4;
  localparam int VK_KINDS = 5;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic port_rst;
  longint cycle;
  int unsigned seed;
  int unsigned errors;

  // Window ports
  cfg_t cfg;
  logic [TIME_W-1:0] time_now;
  logic slow_valid;
  logic [CELL_W-1:0] slow_head;
  logic [NUM_LANES-1:0] q_valid;
  desc_t [NUM_LANES-1:0] q_desc;
  logic [NUM_LANES-1:0] q_pop_at;
  logic q_pop;
  logic [LANE_W-1:0] q_pop_lane;
  req_t [NUM_LANES-1:0] req;
  logic [NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic [NUM_LANES-1:0][SLOTS-1:0] slot_live;
  commit_t commit;
  logic [NUM_PORTS:0] out_avail;
  logic [NUM_PORTS-1:0] drain;
  logic free_valid;
  logic [CELL_W-1:0] free_head;
  logic [NUM_DISC-1:0] disc_evt;
  logic bad_valid;
  logic bad_seq;
  logic [CELL_W-1:0] bad_head;

  // Encode the one-hot pop
  // Continuous assignments, because another process here would reseed the stimulus.
  function automatic logic [LANE_W-1:0] lane_of(input logic [NUM_LANES-1:0] pop);
    lane_of = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (pop[l]) begin
        lane_of = LANE_W'(l);
      end
    end
  endfunction

  assign q_pop = q_pop_at != '0;
  assign q_pop_lane = lane_of(q_pop_at);

  iw_order_window #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_window (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_port_rst  (port_rst),
      .i_offer_rst ({NUM_LANES{port_rst}}),
      .i_free_rst  (port_rst),
      .i_port      (PORT_W'(5)),
      .i_cfg       (cfg),
      .i_time      (time_now),
      .i_slow_valid(slow_valid),
      .i_slow_head (slow_head),
      .i_q_valid   (q_valid),
      .i_q_desc    (q_desc),
      .o_q_pop     (q_pop_at),
      .o_req       (req),
      .o_slot_gen  (slot_gen),
      .o_slot_live (slot_live),
      .i_commit    (commit),
      .i_out_avail (out_avail),
      .i_drain     (drain),
      .i_bad_valid (bad_valid),
      .i_bad_seq   (bad_seq),
      .i_bad_head  (bad_head),
      .o_free_valid(free_valid),
      .o_free_head (free_head),
      .o_disc_evt  (disc_evt)
  );

  // One packet of the reference model, named by its head cell
  typedef struct {
    int state;
    desc_t desc;
    longint serial;
    int lane;
    int slot;
    logic [GEN_W-1:0] gen;
    longint last_shown;
    longint head_from;
    logic [TIME_W-1:0] head_stamp;
    longint doom_since;
    longint doom_bad;
    int passed;
    longint urgent_at;
    int passed_seen;
    longint popped_at;
    longint verdict_at;
    bit verdict_seq;
    int verdict_kind;
    longint reset_fill;
    int carried;
    bit carry_passed;
  } pkt_t;

  pkt_t pk[IDS];
  int live_ids;
  longint next_serial;

  // Presentations by packet serial: cycle, predecessor serial and that predecessor's cycle
  longint shown_of[longint];
  longint pred_of[longint];
  longint pred_shown_of[longint];
  longint commit_of[longint];

  // Lane queues of the buffer model, and the window in arrival order
  int queue[NUM_LANES][$];
  int win[NUM_LANES][$];
  int slot_pkt[NUM_LANES][SLOTS];
  logic [GEN_W-1:0] slot_gen_seen[NUM_LANES][SLOTS];
  int pending_fill[NUM_LANES];
  int pop_wait[NUM_LANES];

  // Packets of each lane that could bid in the previous cycle, by head cell and serial
  int bid_prev[NUM_LANES][$];
  longint bid_prev_serial[NUM_LANES][$];

  // Input history by cycle
  logic [TIME_W-1:0] time_hist[HIST];
  logic [NUM_PORTS-1:0] drain_hist[HIST];
  logic [NUM_PORTS:0] avail_hist[HIST];
  logic [TIME_W-1:0] hoq_hist[HIST];
  logic [TIME_W-1:0] life_hist[HIST];

  // Allocator model: requests by cycle and the packets they name
  req_t req_hist[HIST][NUM_LANES];
  longint req_serial[HIST][NUM_LANES];
  longint req_pred[HIST][NUM_LANES];
  int expect_pick[NUM_LANES];
  int expect_pred[NUM_LANES];
  bit expect_valid;

  // Traffic settings of the current phase
  int gen_pct;
  int adaptive_pct;
  int bad_pct;
  int old_pct;
  int commit_pct;
  int slow_pct;
  int short_pct;
  int blocks;
  int pool[$];
  bit stuck[NUM_PORTS+1];
  int prescale;
  int tick_count;
  bit flushing;
  int flow_beats;
  int slow_left;
  bit stepping;
  bit reset_req;
  int verdict_pct;
  int flicker_pct;
  bit held_verdicts;
  int judged_free;
  bit starving;
  int starve_old[$];
  int starve_young;
  bit sparse_on;
  int sparse_ids[SLOTS];
  int sparse_step;
  bit due_on;
  int due_old;
  int due_young;
  longint due_start;
  longint due_open;
  bit reset_rounds_on;
  int reset_avail_pct;
  int reset_flip_pct;
  longint fill_tag;
  longint last_reset_at;
  bit step_prev_reset;
  int slot_carry[NUM_LANES][SLOTS];

  // Statistics
  longint n_gen;
  longint n_pop;
  longint n_commit;
  longint n_req;
  longint n_dep_req;
  longint n_dep_commit;
  longint n_chain_deep;
  longint n_pred_fail;
  longint n_broken;
  longint n_paced;
  longint n_slow_masked;
  longint n_slow_commit;
  longint n_disc[NUM_DISC];
  longint n_reset_drop;
  longint n_blocked;
  longint n_adaptive_commit;
  longint n_flow_commit;
  longint n_stuck_fail;
  longint n_passed;
  longint n_urgent_pick;
  longint n_order_pick;
  longint order_directed;
  longint n_due_pick;
  int most_passed_seen;
  longint n_vrd[VK_KINDS];
  longint n_vrd_disc[VK_KINDS];
  longint n_vrd_commit;
  longint n_bad_disc;
  longint n_bad_ahead;
  longint n_rr_resets;
  longint n_rr_short;
  longint n_rr_kind[RK_KINDS];
  longint n_rr_missed;
  longint n_rr_lanes_passed;
  longint n_rr_lanes_urgent;
  longint n_rr_urgent_resets;
  longint n_rr_turn;
  longint n_rr_due;
  longint n_rr_disc_wait;
  longint n_rr_first_refill;
  longint n_rr_carry_passes;
  longint n_rr_carry_urgent;
  longint n_rr_carry_passed_over;
  longint n_rr_fill_urgent;
  longint n_rr_fill_urgent_pick;
  longint n_rr_fill_commit;
  longint n_rr_fill_disc;
  longint n_rr_fill_req;
  int rr_most_passed;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $error("tb_order_window cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "tb_order_window: too many errors");
    end
  endtask

  function automatic int hidx(input longint c);
    return int'((c + HIST * 1000) % HIST);
  endfunction

  // Name the last port reset of the reset rounds in a message
  function automatic string reset_note();
    if (!reset_rounds_on || last_reset_at == NEVER) begin
      return "";
    end
    return $sformatf(" (%0d cycles after the port reset of cycle %0d)", cycle - last_reset_at,
                     last_reset_at);
  endfunction

  // Describe what a packet's slot held when the last port reset came
  function automatic string carry_note(input int id);
    if (pk[id].reset_fill == NEVER) begin
      return "";
    end
    return $sformatf(" (refilled after the port reset of cycle %0d into a slot that held %s)",
                     pk[id].reset_fill, pk[id].carried == 2 ? "an urgent packet" :
                     pk[id].carried == 1 ? "a passed-over packet" : "no count");
  endfunction

  // Age of a stamp in ticks, modulo the time base
  function automatic logic [TIME_W-1:0] age(input logic [TIME_W-1:0] now,
                                            input logic [TIME_W-1:0] stamp);
    return now - stamp;
  endfunction

  // Discard reason held by the window in cycle c
  // Flags are registered from the inputs of c - 1, and the window's time lags i_time by a cycle.
  function automatic disc_e reason_at(input int id, input longint c);
    int h;
    int ht;
    bit stranded;
    h  = hidx(c - 1);
    ht = hidx(c - 2);
    if (pk[id].desc.bad) begin
      return pk[id].desc.seq ? DISC_SEQ : DISC_BAD_PKT;
    end
    if (pk[id].verdict_at != NEVER && pk[id].verdict_at < c) begin
      return pk[id].verdict_seq ? DISC_SEQ : DISC_BAD_PKT;
    end
    stranded = 1;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (pk[id].desc.cand[k].valid &&
          !(int'(pk[id].desc.cand[k].port) < NUM_PORTS &&
            drain_hist[h][pk[id].desc.cand[k].port])) begin
        stranded = 0;
      end
    end
    if (stranded) begin
      return DISC_STRANDED;
    end
    if (life_hist[h] != 0 && age(time_hist[ht], pk[id].desc.arrival) >= life_hist[h]) begin
      return DISC_LIFETIME;
    end
    if (hoq_hist[h] != 0 && pk[id].head_from != NEVER && pk[id].head_from <= c - 1 && age(
            time_hist[ht], pk[id].head_stamp
        ) >= hoq_hist[h]) begin
      return DISC_HOQ;
    end
    return DISC_NONE;
  endfunction

  // Shown in c or c - 1, so its outcome is not yet known in c
  function automatic bit pending(input int id, input longint c);
    return c - pk[id].last_shown < RESOLVE_LAT;
  endfunction

  // A presentation that depends on a failed one can only fail
  function automatic bit broken(input longint s, input longint c);
    longint p;
    longint ps;
    if (!pred_of.exists(s) || pred_of[s] < 0) begin
      return 0;
    end
    p  = pred_of[s];
    ps = pred_shown_of[s];
    if (ps + RESOLVE_LAT <= c) begin
      return !(commit_of.exists(p) && commit_of[p] == ps + RESOLVE_LAT);
    end
    return broken(p, c);
  endfunction

  function automatic bit has_avail(input int id, input logic [NUM_PORTS:0] avail);
    for (int k = 0; k < NUM_CAND; k++) begin
      if (pk[id].desc.cand[k].valid && int'(pk[id].desc.cand[k].port) <= NUM_PORTS &&
          avail[pk[id].desc.cand[k].port]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Find a candidate of a request whose output has credit
  function automatic bit has_credit(input req_t r);
    for (int k = 0; k < NUM_CAND; k++) begin
      if (r.cand[k].valid && int'(r.cand[k].port) <= NUM_PORTS && !stuck[r.cand[k].port]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Compare the fields a request carries with the packet
  task automatic check_req_fields(input string what, input req_t r, input int id);
    if (r.slot != SLOT_W'(pk[id].slot) || r.gen != pk[id].gen) begin
      fail($sformatf(
           "%s: slot %0d gen %0d, packet %0d holds slot %0d gen %0d",
           what,
           r.slot,
           r.gen,
           id,
           pk[id].slot,
           pk[id].gen
           ));
    end
    if (r.head != CELL_W'(id) || r.beats != pk[id].desc.beats ||
        r.credits != pk[id].desc.credits || r.adaptive != pk[id].desc.adaptive) begin
      fail($sformatf("%s: fields of packet %0d differ", what, id));
    end
  endtask

  // Check that no bad slot could have gone ahead of a discard of another reason
  // Count the discards that went to a bad slot while a slot of another reason also waited.
  task automatic check_bad_first(input int id, input disc_e want);
    bit bad_want;
    bit other_waits;
    bad_want = (want == DISC_BAD_PKT || want == DISC_SEQ);
    other_waits = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      foreach (win[l][i]) begin
        int o;
        disc_e why;
        o = win[l][i];
        if (o == id || pk[o].state != ST_WINDOW || cycle - 1 - pk[o].last_shown <= RESOLVE_LAT)
        begin
          continue;
        end
        why = reason_at(o, cycle - 1);
        if (!bad_want && (why == DISC_BAD_PKT || why == DISC_SEQ)) begin
          fail($sformatf(
               "packet %0d discarded with reason %0d while bad packet %0d waits", id, want, o));
        end else if (bad_want && why != DISC_NONE && why != DISC_BAD_PKT && why != DISC_SEQ) begin
          other_waits = 1;
        end
      end
    end
    n_bad_ahead += other_waits;
  endtask

  // Make a random descriptor for a lane
  function automatic desc_t new_desc(input int lane, input int id);
    desc_t d;
    int n;
    d = '0;
    d.lane = LANE_W'(lane);
    d.head = CELL_W'(id);
    d.beats = ($urandom_range(99) < short_pct) ? BEATS_W'($urandom_range(2, 1)) :
        BEATS_W'($urandom_range(33, 1));
    d.credits = PKT_CREDITS_W'($urandom_range(65, 1));
    d.block = LID_W'($urandom_range(blocks - 1) * 4);
    d.bad = ($urandom_range(99) < bad_pct);
    d.seq = d.bad && ($urandom_range(1) == 0);
    d.arrival = time_now - TIME_W'(($urandom_range(99) < old_pct) ? $urandom_range(400) : 0);
    d.adaptive = ADAPTIVE_EN && lane != MGMT_LANE && ($urandom_range(99) < adaptive_pct);
    n = d.adaptive ? (($urandom_range(1) == 0) ? 2 : 4) : 1;
    for (int k = 0; k < n; k++) begin
      d.cand[k].valid = (k == 0) || ($urandom_range(99) < 80);
      if (lane == MGMT_LANE) begin
        d.cand[k].port = ($urandom_range(2) == 0) ? PORT_W'(NUM_PORTS) :
            PORT_W'(pool[$urandom_range(pool.size()-1)]);
        d.cand[k].vl = MGMT_VL;
      end else begin
        d.cand[k].port = PORT_W'(pool[$urandom_range(pool.size()-1)]);
        d.cand[k].vl   = VL_W'($urandom_range(7));
      end
    end
    // Some adaptive packets lose their first candidate at lookup
    if (d.adaptive && $urandom_range(9) == 0) begin
      d.cand[0].valid = 1'b0;
      d.cand[1].valid = 1'b1;
    end
    return d;
  endfunction

  // Find a free head cell for a new packet
  // A cell that a verdict names in this cycle cannot start a packet in the same cycle.
  function automatic int new_id();
    int id;
    for (int t = 0; t < 64; t++) begin
      id = $urandom_range(IDS - 1);
      if (pk[id].state == ST_FREE && id != judged_free) begin
        return id;
      end
    end
    for (int i = 0; i < IDS; i++) begin
      if (pk[i].state == ST_FREE && i != judged_free) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Queue a new packet on a lane
  task automatic add_packet(input int lane, input desc_t d, input int id);
    pk[id] = '{
        state: ST_QUEUED,
        desc: d,
        serial: next_serial,
        lane: lane,
        slot: -1,
        gen: '0,
        last_shown: NEVER,
        head_from: NEVER,
        head_stamp: '0,
        doom_since: NEVER,
        doom_bad: 0,
        passed: 0,
        urgent_at: NEVER,
        passed_seen: 0,
        popped_at: NEVER,
        verdict_at: NEVER,
        verdict_seq: 0,
        verdict_kind: VK_NONE,
        reset_fill: fill_tag,
        carried: 0,
        carry_passed: 0
    };
    next_serial++;
    queue[lane].push_back(id);
    live_ids++;
    n_gen++;
  endtask

  // Drop every packet of the port on a port reset
  task automatic drop_all();
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int i = 0; i < queue[l].size(); i++) begin
        pk[queue[l][i]].state = ST_FREE;
        live_ids--;
        n_reset_drop++;
      end
      for (int i = 0; i < win[l].size(); i++) begin
        if (pk[win[l][i]].state == ST_WINDOW) begin
          pk[win[l][i]].state = ST_FREE;
          live_ids--;
          n_reset_drop++;
        end
      end
      if (pending_fill[l] >= 0) begin
        pk[pending_fill[l]].state = ST_FREE;
        live_ids--;
        n_reset_drop++;
      end
      queue[l].delete();
      win[l].delete();
      pending_fill[l] = -1;
      pop_wait[l] = 0;
      expect_pick[l] = -1;
      bid_prev[l].delete();
      bid_prev_serial[l].delete();
      for (int s = 0; s < SLOTS; s++) begin
        slot_pkt[l][s] = -1;
        slot_gen_seen[l][s] = '0;
      end
    end
    for (int h = 0; h < HIST; h++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        req_hist[h][l] = '0;
      end
    end
    expect_valid = 0;
  endtask

  // Start a new traffic phase
  task automatic new_phase(input int phase);
    int n_pool;
    gen_pct = $urandom_range(12, 1);
    adaptive_pct = $urandom_range(100);
    bad_pct = $urandom_range(3);
    old_pct = $urandom_range(5);
    commit_pct = $urandom_range(100, 10);
    slow_pct = $urandom_range(3) * 5;
    short_pct = $urandom_range(100);
    blocks = $urandom_range(8, 1);
    prescale = $urandom_range(3);
    verdict_pct = $urandom_range(4);
    cfg.hoq_limit = ($urandom_range(99) < 30) ? '0 : TIME_W'($urandom_range(500, 5));
    cfg.lifetime = ($urandom_range(99) < 30) ? '0 : TIME_W'($urandom_range(3000, 100));
    pool.delete();
    n_pool = $urandom_range(NUM_PORTS, 1);
    for (int i = 0; i < n_pool; i++) begin
      pool.push_back($urandom_range(NUM_PORTS - 1));
    end
    // Vary availability and drain, sometimes draining every output of the pool together
    for (int p = 0; p <= NUM_PORTS; p++) begin
      out_avail[p] = ($urandom_range(99) < 75);
    end
    drain = '0;
    if (phase % 3 == 2) begin
      foreach (pool[i]) begin
        drain[pool[i]] = 1'b1;
      end
    end else if ($urandom_range(1) == 0) begin
      drain[$urandom_range(NUM_PORTS-1)] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (drain[p]) begin
        out_avail[p] = 1'b0;
      end
    end
    out_avail[NUM_PORTS] = 1'b1;
    // Leave one output of the pool without credit in some phases
    stuck = '{default: 0};
    if ($urandom_range(2) == 0) begin
      stuck[pool[$urandom_range(pool.size()-1)]] = 1'b1;
    end
    // Redraw the availability of outputs in every cycle in some phases
    // Half of those phases also take credit from about half of the pool, so that lanes hold
    // several packets that fail and turn urgent.
    flicker_pct = ($urandom_range(2) == 0) ? $urandom_range(60, 20) : 0;
    if (flicker_pct > 0 && $urandom_range(1) == 0) begin
      foreach (pool[i]) begin
        if ($urandom_range(1) == 0) begin
          stuck[pool[i]] = 1'b1;
        end
      end
    end
    $display(
        "tb_order_window: phase %0d at cycle %0d: load %0d%%, adaptive %0d%%, short %0d%%, %0d blocks, %0d outputs, commit %0d%%, slow %0d%%, verdicts %0d%%, flicker %0d%%, drain %b, hoq %0d, lifetime %0d, stuck %p",
        phase, cycle, gen_pct, adaptive_pct, short_pct, blocks, pool.size(), commit_pct, slow_pct,
        verdict_pct, flicker_pct, drain, cfg.hoq_limit, cfg.lifetime, stuck);
  endtask

  // Set up one flow on lane 0 that never meets a discard
  task automatic flow_phase(input int beats);
    gen_pct = 0;
    adaptive_pct = 0;
    bad_pct = 0;
    old_pct = 0;
    commit_pct = 100;
    slow_pct = 0;
    verdict_pct = 0;
    flicker_pct = 0;
    blocks = 1;
    cfg.hoq_limit = '0;
    cfg.lifetime = '0;
    drain = '0;
    out_avail = '1;
    stuck = '{default: 0};
    pool.delete();
    pool.push_back(2);
    flow_beats = beats;
  endtask

  // Send the window a bad verdict, as the buffer does a cycle after its own
  // The window holds the slot bad from the next cycle. The buffer hides a queued packet from the
  // window once it is judged and removes it itself, so a queued target leaves the model's lane
  // queue at once. Once its lane has been full, the held run judges a waiting, a shown and a just
  // popped packet in turn, and it waits for a pop while a judged packet is still to leave with
  // packets queued behind it.
  int held_turn;
  bit held_full;

  task automatic drive_verdict(input bit reset_now);
    int l;
    int id;
    int r;
    int kind;
    bit seq;
    int popped [$];
    int shown  [$];
    int waiting[$];
    bad_valid   = 1'b0;
    bad_seq     = 1'b0;
    bad_head    = '0;
    judged_free = -1;
    if (reset_now || (!held_verdicts && $urandom_range(99) >= verdict_pct)) begin
      return;
    end
    l = held_verdicts ? HELD_LANE : $urandom_range(NUM_LANES - 1);
    foreach (win[l][i]) begin
      id = win[l][i];
      if (pk[id].state != ST_WINDOW || pk[id].desc.bad || pk[id].verdict_at != NEVER) begin
        continue;
      end
      if (pk[id].popped_at == cycle - 1) begin
        popped.push_back(id);
      end else if (cycle - pk[id].last_shown <= RESOLVE_LAT) begin
        shown.push_back(id);
      end else begin
        waiting.push_back(id);
      end
    end

    id   = -1;
    kind = VK_NONE;
    if (held_verdicts) begin
      bit outstanding;
      outstanding = 0;
      foreach (win[l][i]) begin
        if (pk[win[l][i]].state == ST_WINDOW && pk[win[l][i]].verdict_at != NEVER) begin
          outstanding = 1;
        end
      end
      held_full |= (win[l].size() == SLOTS);
      if (held_turn == 2 && popped.size() == 0 && !(outstanding && queue[l].size() > 0)) begin
        held_turn = 0;
      end
      if (!held_full) begin
        return;
      end
      if (held_turn == 0 && waiting.size() > 0) begin
        id   = waiting[$urandom_range(waiting.size()-1)];
        kind = VK_WAITING;
      end else if (held_turn == 1 && shown.size() > 0) begin
        id   = shown[$urandom_range(shown.size()-1)];
        kind = VK_SHOWN;
      end else if (held_turn == 2 && popped.size() > 0) begin
        id   = popped[$urandom_range(popped.size()-1)];
        kind = VK_POPPED;
      end else begin
        return;
      end
      held_turn = (held_turn + 1) % 3;
    end else begin
      r = $urandom_range(99);
      if (r < 10) begin
        id = new_id();
      end else if (popped.size() > 0 && r < 40) begin
        id   = popped[$urandom_range(popped.size()-1)];
        kind = VK_POPPED;
      end else if (shown.size() > 0 && r < 60) begin
        id   = shown[$urandom_range(shown.size()-1)];
        kind = VK_SHOWN;
      end else if (waiting.size() > 0 && r < 85) begin
        id   = waiting[$urandom_range(waiting.size()-1)];
        kind = VK_WAITING;
      end else if (queue[l].size() > 0) begin
        id   = queue[l][$];
        kind = VK_QUEUED;
      end
    end
    if (id < 0) begin
      return;
    end

    seq       = $urandom_range(1);
    bad_valid = 1'b1;
    bad_seq   = seq;
    bad_head  = CELL_W'(id);
    n_vrd[kind]++;
    if (kind == VK_NONE) begin
      judged_free = id;
    end else if (kind == VK_QUEUED) begin
      void'(queue[l].pop_back());
      pk[id].state = ST_FREE;
      live_ids--;
      judged_free = id;
    end else begin
      pk[id].verdict_at   = cycle;
      pk[id].verdict_seq  = seq;
      pk[id].verdict_kind = kind;
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_order_window: watchdog at cycle %0d", cycle);
    end
  end

  // One cycle of the testbench, at the falling edge
  task automatic step(input bit reset_now);
    int h;
    int committed_id;
    bit did_commit;

    h = hidx(cycle);
    committed_id = -1;
    port_rst = reset_now;
    #1;

    // Outputs must be quiet during a port reset
    if (reset_now) begin
      if (q_pop || free_valid || disc_evt != '0 || slot_live != '0) begin
        fail("window active during a port reset");
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (req[l].valid) begin
          fail("request during a port reset");
        end
      end
    end

    // Take the discard decided in the previous cycle
    if (!reset_now && free_valid) begin
      int id;
      disc_e want;
      id = int'(free_head);
      if (pk[id].state != ST_WINDOW) begin
        fail($sformatf("free of packet %0d in state %0d", id, pk[id].state));
      end else begin
        want = reason_at(id, cycle - 1);
        if (disc_evt != (NUM_DISC'(1) << want) || want == DISC_NONE) begin
          fail($sformatf(
               "packet %0d discarded with events %b, expected reason %0d", id, disc_evt, want));
        end
        if (cycle - 1 - pk[id].last_shown <= RESOLVE_LAT) begin
          fail($sformatf("packet %0d discarded before the outcome of its request", id));
        end
        n_disc[want]++;
        if (want == DISC_BAD_PKT || want == DISC_SEQ) begin
          n_bad_disc++;
          if (pk[id].verdict_kind != VK_NONE) begin
            n_vrd_disc[pk[id].verdict_kind]++;
          end
        end
        check_bad_first(id, want);
        n_rr_fill_disc += (pk[id].reset_fill != NEVER);
        slot_pkt[pk[id].lane][pk[id].slot] = -1;
        for (int i = 0; i < win[pk[id].lane].size(); i++) begin
          if (win[pk[id].lane][i] == id) begin
            win[pk[id].lane].delete(i);
            break;
          end
        end
        pk[id].state = ST_FREE;
        live_ids--;
      end
    end else if (!reset_now && disc_evt != '0) begin
      fail("discard event without a free");
    end

    // Learn the slot of each packet popped in the previous cycle
    for (int l = 0; l < NUM_LANES; l++) begin
      if (pending_fill[l] >= 0 && !reset_now) begin
        int id;
        int found;
        id = pending_fill[l];
        found = -1;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_live[l][s] && slot_pkt[l][s] < 0) begin
            if (found >= 0) begin
              fail($sformatf("lane %0d: two slots filled at once", l));
            end
            found = s;
          end
        end
        if (found < 0) begin
          fail($sformatf("lane %0d: popped packet %0d found no slot", l, id));
        end else begin
          if (slot_gen[l][found] == slot_gen_seen[l][found]) begin
            fail($sformatf(
                 "lane %0d slot %0d: generation %0d did not change at refill",
                 l,
                 found,
                 slot_gen[l][found]
                 ));
          end
          slot_gen_seen[l][found] = slot_gen[l][found];
          if (pk[id].reset_fill != NEVER) begin
            pk[id].carried = slot_carry[l][found];
            n_rr_carry_passes += (slot_carry[l][found] == 1);
            n_rr_carry_urgent += (slot_carry[l][found] == 2);
          end
          slot_carry[l][found] = 0;
          slot_pkt[l][found] = id;
          pk[id].slot = found;
          pk[id].gen = slot_gen[l][found];
          pk[id].state = ST_WINDOW;
          win[l].push_back(id);
        end
        pending_fill[l] = -1;
      end
    end

    // Note the cycle each packet becomes head of its lane
    for (int l = 0; l < NUM_LANES; l++) begin
      if (win[l].size() > 0 && pk[win[l][0]].head_from == NEVER) begin
        pk[win[l][0]].head_from  = cycle;
        pk[win[l][0]].head_stamp = time_hist[hidx(cycle-2)];
      end
    end

    // Compare slot state with the model
    if (!reset_now) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_live[l][s] != (slot_pkt[l][s] >= 0)) begin
            fail($sformatf(
                 "lane %0d slot %0d: live %0d, model %0d", l, s, slot_live[l][s], slot_pkt[l][s]));
          end else if (slot_live[l][s] && slot_gen[l][s] != pk[slot_pkt[l][s]].gen) begin
            fail($sformatf("lane %0d slot %0d: generation changed while live", l, s));
          end
        end
      end
    end

    // Check each request against the pick of the previous cycle
    for (int l = 0; l < NUM_LANES; l++) begin
      req_hist[h][l] = '0;
      if (reset_now) begin
        continue;
      end
      if (expect_valid && expect_pick[l] >= 0) begin
        int id;
        int pred;
        id   = expect_pick[l];
        pred = expect_pred[l];
        if (!req[l].valid) begin
          fail($sformatf("lane %0d: no request, expected packet %0d", l, id));
        end else begin
          check_req_fields($sformatf("lane %0d request%s", l, reset_note()), req[l], id);
          n_rr_fill_req += (pk[id].reset_fill != NEVER);
          for (int k = 0; k < NUM_CAND; k++) begin
            bit want;
            want = pk[id].desc.cand[k].valid && avail_hist[hidx(cycle-1)][pk[id].desc.cand[k].port];
            if (req[l].cand[k].valid != want || (want &&
                (req[l].cand[k].port != pk[id].desc.cand[k].port ||
                 req[l].cand[k].vl != pk[id].desc.cand[k].vl))) begin
              fail($sformatf("lane %0d request: candidate %0d wrong", l, k));
            end
          end
          if (req[l].dep != (pred >= 0) || (pred >= 0 && req[l].pred_slot != SLOT_W'(pk[pred].slot)))
          begin
            fail($sformatf(
                 "lane %0d request for packet %0d: dep %0d on slot %0d, expected predecessor %0d",
                 l,
                 id,
                 req[l].dep,
                 req[l].pred_slot,
                 pred
                 ));
          end
          pk[id].last_shown = cycle;
          shown_of[pk[id].serial] = cycle;
          pred_of[pk[id].serial] = (pred >= 0) ? pk[pred].serial : -1;
          pred_shown_of[pk[id].serial] = (pred >= 0) ? pk[pred].last_shown : NEVER;
          req_hist[h][l] = req[l];
          req_serial[h][l] = pk[id].serial;
          req_pred[h][l] = (pred >= 0) ? pk[pred].serial : -1;
          n_req++;
          if (pred >= 0) begin
            n_dep_req++;
            if (pred_of[pk[pred].serial] >= 0 && pending(pred, cycle - 1)) begin
              n_chain_deep++;
            end
          end
        end
      end else if (req[l].valid) begin
        int id;
        id = slot_pkt[l][req[l].slot];
        fail($sformatf(
             "lane %0d: request for slot %0d (packet %0d), none expected", l, req[l].slot, id));
      end
    end

    // Count the passes of each packet that could bid, from the request seen at the port
    for (int l = 0; l < NUM_LANES; l++) begin
      int shown_id;
      shown_id = -1;
      if (!reset_now && req[l].valid && slot_pkt[l][req[l].slot] >= 0 &&
          pk[slot_pkt[l][req[l].slot]].gen == req[l].gen) begin
        shown_id = slot_pkt[l][req[l].slot];
        pk[shown_id].passed_seen = 0;
      end
      foreach (bid_prev[l][i]) begin
        int id;
        id = bid_prev[l][i];
        if (reset_now || pk[id].state != ST_WINDOW || pk[id].serial != bid_prev_serial[l][i]) begin
          continue;
        end
        if (id != shown_id) begin
          pk[id].passed_seen++;
          if (pk[id].passed_seen > most_passed_seen) begin
            most_passed_seen = pk[id].passed_seen;
          end
          if (pk[id].reset_fill != NEVER && pk[id].passed_seen > rr_most_passed) begin
            rr_most_passed = pk[id].passed_seen;
          end
          if (pk[id].carried != 0 && !pk[id].carry_passed) begin
            pk[id].carry_passed = 1;
            n_rr_carry_passed_over++;
          end
          if (pk[id].passed_seen == PASS_BOUND + 1) begin
            fail($sformatf(
                 "lane %0d: packet %0d could bid and was passed over in %0d cycles, bound %0d%s",
                 l,
                 id,
                 pk[id].passed_seen,
                 PASS_BOUND,
                 carry_note(
                     id
                 )
                 ));
          end
        end
      end
      bid_prev[l].delete();
      bid_prev_serial[l].delete();
    end

    // Check that every doomed packet leaves in time
    // Every bad slot discarded meanwhile adds a cycle, because bad slots go first.
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int i = 0; i < win[l].size(); i++) begin
        int id;
        id = win[l][i];
        if (reason_at(id, cycle) != DISC_NONE) begin
          if (pk[id].doom_since == NEVER) begin
            pk[id].doom_since = cycle;
            pk[id].doom_bad   = n_bad_disc;
          end else if (cycle - pk[id].doom_since > DOOM_BOUND + n_bad_disc - pk[id].doom_bad) begin
            fail($sformatf(
                 "packet %0d waits %0d cycles with discard reason %0d",
                 id,
                 cycle - pk[id].doom_since,
                 reason_at(
                     id, cycle
                 )
                 ));
            pk[id].doom_since = cycle;
            pk[id].doom_bad   = n_bad_disc;
          end
        end else begin
          pk[id].doom_since = NEVER;
        end
      end
    end

    // Drive the inputs of this cycle: time, drain, availability, slow mark
    if (!reset_now && !flushing && flow_beats == 0 && $urandom_range(999) < 5) begin
      out_avail[$urandom_range(NUM_PORTS-1)] = ($urandom_range(99) < 70);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drain[p]) begin
          out_avail[p] = 1'b0;
        end
      end
    end
    if (!reset_now && !flushing && flow_beats == 0 && flicker_pct > 0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!drain[p] && $urandom_range(99) < flicker_pct) begin
          out_avail[p] = $urandom_range(1);
        end
      end
    end
    tick_count++;
    if (tick_count > prescale) begin
      tick_count = 0;
      time_now   = time_now + TIME_W'(1);
    end
    if (slow_left > 0) begin
      slow_left--;
    end else begin
      slow_valid = 1'b0;
      if ($urandom_range(99) < slow_pct) begin
        int l;
        l = $urandom_range(NUM_LANES - 1);
        if (win[l].size() > 0) begin
          slow_valid = 1'b1;
          slow_head  = CELL_W'(win[l][$urandom_range(win[l].size()-1)]);
          slow_left  = $urandom_range(60, 3);
        end else if (queue[l].size() > 0) begin
          slow_valid = 1'b1;
          slow_head  = CELL_W'(queue[l][0]);
          slow_left  = $urandom_range(60, 3);
        end
      end
    end
    if (starving && !reset_now) begin
      drive_starve();
    end
    if (sparse_on && !reset_now) begin
      drive_sparse();
    end
    if (due_on && !reset_now) begin
      drive_due();
    end
    if (reset_rounds_on && !reset_now) begin
      drive_reset_avail();
    end
    drive_verdict(reset_now);
    time_hist[h] = time_now;
    drain_hist[h] = drain;
    avail_hist[h] = out_avail;
    hoq_hist[h] = cfg.hoq_limit;
    life_hist[h] = cfg.lifetime;

    // Commit one request of RESOLVE_LAT cycles ago, a dependent only after its predecessor
    // An output marked stuck has no credit, so a request commits only to another candidate.
    commit = '0;
    did_commit = 0;
    if (!reset_now) begin
      int hr;
      int lanes[$];
      hr = hidx(cycle - RESOLVE_LAT);
      for (int l = 0; l < NUM_LANES; l++) begin
        req_t r;
        r = req_hist[hr][l];
        if (r.valid) begin
          if (!slot_live[l][r.slot] || slot_gen[l][r.slot] != r.gen) begin
            fail($sformatf("lane %0d: slot %0d of a request changed before its outcome", l, r.slot
                 ));
          end else if (r.dep && !(commit_of.exists(
                  req_pred[hr][l]
              ) && commit_of[req_pred[hr][l]] < cycle)) begin
            n_pred_fail++;
          end else if (!has_credit(r)) begin
            n_stuck_fail++;
          end else begin
            lanes.push_back(l);
          end
        end
      end
      if (lanes.size() > 0 && $urandom_range(99) < commit_pct) begin
        int   l;
        int   choices[$];
        req_t r;
        l = lanes[$urandom_range(lanes.size()-1)];
        r = req_hist[hr][l];
        for (int k = 0; k < NUM_CAND; k++) begin
          if (r.cand[k].valid && !stuck[r.cand[k].port]) begin
            choices.push_back(k);
          end
        end
        commit.valid = 1'b1;
        commit.lane  = LANE_W'(l);
        commit.slot  = r.slot;
        commit.cand  = CAND_W'(choices[$urandom_range(choices.size()-1)]);
        did_commit   = 1;
      end
    end

    // Apply the commit to the model and check the order rule
    if (did_commit) begin
      int l;
      int id;
      l  = int'(commit.lane);
      id = slot_pkt[l][commit.slot];
      if (id < 0 || pk[id].state != ST_WINDOW) begin
        fail($sformatf("commit of lane %0d slot %0d with no packet", l, commit.slot));
      end else begin
        for (int i = 0; i < win[l].size(); i++) begin
          int o;
          o = win[l][i];
          if (o == id) begin
            break;
          end
          if (!pk[id].desc.adaptive && pk[o].desc.block == pk[id].desc.block) begin
            fail($sformatf("deterministic packet %0d committed past older packet %0d", id, o));
          end
          n_blocked += pk[id].desc.adaptive && pk[o].desc.block == pk[id].desc.block;
        end
        if (slow_valid && slow_head == CELL_W'(id)) begin
          n_slow_commit++;
        end
        if (pk[id].desc.bad || (pk[id].verdict_at != NEVER && pk[id].last_shown > pk[id].verdict_at))
        begin
          fail($sformatf(
               "bad packet %0d committed, shown in cycle %0d after its verdict in cycle %0d",
               id,
               pk[id].last_shown,
               pk[id].verdict_at
               ));
        end
        n_vrd_commit += (pk[id].verdict_at != NEVER);
        n_rr_fill_commit += (pk[id].reset_fill != NEVER);
        pk[id].state = ST_COMMITTED;
        commit_of[pk[id].serial] = cycle;
        slot_pkt[l][commit.slot] = -1;
        committed_id = id;
        n_commit++;
        n_flow_commit++;
        n_dep_commit += commit.valid && req_hist[hidx(cycle-RESOLVE_LAT)][l].dep;
        n_adaptive_commit += pk[id].desc.adaptive;
      end
    end

    // Generate new packets and present the lane queues
    if (!reset_now && !flushing) begin
      if (flow_beats > 0) begin
        if (queue[0].size() < 4 && live_ids < MAX_LIVE_IDS) begin
          int id;
          desc_t d;
          id = new_id();
          d = new_desc(0, id);
          d.beats = BEATS_W'(flow_beats);
          add_packet(0, d, id);
        end
      end else begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if ($urandom_range(99) < gen_pct && live_ids < MAX_LIVE_IDS) begin
            int id;
            id = new_id();
            add_packet(l, new_desc(l, id), id);
          end
        end
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      q_valid[l] = !reset_now && queue[l].size() > 0;
      q_desc[l]  = q_valid[l] ? pk[queue[l][0]].desc : '0;
    end

    // Let the pop settle, then take it
    #1;
    if (!reset_now) begin
      int room[NUM_LANES];
      for (int l = 0; l < NUM_LANES; l++) begin
        room[l] = SLOTS;
        for (int i = 0; i < win[l].size(); i++) begin
          if (pk[win[l][i]].state == ST_WINDOW) begin
            room[l]--;
          end
        end
      end
      if (q_pop && step_prev_reset && reset_rounds_on) begin
        n_rr_first_refill++;
      end
      if (q_pop) begin
        int l;
        l = int'(q_pop_lane);
        if (!$onehot(q_pop_at)) begin
          fail($sformatf("pop of lanes %b at once", q_pop_at));
        end else if (l >= NUM_LANES || queue[l].size() == 0) begin
          fail($sformatf("pop of empty lane %0d", l));
        end else if (room[l] <= 0) begin
          fail($sformatf("pop for lane %0d with no free slot", l));
        end else begin
          pending_fill[l] = queue[l].pop_front();
          pk[pending_fill[l]].popped_at = cycle;
          n_pop++;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (queue[l].size() > 0 && room[l] > 0) begin
          if (q_pop && int'(q_pop_lane) == l) begin
            pop_wait[l] = 0;
          end else begin
            pop_wait[l]++;
            if (!q_pop) begin
              fail($sformatf("lane %0d waits with room and nothing is popped", l));
            end
            if (pop_wait[l] > NUM_LANES) begin
              fail($sformatf("lane %0d passed over %0d times", l, pop_wait[l]));
            end
          end
        end else begin
          pop_wait[l] = 0;
        end
      end
    end else if (q_pop) begin
      fail("pop during a port reset");
    end

    // Work out the request the window must present next cycle
    // Walk each lane in arrival order, carrying per block the end of the pending chain, to find
    // the packets that can bid, then apply the three keys of the lane choice.
    expect_valid = !reset_now;
    for (int l = 0; l < NUM_LANES; l++) begin
      int chain_end[int];
      int bids[$];
      int bid_pred[$];
      chain_end.delete();
      expect_pick[l] = -1;
      expect_pred[l] = -1;
      for (int i = 0; i < win[l].size(); i++) begin
        int id;
        int blk;
        int prior;
        id = win[l][i];
        if (pk[id].state != ST_WINDOW) begin
          continue;
        end
        blk   = int'(pk[id].desc.block);
        prior = chain_end.exists(blk) ? chain_end[blk] : NONE;
        if (pending(id, cycle)) begin
          if (prior != BLOCKED && broken(pk[id].serial, cycle)) begin
            n_broken++;
          end
          if (prior != BLOCKED && !broken(
                  pk[id].serial, cycle
              ) && (!pk[id].desc.adaptive || prior == NONE)) begin
            chain_end[blk] = id;
          end else begin
            chain_end[blk] = BLOCKED;
          end
          continue;
        end
        chain_end[blk] = BLOCKED;
        if (reason_at(id, cycle) != DISC_NONE || !has_avail(id, out_avail)) begin
          continue;
        end
        if (pk[id].verdict_at == cycle) begin
          continue;
        end
        if (!pk[id].desc.adaptive && prior == BLOCKED) begin
          continue;
        end
        if (!pk[id].desc.adaptive && prior >= 0 &&
            cycle + 1 < pk[prior].last_shown + longint'(pk[prior].desc.beats)) begin
          n_paced++;
          continue;
        end
        if (slow_valid && slow_head == CELL_W'(id)) begin
          n_slow_masked++;
          continue;
        end
        bids.push_back(id);
        bid_pred.push_back(pk[id].desc.adaptive ? -1 : prior);
      end

      // Pick the urgent packet that became urgent first, else the due packet, else the oldest
      // The urgent flags are registered, so a count that reaches PASS_LIMIT in this cycle makes
      // its packet urgent from the next. Two packets urgent from one cycle go oldest first, which
      // is their order in bids.
      begin
        int oldest_urgent;
        int urgent_bids;
        oldest_urgent = -1;
        urgent_bids = 0;
        foreach (bids[i]) begin
          if (pk[bids[i]].urgent_at != NEVER && pk[bids[i]].urgent_at <= cycle) begin
            urgent_bids++;
            if (oldest_urgent < 0) begin
              oldest_urgent = bids[i];
            end
            if (expect_pick[l] < 0 || pk[bids[i]].urgent_at < pk[expect_pick[l]].urgent_at) begin
              expect_pick[l] = bids[i];
              expect_pred[l] = bid_pred[i];
            end
          end
        end
        if (urgent_bids > 1 && expect_pick[l] != oldest_urgent) begin
          n_order_pick++;
        end
      end
      if (expect_pick[l] < 0) begin
        foreach (bids[i]) begin
          if (cycle - pk[bids[i]].last_shown == RESOLVE_LAT) begin
            expect_pick[l] = bids[i];
            expect_pred[l] = bid_pred[i];
            n_due_pick += (i != 0);
          end
        end
      end
      if (expect_pick[l] < 0 && bids.size() > 0) begin
        expect_pick[l] = bids[0];
        expect_pred[l] = bid_pred[0];
      end
      if (bids.size() > 0 && expect_pick[l] != bids[0] && pk[expect_pick[l]].urgent_at != NEVER)
      begin
        n_urgent_pick++;
        n_rr_fill_urgent_pick += (pk[expect_pick[l]].reset_fill != NEVER);
      end

      // Count the passes, which saturate at PASS_LIMIT, and clear the chosen packet's count
      foreach (bids[i]) begin
        if (bids[i] == expect_pick[l]) begin
          pk[bids[i]].passed = 0;
          pk[bids[i]].urgent_at = NEVER;
        end else begin
          if (pk[bids[i]].passed < PASS_LIMIT) begin
            pk[bids[i]].passed++;
            if (pk[bids[i]].passed == PASS_LIMIT) begin
              pk[bids[i]].urgent_at = cycle + 1;
              n_rr_fill_urgent += (pk[bids[i]].reset_fill != NEVER);
            end
          end
          n_passed++;
        end
        bid_prev[l].push_back(bids[i]);
        bid_prev_serial[l].push_back(pk[bids[i]].serial);
      end
    end

    // Retire the committed packet from the model
    if (committed_id >= 0) begin
      int l;
      l = pk[committed_id].lane;
      for (int i = 0; i < win[l].size(); i++) begin
        if (win[l][i] == committed_id) begin
          win[l].delete(i);
          break;
        end
      end
      pk[committed_id].state = ST_FREE;
      live_ids--;
    end

    // Drop everything on a port reset
    if (reset_now) begin
      drop_all();
    end
    step_prev_reset = reset_now;
  endtask

  // Step the testbench at every falling edge once the run has started
  // The step has a single caller, because the open simulator copies a task into every caller.
  always @(negedge clk) begin
    if (stepping) begin
      step(reset_req);
      cycle++;
    end
  end

  // Let one cycle run, with or without a port reset
  task automatic tick(input bit reset_now);
    reset_req = reset_now;
    @(posedge clk);
    #2;
  endtask

  // Wait until every packet has left
  task automatic drain_all(input string what);
    longint start;
    flow_beats = 0;
    flushing = 1;
    commit_pct = 100;
    drain = '0;
    out_avail = '1;
    stuck = '{default: 0};
    cfg.hoq_limit = '0;
    slow_pct = 0;
    verdict_pct = 0;
    flicker_pct = 0;
    start = cycle;
    while (live_ids > 0) begin
      tick(0);
      if (cycle - start > 20000) begin
        fail($sformatf("%0d packets left after %s", live_ids, what));
        break;
      end
    end
    flushing = 0;
  endtask

  // Run one flow and count its commits
  task automatic run_flow(input int beats);
    longint want;
    flow_phase(beats);
    $display("tb_order_window: flow of %0d-beat packets at cycle %0d", beats, cycle);
    repeat (FLOW_WARMUP) tick(0);
    n_flow_commit = 0;
    repeat (FLOW_CYCLES) tick(0);
    want = FLOW_CYCLES / beats;
    $display("tb_order_window: flow of %0d-beat packets: %0d commits in %0d cycles, %0d due",
             beats, n_flow_commit, FLOW_CYCLES, want);
    if (n_flow_commit < want) begin
      fail($sformatf(
           "flow of %0d-beat packets: %0d commits in %0d cycles, %0d due",
           beats,
           n_flow_commit,
           FLOW_CYCLES,
           want
           ));
    end
    drain_all("the flow");
  endtask

  // Queue packets for outputs without credit at the head of lane 2, then packets for idle outputs
  // Every packet behind them must commit while they wait, whether the head packets form one chain
  // or go to different outputs.
  task automatic run_stuck_head(input int beats, input bit one_flow);
    longint behind[$];
    longint start;
    int left;
    flow_phase(0);
    flushing = 1;
    for (int i = 0; i < STUCK_HEAD; i++) begin
      int id;
      int port;
      desc_t d;
      port = one_flow ? NUM_PORTS - 1 : NUM_PORTS - 1 - i;
      stuck[port] = 1'b1;
      id = new_id();
      d = new_desc(2, id);
      d.adaptive = 1'b0;
      d.beats = BEATS_W'(beats);
      d.block = LID_W'(port * 4);
      d.cand = '0;
      d.cand[0].valid = 1'b1;
      d.cand[0].port = PORT_W'(port);
      d.cand[0].vl = VL_W'(2);
      add_packet(2, d, id);
    end
    for (int i = 0; i < STUCK_BEHIND; i++) begin
      int id;
      int port;
      desc_t d;
      port = i % (NUM_PORTS - STUCK_HEAD);
      id = new_id();
      d = new_desc(2, id);
      d.adaptive = 1'b0;
      d.beats = BEATS_W'(beats);
      d.block = LID_W'(port * 4);
      d.cand = '0;
      d.cand[0].valid = 1'b1;
      d.cand[0].port = PORT_W'(port);
      d.cand[0].vl = VL_W'(2);
      behind.push_back(next_serial);
      add_packet(2, d, id);
    end
    $display("tb_order_window: %0d %0d-beat packets without credit ahead of %0d at cycle %0d, %s",
             STUCK_HEAD, beats, STUCK_BEHIND, cycle, one_flow ? "one flow" : "three outputs");
    start = cycle;
    left  = STUCK_BEHIND;
    while (left > 0 && cycle - start <= STUCK_BOUND) begin
      tick(0);
      left = 0;
      foreach (behind[i]) begin
        if (!commit_of.exists(behind[i])) begin
          left++;
        end
      end
    end
    $display("tb_order_window: %0d of %0d packets behind committed in %0d cycles, bound %0d",
             STUCK_BEHIND - left, STUCK_BEHIND, cycle - start, STUCK_BOUND);

    // Hold each packet behind to its own deadline
    foreach (behind[i]) begin
      longint due;
      due = start + STUCK_HEAD + (i + 1) * PACKET_CYCLES;
      if (!commit_of.exists(behind[i])) begin
        fail($sformatf("packet %0d of %0d behind packets without credit not committed by cycle %0d",
                       i + 1, STUCK_BEHIND, due));
      end else if (commit_of[behind[i]] > due) begin
        fail($sformatf(
             "packet %0d of %0d behind packets without credit committed in cycle %0d, due by %0d",
             i + 1,
             STUCK_BEHIND,
             commit_of[behind[i]],
             due
             ));
      end
    end
    drain_all("the packets without credit");
  endtask

  // Queue one packet without credit on a lane
  task automatic add_stuck_packet(input int lane, input int port, input int block, output int id);
    desc_t d;
    stuck[port] = 1'b1;
    id = new_id();
    d = new_desc(lane, id);
    d.adaptive = 1'b0;
    d.bad = 1'b0;
    d.seq = 1'b0;
    d.beats = BEATS_W'(1);
    d.block = LID_W'(block);
    d.cand = '0;
    d.cand[0].valid = 1'b1;
    d.cand[0].port = PORT_W'(port);
    d.cand[0].vl = VL_W'(lane);
    add_packet(lane, d, id);
  endtask

  // Fill a lane with three 1-beat packets of one flow and a fourth packet, all without credit
  // The flow is presented in three cycles in a row and its first packet can bid again in the
  // fourth, so only the urgent rule lets the fourth packet through. Its presentations are taken
  // from the request port.
  task automatic run_urgent();
    int young;
    longint start;
    longint filled;
    longint last;
    longint urgent_base;
    int shown;
    int widest;
    flow_phase(0);
    flushing = 1;
    for (int i = 0; i < SLOTS - 1; i++) begin
      add_stuck_packet(URGENT_LANE, NUM_PORTS - 1, 4 * (NUM_PORTS - 1), young);
    end
    add_stuck_packet(URGENT_LANE, NUM_PORTS - 2, 4 * (NUM_PORTS - 2), young);
    $display("tb_order_window: urgent case on lane %0d at cycle %0d, fourth packet %0d",
             URGENT_LANE, cycle, young);
    urgent_base = n_urgent_pick;
    start = cycle;
    filled = NEVER;
    last = NEVER;
    shown = 0;
    widest = 0;
    while (cycle - start < URGENT_CYCLES) begin
      tick(0);
      if (filled == NEVER && pk[young].state == ST_WINDOW) begin
        filled = cycle - 1;
        last   = filled;
      end

      // The request now on the port is checked in this cycle
      if (req[URGENT_LANE].valid && pk[young].state == ST_WINDOW &&
          req[URGENT_LANE].slot == SLOT_W'(pk[young].slot) &&
          req[URGENT_LANE].gen == pk[young].gen) begin
        if (cycle - last > widest) begin
          widest = int'(cycle - last);
        end
        if ((shown == 0 && cycle - last > PASS_BOUND + 1) || (shown > 0 && cycle - last > URGENT_GAP))
        begin
          fail($sformatf("urgent case: fourth packet presented in cycle %0d, previous in %0d",
                         cycle, last));
        end
        last = cycle;
        shown++;
      end
    end
    $display(
        "tb_order_window: urgent case: fourth packet in the window from cycle %0d, presented %0d times, widest gap %0d cycles, %0d urgent picks",
        filled, shown, widest, n_urgent_pick - urgent_base);
    if (filled == NEVER || shown == 0) begin
      fail("urgent case: fourth packet never presented");
    end else if (cycle - last > URGENT_GAP) begin
      fail($sformatf("urgent case: fourth packet last presented in cycle %0d", last));
    end
    if (n_urgent_pick == urgent_base) begin
      fail("urgent case: no choice was made by the urgent rule");
    end
    drain_all("the urgent case");
  endtask

  // Set the availability of the starve case's two outputs for this cycle's choice
  // The older packets' output is available only while at least two of them can bid, so that they
  // pass each other over and turn urgent in turn. The youngest packet's output is available only
  // in cycles in which an older packet goes ahead of it.
  task automatic drive_starve();
    int free_old;
    bit old_urgent;
    bit old_avail;
    bit young_avail;
    if (pk[starve_young].state != ST_WINDOW) begin
      out_avail[NUM_PORTS-1] = 1'b0;
      out_avail[NUM_PORTS-2] = 1'b0;
      return;
    end
    free_old = 0;
    old_urgent = 0;
    foreach (starve_old[i]) begin
      if (!pending(starve_old[i], cycle)) begin
        free_old++;
      end
    end
    old_avail = free_old >= 2;
    foreach (starve_old[i]) begin
      if (old_avail && !pending(starve_old[i], cycle) && pk[starve_old[i]].passed >= PASS_LIMIT)
      begin
        old_urgent = 1;
      end
    end
    if (pk[starve_young].passed < PASS_LIMIT) begin
      young_avail = old_avail;
    end else begin
      young_avail = old_urgent;
    end
    out_avail[NUM_PORTS-1] = old_avail;
    out_avail[NUM_PORTS-2] = young_avail;
  endtask

  // Fill a lane with four packets without credit and steer the availability of their outputs
  // The three older packets are for one output and the youngest for another. The bound on passes
  // is claimed for a packet that can bid in any pattern of cycles, and this pattern lets the older
  // packets grow urgent while the youngest cannot bid.
  task automatic run_starve();
    longint start;
    flow_phase(0);
    flushing = 1;
    out_avail[NUM_PORTS-1] = 1'b0;
    out_avail[NUM_PORTS-2] = 1'b0;
    starve_old.delete();
    for (int i = 0; i < SLOTS - 1; i++) begin
      int id;
      add_stuck_packet(STARVE_LANE, NUM_PORTS - 1, 4 * i, id);
      starve_old.push_back(id);
    end
    add_stuck_packet(STARVE_LANE, NUM_PORTS - 2, 4 * (SLOTS - 1), starve_young);
    $display("tb_order_window: starve case on lane %0d at cycle %0d, youngest packet %0d",
             STARVE_LANE, cycle, starve_young);
    starving = 1;
    start = cycle;
    while (cycle - start < STARVE_CYCLES) begin
      tick(0);
    end
    starving = 0;
    $display(
        "tb_order_window: starve case: youngest packet passed over in %0d cycles in which it could bid since its last presentation, bound %0d",
        pk[starve_young].passed_seen, PASS_BOUND);
    drain_all("the starve case");
  endtask

  // Play the sparse case's table from the cycle in which all four packets are in the window
  task automatic drive_sparse();
    bit filled;
    filled = 1;
    for (int i = 0; i < SLOTS; i++) begin
      filled &= (pk[sparse_ids[i]].state == ST_WINDOW);
    end
    if (sparse_step < 0 && filled) begin
      sparse_step = 0;
    end
    for (int i = 0; i < SLOTS; i++) begin
      out_avail[NUM_PORTS-1-i] = sparse_step >= 0 && sparse_step < SPARSE_LEN &&
          SPARSE_AVAIL[sparse_step][SLOTS-1-i];
    end
    if (sparse_step >= 0 && sparse_step < SPARSE_LEN) begin
      sparse_step++;
    end
  endtask

  // Fill a lane with four packets without credit and play the table on their outputs
  task automatic run_sparse();
    longint start;
    longint order_base;
    int worst;
    flow_phase(0);
    flushing = 1;
    for (int i = 0; i < SLOTS; i++) begin
      out_avail[NUM_PORTS-1-i] = 1'b0;
    end
    for (int i = 0; i < SLOTS; i++) begin
      add_stuck_packet(SPARSE_LANE, NUM_PORTS - 1 - i, 4 * (NUM_PORTS - 1 - i), sparse_ids[i]);
    end
    $display("tb_order_window: sparse case on lane %0d at cycle %0d, youngest packet %0d",
             SPARSE_LANE, cycle, sparse_ids[SLOTS-1]);
    sparse_step = -1;
    order_base = n_order_pick;
    worst = 0;
    sparse_on = 1;
    start = cycle;
    while (sparse_step < SPARSE_LEN && cycle - start < SPARSE_LEN + 4 * SLOTS) begin
      tick(0);
      if (pk[sparse_ids[SLOTS-1]].passed_seen > worst) begin
        worst = pk[sparse_ids[SLOTS-1]].passed_seen;
      end
    end
    repeat (RESOLVE_LAT + 1) tick(0);
    sparse_on = 0;
    $display(
        "tb_order_window: sparse case: %0d of %0d table cycles played, youngest packet passed over in at most %0d cycles in which it could bid, %0d choices by the order of urgency",
        sparse_step < 0 ? 0 : sparse_step, SPARSE_LEN, worst, n_order_pick - order_base);
    if (sparse_step < SPARSE_LEN) begin
      fail("sparse case: the four packets did not reach the window");
    end
    if (n_order_pick == order_base) begin
      fail("sparse case: no choice was decided by the order of urgency");
    end
    drain_all("the sparse case");
  endtask

  // Keep the older packet's output closed until the younger packet's outcome is due
  task automatic drive_due();
    if (due_open == NEVER && cycle - due_start >= DUE_OPEN_AFTER &&
        pk[due_young].state == ST_WINDOW && cycle - pk[due_young].last_shown == RESOLVE_LAT) begin
      due_open = cycle;
    end
    out_avail[NUM_PORTS-1] = (due_open != NEVER);
    out_avail[NUM_PORTS-2] = 1'b1;
  endtask

  // Check that a failed younger packet is presented again ahead of an older packet
  // The older packet can bid from the cycle its output opens, and the younger packet's outcome
  // is due in that cycle, so the request of the next cycle must name the younger packet.
  task automatic run_due();
    longint due_base;
    bit seen;
    flow_phase(0);
    flushing = 1;
    out_avail[NUM_PORTS-1] = 1'b0;
    add_stuck_packet(DUE_LANE, NUM_PORTS - 1, 4 * (NUM_PORTS - 1), due_old);
    add_stuck_packet(DUE_LANE, NUM_PORTS - 2, 4 * (NUM_PORTS - 2), due_young);
    $display("tb_order_window: due case on lane %0d at cycle %0d, older packet %0d, younger %0d",
             DUE_LANE, cycle, due_old, due_young);
    due_start = cycle;
    due_open = NEVER;
    due_base = n_due_pick;
    seen = 0;
    due_on = 1;
    while (cycle - due_start < DUE_CYCLES) begin
      tick(0);

      // The request now on the port is checked in this cycle
      if (due_open != NEVER && cycle == due_open + 1) begin
        seen = 1;
        if (!(req[DUE_LANE].valid && req[DUE_LANE].slot == SLOT_W'(pk[due_young].slot) &&
              req[DUE_LANE].gen == pk[due_young].gen)) begin
          fail($sformatf(
               "due case: request of cycle %0d valid %0d slot %0d, expected the younger packet in slot %0d",
               cycle,
               req[DUE_LANE].valid,
               req[DUE_LANE].slot,
               pk[due_young].slot
               ));
        end
      end
    end
    due_on = 0;
    $display(
        "tb_order_window: due case: older packet's output opened in cycle %0d, %0d choices by the due key",
        due_open, n_due_pick - due_base);
    if (!seen) begin
      fail("due case: the older packet's output never opened");
    end
    if (n_due_pick == due_base) begin
      fail("due case: no choice was made by the due key");
    end
    drain_all("the due case");
  endtask

  // Hold a lane whose output has no credit, and judge its packets bad one by one
  // Nothing else can empty the lane, so every packet must leave through its verdict, whether it
  // was waiting, shown or popped in the cycle before when the verdict came.
  task automatic run_held_verdicts();
    int ids[$];
    longint start;
    longint base[VK_KINDS];
    longint got[VK_KINDS];
    int left;
    int port;
    flow_phase(0);
    flushing = 1;
    port = NUM_PORTS - 1;
    stuck[port] = 1'b1;
    for (int i = 0; i < HELD_PACKETS; i++) begin
      int id;
      desc_t d;
      id = new_id();
      d = new_desc(HELD_LANE, id);
      d.adaptive = 1'b0;
      d.bad = 1'b0;
      d.seq = 1'b0;
      d.beats = BEATS_W'($urandom_range(2, 1));
      d.block = LID_W'(port * 4);
      d.cand = '0;
      d.cand[0].valid = 1'b1;
      d.cand[0].port = PORT_W'(port);
      d.cand[0].vl = VL_W'(HELD_LANE);
      add_packet(HELD_LANE, d, id);
      ids.push_back(id);
    end
    base = n_vrd_disc;
    held_turn = 0;
    held_full = 0;
    held_verdicts = 1;
    $display("tb_order_window: %0d packets without credit on lane %0d judged bad at cycle %0d",
             HELD_PACKETS, HELD_LANE, cycle);
    start = cycle;
    left  = HELD_PACKETS;
    while (left > 0 && cycle - start < HELD_BOUND) begin
      tick(0);
      left = 0;
      foreach (ids[i]) begin
        if (pk[ids[i]].state != ST_FREE) begin
          left++;
        end
      end
    end
    held_verdicts = 0;
    for (int k = 0; k < VK_KINDS; k++) begin
      got[k] = n_vrd_disc[k] - base[k];
    end
    $display(
        "tb_order_window: %0d of %0d held packets discarded in %0d cycles: %0d waiting, %0d shown, %0d popped in the cycle before",
        HELD_PACKETS - left, HELD_PACKETS, cycle - start, got[VK_WAITING], got[VK_SHOWN],
        got[VK_POPPED]);
    if (left > 0) begin
      fail($sformatf(
           "%0d of %0d packets judged bad on a held lane still there after %0d cycles",
           left,
           HELD_PACKETS,
           HELD_BOUND
           ));
    end
    if (got[VK_WAITING] == 0 || got[VK_SHOWN] == 0 || got[VK_POPPED] == 0) begin
      fail("held lane: a kind of verdict was never discarded");
    end
    drain_all("the held lane");
  endtask

  // Check that the generations restart once a port reset ends
  // The reset is dropped ahead of the clock edge, so that the outputs of the first cycle after it
  // can be read.
  task automatic check_restart();
    port_rst = 1'b0;
    #1;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_gen[l][s] != '0) begin
          fail("generation not restarted by the port reset");
        end
      end
    end
  endtask

  // Redraw the availability of some outputs for this cycle's choice
  // An output keeps its state for a few cycles, so that an urgent packet whose output closes
  // stays urgent while packets of other lanes turn urgent too.
  task automatic drive_reset_avail();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ($urandom_range(99) < reset_flip_pct) begin
        out_avail[p] = ($urandom_range(99) < reset_avail_pct);
      end
      if (drain[p]) begin
        out_avail[p] = 1'b0;
      end
    end
    out_avail[NUM_PORTS] = 1'b1;
  endtask

  // Queue one packet for a reset round, for an output without credit or a random one
  task automatic add_reset_packet(input int lane, input bit no_credit, input int port,
                                  input int block);
    int id;
    if (no_credit && lane != MGMT_LANE) begin
      add_stuck_packet(lane, port, block, id);
    end else begin
      id = new_id();
      add_packet(lane, new_desc(lane, id), id);
    end
  endtask

  // Fill two to four lanes with four packets each, at least three of them without credit
  task automatic fill_reset_lanes(ref int lanes[$]);
    int count;
    lanes.delete();
    count = $urandom_range(4, 2);
    while (lanes.size() < count) begin
      int l;
      bit taken;
      l = $urandom_range(NUM_LANES - 1);
      taken = 0;
      foreach (lanes[i]) begin
        taken |= (lanes[i] == l);
      end
      if (!taken) begin
        lanes.push_back(l);
      end
    end
    // Queue one flow of three packets and a fourth, as in the urgent case, or four spread packets
    foreach (lanes[i]) begin
      bit one_flow;
      int port;
      int block;
      one_flow = ($urandom_range(1) == 1);
      port = $urandom_range(NUM_PORTS - 1, RESET_STUCK_FROM);
      block = 4 * $urandom_range(blocks - 1);
      for (int k = 0; k < SLOTS; k++) begin
        if (!one_flow || k == SLOTS - 1) begin
          port = $urandom_range(NUM_PORTS - 1, RESET_STUCK_FROM);
          block = 4 * $urandom_range(blocks - 1);
        end
        add_reset_packet(lanes[i], k < SLOTS - 1 || one_flow, port, block);
      end
    end
  endtask

  function automatic string kind_name(input int kind);
    case (kind)
      RK_TURN: return "slot turning urgent";
      RK_NEAR: return "count at PASS_LIMIT - 1";
      RK_DUE: return "outcome due";
      RK_DISCARD: return "discards waiting";
      RK_PASSED: return "counts";
      default: return "two urgent slots";
    endcase
  endfunction

  // Find the condition a round resets on, from the model after the previous cycle
  function automatic bit reset_trigger(input int kind);
    int doomed;
    int lanes_passed;
    int urgent;
    bit due;
    doomed = 0;
    lanes_passed = 0;
    urgent = 0;
    due = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      bit passed;
      passed = 0;
      foreach (win[l][i]) begin
        int id;
        id = win[l][i];
        if (pk[id].state != ST_WINDOW) begin
          continue;
        end
        if (kind == RK_TURN && pk[id].urgent_at == cycle) begin
          return 1;
        end
        if (kind == RK_NEAR && pk[id].urgent_at == NEVER && pk[id].passed == PASS_LIMIT - 1 &&
            !pending(id, cycle)) begin
          return 1;
        end
        if (reason_at(id, cycle - 1) != DISC_NONE && cycle - 1 - pk[id].last_shown > RESOLVE_LAT)
        begin
          doomed++;
        end
        due |= (cycle - pk[id].last_shown == RESOLVE_LAT);
        passed |= (pk[id].passed > 0);
        urgent += (pk[id].urgent_at != NEVER && pk[id].urgent_at <= cycle);
      end
      lanes_passed += passed;
    end
    case (kind)
      RK_DUE: return due && lanes_passed > 0;
      RK_DISCARD: return doomed >= 2;
      RK_PASSED: return lanes_passed >= 2 && $urandom_range(9) == 0;
      RK_URGENT: return urgent >= 2;
      default: return 0;
    endcase
  endfunction

  // Note the model's state as a port reset comes, and what each slot holds for its next refill
  task automatic note_reset(input int round, input int kind, input int length, input bit fired);
    int lanes_passed;
    int lanes_urgent;
    int slots_passed;
    int slots_urgent;
    int due;
    int doomed;
    bit turn;
    lanes_passed = 0;
    lanes_urgent = 0;
    slots_passed = 0;
    slots_urgent = 0;
    due = 0;
    doomed = 0;
    turn = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      bit passed;
      bit urgent;
      passed = 0;
      urgent = 0;
      for (int s = 0; s < SLOTS; s++) begin
        int id;
        id = slot_pkt[l][s];
        slot_carry[l][s] = 0;
        if (id < 0 || pk[id].state != ST_WINDOW) begin
          continue;
        end
        if (pk[id].urgent_at != NEVER && pk[id].urgent_at <= cycle) begin
          slot_carry[l][s] = 2;
          urgent = 1;
          slots_urgent++;
        end else if (pk[id].passed > 0) begin
          slot_carry[l][s] = 1;
          passed = 1;
          slots_passed++;
        end
        turn |= (pk[id].urgent_at == cycle);
        due += (cycle - pk[id].last_shown == RESOLVE_LAT);
        if (reason_at(id, cycle - 1) != DISC_NONE && cycle - 1 - pk[id].last_shown > RESOLVE_LAT)
        begin
          doomed++;
        end
      end
      lanes_passed += passed || urgent;
      lanes_urgent += urgent;
    end
    n_rr_resets++;
    n_rr_short += (length == 1);
    n_rr_kind[kind] += fired;
    n_rr_missed += !fired;
    n_rr_lanes_passed += lanes_passed;
    n_rr_lanes_urgent += lanes_urgent;
    n_rr_urgent_resets += (lanes_urgent > 0);
    n_rr_turn += turn;
    n_rr_due += (due > 0);
    n_rr_disc_wait += (doomed >= 2);
    $display(
        "tb_order_window: reset round %0d at cycle %0d, %0d cycles, on %s%s: %0d lanes with passes (%0d slots), %0d with urgency (%0d slots), %0d outcomes due, %0d discards waiting",
        round, cycle, length, kind_name(kind), fired ? "" : " (not met)", lanes_passed,
        slots_passed, lanes_urgent, slots_urgent, due, doomed);
  endtask

  // Apply port resets to lanes that hold passed-over and urgent packets, and refill at once
  // Each round fills some lanes with packets without credit under sparse availability, waits for
  // its trigger (a slot turning urgent, a count about to reach PASS_LIMIT, an outcome due, a burst
  // of discards, plain counts, or two urgent slots), resets the port for one to three cycles and
  // queues the next lanes' packets, so that the window pops in the first cycle after the reset.
  // Every request after it is checked against the model, which starts each refilled packet with
  // no passes and not urgent.
  task automatic run_reset_rounds();
    int lanes[$];
    flow_phase(0);
    flushing = 1;
    pool.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pool.push_back(p);
    end
    for (int p = RESET_STUCK_FROM; p < NUM_PORTS; p++) begin
      stuck[p] = 1'b1;
    end
    blocks = 4;
    short_pct = 100;
    adaptive_pct = 30;
    bad_pct = 3;
    verdict_pct = 1;
    commit_pct = 60;
    reset_avail_pct = 60;
    reset_flip_pct = 100;
    last_reset_at = NEVER;
    fill_tag = NEVER;
    rr_most_passed = 0;
    reset_rounds_on = 1;
    $display("tb_order_window: %0d port reset rounds at cycle %0d", RESET_ROUNDS, cycle);
    fill_reset_lanes(lanes);

    for (int round = 0; round < RESET_ROUNDS; round++) begin
      int kind;
      int length;
      int warm;
      longint start;
      bit fired;
      kind = round % RK_KINDS;
      length = ($urandom_range(1) == 0) ? 1 : $urandom_range(3, 2);
      warm = $urandom_range(40, 12);
      reset_avail_pct = $urandom_range(85, 25);
      reset_flip_pct = $urandom_range(50, 10);
      start = cycle;
      fired = 0;

      // Build passes and urgency, then wait for the trigger
      while (1) begin
        foreach (lanes[i]) begin
          if (queue[lanes[i]].size() == 0) begin
            add_reset_packet(lanes[i], $urandom_range(1) == 1,
                             $urandom_range(NUM_PORTS - 1, RESET_STUCK_FROM),
                             4 * $urandom_range(blocks - 1));
          end
        end
        if (kind == RK_DISCARD && cycle - start == warm) begin
          for (int p = RESET_STUCK_FROM; p < NUM_PORTS; p++) begin
            drain[p] = 1'b1;
          end
        end
        if (cycle - start >= warm) begin
          fired = reset_trigger(kind);
        end
        if (fired || cycle - start >= RESET_WAIT) begin
          break;
        end
        tick(0);
      end

      // Reset, then queue packets at once
      note_reset(round, kind, length, fired);
      last_reset_at = cycle;
      repeat (length) tick(1);
      drain = '0;
      check_restart();
      fill_tag = last_reset_at;
      fill_reset_lanes(lanes);
    end

    // Check the traffic after the last reset
    repeat (RESET_TAIL) tick(0);
    fill_tag = NEVER;
    $display(
        "tb_order_window: reset rounds: %0d resets (%0d of one cycle, %0d triggers not met), triggers met: %0d turning urgent, %0d reaching the limit, %0d due, %0d discards, %0d counts, %0d two urgent",
        n_rr_resets, n_rr_short, n_rr_missed, n_rr_kind[RK_TURN], n_rr_kind[RK_NEAR],
        n_rr_kind[RK_DUE], n_rr_kind[RK_DISCARD], n_rr_kind[RK_PASSED], n_rr_kind[RK_URGENT]);
    $display(
        "tb_order_window: reset rounds: resets hit %0d lanes with passes and %0d with urgency (%0d resets), %0d in the cycle a slot turned urgent, %0d with an outcome due, %0d with discards waiting",
        n_rr_lanes_passed, n_rr_lanes_urgent, n_rr_urgent_resets, n_rr_turn, n_rr_due,
        n_rr_disc_wait);
    $display(
        "tb_order_window: reset rounds: %0d refills in the first cycle after a reset, %0d into slots that held passes and %0d into slots that held urgency, %0d of them passed over",
        n_rr_first_refill, n_rr_carry_passes, n_rr_carry_urgent, n_rr_carry_passed_over);
    $display(
        "tb_order_window: reset rounds: packets queued after a reset: %0d requests, %0d turned urgent, %0d chosen by urgency, %0d commits, %0d discards, at most %0d passes seen at the port, bound %0d",
        n_rr_fill_req, n_rr_fill_urgent, n_rr_fill_urgent_pick, n_rr_fill_commit, n_rr_fill_disc,
        rr_most_passed, PASS_BOUND);

    // Require every kind of reset and of traffic after it
    for (int k = 0; k < RK_KINDS; k++) begin
      if (n_rr_kind[k] == 0) begin
        fail($sformatf("reset rounds: no reset on %s", kind_name(k)));
      end
    end
    if (n_rr_short == 0 || n_rr_urgent_resets == 0 || n_rr_turn == 0 || n_rr_due == 0 ||
        n_rr_disc_wait == 0 || n_rr_first_refill == 0 || n_rr_carry_passes == 0 ||
        n_rr_carry_urgent == 0 || n_rr_carry_passed_over == 0 || n_rr_fill_urgent == 0 ||
        n_rr_fill_urgent_pick == 0 || n_rr_fill_commit == 0 || n_rr_fill_disc == 0) begin
      fail("reset rounds: a kind of reset or of traffic after it was never seen");
    end
    reset_rounds_on = 0;
    drain_all("the reset rounds");
  endtask

  // Run the flows, the phases, the resets and the final flush
  initial begin
    int phase;
    bit reset_now;
    longint reset_at[$];
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_%s: seed %0d, %0d ports, adaptive %0d", NAME, seed, NUM_PORTS, ADAPTIVE_EN);

    cycle = 0;
    errors = 0;
    live_ids = 0;
    next_serial = 0;
    stuck = '{default: 0};
    rst_n = 1'b0;
    port_rst = 1'b0;
    cfg = '0;
    time_now = TIME_W'(TIME_START);
    slow_valid = 1'b0;
    slow_head = '0;
    slow_left = 0;
    q_valid = '0;
    q_desc = '0;
    commit = '0;
    out_avail = '1;
    drain = '0;
    flushing = 0;
    flow_beats = 0;
    tick_count = 0;
    stepping = 0;
    reset_req = 0;
    verdict_pct = 0;
    flicker_pct = 0;
    held_verdicts = 0;
    held_turn = 0;
    held_full = 0;
    judged_free = -1;
    starving = 0;
    starve_young = 0;
    most_passed_seen = 0;
    n_urgent_pick = 0;
    n_order_pick = 0;
    n_due_pick = 0;
    sparse_on = 0;
    sparse_step = -1;
    due_on = 0;
    due_open = NEVER;
    reset_rounds_on = 0;
    reset_avail_pct = 0;
    reset_flip_pct = 0;
    fill_tag = NEVER;
    last_reset_at = NEVER;
    step_prev_reset = 0;
    rr_most_passed = 0;
    n_rr_resets = 0;
    n_rr_short = 0;
    n_rr_kind = '{default: 0};
    n_rr_missed = 0;
    n_rr_lanes_passed = 0;
    n_rr_lanes_urgent = 0;
    n_rr_urgent_resets = 0;
    n_rr_turn = 0;
    n_rr_due = 0;
    n_rr_disc_wait = 0;
    n_rr_first_refill = 0;
    n_rr_carry_passes = 0;
    n_rr_carry_urgent = 0;
    n_rr_carry_passed_over = 0;
    n_rr_fill_urgent = 0;
    n_rr_fill_urgent_pick = 0;
    n_rr_fill_commit = 0;
    n_rr_fill_disc = 0;
    n_rr_fill_req = 0;
    bad_valid = 1'b0;
    bad_seq = 1'b0;
    bad_head = '0;
    for (int i = 0; i < IDS; i++) begin
      pk[i].state = ST_FREE;
      pk[i].reset_fill = NEVER;
      pk[i].carried = 0;
      pk[i].carry_passed = 0;
    end
    slot_carry = '{default: 0};
    for (int l = 0; l < NUM_LANES; l++) begin
      pending_fill[l] = -1;
    end
    for (int h = 0; h < HIST; h++) begin
      time_hist[h]  = time_now;
      drain_hist[h] = '0;
      avail_hist[h] = '1;
      hoq_hist[h]   = '0;
      life_hist[h]  = '0;
    end
    drop_all();
    new_phase(0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_gen[l][s] != '0 || slot_live[l][s]) begin
          fail("window not empty after reset");
        end
      end
    end
    @(posedge clk);
    #2;
    stepping = 1;

    // Single flows, which an allocator that takes every request commits back to back
    run_flow(1);
    run_flow(2);
    run_stuck_head(1, 1);
    run_stuck_head(1, 0);
    run_stuck_head(2, 1);
    run_urgent();
    run_held_verdicts();
    run_starve();
    run_sparse();
    run_due();
    run_reset_rounds();
    new_phase(0);

    // Port resets at fixed points in the run
    order_directed = n_order_pick;
    reset_at = '{CYCLES / 5, CYCLES / 2, (4 * CYCLES) / 5};

    phase = 0;
    for (int c = 0; c < CYCLES; c++) begin
      if (c % 1500 == 1499) begin
        phase++;
        new_phase(phase);
      end
      reset_now = 0;
      foreach (reset_at[i]) begin
        if (c >= reset_at[i] && c < reset_at[i] + 3 + i * 3) begin
          reset_now = 1;
        end
      end
      if (c % 5000 == 0) begin
        $display(
            "tb_order_window: cycle %0d, %0d packets, %0d commits (%0d dependent), %0d discards",
            c, n_gen, n_commit, n_dep_commit,
            n_disc[DISC_BAD_PKT] + n_disc[DISC_SEQ] + n_disc[DISC_HOQ] + n_disc[DISC_LIFETIME] + n_disc[DISC_STRANDED]);
      end
      // Check the generations right after each port reset
      if (!reset_now && port_rst) begin
        check_restart();
      end
      tick(reset_now);
    end

    // Flush: everything available, commit every request that can commit
    drain_all("the flush");

    $display("tb_order_window: %0d packets, %0d popped, %0d commits, %0d of them dependent", n_gen,
             n_pop, n_commit, n_dep_commit);
    $display(
        "tb_order_window: %0d requests, %0d dependent, %0d on a pending dependent, %0d on a failed predecessor",
        n_req, n_dep_req, n_chain_deep, n_pred_fail);
    $display(
        "tb_order_window: %0d pending packets kept out of chains as broken, %0d waits for a predecessor's beats",
        n_broken, n_paced);
    $display(
        "tb_order_window: %0d requests masked as slow, %0d commits of packets marked slow after their request",
        n_slow_masked, n_slow_commit);
    $display(
        "tb_order_window: discards bad %0d, sequence %0d, hoq %0d, lifetime %0d, stranded %0d, reset drops %0d",
        n_disc[DISC_BAD_PKT], n_disc[DISC_SEQ], n_disc[DISC_HOQ], n_disc[DISC_LIFETIME],
        n_disc[DISC_STRANDED], n_reset_drop);
    $display("tb_order_window: %0d adaptive commits, %0d adaptive passes of an older same block",
             n_adaptive_commit, n_blocked);
    $display(
        "tb_order_window: %0d requests failed for an output without credit, %0d cycles a packet that can bid was passed over, %0d choices made by urgency, %0d by the order of urgency (%0d in random phases), %0d by the due key, at most %0d passes in a row seen at the port",
        n_stuck_fail, n_passed, n_urgent_pick, n_order_pick, n_order_pick - order_directed, n_due_pick,
        most_passed_seen);
    $display(
        "tb_order_window: bad verdicts sent (discarded): popped the cycle before %0d (%0d), waiting %0d (%0d), shown %0d (%0d, %0d committed), removed from a lane queue %0d, no packet %0d",
        n_vrd[VK_POPPED], n_vrd_disc[VK_POPPED], n_vrd[VK_WAITING], n_vrd_disc[VK_WAITING],
        n_vrd[VK_SHOWN], n_vrd_disc[VK_SHOWN], n_vrd_commit, n_vrd[VK_QUEUED], n_vrd[VK_NONE]);
    $display("tb_order_window: %0d bad slots discarded ahead of slots with other reasons",
             n_bad_ahead);

    // Require that every path was taken
    if (n_commit == 0 || n_dep_commit == 0 || n_chain_deep == 0 || n_pred_fail == 0 ||
        n_paced == 0 || n_slow_masked == 0 || n_disc[DISC_BAD_PKT] == 0 || n_disc[DISC_SEQ] == 0 ||
        n_disc[DISC_HOQ] == 0 || n_disc[DISC_LIFETIME] == 0 || n_disc[DISC_STRANDED] == 0 ||
        n_reset_drop == 0 || n_stuck_fail == 0 || n_passed == 0 || n_urgent_pick == 0 || n_order_pick == 0 || n_due_pick == 0 || n_vrd_disc[VK_POPPED] == 0 ||
        n_vrd_disc[VK_WAITING] == 0 || n_vrd_disc[VK_SHOWN] == 0 || n_vrd_commit == 0 ||
        n_vrd[VK_QUEUED] == 0 || n_vrd[VK_NONE] == 0 || n_bad_ahead == 0 ||
        (ADAPTIVE_EN && (n_adaptive_commit == 0 || n_blocked == 0))) begin
      fail("a path was never taken");
    end
    if (errors != 0) begin
      $fatal(1, "tb_order_window: %0d errors", errors);
    end
    $display("TEST %s PASSED", NAME);
    $finish;
  end

endmodule
