// Host adapter at one switch port
typedef class tb_traffic;

typedef enum int {
  HOST_DOWN,
  HOST_INIT,
  HOST_CONFIRM,
  HOST_ACTIVE
} host_state_e;

class tb_host;
  localparam int QUIET_CYCLES = 64;

  int                  port;
  int                  lid;
  bit                  retry;
  tb_channel           chan;
  tb_scoreboard        sb;
  tb_traffic           source;

  // Link state
  host_state_e         state;
  longint              quiet_until;
  bit                  partner_active;
  bit                  nak_state;
  bit                  nak_due;
  longint              last_nak;
  int                  restarts;
  longint              restart_cycle;
  longint              active_cycle;

  // Transmit queues per lane and the packet on the wire
  tb_packet            txq                [   NUM_LANES] [$];
  tb_beat_t            cur                [           $];
  int                  cur_idle           [           $];
  int                  cur_idle_count;
  int unsigned         cur_id;
  int                  rr;
  int                  gap_pct;
  int                  load_pct;
  real                 pace_bytes;
  real                 pace_tokens;
  longint              pace_cycle;
  longint              credit_stalls;
  bit                  hold_tx;
  bit                  hold_after_restart;

  // Credit toward the switch, modulo 4,096
  bit           [11:0] limit              [NUM_DATA_VLS];
  bit           [11:0] charged            [NUM_DATA_VLS];
  bit           [11:0] sent               [NUM_DATA_VLS];

  // Retry state of the transmit side
  bit           [11:0] next_lsn;
  tb_packet            replay_q           [           $];
  int                  replay_pos;
  bit                  replay_wanted;
  longint              last_ack_cycle;
  int                  replay_timeout;
  int                  replays;

  // Control beats
  int                  ctl_interval;
  int                  ctl_threshold;
  longint              last_ctl;
  bit           [11:0] last_limit_sent    [NUM_DATA_VLS];
  int                  ctl_sent;
  int                  ctl_rcvd;
  longint              last_ctl_rx;
  longint              max_ctl_gap;
  longint              last_data_start;
  longint              last_data_end;

  // Receive side
  tb_beat_t            rx_beats           [           $];
  longint              rx_first_cycle;
  bit           [11:0] exp_lsn;
  longint              rx_blocks          [NUM_DATA_VLS];
  longint              raw_blocks         [NUM_DATA_VLS];
  longint              adv_limit          [NUM_DATA_VLS];
  longint              limit_now          [NUM_DATA_VLS];
  int                  grant              [NUM_DATA_VLS];
  bit                  withhold           [NUM_DATA_VLS];
  bit                  allow_cut;

  // A congested host frees at most free_blocks of each VL every free_period
  // cycles, and returns credit only for the blocks it has freed
  int                  free_blocks;
  int                  free_period;
  longint              held               [NUM_DATA_VLS];
  int                  cut_packets;

  // Faults asked of the host, for the retry tests
  int                  fault_lsn;
  int                  bad_rcvd;
  int                  all_rcvd           [   NUM_LANES];

  // CRC errors on first transmissions, per mille: at random, right behind a
  // packet of MAX_PKT_BEATS and right behind a damaged packet
  int                  crc_pm;
  int                  crc_after_large_pm;
  int                  crc_after_bad_pm;
  bit                  last_large;
  bit                  last_bad;

  // A test's own packets and control beats, sent as they are at the next packet
  // boundary, the packets in sequence and without credit
  tb_packet            raw_q              [           $];
  ctl_t                raw_ctl            [           $];
  longint              raw_ctl_cycle;

  // Data packets taken outside ACTIVE, which a test may allow: a partner drops them
  bit                  allow_inactive;
  int                  inactive_rcvd      [   NUM_LANES];

  // NAKs taken and the last control beat taken
  int                  naks_rcvd;
  ctl_t                last_ctl_in;

  // Most credit the partner offered at an active control beat, its limit less
  // the blocks charged, per VL and over all data VLs, modulo 4,096
  int                  offer_peak         [NUM_DATA_VLS];
  int                  offer_peak_sum;

  // Totals
  int                  data_sent;
  int                  data_rcvd;
  int                  dup_dropped;

  function new(int port, int lid, bit retry, tb_channel chan, tb_scoreboard sb);
    this.port = port;
    this.lid = lid;
    this.retry = retry;
    this.chan = chan;
    this.sb = sb;
    source = null;
    state = HOST_DOWN;
    quiet_until = -1;
    restarts = 0;
    restart_cycle = -1;
    active_cycle = -1;
    rr = 0;
    cur_idle_count = 0;
    cur_id = 0;
    gap_pct = 0;
    load_pct = 100;
    pace_bytes = 0.0;
    pace_tokens = 0.0;
    pace_cycle = 0;
    credit_stalls = 0;
    hold_tx = 1'b0;
    hold_after_restart = 1'b0;
    replay_timeout = 4096;
    replays = 0;
    ctl_interval = 64;
    ctl_threshold = 8;
    ctl_sent = 0;
    ctl_rcvd = 0;
    max_ctl_gap = 0;
    last_data_start = -1;
    last_data_end = -1;
    allow_cut = 1'b0;
    fault_lsn = -1;
    crc_pm = 0;
    crc_after_large_pm = 0;
    crc_after_bad_pm = 0;
    last_large = 1'b0;
    last_bad = 1'b0;
    foreach (offer_peak[v]) offer_peak[v] = 0;
    offer_peak_sum = 0;
    bad_rcvd = 0;
    foreach (all_rcvd[l]) all_rcvd[l] = 0;
    raw_ctl_cycle = -1;
    allow_inactive = 1'b0;
    foreach (inactive_rcvd[l]) inactive_rcvd[l] = 0;
    naks_rcvd = 0;
    last_ctl_in = '0;
    cut_packets = 0;
    data_sent   = 0;
    data_rcvd   = 0;
    dup_dropped = 0;
    foreach (grant[v]) begin
      grant[v] = 512;
      withhold[v] = 1'b0;
    end
    free_blocks = 0;
    free_period = 0;
    restart_state(0);
  endfunction

  // Clear the link state as link init asks
  function void restart_state(longint cycle);
    partner_active = 1'b0;
    nak_state = 1'b0;
    nak_due = 1'b0;
    last_nak = -1_000_000;
    next_lsn = '0;
    exp_lsn = '0;
    replay_q.delete();
    replay_pos = -1;
    replay_wanted = 1'b0;
    last_ack_cycle = cycle;
    last_ctl = -1_000_000;
    last_ctl_rx = -1;
    foreach (limit[v]) begin
      limit[v] = '0;
      charged[v] = '0;
      sent[v] = '0;
      rx_blocks[v] = 0;
      raw_blocks[v] = 0;
      held[v] = 0;
      limit_now[v] = grant[v];
      adv_limit[v] = grant[v];
      last_limit_sent[v] = '0;
    end
  endfunction

  function void fail(string msg);
    tb_report::fail($sformatf("host %0d: %s", port, msg));
  endfunction

  // Link up or down from the channel
  // Link init follows a quiet time after the link comes up
  function void link_change(bit up, longint cycle);
    cur.delete();
    cur_idle.delete();
    rx_beats.delete();
    state = HOST_DOWN;
    quiet_until = up ? cycle + QUIET_CYCLES : -1;
  endfunction

  // Restart the link with the link up, as a reset of this end would
  function void restart_link(longint cycle);
    tb_report::note($sformatf("host %0d: restarts its link", port));
    cur.delete();
    cur_idle.delete();
    rx_beats.delete();
    restart_state(cycle);
    enter(HOST_INIT);
  endfunction

  function void enqueue(tb_packet pkt);
    txq[vl_lane(pkt.hdr.vl)].push_back(pkt);
  endfunction

  function int queued();
    int n = (cur.size() != 0) + raw_q.size();
    foreach (txq[l]) n += txq[l].size();
    return n;
  endfunction

  // Packets queued here or still to come from the source
  function int busy();
    return queued() + ((source != null) ? source.remaining() : 0);
  endfunction

  // Credit free on a VL, taking a limit behind the charge as none
  function int credit_free(int vl);
    bit [11:0] free = limit[vl] - charged[vl];
    return free[11] ? 0 : int'(free);
  endfunction

  // Produce this cycle's beat toward the switch
  function tb_beat_t tx_step(longint cycle);
    tb_beat_t none = '0;
    if (free_period > 0 && cycle % free_period == 0) free_held();
    if (state == HOST_DOWN) begin
      if (quiet_until < 0 || cycle < quiet_until) return none;
      quiet_until = -1;
      restart_state(cycle);
      enter(HOST_INIT);
    end

    // Continue the packet on the wire, idling inside it on request
    if (cur.size() != 0) begin
      tb_beat_t beat;
      if (cur_idle.size() != 0 && cur_idle[0] > 0) begin
        cur_idle[0]--;
        cur_idle_count++;
        return none;
      end
      // Random gaps keep to MAX_RX_IDLE a packet, as the PCS must, and only a
      // planned stretch goes past it
      if (gap_pct > 0 && cur_idle_count < MAX_RX_IDLE && $urandom_range(99, 0) < gap_pct) begin
        cur_idle_count++;
        return none;
      end
      if (cur_idle.size() != 0) void'(cur_idle.pop_front());
      beat = cur.pop_front();
      if (cur.size() == 0 && cur_idle_count > MAX_RX_IDLE) sb.note_slow(port, cur_id);
      return beat;
    end

    // Send a control beat when one is due
    if (raw_ctl.size() != 0 && state == HOST_ACTIVE) return send_raw_ctl(cycle);
    if (ctl_due(cycle)) return send_ctl(cycle);
    if (state != HOST_ACTIVE || hold_tx) return none;

    // Replay go-back-N when asked or when ACKs stall
    if (retry && replay_q.size() != 0 && cycle - last_ack_cycle > replay_timeout) begin
      replay_wanted  = 1'b1;
      last_ack_cycle = cycle;
    end
    if (replay_wanted) begin
      replay_wanted = 1'b0;
      replay_pos = 0;
    end
    if (replay_pos >= 0 && replay_pos < replay_q.size()) begin
      tb_packet pkt = replay_q[replay_pos++];
      replays++;
      chan.wire_beats(pkt, 1'b0, cur);
      cur_idle.delete();
      cur_idle_count = 0;
      cur_id = pkt.id;
      return cur.pop_front();
    end
    replay_pos = -1;

    // Send a test's own packet ahead of the lanes
    if (raw_q.size() != 0) begin
      start_packet(raw_q.pop_front(), cycle);
      return cur.pop_front();
    end

    // Start a new packet
    if (source != null) source.refill(this, cycle);
    if (load_pct < 100 && $urandom_range(99, 0) >= load_pct) return none;

    // Pace starts to an average byte rate, letting at most one large packet of burst build up
    if (pace_bytes > 0.0) begin
      pace_tokens += pace_bytes * real'(cycle - pace_cycle);
      pace_cycle = cycle;
      if (pace_tokens > real'(MAX_PKT_BYTES)) pace_tokens = real'(MAX_PKT_BYTES);
      if (pace_tokens < 0.0) return none;
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      int l = (rr + i) % NUM_LANES;
      tb_packet pkt;
      if (txq[l].size() == 0) continue;
      pkt = txq[l][0];
      if (l < NUM_DATA_VLS && credit_free(l) < pkt.credits()) continue;
      void'(txq[l].pop_front());
      rr = (l + 1) % NUM_LANES;
      start_packet(pkt, cycle);
      if (pace_bytes > 0.0) pace_tokens -= real'(pkt.num_bytes);
      return cur.pop_front();
    end

    // Count idle cycles with packets waiting for credit
    if (queued() != 0) credit_stalls++;
    return none;
  endfunction

  // Charge, number and send a new data packet
  function void start_packet(tb_packet pkt, longint cycle);
    int l = lane_or_none(pkt.hdr.vl);
    pkt.hdr.lsn = retry ? next_lsn : '0;
    if (retry && int'(next_lsn) == fault_lsn && pkt.fault == FAULT_NONE) begin
      pkt.fault = FAULT_CRC;
      fault_lsn = -1;
      tb_report::note($sformatf("host %0d: LSN %0d goes out with a CRC error", port, pkt.hdr.lsn));
    end
    if (crc_pm > 0 || crc_after_large_pm > 0 || crc_after_bad_pm > 0) pick_crc_fault(pkt);
    if (retry) next_lsn++;
    if (retry && replay_q.size() == 0) last_ack_cycle = cycle;
    pkt.src = port;
    pkt.seal();
    if (l < NUM_DATA_VLS) begin
      charged[l] += 12'(pkt.credits());
      sent[l] += 12'(pkt.credits());
    end
    sb.note_injected(pkt, cycle);
    tb_report::trace(port, $sformatf("data out: %s lsn %0d", pkt.describe(), pkt.hdr.lsn));
    chan.wire_beats(pkt, 1'b1, cur);

    // Plan the idle cycles inside the packet, from its second beat
    cur_idle.delete();
    cur_idle_count = 0;
    cur_id = pkt.id;
    for (int b = 1; b < cur.size(); b++)
    cur_idle.push_back(pkt.idle_before.exists(b) ? pkt.idle_before[b] : 0);
    if (retry) replay_q.push_back(pkt);
    data_sent++;
  endfunction

  // Damage a data packet's CRC at the rate its place in the stream asks for
  function void pick_crc_fault(tb_packet pkt);
    int rate = last_bad ? crc_after_bad_pm : last_large ? crc_after_large_pm : crc_pm;
    bit data = lane_or_none(pkt.hdr.vl) < NUM_DATA_VLS;
    if (data && pkt.fault == FAULT_NONE && $urandom_range(999, 0) < rate) pkt.fault = FAULT_CRC;
    last_large = pkt.num_beats() == MAX_PKT_BEATS;
    last_bad   = pkt.fault != FAULT_NONE;
  endfunction

  function bit ctl_due(longint cycle);
    if (cycle - last_ctl >= ctl_interval) return 1'b1;
    if (state != HOST_ACTIVE) return 1'b0;
    if (nak_due) return 1'b1;
    foreach (limit_now[v]) begin
      bit [11:0] moved = 12'(limit_now[v]) - last_limit_sent[v];
      if (int'(moved) > ctl_threshold) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Build and send a control beat
  function tb_beat_t send_ctl(longint cycle);
    ctl_t c = '0;
    tb_packet pkt;
    tb_beat_t beat;
    c.flags.init = (state != HOST_ACTIVE);
    c.flags.init_ack = (state != HOST_INIT);
    c.flags.limit_vld = 1'b1;
    foreach (limit_now[v]) begin
      c.limit[v] = 12'(limit_now[v]);
      last_limit_sent[v] = c.limit[v];
      if (limit_now[v] > adv_limit[v]) adv_limit[v] = limit_now[v];
    end
    if (state == HOST_ACTIVE) begin
      c.flags.resync_vld = 1'b1;
      c.resync_tag = retry ? next_lsn : '0;
      foreach (sent[v]) c.sent[v] = sent[v];
      if (retry) begin
        c.flags.ack_vld = 1'b1;
        c.ack_lsn = exp_lsn;
        c.flags.nak_vld = nak_due;
        c.nak_lsn = nak_due ? exp_lsn : '0;
        if (nak_due) last_nak = cycle;
        nak_due = 1'b0;
      end
    end
    pkt  = tb_packet::make_ctl(c);
    beat = pkt.get_beat(0);
    tb_report::trace(port, $sformatf(
                     "control out: flags %08b limit %s sent %s tag %0d ack %0d",
                     c.flags,
                     counts(
                         c.limit
                     ),
                     counts(
                         c.sent
                     ),
                     c.resync_tag,
                     c.ack_lsn
                     ));
    chan.wire_ctl(beat);
    last_ctl = cycle;
    ctl_sent++;
    return beat;
  endfunction

  // Send a test's control beat as it is
  // A beat with neither INIT nor INIT_ACK must be counted as CTL_BAD.
  function tb_beat_t send_raw_ctl(longint cycle);
    ctl_t c = raw_ctl.pop_front();
    tb_packet pkt = tb_packet::make_ctl(c);
    tb_report::note($sformatf("host %0d: sends its own control beat, flags %08b, limit %s", port,
                              c.flags, counts(c.limit)));
    if (!c.flags.init && !c.flags.init_ack) sb.note_fault(port, FAULT_CTL_FLAGS);
    raw_ctl_cycle = cycle;
    return pkt.get_beat(0);
  endfunction

  // Per-VL counts of a control beat, VL 0 first
  static function string counts(logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] v);
    string s = "";
    for (int i = 0; i < NUM_DATA_VLS; i++) s = {s, $sformatf("%s%0d", i ? " " : "", v[i])};
    return s;
  endfunction

  // Take one beat from the switch, sent at the given cycle of its pins
  function void rx_beat(tb_beat_t beat, longint cycle);
    check_framing(beat);
    if (beat.start) begin
      rx_beats.delete();
      rx_first_cycle = cycle;
    end else if (rx_beats.size() == 0) begin
      return;
    end
    rx_beats.push_back(beat);
    if (rx_beats.size() > MAX_PKT_BEATS) begin
      fail($sformatf("packet longer than %0d beats", MAX_PKT_BEATS));
      rx_beats.delete();
      return;
    end
    if (beat.last) begin
      tb_packet pkt = tb_packet::from_beats(rx_beats);
      if (pkt.hdr.kind == KIND_DATA || pkt.num_bytes != CTL_BYTES) begin
        last_data_start = rx_first_cycle;
        last_data_end   = cycle;
      end
      rx_beats.delete();
      rx_packet(pkt, cycle);
    end
  endfunction

  // Beat-level rules of the transmit interface
  // A packet cut short is a framing error at the partner, legal only while
  // the switch or its port is reset or the link drops
  function void check_framing(tb_beat_t beat);
    if (beat.start && rx_beats.size() != 0) begin
      hdr_t cut = rx_beats[0].data[HDR_W-1:0];
      string what = $sformatf(
          "packet %0d (LEN %0d words) ended after %0d of %0d beats",
          rx_beats[0].data[95:64],
          cut.len,
          rx_beats.size(),
          len_beats(
              cut.len
          )
      );
      if (allow_cut) begin
        cut_packets++;
        tb_report::note($sformatf("host %0d: %s, cut short", port, what));
      end else begin
        fail($sformatf("start beat inside a packet: %s", what));
      end
    end
    if (!beat.start && rx_beats.size() == 0) fail("beat outside a packet");
    if (!beat.last && beat.bytes != BEAT_BYTES)
      fail($sformatf("%0d bytes on a beat before the last", beat.bytes));
    if (beat.last && (beat.bytes < 4 || beat.bytes > BEAT_BYTES || beat.bytes % 4 != 0)) begin
      fail($sformatf("%0d bytes on a last beat", beat.bytes));
    end
  endfunction

  // Check and use one packet from the switch
  function void rx_packet(tb_packet pkt, longint cycle);
    bit [31:0] crc = pkt.calc_crc();
    bit stomped;
    if (pkt.num_bytes < MIN_PKT_BYTES) begin
      fail($sformatf("runt of %0d bytes", pkt.num_bytes));
      return;
    end
    if (pkt.stored_crc() == crc) begin
      stomped = 1'b0;
    end else if (pkt.stored_crc() == (crc ^ CRC_STOMP)) begin
      stomped = 1'b1;
    end else if (retry && chan.out_damaged > 0 && !pkt.is_ctl()) begin
      chan.out_damaged--;
      bad_rcvd++;
      if (state == HOST_ACTIVE) begin
        nak_state = 1'b1;
        nak_due   = 1'b1;
      end
      return;
    end else begin
      fail($sformatf(
           "bad CRC %08h (expected %08h) on a %0d-byte packet, header %h",
           pkt.stored_crc(),
           crc,
           pkt.num_bytes,
           pkt.hdr
           ));
      return;
    end
    // A stomped packet longer than a control beat is data whose header the switch found damaged
    if (pkt.is_ctl() && !(stomped && pkt.num_bytes != CTL_BYTES)) begin
      if (stomped) fail("control beat with a stomped CRC");
      else rx_ctl(pkt, cycle);
    end else begin
      rx_data(pkt, stomped, cycle);
    end
  endfunction

  // Link control beat from the switch
  function void rx_ctl(tb_packet pkt, longint cycle);
    ctl_t c = pkt.get_ctl();
    hdr_t expect_hdr = '0;
    bit [BEAT_W-1:0] rest = pkt.beat[0];
    expect_hdr.kind = KIND_CTL;
    expect_hdr.len = LEN_W'(CTL_BYTES / 4);
    rest[CTL_OFFSET+:$bits(ctl_t)] = '0;
    rest[HDR_W-1:0] = '0;
    rest[8*(CTL_BYTES-4)+:32] = '0;
    if (pkt.num_bytes != CTL_BYTES) fail($sformatf("control beat of %0d bytes", pkt.num_bytes));
    if (pkt.hdr != expect_hdr) fail($sformatf("control beat header %h", pkt.hdr));
    if (rest[8*CTL_BYTES-1:0] != '0 || c.flags.rsvd != '0)
      fail("control beat with nonzero reserved bits");
    ctl_rcvd++;
    last_ctl_in = c;
    if (c.flags.nak_vld) naks_rcvd++;
    tb_report::trace(port, $sformatf(
                     "control in: flags %08b limit %s sent %s tag %0d ack %0d nak %0d",
                     c.flags,
                     counts(
                         c.limit
                     ),
                     counts(
                         c.sent
                     ),
                     c.resync_tag,
                     c.ack_lsn,
                     c.nak_lsn
                     ));

    // Check the spacing of the partner's control beats
    // A beat that waited for a packet under way is due at that packet's end, idle cycles included.
    // An INIT beat without INIT_ACK ends a DOWN state, in which the partner sends nothing.
    if (state == HOST_ACTIVE && last_ctl_rx >= 0 && cycle - last_ctl_rx > max_ctl_gap &&
        !(c.flags.init && !c.flags.init_ack) &&
        !(cycle - last_data_end <= 4 && last_data_start <= last_ctl_rx + CTL_INTERVAL_RESET)) begin
      max_ctl_gap = cycle - last_ctl_rx;
    end
    last_ctl_rx = cycle;

    // Flags each state may send
    if (!c.flags.init && !c.flags.init_ack) fail("control beat with neither INIT nor INIT_ACK");
    if (!c.flags.limit_vld) fail("control beat without LIMIT");
    if (c.epoch != 0) fail($sformatf("control beat with EPOCH %0d", c.epoch));
    if (retry && !c.flags.init && !c.flags.ack_vld)
      fail("active control beat without ACK with retry");
    if (c.flags.nak_vld && (!c.flags.ack_vld || c.nak_lsn != c.ack_lsn))
      fail("NAK without a matching ACK");
    if (c.flags.init && (c.flags.resync_vld || c.flags.ack_vld || c.flags.nak_vld)) begin
      fail("control beat flagged INIT with RESYNC, ACK or NAK");
    end
    if (!c.flags.init && !c.flags.resync_vld) fail("active control beat without RESYNC");
    if (!retry && (c.flags.ack_vld || c.flags.nak_vld)) fail("ACK or NAK without retry");

    // Move through the handshake
    case (state)
      HOST_INIT: begin
        if (c.flags.init) begin
          take_limits(c);
          if (c.flags.init_ack) go_active(cycle);
          else enter(HOST_CONFIRM);
        end
      end
      HOST_CONFIRM: begin
        if (c.flags.init) take_limits(c);
        if (c.flags.init_ack) go_active(cycle);
        if (!c.flags.init) apply(c, cycle);
      end
      HOST_ACTIVE: begin
        if (!c.flags.init) begin
          apply(c, cycle);
        end else if (c.flags.init_ack) begin
          take_limits(c);
          last_ctl = -1_000_000;
        end else begin
          tb_report::note($sformatf("host %0d: partner restarted its link", port));
          restarts++;
          restart_cycle = cycle;
          restart_state(cycle);
          sb.allow_loss_from(port);
          if (hold_after_restart) hold_tx = 1'b1;
          take_limits(c);
          enter(HOST_CONFIRM);
        end
      end
      default: ;
    endcase
  endfunction

  function void enter(host_state_e next);
    state = next;
    last_ctl = -1_000_000;
  endfunction

  function void go_active(longint cycle);
    enter(HOST_ACTIVE);
    active_cycle = cycle;
  endfunction

  // Limits of an INIT or confirm beat replace the old ones
  function void take_limits(ctl_t c);
    foreach (limit[v]) limit[v] = c.limit[v];
  endfunction

  // Limits, resynchronization, ACK and NAK of an active partner
  function void apply(ctl_t c, longint cycle);
    partner_active = 1'b1;
    foreach (limit[v]) begin
      bit [11:0] step = c.limit[v] - limit[v];
      if (step[11])
        fail($sformatf("credit limit of vl %0d moved back from %0d to %0d", v, limit[v], c.limit[v]
             ));
      else limit[v] = c.limit[v];
    end
    note_offer();
    if (c.flags.resync_vld && (!retry || c.resync_tag == exp_lsn)) begin
      foreach (rx_blocks[v]) begin
        bit [11:0] diff = c.sent[v] - 12'(rx_blocks[v]);
        rx_blocks[v] += diff[11] ? longint'(diff) - 4096 : longint'(diff);
        if (!withhold[v]) limit_now[v] = rx_blocks[v] - held[v] + grant[v];
      end
    end
    if (retry && c.flags.ack_vld) take_ack(c.ack_lsn, cycle);
    if (retry && c.flags.nak_vld) begin
      take_ack(c.nak_lsn, cycle);
      replay_wanted = 1'b1;
    end
  endfunction

  // Keep the most credit offered, per VL and in all
  function void note_offer();
    int sum = 0;
    foreach (limit[v]) begin
      bit [11:0] offered = limit[v] - charged[v];
      sum += int'(offered);
      if (int'(offered) > offer_peak[v]) offer_peak[v] = int'(offered);
    end
    if (sum > offer_peak_sum) offer_peak_sum = sum;
  endfunction

  // Free replay copies before an LSN
  function void take_ack(bit [11:0] lsn, longint cycle);
    bit [11:0] span;
    if (replay_q.size() == 0) begin
      if (lsn != next_lsn)
        fail($sformatf("ACK or NAK of LSN %0d with nothing outstanding, next LSN %0d", lsn, next_lsn
             ));
      return;
    end
    span = lsn - replay_q[0].hdr.lsn;
    if (int'(span) > replay_q.size()) begin
      fail($sformatf(
           "ACK or NAK of LSN %0d outside the %0d outstanding packets from LSN %0d",
           lsn,
           replay_q.size(),
           replay_q[0].hdr.lsn
           ));
      return;
    end
    for (int i = 0; i < int'(span); i++) begin
      void'(replay_q.pop_front());
      if (replay_pos > 0) replay_pos--;
      last_ack_cycle = cycle;
    end
  endfunction

  // Data packet from the switch
  function void rx_data(tb_packet pkt, bit stomped, longint cycle);
    int l = vl_lane(pkt.hdr.vl);
    int credits = pkt.credits();
    if (l < NUM_LANES) all_rcvd[l]++;
    if (state != HOST_ACTIVE && allow_inactive) begin
      tb_report::note($sformatf("host %0d: drops packet %0d, taken while the link is not active",
                                port, pkt.id));
      if (l < NUM_LANES) inactive_rcvd[l]++;
      return;
    end
    if (state != HOST_ACTIVE) begin
      fail($sformatf("data packet %0d while the link is not active", pkt.id));
      return;
    end
    if (!partner_active)
      fail($sformatf("data packet %0d before the partner's first active control beat", pkt.id));
    if (pkt.hdr.vl >= NUM_DATA_VLS && pkt.hdr.vl != MGMT_VL)
      fail($sformatf("data packet on vl %0d", pkt.hdr.vl));
    if (!stomped && int'(pkt.hdr.len) * 4 != pkt.num_bytes) begin
      fail($sformatf("LEN %0d words on a packet of %0d bytes", pkt.hdr.len, pkt.num_bytes));
    end
    if (stomped && pkt.num_beats() > int'(len_beats(pkt.hdr.len))) begin
      fail($sformatf(
           "stomped packet of %0d beats, more than its LEN %0d words allows",
           pkt.num_beats(),
           pkt.hdr.len
           ));
    end

    // Accept in sequence
    if (retry) begin
      if (pkt.hdr.lsn != exp_lsn) begin
        bit [11:0] ahead = pkt.hdr.lsn - exp_lsn;
        if (!ahead[11] && (!nak_state || cycle - last_nak >= ctl_interval)) begin
          nak_state = 1'b1;
          nak_due   = 1'b1;
        end
        dup_dropped++;
        if (dup_dropped <= 3) begin
          tb_report::note($sformatf(
                          "host %0d: dropped packet %0d out of sequence, LSN %0d where %0d was expected",
                          port,
                          pkt.id,
                          pkt.hdr.lsn,
                          exp_lsn
                          ));
        end
        return;
      end
      exp_lsn++;
      nak_state = 1'b0;
    end else if (pkt.hdr.lsn != 0) begin
      fail($sformatf("LSN %0d without retry", pkt.hdr.lsn));
    end

    // Count blocks against the limit this host advertised
    if (l < NUM_DATA_VLS) begin
      rx_blocks[l] += credits;
      raw_blocks[l] += credits;
      if (raw_blocks[l] > adv_limit[l]) begin
        fail($sformatf(
             "vl %0d received %0d blocks, beyond the limit %0d advertised",
             l,
             raw_blocks[l],
             adv_limit[l]
             ));
      end
      if (free_period > 0) held[l] += credits;
      if (!withhold[l]) limit_now[l] = rx_blocks[l] - held[l] + grant[l];
    end
    data_rcvd++;
    tb_report::trace(port, $sformatf(
                     "data in: packet %0d, %0d bytes, vl %0d, lsn %0d%s",
                     pkt.id,
                     pkt.num_bytes,
                     pkt.hdr.vl,
                     pkt.hdr.lsn,
                     stomped ? ", stomped" : ""
                     ));
    sb.note_delivered(port, pkt, stomped, rx_first_cycle);
  endfunction

  // Stop returning credit on a VL, or give it back
  function void set_withhold(int vl, bit value);
    withhold[vl] = value;
    if (!value) limit_now[vl] = rx_blocks[vl] - held[vl] + grant[vl];
  endfunction

  // Free the blocks of one period of a congested host
  function void free_held();
    foreach (held[v]) begin
      longint freed = (held[v] < free_blocks) ? held[v] : free_blocks;
      if (freed == 0) continue;
      held[v] -= freed;
      if (!withhold[v]) limit_now[v] = rx_blocks[v] - held[v] + grant[v];
    end
  endfunction

  // Credit the switch should show once the last control beat has arrived
  // The subtraction must stay 12 bits wide, because both counts wrap at 4,096
  function int expected_credit(int vl);
    bit [11:0] free = last_limit_sent[vl] - 12'(raw_blocks[vl]);
    return int'(free);
  endfunction
endclass
