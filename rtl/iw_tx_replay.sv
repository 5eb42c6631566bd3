// Replay buffer and go-back-N replay
module iw_tx_replay
  import iw_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_restart,
    input logic i_link_ok,
    input logic i_down,
    input cfg_t i_cfg,

    // Sender issue stage
    input  logic               i_issue,
    input  logic               i_issue_first,
    input  logic [BEATS_W-1:0] i_issue_beats,
    input  logic               i_pend_dec,
    input  logic [BEATS_W-1:0] i_pend_beats,
    input  logic               i_boundary,
    output logic [  LSN_W-1:0] o_lsn,
    output logic               o_block,

    // Sender pipeline register, beats of first transmissions
    input logic               i_wr_valid,
    input logic               i_wr_start,
    input logic               i_wr_last,
    input logic               i_wr_stomp,
    input logic [BYTES_W-1:0] i_wr_bytes,
    input logic [ BEAT_W-1:0] i_wr_data,

    // Replayed beats
    output logic               o_rp_valid,
    output logic               o_rp_start,
    output logic               o_rp_last,
    output logic               o_rp_stomp,
    output logic [BYTES_W-1:0] o_rp_bytes,
    output logic [ BEAT_W-1:0] o_rp_data,
    input  logic               i_rp_pop,

    // ACK or NAK taken from a partner's control beat
    input  logic             i_seq_valid,
    input  logic             i_seq_nak,
    input  logic [LSN_W-1:0] i_seq_lsn,
    output logic             o_ctl_bad,

    // Replay room
    input  charge_t               i_charge,
    input  charge_t               i_refund,
    input  logic                  i_mgmt_wait,
    input  logic    [BEATS_W-1:0] i_mgmt_beats,
    output logic                  o_mgmt_grant,
    output logic    [ REPLAY_W:0] o_room,

    // Events
    // A first transmission counted when the link dropped its last beat
    input  logic                i_early,
    output logic                o_flush_valid,
    output logic [REPLAY_W-1:0] o_flush_count,
    output logic                o_ecc_single,
    output logic                o_ecc_double,
    output logic                o_fault
);

  localparam int ADDR_W = $clog2(REPLAY_BEATS);
  localparam int POS_W = ADDR_W + 1;
  localparam int CUM_W = REPLAY_W;
  localparam int ROOM_W = REPLAY_W + 1;
  localparam int START_W = POS_W + CUM_W;
  localparam int ENTRY_W = 33;
  localparam int PREFETCH = 3;
  localparam int FILL_W = $clog2(PREFETCH + 1);
  localparam int TIMER_W = 16;
  localparam logic [ROOM_W-1:0] FULL_ROOM = ROOM_W'(REPLAY_BEATS);

  // Start position and cumulative charge of a packet, by LSN
  typedef struct packed {
    logic [POS_W-1:0] pos;
    logic [CUM_W-1:0] cum;
  } slot_t;

  // Check the start table entry
  if (START_W > ENTRY_W) begin : g_entry_check
    $error("iw_tx_replay: start table entry of %0d bits is wider than %0d", START_W, ENTRY_W);
  end

  // A port reset flushes the buffer as a restart does, so its packets are counted
  logic clear;
  logic flush;
  assign clear = !i_rst_n;
  assign flush = i_restart || i_clear;

  // Keep the sequence and position state
  // Positions count beats modulo twice the buffer, so a full buffer differs from
  // an empty one. Charges are counted apart from positions because a packet cut
  // short holds fewer beats than it was charged.
  logic [ LSN_W-1:0] next_lsn_r;
  logic [ LSN_W-1:0] old_lsn_r;
  logic [ POS_W-1:0] head_r;
  logic [ POS_W-1:0] tail_r;
  logic [ADDR_W-1:0] wr_pos_r;
  logic [ CUM_W-1:0] cum_r;
  logic [ CUM_W-1:0] cum_tail_r;
  logic [ROOM_W-1:0] pend_r;

  // Count the LSNs and positions of first transmissions
  always_ff @(posedge i_clk) begin
    if (clear) begin
      next_lsn_r <= '0;
      head_r     <= '0;
      cum_r      <= '0;
    end else begin
      if (flush) begin
        next_lsn_r <= '0;
      end else if (i_issue && i_issue_first) begin
        next_lsn_r <= next_lsn_r + LSN_W'(1);
      end
      if (i_issue) begin
        head_r <= head_r + POS_W'(1);
      end
      if (i_issue && i_issue_first) begin
        cum_r <= cum_r + CUM_W'(i_issue_beats);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      wr_pos_r <= head_r[ADDR_W-1:0];
    end
  end

  assign o_lsn = next_lsn_r;

  // Record where each packet starts, at its first beat
  // The table keeps its own copy of the LSN's low bits, which keeps next_lsn_r's
  // load small. Entries are padded past half a macro word so that the RAM
  // writes whole words. Packed entries would put the LSN's low bit on every
  // write mask pin, more load than a register drives in a cycle.
  logic                slot_rd;
  logic  [ ADDR_W-1:0] slot_rd_addr;
  slot_t               slot_rd_data;
  logic  [ENTRY_W-1:0] slot_rd_entry;
  logic  [ ADDR_W-1:0] slot_wr_addr_r;

  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      slot_wr_addr_r <= '0;
    end else if (i_issue && i_issue_first) begin
      slot_wr_addr_r <= slot_wr_addr_r + ADDR_W'(1);
    end
  end

  iw_ram_1r1w #(
      .DEPTH(REPLAY_BEATS),
      .WIDTH(ENTRY_W)
  ) u_slots (
      .i_clk    (i_clk),
      .i_wr_en  (i_issue && i_issue_first),
      .i_wr_addr(slot_wr_addr_r),
      .i_wr_data(ENTRY_W'({head_r, cum_r})),
      .i_rd_en  (slot_rd),
      .i_rd_addr(slot_rd_addr),
      .o_rd_data(slot_rd_entry)
  );

  assign slot_rd_data = slot_t'(slot_rd_entry[START_W-1:0]);

  // Check an ACK or NAK against the window
  // The window starts at front_lsn_r, the oldest LSN left once the ACK taken
  // in the previous cycle is released, so back-to-back beats see the window
  // that the earlier one left. Counts of packets kept beside the LSNs stand in
  // for differences from next_lsn_r, which would load it past the clock. The
  // details of every ACK or NAK are taken, in the window or not, to keep the
  // window check off their enables, and ack_b_r says whether they apply.
  logic             ack_b_r;
  logic             ack_all_r;
  logic             ack_nak_r;
  logic             ack_rel_r;
  logic [LSN_W-1:0] ack_lsn_r;
  logic [LSN_W-1:0] ack_dist_r;
  logic [POS_W-1:0] all_pos_r;
  logic [CUM_W-1:0] all_cum_r;
  logic [LSN_W-1:0] front_lsn_r;
  logic [LSN_W-1:0] end_lsn_r;
  logic [LSN_W-1:0] win_count_r;
  logic [LSN_W-1:0] out_count_r;
  logic [LSN_W-1:0] distance;
  logic             issue_new;
  logic             wrapped;
  logic             in_window;
  logic             seq_ok;
  logic [LSN_W-1:0] ack_count;
  logic [LSN_W-1:0] keep_count;
  logic [LSN_W-1:0] win_count_nxt;
  logic             ctl_bad_r;

  assign issue_new = i_issue && i_issue_first;
  assign distance = i_seq_lsn - front_lsn_r;
  assign slot_rd = i_seq_valid;
  assign slot_rd_addr = i_seq_lsn[ADDR_W-1:0];

  // Test the LSN against both ends of the window at once
  // end_lsn_r copies next_lsn_r. Two compares in parallel replace the
  // difference from the front and its compare with the count, which were two
  // carry chains in series on the control beat's path.
  assign wrapped = end_lsn_r < front_lsn_r;
  assign in_window = wrapped ? (i_seq_lsn >= front_lsn_r) || (i_seq_lsn <= end_lsn_r) :
      (i_seq_lsn >= front_lsn_r) && (i_seq_lsn <= end_lsn_r);
  assign seq_ok = i_seq_valid && in_window && !flush;

  // Build the next count both ways and choose with seq_ok last
  always_comb begin
    ack_count = issue_new ? end_lsn_r + LSN_W'(1) - i_seq_lsn : end_lsn_r - i_seq_lsn;
    keep_count = issue_new ? win_count_r + LSN_W'(1) : win_count_r;
    win_count_nxt = seq_ok ? ack_count : keep_count;
  end

  // Count the packets past the window front and past the oldest kept
  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      front_lsn_r <= '0;
      end_lsn_r   <= '0;
      win_count_r <= '0;
      out_count_r <= '0;
    end else begin
      if (seq_ok) begin
        front_lsn_r <= i_seq_lsn;
      end
      if (issue_new) begin
        end_lsn_r <= end_lsn_r + LSN_W'(1);
      end
      win_count_r <= win_count_nxt;
      out_count_r <= out_count_r + LSN_W'(issue_new) - (ack_b_r ? ack_dist_r : '0);
    end
  end

  // Flag a control beat outside the window
  always_ff @(posedge i_clk) begin
    if (clear) begin
      ctl_bad_r <= 1'b0;
    end else begin
      ctl_bad_r <= i_seq_valid && !in_window;
    end
  end

  assign o_ctl_bad = ctl_bad_r;

  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      ack_b_r <= 1'b0;
    end else begin
      ack_b_r <= seq_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seq_valid) begin
      ack_all_r  <= i_seq_lsn == end_lsn_r;
      ack_nak_r  <= i_seq_nak;
      ack_rel_r  <= i_seq_lsn != front_lsn_r;
      ack_lsn_r  <= i_seq_lsn;
      ack_dist_r <= distance;
      all_pos_r  <= head_r;
      all_cum_r  <= cum_r;
    end
  end

  // Release the acknowledged packets
  always_ff @(posedge i_clk) begin
    if (clear) begin
      old_lsn_r  <= '0;
      tail_r     <= '0;
      cum_tail_r <= '0;
    end else if (flush) begin
      old_lsn_r  <= '0;
      tail_r     <= head_r;
      cum_tail_r <= cum_r;
    end else if (ack_b_r) begin
      old_lsn_r  <= ack_lsn_r;
      tail_r     <= ack_all_r ? all_pos_r : slot_rd_data.pos;
      cum_tail_r <= ack_all_r ? all_cum_r : slot_rd_data.cum;
    end
  end

  // Request a replay on NAK, or when no ACK has released a packet in time
  // A timeout of 0 disables the timer.
  logic [TIMER_W-1:0] timer_r;
  logic               outstanding;
  logic               timeout;
  logic               rp_req_r;
  logic               rp_take;

  assign outstanding = out_count_r != '0;
  assign timeout = outstanding && (i_cfg.replay_timeout != '0) && (timer_r >= i_cfg.replay_timeout);

  always_ff @(posedge i_clk) begin
    if (clear || flush || !outstanding || timeout || (ack_b_r && ack_rel_r)) begin
      timer_r <= '0;
    end else if (timer_r != '1) begin
      timer_r <= timer_r + TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      rp_req_r <= 1'b0;
    end else if (timeout || (ack_b_r && ack_nak_r)) begin
      rp_req_r <= 1'b1;
    end else if (rp_take) begin
      rp_req_r <= 1'b0;
    end
  end

  // Start or restart the replay at a packet boundary
  // New packets wait while a replay is requested or running, so the one-port
  // RAM is only read during a replay and only written outside one.
  logic              replaying_r;
  logic [ POS_W-1:0] rd_pos_r;
  logic              rd_go;
  logic              rd_wait_r;
  logic              rp_flush;
  logic              rp_done;
  logic              fifo_empty;
  logic [FILL_W-1:0] fifo_count;

  assign rp_take = rp_req_r && i_boundary;
  assign rp_flush = rp_take || flush;
  assign rd_go    = replaying_r && !rp_flush && (rd_pos_r != head_r) &&
      ((FILL_W + 1)'(fifo_count) + (FILL_W + 1)'(rd_wait_r) < (FILL_W + 1)'(PREFETCH));
  assign rp_done = replaying_r && (rd_pos_r == head_r) && !rd_wait_r && fifo_empty && i_boundary;

  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      replaying_r <= 1'b0;
      rd_wait_r   <= 1'b0;
    end else begin
      if (rp_take) begin
        replaying_r <= outstanding;
      end else if (rp_done) begin
        replaying_r <= 1'b0;
      end
      rd_wait_r <= rd_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp_take) begin
      rd_pos_r <= tail_r;
    end else if (rd_go) begin
      rd_pos_r <= rd_pos_r + POS_W'(1);
    end
  end

  assign o_block = rp_req_r || replaying_r;

  // Keep the beats, and prefetch them for a replay
  logic               head_fault;
  logic               head_start;
  logic               head_last;
  logic               head_stomp;
  logic [BYTES_W-1:0] head_bytes;
  logic [ BEAT_W-1:0] head_data;

  iw_tx_replay_store #(
      .PORT    (PORT),
      .PREFETCH(PREFETCH)
  ) u_store (
      .i_clk       (i_clk),
      .i_clear     (clear),
      .i_rp_flush  (rp_flush),
      .i_wr_valid  (i_wr_valid),
      .i_wr_addr   (wr_pos_r),
      .i_wr_start  (i_wr_start),
      .i_wr_last   (i_wr_last),
      .i_wr_stomp  (i_wr_stomp),
      .i_wr_bytes  (i_wr_bytes),
      .i_wr_data   (i_wr_data),
      .i_rd_go     (rd_go),
      .i_rd_addr   (rd_pos_r[ADDR_W-1:0]),
      .i_rd_wait   (rd_wait_r),
      .i_pop       (i_rp_pop),
      .o_empty     (fifo_empty),
      .o_count     (fifo_count),
      .o_head_fault(head_fault),
      .o_head_start(head_start),
      .o_head_last (head_last),
      .o_head_stomp(head_stomp),
      .o_head_bytes(head_bytes),
      .o_head_data (head_data),
      .o_ecc_single(o_ecc_single),
      .o_ecc_double(o_ecc_double),
      .o_fault     (o_fault)
  );

  // A restart taken at this boundary flushes the queue, so no beat leaves with it
  assign o_rp_valid = !fifo_empty && !head_fault && replaying_r && !rp_take;
  assign o_rp_start = head_start;
  assign o_rp_last  = head_last;
  assign o_rp_stomp = head_stomp;
  assign o_rp_bytes = head_bytes;
  assign o_rp_data  = head_data;

  // Charge, refund and release replay room
  // Room is charged at commit, and the allocator flushes the commits queued
  // for a downed output without a refund, also for a few cycles after the link
  // returns. Pending charges are therefore cleared for as long as the port is
  // DOWN, which lasts at least the quiet time. A
  // management packet is charged by hiding its beats from the allocator for a
  // cycle first, so a commit in the cycle of its charge cannot overrun.
  logic [ROOM_W-1:0] charge_in;
  logic [ROOM_W-1:0] refund_in;
  logic [ROOM_W-1:0] dec_in;
  logic [ROOM_W-1:0] mgmt_in;
  logic [ROOM_W-1:0] pend_up;
  logic [ROOM_W-1:0] pend_down;
  logic [ROOM_W-1:0] pend_nxt;
  logic [ROOM_W-1:0] room_now_r;
  logic [ CUM_W-1:0] cum_tail_nxt;
  logic [ROOM_W-1:0] room_nxt;
  logic              hide_r;
  logic              hide_nxt;
  logic [ROOM_W-1:0] room_r;
  logic              slot_free;

  assign charge_in    = i_charge.valid ? ROOM_W'(i_charge.beats) : '0;
  assign refund_in    = i_refund.valid ? ROOM_W'(i_refund.beats) : '0;
  assign dec_in       = i_pend_dec ? ROOM_W'(i_pend_beats) : '0;
  assign mgmt_in      = ROOM_W'(i_mgmt_beats);

  assign o_mgmt_grant = i_mgmt_wait && hide_r && (room_now_r >= charge_in + mgmt_in) && slot_free;
  assign hide_nxt     = i_mgmt_wait && !o_mgmt_grant;

  always_comb begin
    pend_up   = pend_r + charge_in + (o_mgmt_grant ? mgmt_in : '0);
    pend_down = refund_in + dec_in;
    pend_nxt  = (pend_up > pend_down) ? pend_up - pend_down : '0;
    if (!i_link_ok || i_down) begin
      pend_nxt = '0;
    end
  end

  // Work out the released charge as cum_tail_r takes it
  always_comb begin
    cum_tail_nxt = cum_tail_r;
    if (flush) begin
      cum_tail_nxt = cum_r;
    end else if (ack_b_r) begin
      cum_tail_nxt = ack_all_r ? all_cum_r : slot_rd_data.cum;
    end
  end

  // Count the packets charged and not yet sent
  // The start table has one entry per LSN modulo REPLAY_BEATS, so the room
  // shown also stops at REPLAY_BEATS - 1 packets charged or outstanding, or a
  // run of one-beat packets would overwrite the oldest packet's entry. An ACK
  // frees entries from the next cycle, as it does beats.
  localparam logic [LSN_W-1:0] MAX_PKTS = LSN_W'(REPLAY_BEATS - 1);

  logic [ROOM_W-1:0] pend_pkts_r;
  logic [ROOM_W-1:0] pend_pkts_up;
  logic [ROOM_W-1:0] pend_pkts_down;
  logic [ROOM_W-1:0] pend_pkts_nxt;
  logic [ LSN_W-1:0] pkts_used;

  // A management packet also needs an entry beside a commit in its cycle
  assign pkts_used = LSN_W'(pend_pkts_r) + out_count_r + LSN_W'(i_charge.valid);
  assign slot_free = pkts_used < MAX_PKTS;

  always_comb begin
    pend_pkts_up   = pend_pkts_r + ROOM_W'(i_charge.valid) + ROOM_W'(o_mgmt_grant);
    pend_pkts_down = ROOM_W'(i_refund.valid) + ROOM_W'(i_pend_dec);
    pend_pkts_nxt  = (pend_pkts_up > pend_pkts_down) ? pend_pkts_up - pend_pkts_down : '0;
    if (!i_link_ok || i_down) begin
      pend_pkts_nxt = '0;
    end
  end

  // Show no more beats than free entries
  // The allocator makes up to three commits against one value of the room and
  // takes each commit's beats off it. A packet has at least one beat, so a room
  // of at most the free entries keeps those commits within the table.
  // Every term of the room is worked out for both values of issue_new and of
  // the management grant, and those late signals choose among the results at
  // the end. A charge, refund or issue then passes through one sum, a compare
  // and a few multiplexers. The clamps at zero of the pending counts and of
  // the shown room become choices between sums that are formed beside them.
  // The sums are exact while the counts stay within the buffer, which the
  // assertions below check.
  localparam int SUM_W = LSN_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic                                     keep;
  logic [CUM_W-1:0]                         held_now;
  logic [      1:0][ROOM_W-1:0]             base_room;
  logic [      1:0][       1:0][ROOM_W-1:0] room_opt;
  logic [      1:0][       1:0][ROOM_W-1:0] beats_opt;
  sum_t                                     pend_in;
  sum_t                                     pkts_in;
  sum_t                                     hide_in;
  sum_t                                     full_room;
  sum_t                                     pend_room;
  sum_t                                     full_entries;
  sum_t                                     pend_entries;
  logic                                     pend_over;
  logic                                     pkts_over;
  logic                                     room_first;
  sum_t                                     shown;

  assign keep = i_link_ok && !i_down;

  assign held_now = cum_r - cum_tail_nxt;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      // Take the unreleased charge off the full buffer
      base_room[n] = FULL_ROOM - ROOM_W'(held_now) - ROOM_W'(n == 1 ? i_issue_beats : '0);

      for (int g = 0; g < 2; g++) begin
        // Find whether the pending counts stay above zero
        pend_in = sum_t'(pend_r) + sum_t'(charge_in) + ((g == 1) ? sum_t'(mgmt_in) : '0);
        pkts_in = sum_t'(pend_pkts_r) + sum_t'(i_charge.valid) + sum_t'(g);
        pend_over = keep && (pend_in > sum_t'(refund_in) + sum_t'(dec_in));
        pkts_over = keep && (pkts_in > sum_t'(i_refund.valid) + sum_t'(i_pend_dec));
        hide_in = (g == 0 && i_mgmt_wait) ? sum_t'(mgmt_in) : '0;

        // Form the room and the free entries with and without the pending counts
        full_room = sum_t'(base_room[n]) - hide_in;
        pend_room = sum_t'(base_room[n]) - sum_t'(pend_r) - sum_t'(charge_in) -
            ((g == 1) ? sum_t'(mgmt_in) : '0) + sum_t'(refund_in) + sum_t'(dec_in) - hide_in;
        full_entries = sum_t'(MAX_PKTS) - sum_t'(out_count_r) - sum_t'(n) - hide_in;
        pend_entries = sum_t'(MAX_PKTS) - sum_t'(out_count_r) - sum_t'(n) - sum_t'(pend_pkts_r) -
            sum_t'(i_charge.valid) - sum_t'(g) + sum_t'(i_refund.valid) + sum_t'(i_pend_dec) -
            hide_in;

        // Compare each pair of room and entries
        case ({
          pend_over, pkts_over
        })
          2'b11:   room_first = pend_room < pend_entries;
          2'b10:   room_first = pend_room < full_entries;
          2'b01:   room_first = full_room < pend_entries;
          default: room_first = full_room < full_entries;
        endcase

        // Take the smaller, clamped at zero
        if (room_first) begin
          shown = pend_over ? pend_room : full_room;
        end else begin
          shown = pkts_over ? pend_entries : full_entries;
        end
        beats_opt[n][g] = (shown < 0) ? '0 : ROOM_W'(shown);
        room_opt[n][g]  = pend_over ? ROOM_W'(pend_room + hide_in) : base_room[n];
      end
    end
  end

  assign room_nxt = room_opt[issue_new][o_mgmt_grant];

  // Keep the room for the management grant
  // room_now_r is the room left by the previous cycle's charges, so the grant
  // does not wait on the counters' subtractions.
  always_ff @(posedge i_clk) begin
    if (clear) begin
      room_now_r <= FULL_ROOM;
    end else begin
      room_now_r <= room_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      pend_r      <= '0;
      pend_pkts_r <= '0;
      hide_r      <= 1'b0;
      room_r      <= '0;
    end else begin
      pend_r      <= pend_nxt;
      pend_pkts_r <= pend_pkts_nxt;
      hide_r      <= hide_nxt;
      room_r      <= beats_opt[issue_new][o_mgmt_grant];
    end
  end

  assign o_room = room_r;

  // Count the packets flushed at a restart
  // Packets counted when the link dropped them are left out. None of them can
  // be acknowledged, because none reached the partner whole, and no ACK is
  // taken between the drop and the flush.
  logic [LSN_W-1:0] early_r;
  logic [LSN_W-1:0] flush_pkts;

  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      early_r <= '0;
    end else if (i_early) begin
      early_r <= early_r + LSN_W'(1);
    end
  end

  assign flush_pkts    = (win_count_r > early_r) ? win_count_r - early_r : '0;
  assign o_flush_valid = flush && (flush_pkts != '0);
  assign o_flush_count = REPLAY_W'(flush_pkts);

  logic unused_bits;
  assign unused_bits = ^{
    slot_rd_entry[ENTRY_W-1:START_W], i_cfg, i_charge.vl, i_charge.credits, i_refund.vl,
    i_refund.credits
  };

  // Assertions
`ifndef SYNTHESIS
  logic             check_on;
  logic [CUM_W-1:0] held;
  assign check_on = !clear;
  assign held     = cum_r - cum_tail_r;

  a_room_not_negative :
  assert property (@(posedge i_clk) disable iff (!check_on)
    {1'b0, pend_r} + (ROOM_W + 1)'(held) <= (ROOM_W + 1)'(REPLAY_BEATS))
  else $error("port %0d: replay room below zero, %0d pending and %0d held", PORT, pend_r, held);

  a_outstanding_below_buffer :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (next_lsn_r - old_lsn_r) < LSN_W'(REPLAY_BEATS))
  else $error("port %0d: %0d packets outstanding", PORT, next_lsn_r - old_lsn_r);

  a_window_front :
  assert property (@(posedge i_clk) disable iff (!check_on)
    front_lsn_r == (ack_b_r ? ack_lsn_r : old_lsn_r))
  else $error("port %0d: window front %0d, oldest LSN %0d", PORT, front_lsn_r, old_lsn_r);

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!check_on) win_count_r == next_lsn_r - front_lsn_r)
  else
    $error(
        "port %0d: window of %0d packets from LSN %0d, next LSN %0d",
        PORT,
        win_count_r,
        front_lsn_r,
        next_lsn_r
    );

  a_room_now :
  assert property (@(posedge i_clk) disable iff (!check_on)
    room_now_r == FULL_ROOM - pend_r - ROOM_W'(held))
  else
    $error(
        "port %0d: room kept as %0d, counters give %0d",
        PORT,
        room_now_r,
        FULL_ROOM - pend_r - ROOM_W'(held)
    );

  a_window_end :
  assert property (@(posedge i_clk) disable iff (!check_on) end_lsn_r == next_lsn_r)
  else $error("port %0d: window end %0d, next LSN %0d", PORT, end_lsn_r, next_lsn_r);

  a_table_address :
  assert property (@(posedge i_clk) disable iff (!check_on) slot_wr_addr_r == next_lsn_r[ADDR_W-1:0])
  else $error("port %0d: start table written at %0d for LSN %0d", PORT, slot_wr_addr_r, next_lsn_r);

  a_outstanding_count :
  assert property (@(posedge i_clk) disable iff (!check_on) out_count_r == next_lsn_r - old_lsn_r)
  else
    $error(
        "port %0d: %0d packets counted outstanding, next LSN %0d, oldest %0d",
        PORT,
        out_count_r,
        next_lsn_r,
        old_lsn_r
    );

  a_room_within_entries :
  assert property (@(posedge i_clk) disable iff (!check_on)
    LSN_W'(room_r) + LSN_W'(pend_pkts_r) + out_count_r <= MAX_PKTS)
  else
    $error(
        "port %0d: room of %0d beats with %0d packets charged and %0d outstanding",
        PORT,
        room_r,
        pend_pkts_r,
        out_count_r
    );

  a_positions_in_buffer :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (head_r - tail_r) <= POS_W'(REPLAY_BEATS))
  else $error("port %0d: replay buffer holds %0d beats", PORT, head_r - tail_r);

  a_lsn_in_order :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_issue && i_issue_first && !flush |=> next_lsn_r == $past(
      next_lsn_r
  ) + LSN_W'(1))
  else $error("port %0d: LSN did not advance by one", PORT);

  a_no_issue_while_blocked :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_issue && i_issue_first |-> !replaying_r && !rp_req_r)
  else $error("port %0d: new packet sent during a replay", PORT);

  a_no_issue_at_restart :
  assert property (@(posedge i_clk) disable iff (!check_on) !(i_issue && flush))
  else $error("port %0d: beat stored in the cycle of a restart", PORT);

  a_replay_at_boundary :
  assert property (@(posedge i_clk) disable iff (!check_on) rp_take |-> i_boundary)
  else $error("port %0d: replay started inside a packet", PORT);

  a_replay_starts_with_start :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_rp_pop && i_boundary |-> o_rp_start && o_rp_valid)
  else $error("port %0d: replay resumed at a beat that starts no packet", PORT);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!check_on) i_rp_pop |-> o_rp_valid)
  else $error("port %0d: replay beat taken while none is ready", PORT);

  a_early_in_window :
  assert property (@(posedge i_clk) disable iff (!check_on) early_r <= win_count_r)
  else
    $error(
        "port %0d: %0d packets counted at a drop in a window of %0d", PORT, early_r, win_count_r
    );

  a_no_early_at_flush :
  assert property (@(posedge i_clk) disable iff (!check_on) !(i_early && flush))
  else $error("port %0d: packet counted at a drop in the cycle of a flush", PORT);
`endif

endmodule
