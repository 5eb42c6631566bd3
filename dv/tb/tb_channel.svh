// Link channel between a host and a switch port
class tb_channel;
  int                       port;
  virtual tb_port_if        vif;
  tb_scoreboard             sb;

  // Delay in cycles each way, and the share of cycles with i_tx_ready high
  int                       delay_in;
  int                       delay_out;
  int                       ready_pct;
  bit                       up;

  // Beats in flight each way, with the cycle each is due
  tb_beat_t                 in_q                [$];
  longint                   in_due              [$];
  tb_beat_t                 out_q               [$];
  longint                   out_due             [$];
  longint                   out_cycle           [$];
  longint                   last_in_due;
  tb_beat_t                 next_beat;
  bit                       in_packet;
  bit                       out_bad;
  longint                   driving_id;
  longint                   next_beat_id;
  int                       driving_beats;

  // Pending faults that are not tied to a packet
  int                       stray_beats;
  int                       ctl_faults;

  // Retry faults: data packets damaged toward the host, NAKs lost each way
  int                       out_corrupt_pm;
  int                       out_corrupt_lsn;
  int                       out_damaged;
  int                       out_faults;
  int                       drop_naks_in;
  int                       drop_naks_out;
  bit                       drop_ctl_in;

  // Replayed copies toward the switch given a CRC error, per mille
  int                       replay_crc_pm;

  // One marked packet whose next replayed copies get a CRC error, and the
  // cycles the switch takes the first and last beat of each of its copies
  longint                   marked_id;
  int                       marked_bad;
  longint                   marked_first        [$];
  longint                   marked_last         [$];

  // Cycles the switch sent each NAK toward the host
  longint                   nak_cycle           [$];

  // Switch output counts, and the cycles with nothing offered inside a data packet
  longint                   tx_beats;
  longint                   tx_data_beats;
  longint                   tx_gaps;
  bit                       tx_in_packet;
  longint                   tx_first_beat_cycle;

  // ACK_LSN of the host's control beats as the switch took them, and the LSN of
  // the last data packet the switch sent
  longint                   ack_cycle           [$];
  bit                [11:0] ack_lsn             [$];
  int                       last_tx_lsn;

  // Beats taken by the switch while a test logs them, with the cycle and start flag
  bit                       log_beats;
  longint                   logged_cycle        [$];
  bit                       logged_start        [$];

  function new(int port, virtual tb_port_if vif, tb_scoreboard sb);
    this.port = port;
    this.vif = vif;
    this.sb = sb;
    delay_in = 2;
    delay_out = 2;
    ready_pct = 100;
    up = 1'b0;
    last_in_due = 0;
    next_beat = '0;
    in_packet = 1'b0;
    out_bad = 1'b0;
    driving_id = -1;
    next_beat_id = -1;
    driving_beats = 0;
    stray_beats = 0;
    ctl_faults = 0;
    out_corrupt_pm = 0;
    out_corrupt_lsn = -1;
    out_damaged = 0;
    out_faults = 0;
    drop_naks_in = 0;
    drop_naks_out = 0;
    drop_ctl_in = 1'b0;
    replay_crc_pm = 0;
    marked_id = -1;
    marked_bad = 0;
    tx_beats = 0;
    tx_gaps = 0;
    tx_in_packet = 1'b0;
    tx_data_beats = 0;
    tx_first_beat_cycle = -1;
    log_beats = 1'b0;
    last_tx_lsn = -1;
  endfunction

  // Most packets the switch can hold unacknowledged at cycle t: those from the
  // ACK it had surely taken, ack_slack cycles earlier, to the last LSN it sent
  function int unacked_bound(longint t, int ack_slack);
    int found = -1;
    bit [11:0] span;
    foreach (ack_cycle[i]) if (ack_cycle[i] <= t - ack_slack) found = i;
    if (last_tx_lsn < 0) return 0;
    if (found < 0) return REPLAY_BEATS;
    span = 12'(last_tx_lsn + 1) - ack_lsn[found];
    return int'(span);
  endfunction

  // Fewest packets the switch can hold unacknowledged at cycle t: those from the
  // last ACK it could have taken by then to the last LSN it sent
  function int unacked_low(longint t);
    int found = -1;
    bit [11:0] span;
    foreach (ack_cycle[i]) if (ack_cycle[i] <= t) found = i;
    if (last_tx_lsn < 0 || found < 0) return 0;
    span = 12'(last_tx_lsn + 1) - ack_lsn[found];
    return int'(span);
  endfunction

  // Start a fresh log of the beats the switch takes
  function void start_log();
    logged_cycle.delete();
    logged_start.delete();
    log_beats = 1'b1;
  endfunction

  // Most beats outside a packet that the switch can see if its port leaves DOWN
  // at some cycle from t_lo to t_hi, ignoring the start of the packet then on the
  // wire. Only one packet can straddle the real cycle, so the worst one is taken.
  function int orphan_bound(longint t_lo, longint t_hi);
    int best = 0;
    int i = 0;
    while (i < logged_cycle.size()) begin
      longint first = logged_start[i] ? logged_cycle[i] + 1 : -1;
      longint exit_at;
      int n = 0;
      int j = logged_start[i] ? i + 1 : i;
      while (j < logged_cycle.size() && !logged_start[j]) j++;
      exit_at = (first > t_lo) ? first : t_lo;
      if (exit_at <= t_hi) begin
        for (int k = i; k < j; k++) if (!logged_start[k] && logged_cycle[k] >= exit_at) n++;
      end
      if (n > best) best = n;
      i = j;
    end
    return best;
  endfunction

  // Data packets whose beats are still on their way in, the one the switch is
  // taking first
  function void inbound_ids(ref int unsigned ids[$]);
    ids.delete();
    if (driving_id >= 0) ids.push_back(driving_id[31:0]);
    foreach (in_q[i])
    if (in_q[i].start && in_q[i].data[0] == KIND_DATA) ids.push_back(in_q[i].data[95:64]);
  endfunction

  // Raise or drop the link; a drop loses every beat in flight
  // The LSNs and ACKs of the session end with it, because both ends restart.
  function void set_link(bit value);
    up = value;
    vif.link_up <= value;
    if (!value) begin
      ack_cycle.delete();
      ack_lsn.delete();
      last_tx_lsn = -1;
      in_q.delete();
      in_due.delete();
      out_q.delete();
      out_due.delete();
      out_cycle.delete();
      in_packet = 1'b0;
      driving_id = -1;
      next_beat_id = -1;
      driving_beats = 0;
    end
  endfunction

  // Beats of a packet as they go on the wire, damaged as its fault asks
  function void wire_beats(tb_packet pkt, bit first, ref tb_beat_t beats[$]);
    fault_e fault = first ? pkt.fault : FAULT_NONE;
    tb_packet w = pkt;
    int nb = pkt.num_beats();
    beats.delete();
    if (!first && replay_crc_pm > 0 && $urandom_range(999, 0) < replay_crc_pm) fault = FAULT_CRC;
    if (!first && longint'(pkt.id) == marked_id && marked_bad > 0) begin
      fault = FAULT_CRC;
      marked_bad--;
    end

    // Rebuild the packet at another length with a good CRC
    // A giant and a length beat both add one beat beyond LEN.
    if (fault inside {FAULT_LEN, FAULT_RUNT, FAULT_GIANT, FAULT_LEN_BEAT}) begin
      int new_bytes;
      case (fault)
        FAULT_LEN:
        new_bytes = (pkt.num_bytes > BEAT_BYTES) ? (nb - 1) * BEAT_BYTES :
            (pkt.num_bytes + 32 <= BEAT_BYTES) ? pkt.num_bytes + 32 : pkt.num_bytes - 32;
        FAULT_RUNT: new_bytes = 32;
        default: new_bytes = pkt.num_bytes + BEAT_BYTES;
      endcase
      w = new();
      w.hdr = pkt.hdr;
      w.num_bytes = new_bytes;
      w.beat = new[(new_bytes + BEAT_BYTES - 1) / BEAT_BYTES];
      foreach (w.beat[b])
      w.beat[b] = (b < nb) ? pkt.beat[b] : beat_data_t'({BEAT_W / 32{$urandom}});
      w.seal();
    end
    for (int b = 0; b < w.num_beats(); b++) beats.push_back(w.get_beat(b));

    // Damage the beats in place
    case (fault)
      FAULT_CRC: begin
        int k = $urandom_range(pkt.num_bytes - 1, 16);
        int flip = 8 * (k % BEAT_BYTES) + $urandom_range(7, 0);
        beats[k/BEAT_BYTES].data[flip] ^= 1'b1;
      end
      FAULT_STOMP: begin
        int k = pkt.num_bytes - 4;
        for (int i = 0; i < 32; i++)
        beats[(k+i/8)/BEAT_BYTES].data[8*((k+i/8)%BEAT_BYTES)+i%8] ^= 1'b1;
      end
      FAULT_FRAME_BYTES: beats[0].bytes = BEAT_BYTES - 4;
      FAULT_FRAME_CUT: begin
        if (nb > 1) void'(beats.pop_back());
        beats[$].last  = 1'b0;
        beats[$].bytes = BEAT_BYTES;
      end
      default: ;
    endcase

    if (fault != FAULT_NONE) sb.note_fault(port, fault);
  endfunction

  // Damage a control beat's CRC when one is pending
  function void wire_ctl(ref tb_beat_t beat);
    int flip;
    if (ctl_faults == 0) return;
    ctl_faults--;
    flip = 8 * (CTL_BYTES - 4) + $urandom_range(31, 0);
    beat.data[flip] ^= 1'b1;
    sb.note_fault(port, FAULT_CTL_CRC);
  endfunction

  // Take one cycle of host output toward the switch
  virtual function void push_in(tb_beat_t beat, longint cycle);
    longint due = cycle + delay_in;
    if (!up) return;

    // Put a stray beat in an idle cycle between packets
    if (!beat.valid && !in_packet && stray_beats > 0) begin
      stray_beats--;
      beat.valid = 1'b1;
      beat.start = 1'b0;
      beat.last  = 1'b0;
      beat.bytes = BEAT_BYTES;
      beat.data  = {BEAT_W / 32{$urandom}};
      sb.stray_beats[port]++;
    end
    if (!beat.valid) return;
    if (beat.start && beat.last && beat.data[0] == KIND_CTL) begin
      ctl_t c = beat.data[CTL_OFFSET+:$bits(ctl_t)];
      if (drop_ctl_in) return;
      if (c.flags.nak_vld && drop_naks_in > 0) begin
        drop_naks_in--;
        tb_report::note($sformatf(
                        "channel %0d loses a NAK of LSN %0d toward the switch", port, c.nak_lsn));
        return;
      end
    end
    if (beat.start) in_packet = 1'b1;
    if (beat.last) in_packet = 1'b0;
    if (due <= last_in_due) due = last_in_due + 1;
    last_in_due = due;
    in_q.push_back(beat);
    in_due.push_back(due);
  endfunction

  // Drive the switch input for the next edge
  virtual function void drive(longint cycle);
    tb_beat_t beat = '0;
    if (in_q.size() != 0 && in_due[0] <= cycle) begin
      beat = in_q.pop_front();
      void'(in_due.pop_front());

      // The switch takes the beat at the next edge
      if (beat.start && beat.data[0] == KIND_DATA) sb.note_arrival(beat.data[95:64], cycle + 1);
      if (beat.start && beat.data[0] == KIND_DATA) driving_id = beat.data[95:64];
      if (beat.start) driving_beats = 0;
      if (beat.valid) driving_beats++;
      if (beat.last && driving_id >= 0) sb.note_tail(driving_id[31:0], cycle + 1);
      if (beat.start && driving_id == marked_id && marked_id >= 0) marked_first.push_back(cycle + 1);
      if (beat.last && driving_id == marked_id && marked_id >= 0) marked_last.push_back(cycle + 1);

      // Keep the packet of the next beat, which a link drop can cut after its last beat was popped
      next_beat_id = driving_id;
      if (beat.last) driving_id = -1;
      if (beat.start && beat.last && beat.data[0] == KIND_CTL) begin
        ctl_t c = beat.data[CTL_OFFSET+:$bits(ctl_t)];
        if (c.flags.ack_vld) begin
          ack_cycle.push_back(cycle + 1);
          ack_lsn.push_back(c.ack_lsn);
          if (ack_cycle.size() > 64) begin
            void'(ack_cycle.pop_front());
            void'(ack_lsn.pop_front());
          end
        end
      end
      if (log_beats && beat.valid) begin
        logged_cycle.push_back(cycle + 1);
        logged_start.push_back(beat.start);
      end
    end
    next_beat = beat;
    vif.rx_valid <= beat.valid;
    vif.rx_start <= beat.start;
    vif.rx_end   <= beat.last;
    vif.rx_bytes <= beat.bytes;
    vif.rx_data  <= beat.data;
  endfunction

  // Take the beat the switch transferred at this edge, then set i_tx_ready
  virtual function void sample_out(longint cycle);
    if (!up) tx_in_packet = 1'b0;
    else if (tx_in_packet && vif.tx_valid !== 1'b1 && vif.tx_ready === 1'b1) tx_gaps++;
    if (vif.tx_valid === 1'b1 && vif.tx_ready === 1'b1) begin
      tb_beat_t beat;
      beat.valid = 1'b1;
      beat.start = vif.tx_start;
      beat.last  = vif.tx_end;
      beat.bytes = vif.tx_bytes;
      beat.data  = vif.tx_data;
      tx_beats++;
      if (!(beat.start && beat.last && beat.data[0] == KIND_CTL)) begin
        tx_data_beats++;
        tx_in_packet = !beat.last;
      end
      if (beat.start && beat.last && beat.data[0] == KIND_CTL) begin
        ctl_t c = beat.data[CTL_OFFSET+:$bits(ctl_t)];
        if (c.flags.nak_vld) nak_cycle.push_back(cycle);
        if (c.flags.nak_vld && drop_naks_out > 0) begin
          drop_naks_out--;
          tb_report::note($sformatf(
                          "channel %0d loses a NAK of LSN %0d toward the host", port, c.nak_lsn));
          return;
        end
      end
      if (beat.start && beat.data[0] == KIND_DATA) begin
        hdr_t h = beat.data[HDR_W-1:0];
        last_tx_lsn = int'(h.lsn);
        out_bad = (out_corrupt_pm > 0 && $urandom_range(999, 0) < out_corrupt_pm) ||
            (out_corrupt_lsn >= 0 && int'(h.lsn) == out_corrupt_lsn);
        if (out_corrupt_lsn >= 0 && int'(h.lsn) == out_corrupt_lsn) out_corrupt_lsn = -1;
      end
      if (beat.last && out_bad && up) begin
        int flip = 8 * $urandom_range(int'(beat.bytes) - 1, beat.start ? HDR_W / 8 : 0);
        flip += $urandom_range(7, 0);
        beat.data[flip] ^= 1'b1;
        out_bad = 1'b0;
        out_damaged++;
        out_faults++;
      end
      if (up) begin
        out_q.push_back(beat);
        out_due.push_back(cycle + delay_out);
        out_cycle.push_back(cycle);
      end
    end
    vif.tx_ready <= (ready_pct >= 100) || ($urandom_range(99, 0) < ready_pct);
  endfunction

  // Hand the host the next beat that has crossed the link, with the cycle
  // the switch sent it
  virtual function bit pull_out(longint cycle, output tb_beat_t beat, output longint sent_cycle);
    beat = '0;
    sent_cycle = -1;
    if (out_q.size() == 0 || out_due[0] > cycle) return 1'b0;
    beat = out_q.pop_front();
    void'(out_due.pop_front());
    sent_cycle = out_cycle.pop_front();
    return 1'b1;
  endfunction
endclass
