// Ordering window
module iw_order_window
  import iw_pkg::*;
#(
    parameter int NUM_PORTS   = 32,
    parameter bit ADAPTIVE_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    // Port reset copies for the outputs
    // Each lane's request and live flags take one copy, and the discard outputs another, so
    // none of them waits on the reset net of the window's registers.
    input logic [NUM_LANES-1:0] i_offer_rst,
    input logic                 i_free_rst,

    // Position of this port, for the checks
    input logic [PORT_W-1:0] i_port,

    // Configuration and time base
    input cfg_t              i_cfg,
    input logic [TIME_W-1:0] i_time,

    // Slow packet of the input buffer
    input logic              i_slow_valid,
    input logic [CELL_W-1:0] i_slow_head,

    // Bad verdicts of stored packets, registered in the input buffer
    input logic              i_bad_valid,
    input logic              i_bad_seq,
    input logic [CELL_W-1:0] i_bad_head,

    // Lane queues of the input buffer
    input  logic  [NUM_LANES-1:0] i_q_valid,
    input  desc_t [NUM_LANES-1:0] i_q_desc,
    output logic  [NUM_LANES-1:0] o_q_pop,

    // Allocator requests and slot state
    output req_t [NUM_LANES-1:0]                       o_req,
    output logic [NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    output logic [NUM_LANES-1:0][SLOTS-1:0]            o_slot_live,

    // Allocator commits and output state
    input commit_t               i_commit,
    input logic    [NUM_PORTS:0] i_out_avail,

    // Drain state from the error monitor
    input logic [NUM_PORTS-1:0] i_drain,

    // Discards
    output logic                o_free_valid,
    output logic [  CELL_W-1:0] o_free_head,
    output logic [NUM_DISC-1:0] o_disc_evt
);

  localparam int ALL_SLOTS = NUM_LANES * SLOTS;
  localparam int LANE_IDX_W = $clog2(NUM_LANES);

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("iw_order_window needs NUM_PORTS of 2 to %0d, not %0d", MAX_PORTS, NUM_PORTS);
  end

  if (SLOTS != 2 ** SLOT_W) begin : g_slots_check
    $error("iw_order_window needs SLOTS to fill SLOT_W");
  end

  logic                                             rst_n;

  // Refill
  logic  [    NUM_LANES-1:0]                        has_free;
  logic  [    NUM_LANES-1:0]                        commit_lane;
  logic  [    NUM_LANES-1:0]                        fill_req;
  logic  [    NUM_LANES-1:0]                        base_req;
  logic  [    NUM_LANES-1:0]                        base_reach;
  logic  [    NUM_LANES-1:0]                        base_grant;
  logic  [    NUM_LANES-1:0]                        with_req      [NUM_LANES];
  logic  [    NUM_LANES-1:0]                        with_reach    [NUM_LANES];
  logic  [    NUM_LANES-1:0]                        with_grant    [NUM_LANES];
  logic  [    NUM_LANES-1:0]                        fill_reach;
  logic  [    NUM_LANES-1:0]                        fill_grant;
  logic  [    NUM_LANES-1:0]                        grant_of_lane [2**LANE_W];
  logic  [    NUM_LANES-1:0]                        reach_of_lane [2**LANE_W];
  logic  [    NUM_LANES-1:0]                        fill_upper_r;

  // Time base and commit
  logic  [       TIME_W-1:0]                        time_r;
  logic                                             commit_ok;
  req_t  [    NUM_LANES-1:0]                        lane_req;
  logic  [    NUM_LANES-1:0][SLOTS-1:0]             lane_live;

  // Discard
  logic  [    NUM_LANES-1:0][SLOTS-1:0]             disc_req;
  logic  [    NUM_LANES-1:0][SLOTS-1:0]             disc_bad;
  disc_e [    NUM_LANES-1:0][SLOTS-1:0]             disc_reason;
  logic  [    NUM_LANES-1:0][SLOTS-1:0][CELL_W-1:0] slot_head;
  logic  [    ALL_SLOTS-1:0]                        disc_flat;
  logic  [    ALL_SLOTS-1:0]                        disc_bad_flat;
  logic  [    ALL_SLOTS-1:0]                        disc_reach;
  logic  [    ALL_SLOTS-1:0]                        disc_grant;
  logic  [    ALL_SLOTS-1:0]                        disc_upper_r;
  logic  [    ALL_SLOTS-1:0]                        bad_upper_r;
  logic                                             disc_any;
  logic  [       CELL_W-1:0]                        disc_head;
  logic  [$bits(disc_e)-1:0]                        disc_why;
  logic                                             free_valid_r;
  logic  [       CELL_W-1:0]                        free_head_r;
  logic  [     NUM_DISC-1:0]                        disc_evt_r;

  logic                                             unused_bits;

  // Set every bit at or above the lowest set bit, as a prefix tree
  // Synthesis built the equivalent carry chain of the shared round-robin arbiter link by link,
  // about 900 ps over the 36 discard requests.
  function automatic logic [ALL_SLOTS-1:0] or_upward(input logic [ALL_SLOTS-1:0] bits);
    logic [ALL_SLOTS-1:0] result;
    result = bits;
    for (int d = 1; d < ALL_SLOTS; d = d * 2) begin
      for (int i = ALL_SLOTS - 1; i >= d; i--) begin
        result[i] = result[i] | result[i-d];
      end
    end
    return result;
  endfunction

  // Mark the indices at or above the granted one
  // The grant goes to the lowest request at or above the rotation, else to the lowest request.
  // The rotation is the mask of the indices at or above the pointer, and an empty mask acts as
  // index 0. The lowest marked index is the grant, and the marks shifted up by one are the next
  // rotation, so both come from one tree. Narrower arbiters pass their requests in the low bits.
  function automatic logic [ALL_SLOTS-1:0] rotate_reach(input logic [ALL_SLOTS-1:0] req,
                                                        input logic [ALL_SLOTS-1:0] upper);
    logic [ALL_SLOTS-1:0] upper_reach;
    upper_reach = or_upward(req & upper);
    return upper_reach[ALL_SLOTS-1] ? upper_reach : or_upward(req);
  endfunction

  // Keep the lowest marked index
  function automatic logic [ALL_SLOTS-1:0] lowest(input logic [ALL_SLOTS-1:0] reach);
    return reach & ~(reach << 1);
  endfunction

  // Treat a per-port reset as a reset of the whole window
  assign rst_n = i_rst_n && !i_port_rst;

  // Mark the settings left unread
  assign unused_bits = ^i_cfg;

  // Register the time base
  // The time base crosses the chip, so its register keeps it off the window's timer paths. Every
  // stamp and age uses the registered value, so ages are exact and one cycle late.
  always_ff @(posedge i_clk) begin
    time_r <= i_time;
  end

  // Accept commits only for lanes that exist
  assign commit_ok = i_commit.valid && !i_port_rst && (i_commit.lane < LANE_W'(NUM_LANES));

  // Decode the commit's lane
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      commit_lane[l] = commit_ok && (i_commit.lane == LANE_W'(l));
    end
  end

  // Refill one slot a cycle, rotating over lanes with room and a packet
  // A commit frees a slot in the cycle it arrives, but it comes late from the allocator. The
  // rotation is therefore worked out without it and once for each lane that it could add, and the
  // commit's lane picks the answer last.
  assign base_req = has_free & i_q_valid;
  assign fill_req = base_req | (commit_lane & i_q_valid);

  always_comb begin
    base_reach = NUM_LANES'(rotate_reach(ALL_SLOTS'(base_req), ALL_SLOTS'(fill_upper_r)));
    base_grant = NUM_LANES'(lowest(ALL_SLOTS'(base_reach)));
    for (int c = 0; c < NUM_LANES; c++) begin
      with_req[c] = base_req;
      with_req[c][c] = i_q_valid[c];
      with_reach[c] = NUM_LANES'(rotate_reach(ALL_SLOTS'(with_req[c]), ALL_SLOTS'(fill_upper_r)));
      with_grant[c] = NUM_LANES'(lowest(ALL_SLOTS'(with_reach[c])));
    end
  end

  // Select the answer by the commit's lane number, then by its valid flag
  // The lane number indexes the answers directly and a lane past the last one takes the answer
  // without a commit, so no decode of the commit stands ahead of the pop. The port reset is left
  // out here because it gates the pop below and resets the rotation.
  always_comb begin
    for (int c = 0; c < 2 ** LANE_W; c++) begin
      grant_of_lane[c] = base_grant;
      reach_of_lane[c] = base_reach;
      if (c < NUM_LANES) begin
        grant_of_lane[c] = with_grant[c];
        reach_of_lane[c] = with_reach[c];
      end
    end
    fill_grant = i_commit.valid ? grant_of_lane[i_commit.lane] : base_grant;
    fill_reach = i_commit.valid ? reach_of_lane[i_commit.lane] : base_reach;
  end

  // Move the rotation one past the granted lane
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fill_upper_r <= '1;
    end else if (fill_req != '0) begin
      fill_upper_r <= fill_reach << 1;
    end
  end

  // Pop one lane queue, named by its own bit
  assign o_q_pop = fill_grant & {NUM_LANES{!i_port_rst}};

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    iw_order_lane #(
        .NUM_PORTS  (NUM_PORTS),
        .ADAPTIVE_EN(ADAPTIVE_EN)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_port_rst   (i_port_rst),
        .i_port       (i_port),
        .i_lane       (LANE_W'(l)),
        .i_hoq_limit  (i_cfg.hoq_limit),
        .i_lifetime   (i_cfg.lifetime),
        .i_time       (time_r),
        .i_drain      (i_drain),
        .i_out_avail  (i_out_avail),
        .i_slow_valid (i_slow_valid),
        .i_slow_head  (i_slow_head),
        .i_bad_valid  (i_bad_valid),
        .i_bad_seq    (i_bad_seq),
        .i_bad_head   (i_bad_head),
        .o_has_free   (has_free[l]),
        .i_fill       (o_q_pop[l]),
        .i_fill_desc  (i_q_desc[l]),
        .i_commit     (commit_lane[l]),
        .i_commit_slot(i_commit.slot),
        .i_commit_cand(i_commit.cand),
        .o_req        (lane_req[l]),
        .o_slot_gen   (o_slot_gen[l]),
        .o_slot_live  (lane_live[l]),
        .o_disc_req   (disc_req[l]),
        .o_disc_bad   (disc_bad[l]),
        .o_disc_reason(disc_reason[l]),
        .o_slot_head  (slot_head[l]),
        .i_disc       (disc_grant[l*SLOTS+:SLOTS] & {SLOTS{!i_port_rst}})
    );
  end

  // Offer nothing in the first cycle of a port reset
  always_comb begin
    o_req = lane_req;
    for (int l = 0; l < NUM_LANES; l++) begin
      o_req[l].valid = lane_req[l].valid && !i_offer_rst[l];
      o_slot_live[l] = i_offer_rst[l] ? '0 : lane_live[l];
    end
  end

  // Discard one slot a cycle, bad slots first, each group in its own rotation
  // A bad packet's cells are lent by the verdict reserve until they return, so its slot goes
  // ahead of the other reasons. The other rotation stands still meanwhile and keeps its bound.
  assign disc_flat     = disc_req;
  assign disc_bad_flat = disc_bad;

  always_comb begin
    disc_reach = rotate_reach(disc_flat, disc_upper_r);
    if (disc_bad_flat != '0) begin
      disc_reach = rotate_reach(disc_bad_flat, bad_upper_r);
    end
  end

  assign disc_grant = lowest(disc_reach);
  assign disc_any   = (disc_flat != '0) && !i_port_rst;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      disc_upper_r <= '1;
      bad_upper_r  <= '1;
    end else if (disc_bad_flat != '0) begin
      bad_upper_r <= disc_reach << 1;
    end else if (disc_flat != '0) begin
      disc_upper_r <= disc_reach << 1;
    end
  end

  // Select the cell and reason of the granted slot
  always_comb begin
    disc_head = '0;
    disc_why  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (disc_grant[l*SLOTS+s]) begin
          disc_head = disc_head | slot_head[l][s];
          disc_why  = disc_why | disc_reason[l][s];
        end
      end
    end
  end

  // Keep only the event flags of the window's own reasons
  // The others are then constants, which keeps their gates off the net of i_free_rst.
  localparam logic [NUM_DISC-1:0] WINDOW_REASONS = NUM_DISC'(1) << DISC_BAD_PKT
      | NUM_DISC'(1) << DISC_SEQ | NUM_DISC'(1) << DISC_HOQ | NUM_DISC'(1) << DISC_LIFETIME
      | NUM_DISC'(1) << DISC_STRANDED;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      free_valid_r <= 1'b0;
      free_head_r  <= '0;
      disc_evt_r   <= '0;
    end else begin
      free_valid_r <= disc_any;
      disc_evt_r   <= '0;
      if (disc_any) begin
        free_head_r <= disc_head;
        disc_evt_r  <= (NUM_DISC'(1) << disc_why) & WINDOW_REASONS;
      end
    end
  end

  assign o_free_valid = free_valid_r && !i_free_rst;
  assign o_free_head  = free_head_r;
  assign o_disc_evt   = i_free_rst ? '0 : disc_evt_r;

  // Assertions
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      o_q_pop
  ) && ((o_q_pop & ~i_q_valid) == '0))
  else $error("port %0d: pop %b of an empty lane queue", i_port, o_q_pop);

  a_pop_room :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_q_pop & ~(has_free | commit_lane)) == '0)
  else $error("port %0d: pop %b for a lane without a free slot", i_port, o_q_pop);

  a_fill_grant :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      fill_grant
  ) && ((fill_grant & ~fill_req) == '0))
  else $error("port %0d: refill grant %b for requests %b", i_port, fill_grant, fill_req);

  a_fill_rotation :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (~fill_upper_r & (~fill_upper_r + NUM_LANES'(1))) == '0)
  else $error("port %0d: refill rotation mask %b has a gap", i_port, fill_upper_r);

  a_disc_grant :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      disc_grant
  ) && ((disc_grant & ~disc_flat) == '0) && ((disc_flat != '0) == (disc_grant != '0)))
  else $error("port %0d: discard grant %b for requests %b", i_port, disc_grant, disc_flat);

  // Count the cycles a slot waits for its discard with no bad slot ahead of it
  localparam int WAIT_W = $clog2(ALL_SLOTS + 1);

  logic [ALL_SLOTS-1:0][WAIT_W-1:0] disc_wait_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < ALL_SLOTS; s++) begin
      if (!rst_n || !disc_flat[s] || disc_grant[s]) begin
        disc_wait_r[s] <= '0;
      end else if (disc_bad_flat == '0 && disc_wait_r[s] != '1) begin
        disc_wait_r[s] <= disc_wait_r[s] + WAIT_W'(1);
      end
    end
  end

  for (genvar s = 0; s < ALL_SLOTS; s++) begin : g_disc_checks
    a_disc_served :
    assert property (@(posedge i_clk) disable iff (!rst_n) disc_wait_r[s] <= WAIT_W'(ALL_SLOTS - 1))
    else
      $error(
          "port %0d: discard of slot %0d passed over in %0d cycles without a bad slot",
          i_port,
          s,
          disc_wait_r[s]
      );

    a_bad_disc_served :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        disc_bad_flat[s] |-> ##[0:ALL_SLOTS-1] (disc_grant[s] || !disc_bad_flat[s]))
    else
      $error("port %0d: discard of bad slot %0d waits more than %0d cycles", i_port, s, ALL_SLOTS);
  end

  a_bad_disc_first :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (disc_bad_flat != '0) |-> ((disc_grant & disc_bad_flat) != '0))
  else $error("port %0d: discard of a slot without a bad packet while one waits", i_port);

  a_disc_bad_subset :
  assert property (@(posedge i_clk) disable iff (!rst_n) (disc_bad_flat & ~disc_flat) == '0)
  else $error("port %0d: bad discard request %b outside the requests", i_port, disc_bad_flat);

  a_disc_rotation :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (~disc_upper_r & (~disc_upper_r + ALL_SLOTS'(1))) == '0 &&
      (~bad_upper_r & (~bad_upper_r + ALL_SLOTS'(1))) == '0)
  else
    $error(
        "port %0d: discard rotation masks %b and %b have a gap", i_port, disc_upper_r, bad_upper_r
    );

  a_pop_not_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) (fill_req != '0) |-> (o_q_pop != '0))
  else $error("port %0d: lane waiting with room and no pop", i_port);

  a_commit_lane :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_commit.valid |-> i_commit.lane < LANE_W'(NUM_LANES))
  else $error("port %0d: commit for lane %0d", i_port, i_commit.lane);

  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      commit_ok |-> lane_live[i_commit.lane[LANE_IDX_W-1:0]][i_commit.slot])
  else $error("port %0d: commit of a slot that is not live", i_port);

  a_free_event :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_free_valid == (o_disc_evt != '0) && $onehot0(
      o_disc_evt
  ))
  else $error("port %0d: free without exactly one discard reason", i_port);

  a_window_reasons :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      disc_any |-> WINDOW_REASONS[disc_why])
  else $error("port %0d: window discards for reason %0d, which it does not own", i_port, disc_why);

  a_reset_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_rst == {NUM_LANES{i_port_rst}}) && (i_free_rst == i_port_rst))
  else
    $error(
        "port %0d: port reset copies %b and %b differ from the port reset",
        i_port,
        i_offer_rst,
        i_free_rst
    );

endmodule
