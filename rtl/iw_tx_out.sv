// Transmit beat pipeline to the PCS
module iw_tx_out
  import iw_pkg::*;
  import iw_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic i_link_ok,
    input logic i_down,
    input logic i_restart,
    input logic i_flush,

    // Sender
    input  logic                   i_issue,
    input  logic                   i_issue_discard,
    input  tx_beat_t               i_beat,
    input  logic     [BYTES_W-1:0] i_crc_bytes,
    output logic                   o_room,
    output logic                   o_empty,

    // Beats of first transmissions, to the replay buffer
    output logic     o_wr_valid,
    output tx_beat_t o_wr_beat,

    // PCS transmit
    output logic               o_tx_valid,
    output logic               o_tx_start,
    output logic               o_tx_end,
    output logic [BYTES_W-1:0] o_tx_bytes,
    output logic [ BEAT_W-1:0] o_tx_data,
    input  logic               i_tx_ready,

    // Flush events
    input  logic                     i_flush_sender,
    input  logic                     i_flush_replay,
    input  logic [     REPLAY_W-1:0] i_flush_replay_count,
    output logic [FLUSH_COUNT_W-1:0] o_flush_count,

    // Packets sent
    output logic              o_tx_pkt,
    output logic [LANE_W-1:0] o_tx_pkt_lane
);

  localparam int DEPTH = TX_DEPTH;
  localparam int COUNT_W = TX_COUNT_W;
  localparam int WORD_BYTES = 4;
  localparam int WORD_BITS = 8 * WORD_BYTES;
  localparam int BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int WORD_LSB = $clog2(WORD_BYTES);
  localparam int PIPE_W = $clog2(DEPTH + 3);

  // Pipeline register, feeding the CRC and the beat FIFO
  logic                   p_valid_r;
  tx_beat_t               p_beat_r;
  logic     [BYTES_W-1:0] p_crc_bytes_r;
  logic     [COUNT_W-1:0] fifo_count;

  assign o_room = (COUNT_W'(p_valid_r) + fifo_count) < COUNT_W'(DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else begin
      p_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      p_beat_r      <= i_beat;
      p_crc_bytes_r <= i_crc_bytes;
    end
  end

  assign o_wr_valid = p_valid_r && p_beat_r.stored;
  assign o_wr_beat  = p_beat_r;

  // CRC over the outgoing bytes
  logic             crc_valid;
  logic [CRC_W-1:0] crc_value;

  iw_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p_valid_r),
      .i_start(p_beat_r.start),
      .i_end  (p_beat_r.last),
      .i_bytes(p_crc_bytes_r),
      .i_data (p_beat_r.data),
      .o_valid(crc_valid),
      .o_crc  (crc_value)
  );

  // Beats wait here, and a last beat waits for its CRC
  // Every beat stays CRC_LAT cycles, so a short packet's last beat meets its
  // CRC at the head and packets leave back to back. A count of entries that
  // are old enough stands in for a time stamp per entry.
  localparam int AGE = CRC_LAT - 1;

  logic     [    AGE-1:0] pushed_r;
  logic     [COUNT_W-1:0] aged_r;
  logic                   head_aged;
  tx_beat_t               head;
  logic                   fifo_empty;
  logic                   fifo_full;
  logic                   head_ok;
  logic                   out_load;

  iw_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tx_beat_t))
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (p_valid_r),
      .i_wdata(p_beat_r),
      .i_pop  (out_load),
      .o_rdata(head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  logic               crc_q_empty;
  logic               crc_q_full;
  logic [  CRC_W-1:0] crc_q_head;
  logic               crc_avail;
  logic               crc_use;
  logic [  CRC_W-1:0] crc_word;

  // A CRC that arrives as its beat leaves bypasses the queue
  assign crc_avail = !crc_q_empty || crc_valid;
  assign crc_word  = crc_q_empty ? crc_value : crc_q_head;
  assign crc_use   = out_load && head.last;

  // Queue the CRCs of last beats still waiting
  // An arriving CRC is written at the write pointer whether it is kept or
  // bypasses the queue, so the PCS's ready reaches only the pointers and the
  // count and not the enables of the 6 x 32 flops. That entry is free, or it
  // leaves in the same cycle, because the queue never overflows (a_crc_room).
  localparam int CRC_PTR_W = $clog2(DEPTH);
  localparam logic [CRC_PTR_W-1:0] CRC_LAST = CRC_PTR_W'(DEPTH - 1);

  logic [    CRC_W-1:0] crc_mem_r   [DEPTH];
  logic [CRC_PTR_W-1:0] crc_wr_r;
  logic [CRC_PTR_W-1:0] crc_rd_r;
  logic [  COUNT_W-1:0] crc_count_r;
  logic                 crc_push;
  logic                 crc_pop;

  assign crc_pop  = crc_use && !crc_q_empty;
  assign crc_push = crc_valid && !(crc_use && crc_q_empty) && (!crc_q_full || crc_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_wr_r    <= '0;
      crc_rd_r    <= '0;
      crc_count_r <= '0;
    end else begin
      if (crc_push) begin
        crc_wr_r <= (crc_wr_r == CRC_LAST) ? '0 : crc_wr_r + CRC_PTR_W'(1);
      end
      if (crc_pop) begin
        crc_rd_r <= (crc_rd_r == CRC_LAST) ? '0 : crc_rd_r + CRC_PTR_W'(1);
      end
      crc_count_r <= crc_count_r + COUNT_W'(crc_push) - COUNT_W'(crc_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_valid) begin
      crc_mem_r[crc_wr_r] <= crc_value;
    end
  end

  always_comb begin
    crc_q_head = crc_mem_r[0];
    for (int e = 1; e < DEPTH; e++) begin
      if (crc_rd_r == CRC_PTR_W'(e)) begin
        crc_q_head = crc_mem_r[e];
      end
    end
  end

  assign crc_q_empty = crc_count_r == '0;
  assign crc_q_full  = crc_count_r == COUNT_W'(DEPTH);

  // Place the CRC, stomped if the packet is bad
  tx_beat_t out_nxt;

  always_comb begin
    out_nxt = head;
    if (head.last) begin
      for (int w = 0; w < BEAT_WORDS; w++) begin
        if (head.bytes[BYTES_W-1:WORD_LSB] == (BYTES_W - WORD_LSB)'(w + 1)) begin
          out_nxt.data[w*WORD_BITS+:WORD_BITS] = crc_word ^ (head.stomp ? CRC_STOMP : '0);
        end
      end
    end
  end

  // PCS output register
  // While DOWN every beat is dropped here without waiting for the PCS, and so
  // is every beat issued before a restart, except one that was offered and
  // still waits for the PCS, because an offered beat must hold.
  logic                  out_valid_r;
  tx_beat_t              out_r;
  logic                  out_take;
  logic                  out_sent;
  logic                  out_wait_r;
  logic                  out_discard_r;
  logic                  out_discard;
  logic                  head_old;
  logic     [PIPE_W-1:0] stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      aged_r   <= '0;
    end else begin
      pushed_r <= {pushed_r[AGE-2:0], p_valid_r};
      aged_r   <= aged_r + COUNT_W'(pushed_r[AGE-1]) - COUNT_W'(out_load);
    end
  end

  assign head_aged = aged_r != '0;
  assign head_ok   = !fifo_empty && head_aged && (!head.last || crc_avail);
  // Take the beat whenever the PCS is ready, also in the cycle the link
  // falls, when it is lost as it would be a cycle later. This keeps the link
  // input off the beat and CRC queues.
  assign out_sent  = o_tx_valid && i_tx_ready;
  assign out_take  = out_valid_r && (i_tx_ready || i_down || out_discard);
  assign out_load  = head_ok && (!out_valid_r || out_take);

  // Mark the beats issued before the last flush as they are loaded
  // They leave in order ahead of every later beat, so the head is one of them
  // while the count still covers more than the beat in the register.
  assign head_old    = stale_r > PIPE_W'(out_valid_r);
  assign out_discard = out_discard_r || (i_restart && !out_wait_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wait_r    <= 1'b0;
      out_discard_r <= 1'b0;
    end else begin
      out_wait_r <= o_tx_valid && !i_tx_ready;
      if (out_load) begin
        out_discard_r <= i_restart || head_old;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (out_take) begin
      out_valid_r <= 1'b0;
    end
  end

  // Clear the beat's framing flags at reset
  // The PCS sees o_tx_start and o_tx_end in every cycle, so they must be
  // known from reset on, while the data and byte count can wait for a load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.start <= 1'b0;
      out_r.last  <= 1'b0;
    end else if (out_load) begin
      out_r <= out_nxt;
    end
  end

  assign o_tx_valid = out_valid_r && !out_discard && i_link_ok && !i_down;
  assign o_tx_start = out_r.start;
  assign o_tx_end   = out_r.last;
  assign o_tx_bytes = out_r.bytes;
  assign o_tx_data  = out_r.data;
  assign o_empty    = !p_valid_r && fifo_empty && !out_valid_r;

  // Count packets sent per lane
  logic              tx_pkt_r;
  logic [LANE_W-1:0] tx_pkt_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_pkt_r <= 1'b0;
    end else begin
      tx_pkt_r <= out_sent && out_r.last && out_r.packet;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_sent && out_r.last) begin
      tx_pkt_lane_r <= out_r.lane;
    end
  end

  assign o_tx_pkt      = tx_pkt_r;
  assign o_tx_pkt_lane = tx_pkt_lane_r;

  // Count the beats issued before the last flush
  // None of them is offered after the flush, and a packet of theirs that held
  // an LSN was counted by it. The beat that closes a packet cut by the flush
  // joins them. The sender issues it before any beat of the new session, so
  // the beats counted are still the oldest in the pipeline.
  logic [PIPE_W-1:0] pipe_count;
  logic              out_stale;

  assign pipe_count = PIPE_W'(p_valid_r) + PIPE_W'(fifo_count) + PIPE_W'(out_valid_r);
  assign out_stale  = stale_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else if (i_flush) begin
      stale_r <= pipe_count + PIPE_W'(i_issue) - PIPE_W'(out_take);
    end else begin
      stale_r <= stale_r + PIPE_W'(i_issue_discard) - PIPE_W'(out_take && out_stale);
    end
  end

  // Count flushed packets
  // A packet dropped at the sender, one whose last beat is dropped at the PCS
  // register and a replay-buffer flush can fall in one cycle, so they reach
  // the counter as one sum. A packet that holds an LSN is left to the replay
  // buffer's flush, which comes with the restart or the first cycle of DOWN,
  // so only first transmissions without an LSN are counted here. A packet
  // dropped at the sender joins the sum a cycle late, which keeps the staging
  // head off it.
  logic                     sender_drop_r;
  logic                     out_drop;
  logic                     out_counted;
  logic                     flush_output;
  logic [FLUSH_COUNT_W-1:0] flush_count_r;

  assign out_drop = out_take && (i_down || !i_link_ok || out_discard) && out_r.last &&
      out_r.packet && out_r.first;
  assign out_counted = out_r.gone || (out_r.held && (out_stale || i_flush || !i_link_ok));
  assign flush_output = out_drop && !out_counted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sender_drop_r <= 1'b0;
      flush_count_r <= '0;
    end else begin
      sender_drop_r <= i_flush_sender;
      flush_count_r <= FLUSH_COUNT_W'(sender_drop_r) + FLUSH_COUNT_W'(flush_output) +
          (i_flush_replay ? FLUSH_COUNT_W'(i_flush_replay_count) : '0);
    end
  end

  assign o_flush_count = flush_count_r;

  // Fields not read here
  logic unused_fields;
  assign unused_fields = ^{out_r.stomp, out_r.stored, fifo_full};

  // Assertions
`ifndef SYNTHESIS
  logic check_on;
  assign check_on = i_rst_n;

  a_pcs_hold :
  assert property (@(posedge i_clk) disable iff (!check_on)
    o_tx_valid && !i_tx_ready && i_link_ok |=> o_tx_valid && $stable(
      {o_tx_start, o_tx_end, o_tx_bytes, o_tx_data}
  ) || !i_link_ok)
  else $error("port %0d: PCS beat changed while not ready", i_port);

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!check_on) p_valid_r |-> !fifo_full || out_load)
  else $error("port %0d: beat FIFO overflow", i_port);

  a_aged_in_fifo :
  assert property (@(posedge i_clk) disable iff (!check_on) aged_r <= fifo_count)
  else $error("port %0d: %0d aged beats counted in a FIFO of %0d", i_port, aged_r, fifo_count);

  a_crc_room :
  assert property (@(posedge i_clk) disable iff (!check_on)
    crc_valid && !(crc_use && crc_q_empty) |-> !crc_q_full || crc_use)
  else $error("port %0d: CRC queue overflow", i_port);

  a_held_counted :
  assert property (@(posedge i_clk) disable iff (!check_on) out_drop && out_r.held |-> out_counted)
  else $error("port %0d: packet with an LSN dropped at the PCS register before a flush", i_port);

  a_flush_count_room :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_flush_replay |-> i_flush_replay_count < REPLAY_W'(REPLAY_BEATS))
  else $error("port %0d: replay flush of %0d packets", i_port, i_flush_replay_count);

  a_old_beat_offered :
  assert property (@(posedge i_clk) disable iff (!check_on)
    o_tx_valid && (out_stale || i_restart) |-> out_wait_r)
  else $error("port %0d: beat issued before a flush offered after it", i_port);

  a_discard_behind_old :
  assert property (@(posedge i_clk) disable iff (!check_on)
    i_issue_discard && !i_flush |-> stale_r == pipe_count)
  else $error("port %0d: closing beat of a cut packet behind beats of a new session", i_port);

  a_offered_kept :
  assert property (@(posedge i_clk) disable iff (!check_on) out_wait_r |-> !out_discard)
  else $error("port %0d: beat offered to the PCS dropped while it waits", i_port);

  // One end beat for every start beat on the PCS
  // DOWN and a restart cut a packet short without its end beat, as a reset
  // does. A restart drops at least the packet's last beat after the offered one.
  logic pcs_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_ok || i_down || (out_take && out_discard)) begin
      pcs_open_r <= 1'b0;
    end else if (out_sent) begin
      pcs_open_r <= !o_tx_end;
    end
  end

  a_pcs_framing :
  assert property (@(posedge i_clk) disable iff (!check_on) out_sent |-> o_tx_start == !pcs_open_r)
  else $error("port %0d: PCS start beat inside a packet or beat outside one", i_port);
`endif

endmodule
