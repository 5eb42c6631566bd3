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

    // Refill
    output logic  o_has_free,
    input  logic  i_fill,
    input  desc_t i_fill_desc,

    // Commit
    input  logic              i_commit,
    input  logic [SLOT_W-1:0] i_commit_slot,
    input  logic [CAND_W-1:0] i_commit_cand,
    output logic [PORT_W-1:0] o_commit_port,

    // Express request after a commit of this lane
    input  logic              i_exp_valid,
    input  logic [PORT_W-1:0] i_exp_port,
    output req_t              o_exp,

    // Request
    output req_t o_req,

    // Slot state for the commit check
    output logic [SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    output logic [SLOTS-1:0]            o_slot_live,

    // Discard
    output logic  [ SLOTS-1:0]             o_disc_req,
    output disc_e [ SLOTS-1:0]             o_disc_reason,
    output logic  [ SLOTS-1:0][CELL_W-1:0] o_slot_head,
    input  logic                           i_disc,
    input  logic  [SLOT_W-1:0]             i_disc_slot
);

  localparam int PORT_SLOTS = 2 ** PORT_W;
  localparam int FLIGHT_W = $clog2(ROUND_LAT + 2);
  localparam logic [FLIGHT_W-1:0] ROUND_HOLD = FLIGHT_W'(ROUND_LAT + 1);
  localparam logic [FLIGHT_W-1:0] EXPRESS_HOLD = FLIGHT_W'(2);

  // Slot contents
  logic  [     SLOTS-1:0]                    live_r;
  logic  [     SLOTS-1:0]                    live_nxt;
  logic  [     SLOTS-1:0][        GEN_W-1:0] gen_r;
  cand_t [     SLOTS-1:0][     NUM_CAND-1:0] cand_r;
  logic  [     SLOTS-1:0]                    adaptive_r;
  logic  [     SLOTS-1:0][        LID_W-1:0] block_r;
  logic  [     SLOTS-1:0][       CELL_W-1:0] head_r;
  logic  [     SLOTS-1:0][      BEATS_W-1:0] beats_r;
  logic  [     SLOTS-1:0][PKT_CREDITS_W-1:0] credits_r;
  logic  [     SLOTS-1:0][       TIME_W-1:0] arrival_r;
  logic  [     SLOTS-1:0][       TIME_W-1:0] head_time_r;
  logic  [     SLOTS-1:0][       TIME_W-1:0] head_time_nxt;

  // Order among the slots
  logic  [     SLOTS-1:0][        SLOTS-1:0] older_r;
  logic  [     SLOTS-1:0][        SLOTS-1:0] older_nxt;
  logic  [     SLOTS-1:0][        SLOTS-1:0] same_r;
  logic  [     SLOTS-1:0][        SLOTS-1:0] same_nxt;
  logic  [     SLOTS-1:0]                    is_head;
  logic  [     SLOTS-1:0]                    head_nxt;

  // Refill target
  desc_t                                     fill_desc;
  logic  [     SLOTS-1:0]                    fill_at;

  // Discard state
  logic  [     SLOTS-1:0]                    bad_r;
  logic  [     SLOTS-1:0]                    stranded_r;
  logic  [     SLOTS-1:0]                    stranded_nxt;
  logic  [     SLOTS-1:0]                    expired_r;
  logic  [     SLOTS-1:0]                    expired_nxt;
  logic  [     SLOTS-1:0]                    hoq_r;
  logic  [     SLOTS-1:0]                    hoq_nxt;
  logic  [     SLOTS-1:0]                    doomed;
  cand_t [     SLOTS-1:0][     NUM_CAND-1:0] cand_nxt;
  logic  [     SLOTS-1:0][       TIME_W-1:0] arrival_nxt;

  // In-flight hold
  logic  [     SLOTS-1:0][     FLIGHT_W-1:0] flight_r;
  logic  [     SLOTS-1:0][     FLIGHT_W-1:0] flight_nxt;
  logic  [     SLOTS-1:0]                    in_flight;

  // Request choice
  logic  [PORT_SLOTS-1:0]                    avail_port;
  logic  [     SLOTS-1:0][     NUM_CAND-1:0] avail;
  logic  [     SLOTS-1:0]                    blocked;
  logic  [     SLOTS-1:0]                    eligible;
  logic  [     SLOTS-1:0]                    offer_ok;
  logic  [     SLOTS-1:0]                    pick;
  req_t                                      req_r;
  req_t                                      req_nxt;

  // Express choice
  logic  [  NUM_CAND-1:0]                    exp_match;
  logic  [     SLOTS-1:0]                    exp_pick;
  req_t                                      exp_req;

  // Commit and discard targets
  logic  [     SLOTS-1:0]                    commit_at;
  logic  [     SLOTS-1:0]                    disc_at;

  // Age of a time stamp in ticks
  function automatic logic [TIME_W-1:0] age(input logic [TIME_W-1:0] now,
                                            input logic [TIME_W-1:0] stamp);
    return now - stamp;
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

  // Fill the lowest free slot
  always_comb begin
    fill_at = '0;
    for (int j = SLOTS - 1; j >= 0; j--) begin
      if (!live_r[j]) begin
        fill_at = '0;
        fill_at[j] = i_fill;
      end
    end
  end

  assign o_has_free = !(&live_r);

  // Decode commit and discard
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      commit_at[j] = i_commit && (i_commit_slot == SLOT_W'(j));
      disc_at[j]   = i_disc && (i_disc_slot == SLOT_W'(j));
    end
  end

  assign o_commit_port = cand_r[i_commit_slot][i_commit_cand].port;

  // Find the head, now and after this cycle
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      is_head[j] = live_r[j];
      for (int i = 0; i < SLOTS; i++) begin
        if (i != j && live_r[i] && older_r[i][j]) begin
          is_head[j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      live_nxt[j] = (live_r[j] && !commit_at[j] && !disc_at[j]) || fill_at[j];
    end
  end

  // Order the refilled slot after every other slot
  always_comb begin
    older_nxt = older_r;
    same_nxt  = same_r;
    for (int j = 0; j < SLOTS; j++) begin
      if (fill_at[j]) begin
        for (int i = 0; i < SLOTS; i++) begin
          older_nxt[i][j] = (i != j);
          older_nxt[j][i] = 1'b0;
          same_nxt[i][j]  = (i != j) && (block_r[i] == fill_desc.block);
          same_nxt[j][i]  = (i != j) && (block_r[i] == fill_desc.block);
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      head_nxt[j] = live_nxt[j];
      for (int i = 0; i < SLOTS; i++) begin
        if (i != j && live_nxt[i] && older_nxt[i][j]) begin
          head_nxt[j] = 1'b0;
        end
      end
    end
  end

  // Stamp the time a packet becomes head
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      head_time_nxt[j] = head_time_r[j];
      if (fill_at[j] || (head_nxt[j] && !is_head[j])) begin
        head_time_nxt[j] = i_time;
      end
    end
  end

  // Flag discards for the contents of the next cycle
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      cand_nxt[j] = fill_at[j] ? fill_desc.cand : cand_r[j];
      arrival_nxt[j] = fill_at[j] ? fill_desc.arrival : arrival_r[j];
      stranded_nxt[j] = live_nxt[j] && all_drained(cand_nxt[j], i_drain);
      expired_nxt[j] = live_nxt[j] && (i_lifetime != '0) &&
          (age(i_time, arrival_nxt[j]) >= i_lifetime);
      hoq_nxt[j] = live_nxt[j] && head_nxt[j] && is_head[j] && (i_hoq_limit != '0) &&
          (age(i_time, head_time_r[j]) >= i_hoq_limit);
    end
  end

  // Rank the discard reasons
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      o_disc_reason[j] = DISC_NONE;
      if (bad_r[j]) begin
        o_disc_reason[j] = DISC_BAD_PKT;
      end else if (stranded_r[j]) begin
        o_disc_reason[j] = DISC_STRANDED;
      end else if (expired_r[j]) begin
        o_disc_reason[j] = DISC_LIFETIME;
      end else if (hoq_r[j]) begin
        o_disc_reason[j] = DISC_HOQ;
      end
      doomed[j]      = live_r[j] && (bad_r[j] || stranded_r[j] || expired_r[j] || hoq_r[j]);
      in_flight[j]   = (flight_r[j] != '0);
      o_disc_req[j]  = doomed[j] && !in_flight[j];
      o_slot_head[j] = head_r[j];
    end
  end

  // Apply the order rule
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      blocked[j] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        if (i != j && live_r[i] && older_r[i][j] && same_r[i][j]) begin
          blocked[j] = !adaptive_r[j];
        end
      end
      eligible[j] = live_r[j] && !blocked[j];
    end
  end

  // Offer the express request for the head
  always_comb begin
    exp_match = '0;
    exp_pick  = '0;
    exp_req   = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (is_head[j]) begin
        for (int k = NUM_CAND - 1; k >= 0; k--) begin
          if (cand_r[j][k].valid && (cand_r[j][k].port == i_exp_port)) begin
            exp_match    = '0;
            exp_match[k] = 1'b1;
          end
        end
        if (i_exp_valid && eligible[j] && !doomed[j] && (exp_match != '0)) begin
          exp_pick[j]      = 1'b1;
          exp_req.valid    = 1'b1;
          exp_req.slot     = SLOT_W'(j);
          exp_req.gen      = gen_r[j];
          exp_req.adaptive = adaptive_r[j];
          exp_req.head     = head_r[j];
          exp_req.beats    = beats_r[j];
          exp_req.credits  = credits_r[j];
          for (int k = 0; k < NUM_CAND; k++) begin
            exp_req.cand[k]       = cand_r[j][k];
            exp_req.cand[k].valid = exp_match[k];
          end
        end
      end
    end
  end

  assign o_exp = exp_req;

  // Mark the candidates whose output is available
  always_comb begin
    avail_port = PORT_SLOTS'(i_out_avail);
    for (int j = 0; j < SLOTS; j++) begin
      for (int k = 0; k < NUM_CAND; k++) begin
        avail[j][k] = cand_r[j][k].valid && avail_port[cand_r[j][k].port];
      end
    end
  end

  // Pick the oldest packet that can bid
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      offer_ok[j] = eligible[j] && !doomed[j] && !in_flight[j] && (avail[j] != '0) && !exp_pick[j];
    end
    for (int j = 0; j < SLOTS; j++) begin
      pick[j] = offer_ok[j];
      for (int i = 0; i < SLOTS; i++) begin
        if (i != j && offer_ok[i] && older_r[i][j]) begin
          pick[j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    req_nxt = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (pick[j]) begin
        req_nxt.valid    = 1'b1;
        req_nxt.slot     = SLOT_W'(j);
        req_nxt.gen      = gen_r[j];
        req_nxt.adaptive = adaptive_r[j];
        req_nxt.head     = head_r[j];
        req_nxt.beats    = beats_r[j];
        req_nxt.credits  = credits_r[j];
        for (int k = 0; k < NUM_CAND; k++) begin
          req_nxt.cand[k]       = cand_r[j][k];
          req_nxt.cand[k].valid = avail[j][k];
        end
      end
    end
  end

  // Hold an offered slot until its commit can have come back
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      flight_nxt[j] = in_flight[j] ? flight_r[j] - FLIGHT_W'(1) : '0;
      if (pick[j]) begin
        flight_nxt[j] = ROUND_HOLD;
      end else if (exp_pick[j] && flight_nxt[j] < EXPRESS_HOLD) begin
        flight_nxt[j] = EXPRESS_HOLD;
      end
      if (!live_nxt[j] || fill_at[j]) begin
        flight_nxt[j] = '0;
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_rst) begin
      live_r     <= '0;
      gen_r      <= '0;
      older_r    <= '0;
      same_r     <= '0;
      flight_r   <= '0;
      bad_r      <= '0;
      stranded_r <= '0;
      expired_r  <= '0;
      hoq_r      <= '0;
      req_r      <= '0;
    end else begin
      live_r     <= live_nxt;
      older_r    <= older_nxt;
      same_r     <= same_nxt;
      flight_r   <= flight_nxt;
      stranded_r <= stranded_nxt;
      expired_r  <= expired_nxt;
      hoq_r      <= hoq_nxt;
      req_r      <= req_nxt;
      for (int j = 0; j < SLOTS; j++) begin
        if (fill_at[j]) begin
          gen_r[j] <= gen_r[j] + GEN_W'(1);
          bad_r[j] <= fill_desc.bad;
        end else if (!live_nxt[j]) begin
          bad_r[j] <= 1'b0;
        end
      end
    end
  end

  // Register slot contents
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (fill_at[j]) begin
        cand_r[j]     <= fill_desc.cand;
        adaptive_r[j] <= fill_desc.adaptive;
        block_r[j]    <= fill_desc.block;
        head_r[j]     <= fill_desc.head;
        beats_r[j]    <= fill_desc.beats;
        credits_r[j]  <= fill_desc.credits;
        arrival_r[j]  <= fill_desc.arrival;
      end
      head_time_r[j] <= head_time_nxt[j];
    end
  end

  assign o_req       = req_r;
  assign o_slot_gen  = gen_r;
  assign o_slot_live = live_r;

  // Assertions
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot_check
    a_commit_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        commit_at[j] |-> live_r[j] && (in_flight[j] || exp_pick[j]))
    else
      $error(
          "port %0d lane %0d: commit of slot %0d that is empty or was not offered",
          i_port,
          i_lane,
          j
      );

    a_commit_cand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        commit_at[j] |-> cand_r[j][i_commit_cand].valid)
    else
      $error("port %0d lane %0d: commit of slot %0d names an empty candidate", i_port, i_lane, j);

    a_commit_not_discarded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        !(commit_at[j] && disc_at[j]))
    else $error("port %0d lane %0d: slot %0d committed and discarded together", i_port, i_lane, j);

    a_discard_doomed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        disc_at[j] |-> o_disc_req[j])
    else $error("port %0d lane %0d: discard of slot %0d without a reason", i_port, i_lane, j);

    a_fill_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        fill_at[j] |-> !live_r[j])
    else $error("port %0d lane %0d: refill of live slot %0d", i_port, i_lane, j);

    a_committed_slot_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        commit_at[j] |=> !live_r[j])
    else $error("port %0d lane %0d: slot %0d still live after its commit", i_port, i_lane, j);

    // Check the order rule on commits with the blocks themselves
    logic [SLOTS-1:0] ahead_same;
    logic [SLOTS-1:0] unordered;

    always_comb begin
      for (int i = 0; i < SLOTS; i++) begin
        ahead_same[i] = (i != j) && live_r[i] && older_r[i][j] && (block_r[i] == block_r[j]);
        unordered[i]  = (i != j) && live_r[i] && live_r[j] && (older_r[i][j] == older_r[j][i]);
      end
    end

    a_order_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        commit_at[j] && !adaptive_r[j] |-> ahead_same == '0)
    else
      $error(
          "port %0d lane %0d: deterministic slot %0d committed past slots %b",
          i_port,
          i_lane,
          j,
          ahead_same
      );

    a_order_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        req_r.valid && (req_r.slot == SLOT_W'(j)) && !req_r.adaptive |-> ahead_same == '0)
    else
      $error(
          "port %0d lane %0d: deterministic request for slot %0d past slots %b",
          i_port,
          i_lane,
          j,
          ahead_same
      );

    a_order_express :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
        exp_pick[j] && !adaptive_r[j] |-> ahead_same == '0)
    else
      $error(
          "port %0d lane %0d: deterministic express for slot %0d past slots %b",
          i_port,
          i_lane,
          j,
          ahead_same
      );

    a_order_total :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) unordered == '0)
    else
      $error("port %0d lane %0d: slot %0d unordered with slots %b", i_port, i_lane, j, unordered);
  end

  a_request_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid |-> live_r[req_r.slot] && (gen_r[req_r.slot] == req_r.gen))
  else $error("port %0d lane %0d: request for a slot it does not hold", i_port, i_lane);

  a_request_has_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      req_r.valid |-> req_r.cand[0].valid || req_r.cand[1].valid || req_r.cand[2].valid ||
      req_r.cand[3].valid)
  else $error("port %0d lane %0d: request without a candidate", i_port, i_lane);

  a_express_one_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) exp_req.valid |-> $onehot(
      {exp_req.cand[3].valid, exp_req.cand[2].valid, exp_req.cand[1].valid, exp_req.cand[0].valid}
  ))
  else $error("port %0d lane %0d: express request without exactly one candidate", i_port, i_lane);

  a_fill_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst)
      i_fill |-> fill_desc.lane == i_lane)
  else $error("port %0d lane %0d: descriptor of lane %0d", i_port, i_lane, fill_desc.lane);

  a_fill_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_port_rst) i_fill |-> o_has_free)
  else $error("port %0d lane %0d: refill with every slot live", i_port, i_lane);

endmodule
