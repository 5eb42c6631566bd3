// Transaction-level reference model of forwarding
class tb_entry_log;
  longint     cycle[$];
  fwd_entry_t entry[$];

  function new();
    cycle.push_back(-1);
    entry.push_back('0);
  endfunction
endclass

// Link changes of one output, seen by the lookup
class tb_link_log;
  longint cycle      [$];
  bit     up         [$];

  // Spans in which a lookup may see the output up or down
  longint either_from[$];
  longint either_to  [$];

  function new();
    cycle.push_back(-1);
    up.push_back(1'b0);
  endfunction
endclass

class tb_ref_model;
  int                num_ports;
  bit                adaptive_en;
  bit                retry_en;
  int                adaptive_bits;
  tb_entry_log       table_log[int];
  bit          [3:0] sl2vl           [MAX_PORTS] [16];
  bit          [7:0] vl_enable       [MAX_PORTS];
  bit                out_up          [MAX_PORTS];
  tb_link_log        link_log        [MAX_PORTS];

  // Limits in cycles that a test has set, 0 when disabled
  longint            hoq_cycles;
  longint            lifetime_cycles;

  // Outputs that a test keeps without credit, whose packets may time out
  bit                stalled         [MAX_PORTS];

  // Management packets may be dropped at a full management region
  bit                mgmt_may_drop;

  // Any packet may wait at the head of its lane past HOQ_LIMIT under congestion
  bit                hoq_any;

  // Set while HOQ_LIMIT is enabled, so that a waiting data packet may be discarded
  bit                hoq_enabled;

  // A lookup sees the new entry from this many cycles after the write
  localparam int TABLE_SETTLE = 8;

  // Restarts of each output on its partner's INIT, with the link up
  longint            restart_log     [MAX_PORTS] [$];

  // Cycles from a partner's restart to its INIT taking effect at the port
  localparam int RESTART_SETTLE = 64;

  function new(int num_ports, bit adaptive_en, bit retry_en);
    this.num_ports = num_ports;
    this.adaptive_en = adaptive_en;
    this.retry_en = retry_en;
    foreach (link_log[p]) link_log[p] = new();
    hoq_cycles = 0;
    lifetime_cycles = 0;
    foreach (stalled[p]) stalled[p] = 1'b0;
    mgmt_may_drop = 1'b0;
    hoq_any = 1'b0;
    hoq_enabled = 1'b0;
    reset();
  endfunction

  // Reset values of the switch
  function void reset(longint cycle = -1);
    adaptive_bits = 0;
    foreach (sl2vl[p, s]) sl2vl[p][s] = 4'(s % NUM_DATA_VLS);
    foreach (vl_enable[p]) vl_enable[p] = 8'hFF;
    foreach (out_up[p]) note_link(p, 1'b0, cycle);
    foreach (table_log[i]) record_entry(i, '0, cycle);
    hoq_cycles = 0;
    lifetime_cycles = 0;
  endfunction

  // Output p goes up or down at a cycle; a port reset counts as down
  function void note_link(int p, bit up, longint cycle);
    if (link_log[p] == null) link_log[p] = new();
    out_up[p] = up;
    link_log[p].cycle.push_back(cycle);
    link_log[p].up.push_back(up);
  endfunction

  // Output p restarts on its partner's INIT at about this cycle
  function void note_restart(int p, longint cycle);
    restart_log[p].push_back(cycle);
  endfunction

  // A packet that arrived at t may have been committed to p before a restart of p by now
  function bit restarted(int p, longint t, longint now);
    for (int i = 0; i < restart_log[p].size(); i++)
    if (restart_log[p][i] <= now && t <= restart_log[p][i] + RESTART_SETTLE) return 1'b1;
    return 1'b0;
  endfunction

  // Let lookups from t0 to t1 see the output up or down
  function void note_either(int p, longint t0, longint t1);
    link_log[p].either_from.push_back(t0);
    link_log[p].either_to.push_back(t1);
  endfunction

  function bit either_in(int p, longint t0, longint t1);
    tb_link_log log = link_log[p];
    foreach (log.either_from[i])
    if (log.either_from[i] <= t1 && log.either_to[i] >= t0) return 1'b1;
    return 1'b0;
  endfunction

  function bit up_at(int p, longint t);
    tb_link_log log = link_log[p];
    bit value = log.up[0];
    for (int i = 0; i < log.cycle.size(); i++) if (log.cycle[i] <= t) value = log.up[i];
    return value;
  endfunction

  // The link of p was in the given state at some cycle from t0 to t1
  function bit seen(int p, bit up, longint t0, longint t1);
    tb_link_log log = link_log[p];
    if (up_at(p, t0) == up) return 1'b1;
    for (int i = 0; i < log.cycle.size(); i++) begin
      if (log.cycle[i] > t0 && log.cycle[i] <= t1 && log.up[i] == up) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Longest time the link of p stayed down from t0 to t1
  function longint longest_down(int p, longint t0, longint t1);
    tb_link_log log = link_log[p];
    longint best = 0;
    longint since = up_at(p, t0) ? -1 : t0;
    for (int i = 0; i < log.cycle.size(); i++) begin
      if (log.cycle[i] <= t0 || log.cycle[i] > t1) continue;
      if (!log.up[i] && since < 0) since = log.cycle[i];
      if (log.up[i] && since >= 0) begin
        if (log.cycle[i] - since > best) best = log.cycle[i] - since;
        since = -1;
      end
    end
    if (since >= 0 && t1 - since > best) best = t1 - since;
    return best;
  endfunction

  // Effective A
  function int eff_bits();
    return adaptive_en ? adaptive_bits : 0;
  endfunction

  function void record_entry(int index, fwd_entry_t value, longint cycle);
    if (!table_log.exists(index)) table_log[index] = new();
    table_log[index].cycle.push_back(cycle);
    table_log[index].entry.push_back(value);
  endfunction

  function fwd_entry_t current_entry(int index);
    if (!table_log.exists(index)) return '0;
    return table_log[index].entry[$];
  endfunction

  // Values a lookup of a packet arriving at cycle t may see: the entry as it
  // was TABLE_SETTLE cycles before, and every later write up to TABLE_SETTLE
  // cycles after the arrival and before now
  function void entry_choices(int index, longint t, longint now, ref fwd_entry_t choices[$]);
    tb_entry_log log;
    int first = 0;
    choices.delete();
    if (!table_log.exists(index)) begin
      choices.push_back('0);
      return;
    end
    log = table_log[index];
    for (int i = 0; i < log.cycle.size(); i++) begin
      if (log.cycle[i] <= t - TABLE_SETTLE) first = i;
    end
    for (int i = first; i < log.cycle.size(); i++) begin
      if (i == first || (log.cycle[i] <= now && log.cycle[i] <= t + TABLE_SETTLE))
        choices.push_back(log.entry[i]);
    end
  endfunction

  function bit [LID_W-1:0] block_of(bit [LID_W-1:0] dlid);
    return dlid & ~LID_W'((1 << eff_bits()) - 1);
  endfunction

  function bit is_adaptive(hdr_t hdr);
    if (hdr.vl == MGMT_VL || int'(hdr.dlid) >= FWD_ENTRIES) return 1'b0;
    return (eff_bits() > 0) && ((int'(hdr.dlid) & ((1 << eff_bits()) - 1)) != 0);
  endfunction

  // Reason a candidate is removed, or DISC_NONE when it stays
  function disc_e check_candidate(hdr_t hdr, fwd_entry_t e, bit up, output int vl);
    bit mgmt = (hdr.vl == MGMT_VL);
    vl = -1;
    if (!e.valid) return DISC_INVALID;
    if (int'(e.port) == num_ports) begin
      if (!mgmt) return DISC_LOCAL_DATA;
      vl = MGMT_VL;
      return DISC_NONE;
    end
    if (int'(e.port) > num_ports) return DISC_INVALID;
    if (!up) return DISC_DOWN;
    if (mgmt) begin
      vl = MGMT_VL;
      return DISC_NONE;
    end
    vl = sl2vl[e.port][hdr.sl];
    if (vl >= NUM_DATA_VLS || !vl_enable[e.port][vl]) return DISC_DOWN;
    return DISC_NONE;
  endfunction

  // Predict the outcome of a packet that arrived at cycle t
  function tb_expect predict(tb_packet pkt, longint t, longint now);
    tb_expect x = new();
    hdr_t hdr = pkt.hdr;
    int num_cand;
    fwd_entry_t choices[NUM_CAND][$];
    bit link_up[NUM_CAND][$];
    int pick[NUM_CAND];
    bit done;

    x.adaptive = is_adaptive(hdr);
    x.block = block_of(hdr.dlid);

    // Check the header
    if ((hdr.vl >= NUM_DATA_VLS && hdr.vl != MGMT_VL) || hdr.len < 16 || hdr.len > 1040 ||
        (hdr.vl == MGMT_VL && hdr.len > 64)) begin
      x.disc[DISC_BAD_HDR] = 1'b1;
      return x;
    end
    if (int'(hdr.dlid) >= FWD_ENTRIES) begin
      x.disc[DISC_NO_ROUTE] = 1'b1;
      return x;
    end

    // Read the candidates' possible entries and the link states the lookup may see
    num_cand = x.adaptive ? (1 << eff_bits()) : 1;
    for (int k = 0; k < num_cand; k++) begin
      int index = x.adaptive ? int'(x.block) + k : int'(hdr.dlid);
      fwd_entry_t values[$];
      entry_choices(index, t, now, values);
      choices[k].delete();
      link_up[k].delete();
      foreach (values[i]) begin
        int q = int'(values[i].port);
        bit either = (q < num_ports) && either_in(q, t, t);
        bit may_up = (q < num_ports) ? either || seen(q, 1'b1, t, t + TABLE_SETTLE) : 1'b1;
        bit may_down = (q < num_ports) ? either || seen(q, 1'b0, t, t + TABLE_SETTLE) : 1'b0;
        if (may_up) begin
          choices[k].push_back(values[i]);
          link_up[k].push_back(1'b1);
        end
        if (may_down) begin
          choices[k].push_back(values[i]);
          link_up[k].push_back(1'b0);
        end
      end
      pick[k] = 0;
    end

    // Walk every combination of entry values and link states
    done = 1'b0;
    while (!done) begin
      bit [MAX_PORTS:0] alive = '0;
      bit [MAX_PORTS:0] live_now = '0;
      bit lost = 1'b0;
      bit stranded = 1'b1;
      bit blocked = 1'b1;
      disc_e first_reason = DISC_NONE;
      for (int k = 0; k < num_cand; k++) begin
        int vl;
        fwd_entry_t e = choices[k][pick[k]];
        disc_e r = check_candidate(hdr, e, link_up[k][pick[k]], vl);
        if (r == DISC_NONE) begin
          int q = int'(e.port);
          alive[q] = 1'b1;
          x.out_vl[q] = vl;

          // The management receive queue holds eight packets
          if (q == num_ports) x.disc[DISC_LOCAL_FULL] = 1'b1;
          if (hdr.vl == MGMT_VL && mgmt_may_drop) x.disc[DISC_MGMT_FULL] = 1'b1;

          // An output that went down after the lookup loses what was committed to
          // it, and strands what waits for it alone once the drain state starts
          if (q < num_ports && seen(q, 1'b0, t, now)) begin
            lost = 1'b1;
            x.flush_at[q] = 1'b1;
            if (hoq_cycles == 0 || longest_down(q, t, now) < hoq_cycles) stranded = 1'b0;
          end else begin
            stranded = 1'b0;
          end

          // A restart flushes what was committed to the output before it, and
          // what was still queued leaves after the handshake
          if (q < num_ports && restarted(q, t, now)) begin
            x.disc[DISC_FLUSH] = 1'b1;
            x.flush_at[q] = 1'b1;
          end

          if (q >= num_ports || up_at(q, now)) live_now[q] = 1'b1;
          if (q >= num_ports || (up_at(q, now) && !stalled[q])) blocked = 1'b0;
        end else if (k == 0) begin
          first_reason = r;
        end

        // A local candidate of a data packet discards the whole packet
        if (r == DISC_LOCAL_DATA) x.disc[DISC_LOCAL_DATA] = 1'b1;
      end
      if (alive == '0) begin
        x.disc[first_reason] = 1'b1;
      end else begin
        if (lost) x.disc[DISC_FLUSH] = 1'b1;
        if (lost && stranded) begin
          x.disc[DISC_STRANDED] = 1'b1;
          x.disc[DISC_HOQ] = 1'b1;
        end
        if ((hoq_cycles > 0 && (blocked || hoq_any)) || (hoq_enabled && hdr.vl != MGMT_VL))
          x.disc[DISC_HOQ] = 1'b1;
        if (lifetime_cycles > 0 && blocked) x.disc[DISC_LIFETIME] = 1'b1;
      end
      x.legal |= live_now;

      // Step to the next combination
      done = 1'b1;
      for (int k = 0; k < num_cand; k++) begin
        if (pick[k] + 1 < choices[k].size()) begin
          pick[k]++;
          done = 1'b0;
          break;
        end
        pick[k] = 0;
      end
    end
    return x;
  endfunction
endclass
