// Replay buffer and go-back-N replay
module iw_tx_replay
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic i_clear,
    input logic i_flush,
    input cfg_t i_cfg,

    // Sender issue stage
    input  logic               i_issue,
    input  logic               i_issue_first,
    input  logic [BEATS_W-1:0] i_issue_beats,
    input  logic               i_pend_dec,
    input  logic [BEATS_W-1:0] i_pend_beats,
    input  logic [BEATS_W-1:0] i_ret_beats,
    input  logic               i_mgmt_issue,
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
    output logic                  o_mgmt_charged,
    output logic    [ REPLAY_W:0] o_room,

    // Events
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

  // A port reset and a link drop flush the buffer as a restart does, so its
  // packets are counted
  logic clear;
  logic flush;
  assign clear = !i_rst_n;
  assign flush = i_flush || i_clear;

  // Keep the sequence and position state
  // Positions count beats modulo twice the buffer, so a full buffer differs from
  // an empty one. Charges are counted apart from positions because a packet's
  // LEN is charged before its beats are written, and a packet cut short gives
  // the rest back only after its last beat.
  logic [ LSN_W-1:0] next_lsn_r;
  logic [ LSN_W-1:0] old_lsn_r;
  logic [ POS_W-1:0] head_r;
  logic [ POS_W-1:0] tail_r;
  logic [ADDR_W-1:0] wr_pos_r;
  logic [ CUM_W-1:0] cum_r;
  logic [ CUM_W-1:0] cum_tail_r;
  logic [ROOM_W-1:0] pend_r;

  // Add a new packet's charge a cycle late, and take back the unsent beats of
  // a packet cut short
  // Both lag the beat that sets them by a cycle, which keeps the staging head
  // off the room, so every reader of the cumulative charge takes it from
  // cum_now.
  logic [ CUM_W-1:0] cum_add_r;
  logic [ CUM_W-1:0] cum_now;

  assign cum_now = cum_r + cum_add_r - CUM_W'(i_ret_beats);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      cum_add_r <= '0;
    end else begin
      cum_add_r <= (i_issue && i_issue_first) ? CUM_W'(i_issue_beats) : '0;
    end
  end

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
      cum_r <= cum_now;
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
      .i_wr_data(ENTRY_W'({head_r, cum_now})),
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
  (* keep *) logic [LSN_W-1:0] ack_count;
  (* keep *) logic [LSN_W-1:0] keep_count_2;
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

  // Build the next count four ways and choose last
  // The ACK check and the issue from the staging sideband both arrive late,
  // so every sum is formed beside them and they only pick one.
  // A copy of the window end plus one keeps the adder off the ACK's LSN.
  //
  // Each count also keeps a copy of itself plus one. Synthesis folds a choice
  // between a sum and its base into one adder whose carry is the choice, which
  // put the staging sideband's issue at the head of a carry chain, so the issue
  // only picks between registers or between sums of different registers.
  logic [LSN_W-1:0] end_next_r;
  logic [LSN_W-1:0] end_next_2_r;
  (* keep *) logic [LSN_W-1:0] ack_count_next;
  (* keep *) logic [LSN_W-1:0] ack_count_next_2;
  logic [LSN_W-1:0] win_inc_r;
  logic [LSN_W-1:0] win_inc_nxt;
  logic [LSN_W-1:0] out_inc_r;
  logic [LSN_W-1:0] out_take;
  logic [LSN_W-1:0] out_base;
  logic [LSN_W-1:0] out_base_inc;
  logic [LSN_W-1:0] out_base_inc_2;
  logic [LSN_W-1:0] out_count_nxt;
  logic [LSN_W-1:0] out_inc_nxt;

  // Keep the four sums apart
  // Without the keep, synthesis shares one subtractor among the ACK's sums
  // behind a choice of its operand, which puts the issue back at the head of
  // its carry chain.
  assign ack_count        = end_lsn_r - i_seq_lsn;
  assign ack_count_next   = end_next_r - i_seq_lsn;
  assign ack_count_next_2 = end_next_2_r - i_seq_lsn;
  assign keep_count_2     = win_count_r + LSN_W'(2);

  always_comb begin
    case ({
      seq_ok, issue_new
    })
      2'b11: begin
        win_count_nxt = ack_count_next;
        win_inc_nxt   = ack_count_next_2;
      end
      2'b10: begin
        win_count_nxt = ack_count;
        win_inc_nxt   = ack_count_next;
      end
      2'b01: begin
        win_count_nxt = win_inc_r;
        win_inc_nxt   = keep_count_2;
      end
      default: begin
        win_count_nxt = win_count_r;
        win_inc_nxt   = win_inc_r;
      end
    endcase
    out_take       = ack_b_r ? ack_dist_r : '0;
    out_base       = out_count_r - out_take;
    out_base_inc   = out_inc_r - out_take;
    out_base_inc_2 = out_count_r + LSN_W'(2) - out_take;
    out_count_nxt  = issue_new ? out_base_inc : out_base;
    out_inc_nxt    = issue_new ? out_base_inc_2 : out_base_inc;
  end

  // Count the packets past the window front and past the oldest kept
  always_ff @(posedge i_clk) begin
    if (clear || flush) begin
      front_lsn_r  <= '0;
      end_lsn_r    <= '0;
      end_next_r   <= LSN_W'(1);
      end_next_2_r <= LSN_W'(2);
      win_count_r  <= '0;
      win_inc_r    <= LSN_W'(1);
      out_count_r  <= '0;
      out_inc_r    <= LSN_W'(1);
    end else begin
      if (seq_ok) begin
        front_lsn_r <= i_seq_lsn;
      end
      if (issue_new) begin
        end_lsn_r    <= end_lsn_r + LSN_W'(1);
        end_next_r   <= end_next_r + LSN_W'(1);
        end_next_2_r <= end_next_2_r + LSN_W'(1);
      end
      win_count_r <= win_count_nxt;
      win_inc_r   <= win_inc_nxt;
      out_count_r <= out_count_nxt;
      out_inc_r   <= out_inc_nxt;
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
      all_cum_r  <= cum_now;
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
      cum_tail_r <= cum_now;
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
      .PREFETCH(PREFETCH)
  ) u_store (
      .i_clk       (i_clk),
      .i_port      (i_port),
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
  // Room is charged at commit and stays pending until the packet's first beat
  // leaves the staging FIFO, sent or discarded. Every committed packet reaches
  // the FIFO unless its input's reset cancels it with a refund, so the pending
  // counts are exact and never cleared. A management packet is charged by
  // hiding its beats from the allocator for a cycle first, so a commit in the
  // cycle of its charge cannot overrun.
  localparam logic [LSN_W-1:0] MAX_PKTS = LSN_W'(REPLAY_BEATS - 1);
  localparam logic [ROOM_W-1:0] MGMT_MAX_BEATS = ROOM_W'((MGMT_MAX_BYTES + BEAT_BYTES - 1) / BEAT_BYTES);

  logic [ROOM_W-1:0] charge_in;
  logic [ROOM_W-1:0] refund_in;
  logic [ROOM_W-1:0] dec_in;
  logic [ROOM_W-1:0] mgmt_in;
  logic [ROOM_W-1:0] mgmt_beats_r;
  logic [ROOM_W-1:0] room_now_r;
  logic              hide_r;
  logic              hide_nxt;
  logic              mgmt_pend_r;
  logic [ROOM_W-1:0] room_r;
  logic [ROOM_W-1:0] pend_pkts_r;
  logic [ LSN_W-1:0] pkts_used;
  logic              slot_free;

  assign charge_in = i_charge.valid ? ROOM_W'(i_charge.beats) : '0;
  assign refund_in = i_refund.valid ? ROOM_W'(i_refund.beats) : '0;
  assign dec_in    = i_pend_dec ? ROOM_W'(i_pend_beats) : '0;
  assign mgmt_in   = mgmt_beats_r;

  // Keep the management beats a cycle
  // The byte count comes late from the registers and would otherwise start the
  // room's sums. It holds while a request waits, and the grant and the pending
  // charge come a cycle or more after the request rises, so they take the copy.
  // The hide takes the largest management packet, because it also covers the
  // request's first cycle.
  always_ff @(posedge i_clk) begin
    mgmt_beats_r <= ROOM_W'(i_mgmt_beats);
  end

  // Grant a waiting management packet its charge
  // The start table also needs an entry for it beside a commit in its cycle.
  // The charge only picks between compares formed beside it.
  logic [ROOM_W:0] room_left;

  assign pkts_used = LSN_W'(pend_pkts_r) + out_count_r;
  assign slot_free = i_charge.valid ? (pkts_used < MAX_PKTS - LSN_W'(1)) : (pkts_used < MAX_PKTS);
  assign room_left = {1'b0, room_now_r} - {1'b0, mgmt_in};
  assign o_mgmt_grant = i_mgmt_wait && hide_r && !room_left[ROOM_W] &&
      (room_left[ROOM_W-1:0] >= charge_in) && slot_free;
  assign hide_nxt = i_mgmt_wait && !o_mgmt_grant;

  // Hold the management charge until the packet starts
  always_ff @(posedge i_clk) begin
    if (clear || i_clear || i_mgmt_issue) begin
      mgmt_pend_r <= 1'b0;
    end else if (o_mgmt_grant) begin
      mgmt_pend_r <= 1'b1;
    end
  end

  assign o_mgmt_charged = mgmt_pend_r;

  // Count data commits not yet started, in beats and in packets
  always_ff @(posedge i_clk) begin
    if (clear) begin
      pend_r      <= '0;
      pend_pkts_r <= '0;
    end else begin
      pend_r <= pend_r + charge_in - refund_in - dec_in;
      pend_pkts_r <= pend_pkts_r + ROOM_W'(i_charge.valid) - ROOM_W'(i_refund.valid) -
          ROOM_W'(i_pend_dec);
    end
  end

  // Show no more beats than free entries
  // The allocator makes up to three commits against one value of the room and
  // takes each commit's beats off it. A packet has at least one beat, so a room
  // of at most the free entries keeps those commits within the table. The
  // start table has one entry per LSN modulo REPLAY_BEATS, so a run of
  // one-beat packets would otherwise overwrite the oldest packet's entry.
  //
  // The room leaves out the packet that starts in this cycle. Its start moves
  // its beats from pending to held and its entry from pending to outstanding,
  // which leaves the room unchanged, and a packet discarded at its start only
  // returns room a cycle late. This keeps the staging head off the room.
  localparam int SUM_W = LSN_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [      2:0][1:0][ROOM_W-1:0] room_opt;
  logic [      2:0][1:0][ROOM_W-1:0] beats_opt;

  // Take the held charge as its two ends
  // The held count is the cumulative charge less the tail's, modulo the
  // counters' wrap. Each sum takes both ends as terms, once as they are and
  // once for a wrapped tail, and the compare of the ends picks one at the
  // end, so the ACK's tail and the start table's entry meet one carry chain.
  logic [CUM_W-1:0] tail_now;
  logic             held_wrap;

  assign tail_now  = ack_b_r ? (ack_all_r ? all_cum_r : slot_rd_data.cum) : cum_tail_r;
  assign held_wrap = cum_r < tail_now;

  // Keep the pending add and the return as separate terms of the room's sum
  // A flush releases everything, and it picks a sum without the held charge
  // at the end, because a port reset arrives late.
  logic [CUM_W-1:0]                  add_term;
  logic [CUM_W-1:0]                  ret_term;

  assign add_term = cum_add_r;
  assign ret_term = CUM_W'(i_ret_beats);

  // Form the room and the free entries without the charge, then take the
  // charge off both beside the compare that picks the smaller. The charge
  // arrives late from the allocator, so it meets a subtraction and a compare
  // of its own six bits, and the multiplexers.
  //
  // The sums and compares with the charge are split at its width. The upper
  // part of each is formed ahead, once as it is and once less one, and the
  // borrow of the lower part picks between them. Both are whole sums of the
  // same terms, so neither waits for the other. The kept nets stop synthesis
  // from folding this back into one carry chain from the charge.
  localparam int HELD_PLAIN = 0;
  localparam int HELD_WRAPPED = 1;
  localparam int FLUSHED = 2;

  logic [BEATS_W-1:0] charge_low;
  logic [        1:0] room_case;

  assign charge_low = i_charge.valid ? i_charge.beats : '0;
  assign room_case  = flush ? 2'(FLUSHED) : (held_wrap ? 2'(HELD_WRAPPED) : 2'(HELD_PLAIN));

  for (genvar c = 0; c < 3; c++) begin : g_case
    for (genvar g = 0; g < 2; g++) begin : g_grant
      sum_t                          mgmt_part;
      sum_t                          hide_in;
      sum_t                          room_base;
      sum_t                          entries_base;
      sum_t                          base_diff;
      (* keep *) sum_t               room_ahead;
      (* keep *) sum_t               room_ahead_less;
      (* keep *) sum_t               entries_ahead;
      (* keep *) sum_t               entries_less;
      (* keep *) logic [BEATS_W:0]   diff_low_inc;
      (* keep *) logic [ ROOM_W-1:0] room_after;
      logic                          diff_small;
      logic                          diff_minus_one;
      logic          [BEATS_W:0]     room_low;
      sum_t                          room_cand;
      sum_t                          entries_cand;
      logic                          room_smaller;
      sum_t                          shown;

      assign mgmt_part = (mgmt_pend_r || (g == 1)) ? sum_t'(mgmt_in) : '0;
      assign hide_in   = (g == 0 && i_mgmt_wait) ? sum_t'(MGMT_MAX_BEATS) : '0;

      // Take the held and pending charges off the full buffer
      if (c == FLUSHED) begin : g_flushed
        assign room_base = sum_t'(FULL_ROOM) - sum_t'(pend_r) + sum_t'(refund_in) - mgmt_part;
      end else begin : g_held
        assign room_base = sum_t'(FULL_ROOM) - sum_t'(pend_r) + sum_t'(refund_in) - mgmt_part -
            sum_t'(cum_r) + sum_t'(tail_now) - sum_t'((c == HELD_WRAPPED) ? 2 ** CUM_W : 0) -
            sum_t'(add_term) + sum_t'(ret_term);
      end
      assign entries_base = sum_t'(MAX_PKTS) - sum_t'(out_count_r) - sum_t'(pend_pkts_r) +
          sum_t'(i_refund.valid) - sum_t'(mgmt_pend_r || (g == 1));
      assign base_diff = room_base - entries_base;

      // Form the parts that do not wait for the charge
      assign room_ahead      = room_base - hide_in;
      assign room_ahead_less = room_base - hide_in - sum_t'(2 ** BEATS_W);
      assign entries_ahead   = entries_base - hide_in;
      assign entries_less    = entries_base - hide_in - sum_t'(1);
      assign diff_low_inc    = {1'b0, base_diff[BEATS_W-1:0]} + (BEATS_W + 1)'(1);
      assign diff_small      = base_diff[SUM_W-1:BEATS_W] == '0;
      assign diff_minus_one  = base_diff == -sum_t'(1);

      // Take the charge off both
      assign room_low = {1'b0, room_ahead[BEATS_W-1:0]} - {1'b0, charge_low};
      assign room_cand = {
        room_low[BEATS_W] ? room_ahead_less[SUM_W-1:BEATS_W] : room_ahead[SUM_W-1:BEATS_W],
        room_low[BEATS_W-1:0]
      };
      assign entries_cand = i_charge.valid ? entries_less : entries_ahead;

      // Test base_diff < charge - 1 without the charge's decrement
      // A base_diff in 0 to 63 is below it when one more is below the charge.
      always_comb begin
        if (!i_charge.valid) begin
          room_smaller = base_diff[SUM_W-1];
        end else if (base_diff[SUM_W-1]) begin
          room_smaller = !(diff_minus_one && (i_charge.beats == '0));
        end else begin
          room_smaller = diff_small && (diff_low_inc < {1'b0, i_charge.beats});
        end
      end

      // Take the smaller, less a waiting management packet, clamped at zero
      assign shown = room_smaller ? room_cand : entries_cand;
      assign beats_opt[c][g] = shown[SUM_W-1] ? '0 : ROOM_W'(shown);

      // Keep each room for the grant apart, so the grant only picks one
      assign room_after     = ROOM_W'(room_base - sum_t'(charge_in));
      assign room_opt[c][g] = room_after;

      // The lower bits of the room less one step are those of the room
      logic unused_low;
      assign unused_low = ^room_ahead_less[BEATS_W-1:0];
    end
  end

  // Keep the room for the management grant
  // room_now_r is the room left by the previous cycle's charges, so the grant
  // does not wait on the counters' subtractions.
  always_ff @(posedge i_clk) begin
    if (clear) begin
      room_now_r <= FULL_ROOM;
      hide_r     <= 1'b0;
      room_r     <= '0;
    end else begin
      room_now_r <= room_opt[room_case][o_mgmt_grant];
      hide_r     <= hide_nxt;
      room_r     <= beats_opt[room_case][o_mgmt_grant];
    end
  end

  assign o_room = room_r;

  // Count every outstanding packet at a flush
  // A restart, a port reset and a link drop all flush. Nothing is stored or
  // acknowledged while the port is DOWN, so the flush at the drop takes every
  // packet lost with the link, and the one at the next restart finds none.
  assign o_flush_valid = flush && (win_count_r != '0);
  assign o_flush_count = REPLAY_W'(win_count_r);

  logic unused_bits;
  assign unused_bits = ^{
    slot_rd_entry[ENTRY_W-1:START_W], i_cfg, i_charge.vl, i_charge.credits, i_refund.vl,
    i_refund.credits
  };

  // Assertions
`ifndef SYNTHESIS
  logic              check_on;
  logic [ CUM_W-1:0] held;
  logic [ROOM_W-1:0] pend_all;
  assign check_on = !clear;
  assign held     = cum_now - cum_tail_r;
  assign pend_all = pend_r + (mgmt_pend_r ? mgmt_in : '0);

  a_room_not_negative :
  assert property (@(posedge i_clk) disable iff (!check_on)
    {1'b0, pend_all} + (ROOM_W + 1)'(held) <= (ROOM_W + 1)'(REPLAY_BEATS))
  else $error("port %0d: replay room below zero, %0d pending and %0d held", i_port, pend_all, held);

  a_pending_beats :
  assert property (@(posedge i_clk) disable iff (!check_on)
    {1'b0, pend_r} + {1'b0, charge_in} >= {1'b0, refund_in} + {1'b0, dec_in})
  else $error("port %0d: %0d beats pending, fewer than a start or refund takes", i_port, pend_r);

  a_pending_packets :
  assert property (@(posedge i_clk) disable iff (!check_on)
    pend_pkts_r + ROOM_W'(i_charge.valid) >= ROOM_W'(i_refund.valid) + ROOM_W'(i_pend_dec))
  else $error("port %0d: start or refund with no packet pending", i_port);

  a_outstanding_below_buffer :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (next_lsn_r - old_lsn_r) < LSN_W'(REPLAY_BEATS))
  else $error("port %0d: %0d packets outstanding", i_port, next_lsn_r - old_lsn_r);

  a_window_front :
  assert property (@(posedge i_clk) disable iff (!check_on)
    front_lsn_r == (ack_b_r ? ack_lsn_r : old_lsn_r))
  else $error("port %0d: window front %0d, oldest LSN %0d", i_port, front_lsn_r, old_lsn_r);

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!check_on) win_count_r == next_lsn_r - front_lsn_r)
  else
    $error(
        "port %0d: window of %0d packets from LSN %0d, next LSN %0d",
        i_port,
        win_count_r,
        front_lsn_r,
        next_lsn_r
    );

  a_room_now :
  assert property (@(posedge i_clk) disable iff (!check_on)
    room_now_r <= FULL_ROOM - pend_all - ROOM_W'(held))
  else
    $error(
        "port %0d: room kept as %0d, counters give %0d",
        i_port,
        room_now_r,
        FULL_ROOM - pend_all - ROOM_W'(held)
    );

  a_window_end :
  assert property (@(posedge i_clk) disable iff (!check_on)
    end_lsn_r == next_lsn_r && end_next_r == next_lsn_r + LSN_W'(1) &&
        end_next_2_r == next_lsn_r + LSN_W'(2))
  else $error("port %0d: window end %0d, next LSN %0d", i_port, end_lsn_r, next_lsn_r);

  a_count_copies :
  assert property (@(posedge i_clk) disable iff (!check_on)
    win_inc_r == win_count_r + LSN_W'(1) && out_inc_r == out_count_r + LSN_W'(1))
  else
    $error(
        "port %0d: count copies %0d and %0d, counts %0d and %0d",
        i_port,
        win_inc_r,
        out_inc_r,
        win_count_r,
        out_count_r
    );

  a_table_address :
  assert property (@(posedge i_clk) disable iff (!check_on) slot_wr_addr_r == next_lsn_r[ADDR_W-1:0])
  else
    $error("port %0d: start table written at %0d for LSN %0d", i_port, slot_wr_addr_r, next_lsn_r);

  a_outstanding_count :
  assert property (@(posedge i_clk) disable iff (!check_on) out_count_r == next_lsn_r - old_lsn_r)
  else
    $error(
        "port %0d: %0d packets counted outstanding, next LSN %0d, oldest %0d",
        i_port,
        out_count_r,
        next_lsn_r,
        old_lsn_r
    );

  a_room_within_entries :
  assert property (@(posedge i_clk) disable iff (!check_on)
    LSN_W'(room_r) + LSN_W'(pend_pkts_r) + LSN_W'(mgmt_pend_r) + out_count_r <= MAX_PKTS)
  else
    $error(
        "port %0d: room of %0d beats with %0d packets charged and %0d outstanding",
        i_port,
        room_r,
        pend_pkts_r,
        out_count_r
    );

  a_positions_in_buffer :
  assert property (@(posedge i_clk) disable iff (!check_on)
    (head_r - tail_r) <= POS_W'(REPLAY_BEATS))
  else $error("port %0d: replay buffer holds %0d beats", i_port, head_r - tail_r);

  a_lsn_in_order :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_issue && i_issue_first && !flush |=> next_lsn_r == $past(
      next_lsn_r
  ) + LSN_W'(1))
  else $error("port %0d: LSN did not advance by one", i_port);

  a_no_issue_while_blocked :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_issue && i_issue_first |-> !replaying_r && !rp_req_r)
  else $error("port %0d: new packet sent during a replay", i_port);

  a_no_issue_at_restart :
  assert property (@(posedge i_clk) disable iff (!check_on) !(i_issue && flush))
  else $error("port %0d: beat stored in the cycle of a restart", i_port);

  a_replay_at_boundary :
  assert property (@(posedge i_clk) disable iff (!check_on) rp_take |-> i_boundary)
  else $error("port %0d: replay started inside a packet", i_port);

  a_replay_starts_with_start :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_rp_pop && i_boundary |-> o_rp_start && o_rp_valid)
  else $error("port %0d: replay resumed at a beat that starts no packet", i_port);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!check_on) i_rp_pop |-> o_rp_valid)
  else $error("port %0d: replay beat taken while none is ready", i_port);

  a_mgmt_beats_held :
  assert property (@(posedge i_clk) disable iff (!check_on)
    o_mgmt_grant || mgmt_pend_r |-> mgmt_beats_r == ROOM_W'(i_mgmt_beats))
  else $error("port %0d: management length changed while its charge was taken", i_port);

  a_return_within_charge :
  assert property (@(posedge i_clk) disable iff (!check_on)
    CUM_W'(i_ret_beats) <= cum_r + cum_add_r - cum_tail_r)
  else $error("port %0d: %0d unsent beats returned, more than held", i_port, i_ret_beats);
`endif

endmodule
