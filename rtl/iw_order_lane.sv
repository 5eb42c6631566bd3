// Ordering window slots of one lane
module iw_order_lane
  import iw_pkg::*;
#(
    parameter int NUM_PORTS   = 32,
    parameter bit ADAPTIVE_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    // Port and lane of this instance, for the checks
    input logic [PORT_W-1:0] i_port,
    input logic [LANE_W-1:0] i_lane,

    // Limits and state
    input logic [   TIME_W-1:0] i_hoq_limit,
    input logic [   TIME_W-1:0] i_lifetime,
    input logic [   TIME_W-1:0] i_time,
    input logic [NUM_PORTS-1:0] i_drain,
    input logic [  NUM_PORTS:0] i_out_avail,

    // Slow packet of the buffer
    input logic              i_slow_valid,
    input logic [CELL_W-1:0] i_slow_head,

    // Bad verdict of the buffer
    input logic              i_bad_valid,
    input logic              i_bad_seq,
    input logic [CELL_W-1:0] i_bad_head,

    // Refill
    output logic  o_has_free,
    input  logic  i_fill,
    input  desc_t i_fill_desc,

    // Commit
    input logic              i_commit,
    input logic [SLOT_W-1:0] i_commit_slot,
    input logic [CAND_W-1:0] i_commit_cand,

    // Request
    output req_t o_req,

    // Slot state for the commit check
    output logic [SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    output logic [SLOTS-1:0]            o_slot_live,

    // Discard
    output logic  [SLOTS-1:0]             o_disc_req,
    output logic  [SLOTS-1:0]             o_disc_bad,
    output disc_e [SLOTS-1:0]             o_disc_reason,
    output logic  [SLOTS-1:0][CELL_W-1:0] o_slot_head,
    input  logic  [SLOTS-1:0]             i_disc
);

  localparam int PORT_SLOTS = 2 ** PORT_W;
  localparam int CAND_BITS = $bits(cand_t) * NUM_CAND;
  localparam int SUM_W = TIME_W + 2;
  localparam int PASS_W = $clog2(PASS_LIMIT + 1);

  // Slot contents
  logic  [        SLOTS-1:0]                    live_r;
  logic  [        SLOTS-1:0]                    live_nxt;
  logic  [        SLOTS-1:0][        GEN_W-1:0] gen_r;
  cand_t [     NUM_CAND-1:0]                    cand_r           [SLOTS];
  logic  [        SLOTS-1:0]                    adaptive_r;
  logic  [        SLOTS-1:0][        LID_W-1:0] block_r;
  logic  [        SLOTS-1:0][       CELL_W-1:0] head_r;
  logic  [        SLOTS-1:0][      BEATS_W-1:0] beats_r;
  logic  [        SLOTS-1:0][PKT_CREDITS_W-1:0] credits_r;
  logic  [       TIME_W-1:0]                    arrival_r        [SLOTS];
  logic  [       TIME_W-1:0]                    head_time_r      [SLOTS];
  logic  [       TIME_W-1:0]                    head_time_nxt    [SLOTS];

  // Order among the slots, row j naming the slots older than j and those of its block
  logic  [        SLOTS-1:0][        SLOTS-1:0] older_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] older_nxt;
  logic  [        SLOTS-1:0][        SLOTS-1:0] same_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] same_nxt;
  logic  [        SLOTS-1:0]                    is_head;
  logic  [        SLOTS-1:0]                    keep;
  logic  [        SLOTS-1:0]                    head_keep;
  logic  [        SLOTS-1:0]                    restamp;

  // Passes and urgency, row j of the order naming the urgent slots ahead of j
  logic  [        SLOTS-1:0][       PASS_W-1:0] passes_r;
  logic  [        SLOTS-1:0][       PASS_W-1:0] passes_nxt;
  logic  [        SLOTS-1:0]                    passed_over;
  logic  [        SLOTS-1:0]                    urgent_r;
  logic  [        SLOTS-1:0]                    urgent_nxt;
  logic  [        SLOTS-1:0]                    urgent_kept;
  logic  [        SLOTS-1:0]                    urgent_new;
  logic  [        SLOTS-1:0][        SLOTS-1:0] urgent_order_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] urgent_order_nxt;

  // Priority among the slots, row j naming the slots that go ahead of j
  logic  [        SLOTS-1:0][        SLOTS-1:0] prio_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] prio_nxt;

  // Refill target
  desc_t                                        fill_desc;
  cand_t [     NUM_CAND-1:0]                    fill_cand;
  logic  [        LID_W-1:0]                    fill_block;
  logic  [       TIME_W-1:0]                    fill_arrival;
  logic  [        SLOTS-1:0]                    free_now;
  logic  [        SLOTS-1:0]                    fill_at;
  logic  [        SLOTS-1:0]                    fill_same;

  // Discard state
  logic  [        SLOTS-1:0]                    bad_r;
  logic  [        SLOTS-1:0]                    seq_r;
  logic  [        SLOTS-1:0]                    bad_hit;
  logic  [        SLOTS-1:0]                    stranded_r;
  logic  [        SLOTS-1:0]                    stranded_nxt;
  logic  [        SLOTS-1:0]                    expired_r;
  logic  [        SLOTS-1:0]                    expired_nxt;
  logic  [        SLOTS-1:0]                    hoq_r;
  logic  [        SLOTS-1:0]                    hoq_nxt;
  logic  [        SLOTS-1:0]                    doomed;
  logic                                         fill_stranded;
  logic                                         fill_expired;
  logic  [        SLOTS-1:0]                    slot_stranded;
  logic  [        SLOTS-1:0]                    slot_expired;

  // Presentations in this cycle, the cycle before, and the one whose outcome is known now
  logic  [        SLOTS-1:0]                    shown_r;
  logic  [        SLOTS-1:0]                    shown_prev_r;
  logic  [        SLOTS-1:0]                    resolve_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] pred_r;
  logic  [        SLOTS-1:0][        SLOTS-1:0] pred_nxt;
  logic  [        SLOTS-1:0]                    broken_r;
  logic  [        SLOTS-1:0]                    broken_now;
  logic  [        SLOTS-1:0]                    broken_nxt;
  logic  [        SLOTS-1:0]                    pending;
  logic  [        SLOTS-1:0]                    failed;

  // Request choice
  logic  [   PORT_SLOTS-1:0]                    avail_port;
  logic  [        SLOTS-1:0][     NUM_CAND-1:0] avail;
  logic  [        SLOTS-1:0]                    slow;
  logic  [        SLOTS-1:0]                    remain;
  logic  [        SLOTS-1:0][        SLOTS-1:0] ahead;
  logic  [        SLOTS-1:0]                    link;
  logic  [        SLOTS-1:0]                    one_beat;
  logic  [        SLOTS-1:0]                    two_beats;
  logic                                         pace_last;
  logic                                         pace_prev;
  logic  [        SLOTS-1:0]                    behind_last;
  logic                                         pick_dep;
  logic                                         pick_last;
  logic  [        SLOTS-1:0]                    normal_ok;
  logic  [        SLOTS-1:0]                    dep_ok;
  logic  [        SLOTS-1:0]                    offer_ok;
  logic  [        SLOTS-1:0]                    pick;
  logic  [        SLOTS-1:0]                    pick_pred;
  cand_t [     NUM_CAND-1:0]                    avail_cand       [SLOTS];
  logic  [        GEN_W-1:0]                    pick_gen;
  cand_t [     NUM_CAND-1:0]                    pick_cand;
  logic                                         pick_adaptive;
  logic  [       CELL_W-1:0]                    pick_head;
  logic  [      BEATS_W-1:0]                    pick_beats;
  logic  [PKT_CREDITS_W-1:0]                    pick_credits;
  req_t                                         req_r;
  req_t                                         req_nxt;

  // Commit and discard targets
  logic  [        SLOTS-1:0]                    commit_at;
  logic  [        SLOTS-1:0]                    disc_at;

  // Age of a time stamp in ticks
  function automatic logic [TIME_W-1:0] age(input logic [TIME_W-1:0] now,
                                            input logic [TIME_W-1:0] stamp);
    return now - stamp;
  endfunction

  // Carry into one bit of a sum from its generate and propagate bits, as a prefix tree
  function automatic logic carry_into(input logic [SUM_W-1:0] gen, input logic [SUM_W-1:0] prop,
                                      input logic carry_in, input int position);
    logic [SUM_W-1:0] g;
    logic [SUM_W-1:0] p;
    g = gen;
    p = prop;
    for (int d = 1; d < SUM_W; d = d * 2) begin
      for (int i = SUM_W - 1; i >= d; i--) begin
        g[i] = g[i] | (p[i] & g[i-d]);
        p[i] = p[i] & p[i-d];
      end
    end
    return g[position-1] | (p[position-1] & carry_in);
  endfunction

  // Check age(now, stamp) >= limit with a short path from the stamp
  // The refill's arrival stamp comes late from the buffer, and synthesis built the difference and
  // compare as one ripple chain. Here now - stamp - limit is formed in carry-save form, and the
  // carries of that sum and of the wrap test now < stamp come from prefix trees.
  function automatic logic aged_out(input logic [TIME_W-1:0] now, input logic [TIME_W-1:0] stamp,
                                    input logic [TIME_W-1:0] age_limit);
    logic [SUM_W-1:0] a;
    logic [SUM_W-1:0] b;
    logic [SUM_W-1:0] c;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] shifted;
    logic [      1:0] sum_carry;
    logic [      1:0] top;
    logic             wrapped;
    a = {2'b00, now};
    b = {2'b11, ~stamp};
    c = {2'b11, ~age_limit};
    sum = a ^ b ^ c;
    shifted = {
      (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) | (b[SUM_W-2:0] & c[SUM_W-2:0]),
      1'b1
    };
    sum_carry[1] = carry_into(sum & shifted, sum ^ shifted, 1'b1, SUM_W - 1);
    sum_carry[0] = carry_into(sum & shifted, sum ^ shifted, 1'b1, SUM_W - 2);
    top = (sum[SUM_W-1:SUM_W-2] ^ shifted[SUM_W-1:SUM_W-2]) ^ sum_carry;
    wrapped = !carry_into({2'b00, now & ~stamp}, {2'b00, now ^ ~stamp}, 1'b1, TIME_W);
    return wrapped ? (top != 2'b10) : !top[1];
  endfunction

  // Number of the set bit of a one-hot slot vector
  function automatic logic [SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] result;
    result = '0;
    for (int i = 0; i < SLOTS; i++) begin
      result = result | (SLOT_W'(i) & {SLOT_W{onehot[i]}});
    end
    return result;
  endfunction

  // Check that every candidate output drains
  // The local port never drains, and a descriptor without candidates counts as stranded.
  function automatic logic all_drained(input cand_t [NUM_CAND-1:0] cands,
                                       input logic [NUM_PORTS-1:0] drain);
    logic [PORT_SLOTS-1:0] drain_port;
    logic result;
    drain_port = PORT_SLOTS'(drain);
    result = 1'b1;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cands[k].valid && !drain_port[cands[k].port]) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // Keep one candidate when adaptive routing is left out
  always_comb begin
    fill_desc = i_fill_desc;
    if (!ADAPTIVE_EN) begin
      fill_desc.adaptive = 1'b0;
      for (int k = 1; k < NUM_CAND; k++) begin
        fill_desc.cand[k].valid = 1'b0;
      end
    end
  end

  assign fill_cand    = fill_desc.cand;
  assign fill_block   = fill_desc.block;
  assign fill_arrival = fill_desc.arrival;

  // Decode commit, discard, the slow mark and the bad verdict
  // The buffer hides a bad descriptor from the window, but one popped in the cycle of its verdict
  // reaches a slot unmarked, so the verdict is matched against every slot's head cell.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      commit_at[j] = i_commit && (i_commit_slot == SLOT_W'(j));
      disc_at[j]   = i_disc[j];
      slow[j]      = i_slow_valid && (head_r[j] == i_slow_head);
      bad_hit[j]   = i_bad_valid && (head_r[j] == i_bad_head);
    end
  end

  // Count a slot committed now as gone
  // The window adds this lane's commit to the room itself, so the free flag leaves it out and
  // the commit reaches the refill arbiter late.
  assign remain     = live_r & ~commit_at;
  assign free_now   = ~remain;
  assign o_has_free = (live_r != '1);

  // Fill the lowest free slot, which can be the one committed now
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      fill_at[j] = i_fill && free_now[j] && ((free_now & ((SLOTS'(1) << j) - SLOTS'(1))) == '0);
    end
  end

  // Find the head, now and after this cycle
  // A refill is younger than every kept slot, so the head among the kept slots does not wait
  // for the refill decision.
  always_comb begin
    keep = remain & ~disc_at;
    for (int j = 0; j < SLOTS; j++) begin
      is_head[j]   = live_r[j] && ((live_r & older_r[j]) == '0);
      head_keep[j] = keep[j] && ((keep & older_r[j]) == '0);
      live_nxt[j]  = keep[j] || fill_at[j];
    end
  end

  // Order the refilled slot after every other slot
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      fill_same[i] = (block_r[i] == fill_block);
    end
    for (int j = 0; j < SLOTS; j++) begin
      older_nxt[j] = fill_at[j] ? ~(SLOTS'(1) << j) : (older_r[j] & ~fill_at);
      same_nxt[j] = fill_at[j] ? (fill_same & ~(SLOTS'(1) << j)) :
          ((same_r[j] & ~fill_at) | (fill_at & {SLOTS{fill_same[j]}}));
    end
  end

  // Stamp the time a packet becomes head
  // Every free slot is stamped, refilled or not, which keeps the refill choice off the stamp
  // enables. The stamp of an empty slot is never read, and a refill always sets it.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      restamp[j]       = free_now[j] || (head_keep[j] && !is_head[j]);
      head_time_nxt[j] = restamp[j] ? i_time : head_time_r[j];
    end
  end

  // Flag discards for the contents of the next cycle
  // The refill's descriptor is judged beside the slots and chosen after the refill decision,
  // which keeps the lane queue and the refill arbiter off the age compares. A slot refilled in
  // the cycle of its commit was head with its old packet, so the refill keeps the old stamp out
  // of the head-of-queue check.
  always_comb begin
    fill_stranded = all_drained(fill_cand, i_drain);
    fill_expired  = aged_out(i_time, fill_arrival, i_lifetime);
    for (int j = 0; j < SLOTS; j++) begin
      slot_stranded[j] = all_drained(cand_r[j], i_drain);
      slot_expired[j] = (age(i_time, arrival_r[j]) >= i_lifetime);
      stranded_nxt[j] = (keep[j] && slot_stranded[j]) || (fill_at[j] && fill_stranded);
      expired_nxt[j] = (i_lifetime != '0) &&
          ((keep[j] && slot_expired[j]) || (fill_at[j] && fill_expired));
      hoq_nxt[j] = head_keep[j] && is_head[j] && (i_hoq_limit != '0) &&
          (age(i_time, head_time_r[j]) >= i_hoq_limit);
    end
  end

  // Rank the discard reasons
  // A slot is kept while it is shown or its outcome is due, so a commit never meets a discard.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      o_disc_reason[j] = DISC_NONE;
      if (bad_r[j]) begin
        o_disc_reason[j] = seq_r[j] ? DISC_SEQ : DISC_BAD_PKT;
      end else if (stranded_r[j]) begin
        o_disc_reason[j] = DISC_STRANDED;
      end else if (expired_r[j]) begin
        o_disc_reason[j] = DISC_LIFETIME;
      end else if (hoq_r[j]) begin
        o_disc_reason[j] = DISC_HOQ;
      end
      doomed[j]      = live_r[j] && (bad_r[j] || stranded_r[j] || expired_r[j] || hoq_r[j]);
      o_disc_req[j]  = doomed[j] && !pending[j] && !resolve_r[j];
      o_disc_bad[j]  = o_disc_req[j] && bad_r[j];
      o_slot_head[j] = head_r[j];
    end
  end

  // Track presentations and broken chains
  // A dependent whose predecessor failed can only fail too, so it stops being a link.
  assign pending = shown_r | shown_prev_r;
  assign failed  = resolve_r & ~commit_at;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      broken_now[j] = broken_r[j] || ((pred_r[j] & failed) != '0);
    end
    for (int j = 0; j < SLOTS; j++) begin
      broken_nxt[j] = shown_r[j] && (broken_now[j] || ((pred_r[j] & broken_now) != '0));
    end
  end

  // Mark the candidates whose output is available
  always_comb begin
    avail_port = PORT_SLOTS'(i_out_avail);
    for (int j = 0; j < SLOTS; j++) begin
      avail_cand[j] = cand_r[j];
      for (int k = 0; k < NUM_CAND; k++) begin
        avail[j][k] = cand_r[j][k].valid && avail_port[cand_r[j][k].port];
        avail_cand[j][k].valid = avail[j][k];
      end
    end
  end

  // Apply the order rule, normal or behind a chain of pending packets
  // The packets of an unbroken chain were shown in lane order, so the youngest of them is the one
  // shown last. An adaptive packet links a chain only as the oldest of its block, because it bids
  // on its own.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      ahead[j]     = remain & older_r[j] & same_r[j];
      one_beat[j]  = (beats_r[j] <= BEATS_W'(1));
      two_beats[j] = (beats_r[j] <= BEATS_W'(2));
      link[j]      = pending[j] && !broken_r[j] && (!adaptive_r[j] || (ahead[j] == '0));
    end
    pace_last = ((shown_r & one_beat) != '0);
    pace_prev = ((shown_prev_r & two_beats) != '0);
    for (int j = 0; j < SLOTS; j++) begin
      behind_last[j] = ((ahead[j] & shown_r) != '0);
      normal_ok[j] = adaptive_r[j] || (ahead[j] == '0);
      dep_ok[j] = !normal_ok[j] && ((ahead[j] & ~link) == '0) &&
          (behind_last[j] ? pace_last : pace_prev);
      offer_ok[j] = remain[j] && !pending[j] && !doomed[j] && !bad_hit[j] && !slow[j] &&
          (avail[j] != '0) && (normal_ok[j] || dep_ok[j]);
    end
  end

  // Pick the first packet in priority order that can bid
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      pick[j] = offer_ok[j] && ((offer_ok & prio_r[j]) == '0);
    end
    pick_dep  = ((pick & ~normal_ok) != '0);
    pick_last = ((pick & behind_last) != '0);
    pick_pred = pick_dep ? (pick_last ? shown_r : shown_prev_r) : '0;
    for (int j = 0; j < SLOTS; j++) begin
      pred_nxt[j] = pick[j] ? pick_pred : pred_r[j];
    end
  end

  // Count passes and flag a slot urgent at the limit
  // The count clears in an empty slot instead of at the refill, which keeps the late commit off
  // it. A committed slot already has a count of zero, because a chosen slot cannot bid while it
  // is pending.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      passed_over[j] = offer_ok[j] && !pick[j];
      if (!live_r[j] || pick[j]) begin
        passes_nxt[j] = '0;
      end else if (passed_over[j] && !urgent_r[j]) begin
        passes_nxt[j] = passes_r[j] + PASS_W'(1);
      end else begin
        passes_nxt[j] = passes_r[j];
      end
      urgent_nxt[j] = live_r[j] && !pick[j] &&
          (urgent_r[j] || (passed_over[j] && (passes_r[j] == PASS_W'(PASS_LIMIT - 1))));
    end
  end

  // Queue a newly urgent slot behind the urgent slots it finds
  // Slots that turn urgent together go by age. None of them is the refill, so their order needs
  // only older_r and not the late refill choice.
  always_comb begin
    urgent_kept = urgent_r & urgent_nxt;
    urgent_new  = ~urgent_r & urgent_nxt;
    for (int j = 0; j < SLOTS; j++) begin
      if (!urgent_nxt[j]) begin
        urgent_order_nxt[j] = '0;
      end else if (urgent_r[j]) begin
        urgent_order_nxt[j] = urgent_order_r[j] & urgent_nxt;
      end else begin
        urgent_order_nxt[j] = urgent_kept | (urgent_new & older_r[j]);
      end
    end
  end

  // Order next cycle's slots by urgency, then the due slot, then age
  // The slot shown in the cycle before is the one whose outcome is due next. A refill is neither
  // urgent nor due, so it goes behind every other slot.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      if (urgent_nxt[j]) begin
        prio_nxt[j] = urgent_order_nxt[j];
      end else if (shown_prev_r[j]) begin
        prio_nxt[j] = urgent_nxt;
      end else begin
        prio_nxt[j] = (urgent_nxt | shown_prev_r | older_nxt[j]) & ~(SLOTS'(1) << j);
      end
    end
  end

  // Select the request with one-hot AND-OR
  always_comb begin
    pick_gen      = '0;
    pick_cand     = '0;
    pick_adaptive = 1'b0;
    pick_head     = '0;
    pick_beats    = '0;
    pick_credits  = '0;
    for (int j = 0; j < SLOTS; j++) begin
      pick_gen      = pick_gen | (gen_r[j] & {GEN_W{pick[j]}});
      pick_cand     = pick_cand | (avail_cand[j] & {CAND_BITS{pick[j]}});
      pick_adaptive = pick_adaptive | (adaptive_r[j] & pick[j]);
      pick_head     = pick_head | (head_r[j] & {CELL_W{pick[j]}});
      pick_beats    = pick_beats | (beats_r[j] & {BEATS_W{pick[j]}});
      pick_credits  = pick_credits | (credits_r[j] & {PKT_CREDITS_W{pick[j]}});
    end
  end

  always_comb begin
    req_nxt           = '0;
    req_nxt.valid     = (pick != '0);
    req_nxt.dep       = pick_dep;
    req_nxt.pred_slot = encode(pick_pred);
    req_nxt.slot      = encode(pick);
    req_nxt.gen       = pick_gen;
    req_nxt.cand      = pick_cand;
    req_nxt.adaptive  = pick_adaptive;
    req_nxt.head      = pick_head;
    req_nxt.beats     = pick_beats;
    req_nxt.credits   = pick_credits;
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      live_r         <= '0;
      gen_r          <= '0;
      older_r        <= '0;
      same_r         <= '0;
      shown_r        <= '0;
      shown_prev_r   <= '0;
      resolve_r      <= '0;
      pred_r         <= '0;
      broken_r       <= '0;
      bad_r          <= '0;
      seq_r          <= '0;
      stranded_r     <= '0;
      expired_r      <= '0;
      hoq_r          <= '0;
      req_r          <= '0;
    end else begin
      live_r         <= live_nxt;
      older_r        <= older_nxt;
      same_r         <= same_nxt;
      shown_r        <= pick;
      shown_prev_r   <= shown_r;
      resolve_r      <= shown_prev_r;
      pred_r         <= pred_nxt;
      broken_r       <= broken_nxt;
      stranded_r     <= stranded_nxt;
      expired_r      <= expired_nxt;
      hoq_r          <= hoq_nxt;
      req_r          <= req_nxt;
      for (int j = 0; j < SLOTS; j++) begin
        if (fill_at[j]) begin
          gen_r[j] <= gen_r[j] + GEN_W'(1);
          bad_r[j] <= fill_desc.bad;
          seq_r[j] <= fill_desc.seq;
        end else if (!live_nxt[j]) begin
          bad_r[j] <= 1'b0;
          seq_r[j] <= 1'b0;
        end else if (bad_hit[j]) begin
          bad_r[j] <= 1'b1;
          seq_r[j] <= i_bad_seq;
        end
      end
    end
  end

  // Register the lane choice's state
  // Clear it with the chip reset only, to keep it off the port reset's net. A port reset empties
  // every slot, and with no slot live the next counts, urgent flags, order of urgency and
  // priority do not read these registers, so the lane goes on as if they had been cleared.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r       <= '0;
      urgent_r       <= '0;
      urgent_order_r <= '0;
      prio_r         <= '0;
    end else begin
      passes_r       <= passes_nxt;
      urgent_r       <= urgent_nxt;
      urgent_order_r <= urgent_order_nxt;
      prio_r         <= prio_nxt;
    end
  end

  // Register slot contents
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (fill_at[j]) begin
        cand_r[j]     <= fill_cand;
        adaptive_r[j] <= fill_desc.adaptive;
        block_r[j]    <= fill_block;
        head_r[j]     <= fill_desc.head;
        beats_r[j]    <= fill_desc.beats;
        credits_r[j]  <= fill_desc.credits;
        arrival_r[j]  <= fill_arrival;
      end
      head_time_r[j] <= head_time_nxt[j];
    end
  end

  assign o_req       = req_r;
  assign o_slot_gen  = gen_r;
  assign o_slot_live = live_r;

  // Assertions
  localparam int PASSED_W = $clog2(PASS_LIMIT + SLOTS + 1);
  localparam int URGENT_PASSED_W = $clog2(SLOTS + 1);
  localparam int CYCLE_W = 32;

  logic [  SLOTS-1:0][          SLOTS-1:0] ahead_same;
  logic [  SLOTS-1:0]                      unordered;
  logic [  SLOTS-1:0]                      prio_partial;
  logic [  SLOTS-1:0]                      prio_wrong;
  logic [  SLOTS-1:0]                      check_urgent;
  logic [  SLOTS-1:0][          SLOTS-1:0] check_prio;
  logic [  SLOTS-1:0][       PASSED_W-1:0] passed_r;
  logic [  SLOTS-1:0][URGENT_PASSED_W-1:0] urgent_passed_r;
  logic [CYCLE_W-1:0]                      cycle_r;
  logic [CYCLE_W-1:0]                      urgent_since_r  [SLOTS];

  // Check the order rule with the blocks themselves
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      unordered[j] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        ahead_same[j][i] = live_r[i] && older_r[j][i] && (block_r[i] == block_r[j]);
        if (i != j && live_r[i] && live_r[j] && (older_r[j][i] == older_r[i][j])) begin
          unordered[j] = 1'b1;
        end
      end
    end
  end

  // Count the cycles a slot that can bid is passed over since its refill or its last pick
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (!i_rst_n || i_port_rst || fill_at[j] || pick[j]) begin
        passed_r[j] <= '0;
      end else if (offer_ok[j] && (passed_r[j] != '1)) begin
        passed_r[j] <= passed_r[j] + PASSED_W'(1);
      end
    end
  end

  // Count the passes of an urgent slot
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (!i_rst_n || i_port_rst || fill_at[j] || pick[j] || !urgent_r[j]) begin
        urgent_passed_r[j] <= '0;
      end else if (offer_ok[j] && (urgent_passed_r[j] != '1)) begin
        urgent_passed_r[j] <= urgent_passed_r[j] + URGENT_PASSED_W'(1);
      end
    end
  end

  // Stamp the cycle in which each slot's own pass count reaches the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + CYCLE_W'(1);
    end
    for (int j = 0; j < SLOTS; j++) begin
      if (offer_ok[j] && !fill_at[j] && !pick[j] &&
          (passed_r[j] == PASSED_W'(PASS_LIMIT - 1))) begin
        urgent_since_r[j] <= cycle_r;
      end
    end
  end

  // Check that the priority is a strict total order over the live slots
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      prio_partial[j] = live_r[j] && prio_r[j][j];
      for (int i = 0; i < SLOTS; i++) begin
        if (i != j && live_r[i] && live_r[j] && (prio_r[j][i] == prio_r[i][j])) begin
          prio_partial[j] = 1'b1;
        end
        for (int k = 0; k < SLOTS; k++) begin
          if (live_r[i] && live_r[j] && live_r[k] && prio_r[j][i] && prio_r[i][k] &&
              !prio_r[j][k]) begin
            prio_partial[j] = 1'b1;
          end
        end
      end
    end
  end

  // Check the priority against the keys formed from the check's own counts
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      check_urgent[j] = (passed_r[j] >= PASSED_W'(PASS_LIMIT));
    end
    for (int j = 0; j < SLOTS; j++) begin
      prio_wrong[j] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        if (check_urgent[j] && check_urgent[i]) begin
          check_prio[j][i] = (urgent_since_r[i] < urgent_since_r[j]) ||
              ((urgent_since_r[i] == urgent_since_r[j]) && older_r[j][i]);
        end else if (check_urgent[j] || check_urgent[i]) begin
          check_prio[j][i] = check_urgent[i];
        end else if (resolve_r[j] || resolve_r[i]) begin
          check_prio[j][i] = resolve_r[i];
        end else begin
          check_prio[j][i] = older_r[j][i];
        end
        if (i != j && live_r[i] && live_r[j] && (prio_r[j][i] != check_prio[j][i])) begin
          prio_wrong[j] = 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < SLOTS; j++) begin : g_slot_checks
    a_passed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        passed_r[j] <= PASSED_W'(PASS_LIMIT + SLOTS - 2))
    else
      $error(
          "port %0d lane %0d: slot %0d passed over %0d times while it can bid",
          i_port,
          i_lane,
          j,
          passed_r[j]
      );

    a_urgent_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        urgent_passed_r[j] <= URGENT_PASSED_W'(SLOTS - 2))
    else
      $error(
          "port %0d lane %0d: urgent slot %0d passed over %0d times while it can bid",
          i_port,
          i_lane,
          j,
          urgent_passed_r[j]
      );

    a_urgent_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        live_r[j] |-> urgent_r[j] == check_urgent[j])
    else
      $error(
          "port %0d lane %0d: slot %0d urgent flag %0d after %0d passes",
          i_port,
          i_lane,
          j,
          urgent_r[j],
          passed_r[j]
      );

    a_bad_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        bad_hit[j] && keep[j] |=>
        bad_r[j] && (seq_r[j] == $past(
        i_bad_seq
    )))
    else $error("port %0d lane %0d: slot %0d not marked at its bad verdict", i_port, i_lane, j);

    a_bad_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        commit_at[j] && bad_r[j] |-> $past(
        bad_hit[j]
    ) || $past(
        bad_hit[j], 2
    ))
    else
      $error(
          "port %0d lane %0d: slot %0d committed though it was bad when shown", i_port, i_lane, j
      );

    a_doomed_stops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        doomed[j] |-> ##[0:RESOLVE_LAT+1] (!doomed[j] || !(pending[j] || resolve_r[j])))
    else $error("port %0d lane %0d: slot %0d with a discard reason still bids", i_port, i_lane, j);
  end

  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_commit |-> live_r[i_commit_slot] && resolve_r[i_commit_slot])
  else
    $error(
        "port %0d lane %0d: commit of slot %0d that is empty or not shown %0d cycles ago",
        i_port,
        i_lane,
        i_commit_slot,
        RESOLVE_LAT
    );

  a_bad_not_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      (pick & (bad_r | bad_hit)) == '0)
  else $error("port %0d lane %0d: slot chosen after its bad verdict", i_port, i_lane);

  a_commit_unpassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_commit |-> (passes_r[i_commit_slot] == '0) && !urgent_r[i_commit_slot])
  else
    $error(
        "port %0d lane %0d: commit of slot %0d with passes counted", i_port, i_lane, i_commit_slot
    );

  a_commit_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_commit |-> cand_r[i_commit_slot][i_commit_cand].valid)
  else $error("port %0d lane %0d: commit names an empty candidate", i_port, i_lane);

  a_commit_not_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      !(i_commit && i_disc[i_commit_slot]))
  else $error("port %0d lane %0d: slot committed and discarded together", i_port, i_lane);

  a_discard_doomed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) $onehot0(
      i_disc
  ) && ((i_disc & ~o_disc_req) == '0))
  else $error("port %0d lane %0d: discard of a slot without a reason", i_port, i_lane);

  a_fill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      (fill_at & ~free_now) == '0)
  else $error("port %0d lane %0d: refill of a live slot", i_port, i_lane);

  a_committed_slot_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      (commit_at & ~fill_at) != '0 |=> (live_r & $past(
      commit_at
  )) == '0)
  else $error("port %0d lane %0d: slot still live after its commit", i_port, i_lane);

  a_order_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_commit && !adaptive_r[i_commit_slot] |-> ahead_same[i_commit_slot] == '0)
  else $error("port %0d lane %0d: deterministic slot committed past an older one", i_port, i_lane);

  a_order_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid && !req_r.adaptive && !req_r.dep |-> ahead_same[req_r.slot] == '0)
  else $error("port %0d lane %0d: normal request past an older slot", i_port, i_lane);

  a_order_dependent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid && req_r.dep |-> !req_r.adaptive &&
      ((ahead_same[req_r.slot] & ~(shown_prev_r | resolve_r)) == '0) &&
      ((ahead_same[req_r.slot] & ~older_r[req_r.pred_slot]) == (SLOTS'(1) << req_r.pred_slot)))
  else
    $error(
        "port %0d lane %0d: dependent request for slot %0d on slot %0d past slots %b",
        i_port,
        i_lane,
        req_r.slot,
        req_r.pred_slot,
        ahead_same[req_r.slot]
    );

  a_order_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) unordered == '0)
  else $error("port %0d lane %0d: slots %b unordered", i_port, i_lane, unordered);

  a_prio_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) prio_partial == '0)
  else
    $error(
        "port %0d lane %0d: priority of slots %b not a total order", i_port, i_lane, prio_partial
    );

  a_prio_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) prio_wrong == '0)
  else
    $error(
        "port %0d lane %0d: priority of slots %b differs from the keys, urgent %b, due %b",
        i_port,
        i_lane,
        prio_wrong,
        check_urgent,
        resolve_r
    );

  a_dependent_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid && req_r.dep |->
      (shown_prev_r[req_r.pred_slot] && (beats_r[req_r.pred_slot] <= BEATS_W'(1))) ||
      (resolve_r[req_r.pred_slot] && (beats_r[req_r.pred_slot] <= BEATS_W'(2))))
  else
    $error("port %0d lane %0d: dependent request ahead of its predecessor's beats", i_port, i_lane);

  a_request_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid |-> live_r[req_r.slot] && (gen_r[req_r.slot] == req_r.gen))
  else $error("port %0d lane %0d: request for a slot it does not hold", i_port, i_lane);

  a_request_has_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid |-> req_r.cand[0].valid || req_r.cand[1].valid || req_r.cand[2].valid ||
      req_r.cand[3].valid)
  else $error("port %0d lane %0d: request without a candidate", i_port, i_lane);

  a_two_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) $onehot0(
      shown_r
  ) && $onehot0(
      shown_prev_r
  ) && $onehot0(
      resolve_r
  ) && ((shown_r & shown_prev_r) == '0) && ((shown_r & resolve_r) == '0) &&
      ((shown_prev_r & resolve_r) == '0))
  else $error("port %0d lane %0d: slot shown twice within its round", i_port, i_lane);

  a_fill_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_fill |-> fill_desc.lane == i_lane)
  else $error("port %0d lane %0d: descriptor of lane %0d", i_port, i_lane, fill_desc.lane);

  a_fill_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_fill |-> o_has_free || i_commit)
  else $error("port %0d lane %0d: refill with every slot live", i_port, i_lane);

endmodule
