// Base of the stranded-group case tests
class tb_strand_case extends tb_failure_test;
  localparam int MARGIN = 64;
  localparam int LOOKUP_SETTLE = 16;

  string phase;
  int phase_failures;
  int phases_failed;
  tb_packet phase_pkts[$];
  tb_list_traffic lists[int];
  int start_counts[MAX_PORTS][NUM_DISC];
  int flush_low_before[MAX_PORTS];
  int flush_slack_before[MAX_PORTS];
  int replays_before[MAX_PORTS];

  function new(string name, tb_env env);
    super.new(name, env);
    phases_failed = 0;
  endfunction

  function void note(string msg);
    tb_report::note($sformatf("%s: %s: %s", name, phase, msg));
  endfunction

  function void fail(string msg);
    phase_failures++;
    tb_report::fail($sformatf("%s: %s: %s", name, phase, msg));
  endfunction

  // Read every discard counter of every port
  task read_all(output int counts[MAX_PORTS][NUM_DISC]);
    for (int p = 0; p < env.num_ports; p++) begin
      counts[p][0] = 0;
      for (int r = 1; r < NUM_DISC; r++) read_disc(p, disc_e'(r), counts[p][r]);
    end
  endtask

  // Start a phase from the counters as they stand
  task begin_phase(string label);
    phase = label;
    phase_failures = 0;
    phase_pkts.delete();
    lists.delete();
    read_all(start_counts);
    for (int p = 0; p < env.num_ports; p++) begin
      flush_low_before[p] = env.flush_low[p];
      flush_slack_before[p] = env.flush_slack[p];
      replays_before[p] = env.host[p].replays;
    end
    note($sformatf("begins at cycle %0d", env.cycle));
  endtask

  // Queue a data packet at a host, behind the phase's earlier ones
  function tb_packet send(int src, int dlid, int num_bytes, int vl = 0);
    tb_packet pkt = tb_traffic::make(src, lid_of(src), dlid, vl, vl, num_bytes);
    if (!lists.exists(src)) begin
      lists[src] = new(env.sb);
      env.host[src].source = lists[src];
    end
    lists[src].add(pkt);
    phase_pkts.push_back(pkt);
    return pkt;
  endfunction

  // Wait until every queued packet of the phase has reached the switch and been looked up
  task wait_sent(int limit = 5000);
    int waited = 0;
    forever begin
      bit done = 1'b1;
      foreach (lists[p]) if (lists[p].remaining() != 0 || env.host[p].queued() != 0) done = 1'b0;
      foreach (phase_pkts[i]) if (phase_pkts[i].arrival_cycle < 0) done = 1'b0;
      if (done || waited >= limit) break;
      env.wait_cycles(4);
      waited += 4;
    end
    foreach (phase_pkts[i]) begin
      if (phase_pkts[i].arrival_cycle < 0) begin
        fail($sformatf("%s not taken by the switch within %0d cycles", phase_pkts[i].describe(), limit));
        break;
      end
    end
    env.wait_cycles(LOOKUP_SETTLE);
  endtask

  // Wait for the first beat of a packet to reach the switch
  task wait_arrival(tb_packet pkt, int limit = 5000);
    for (int waited = 0; pkt.arrival_cycle < 0 && waited < limit; waited++) env.wait_cycles(1);
    if (pkt.arrival_cycle < 0) fail($sformatf("%s not taken by the switch", pkt.describe()));
  endtask

  // Packets of the phase not delivered
  function int phase_lost();
    int n = 0;
    foreach (phase_pkts[i]) n += env.sb.pending.exists(phase_pkts[i].id);
    return n;
  endfunction

  function int phase_delivered();
    return phase_pkts.size() - phase_lost();
  endfunction

  // Discards counted since the phase began, over every port and reason
  task read_delta(output int delta[MAX_PORTS][NUM_DISC], output int total);
    int now[MAX_PORTS][NUM_DISC];
    read_all(now);
    total = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 0; r < NUM_DISC; r++) begin
        delta[p][r] = now[p][r] - start_counts[p][r];
        total += delta[p][r];
      end
    end
  endtask

  // Sum of one reason's discards since the phase began at the given ports
  task read_reason(int ports[$], disc_e reason, output int total);
    total = 0;
    foreach (ports[i]) begin
      int value;
      read_disc(ports[i], reason, value);
      total += value - start_counts[ports[i]][reason];
    end
  endtask

  // Poll a few counters until they hold expected discards
  // The count that completed them came after the previous read of the same
  // counter (after) and before the read that saw it (seen).
  task wait_counted(int ports[$], disc_e reasons[$], int expected, int limit, output longint seen,
                    output int total, output longint after);
    int last[$];
    longint read_at[$];
    longint stop = env.cycle + limit;
    seen = -1;
    after = env.cycle;
    foreach (ports[i]) foreach (reasons[r]) begin
      last.push_back(0);
      read_at.push_back(env.cycle);
    end
    total = 0;
    do begin
      int k = 0;
      foreach (ports[i]) begin
        foreach (reasons[r]) begin
          int value;
          read_reason('{ports[i]}, reasons[r], value);
          total += value - last[k];
          last[k] = value;
          if (total >= expected && seen < 0) begin
            seen = env.apb.last_cycle;
            after = read_at[k];
          end
          read_at[k] = env.apb.last_cycle;
          k++;
        end
      end
    end while (seen < 0 && env.cycle < stop);
  endtask

  // Check a count against a deadline from the bounds that wait_counted returns
  function void check_deadline(string what, int counted, int expected, longint from, longint seen, longint after,
                               int limit);
    if (seen < 0) begin
      fail($sformatf("%s: %0d of %0d counted %0d cycles after the drop", what, counted, expected, env.cycle - from));
    end else begin
      note($sformatf("%s: %0d counted %0d to %0d cycles after the drop (limit %0d)", what, counted, after - from,
                     seen - from, limit));
      if (after - from > limit)
        fail($sformatf("%s: counted more than %0d cycles after the drop, over the limit of %0d", what, after - from,
                       limit));
      else if (seen - from > limit)
        note($sformatf("%s: the reads cannot tell whether the count met the limit", what));
    end
  endfunction

  // Check the phase's counts against its lost packets, then print them
  // With retry a restart of a downed output flushes its replay buffer, and the
  // packets it held may have been taken already, so they widen the range.
  task reconcile(int extra = 0, disc_e allowed[$] = {});
    int delta[MAX_PORTS][NUM_DISC];
    int total, low, high;
    int lost = phase_lost();
    string counted = "";
    read_delta(delta, total);
    low = lost + extra;
    high = low;
    for (int p = 0; p < env.num_ports; p++) begin
      low += env.flush_low[p] - flush_low_before[p];
      high += env.flush_low[p] - flush_low_before[p] + env.flush_slack[p] - flush_slack_before[p];
      for (int r = 1; r < NUM_DISC; r++) begin
        disc_e reason = disc_e'(r);
        if (delta[p][r] == 0) continue;
        counted = {counted, $sformatf(" %0d:%s=%0d", p, reason.name(), delta[p][r])};
        if (allowed.size() != 0 && !(reason inside {allowed}))
          fail($sformatf("port %0d counts %0d discards as %s, which no packet of the phase may take", p,
                         delta[p][r], reason.name()));
      end
    end
    note($sformatf("%0d packets, %0d delivered, %0d lost, %0d discards counted (expected %0d%s):%s",
                   phase_pkts.size(), phase_delivered(), lost, total, low,
                   high != low ? $sformatf(" to %0d", high) : "", counted == "" ? " none" : counted));
    if (total < low || total > high)
      fail($sformatf("%0d discards counted for %0d lost packets, expected %0d%s", total, lost, low,
                     high != low ? $sformatf(" to %0d", high) : ""));
  endtask

  // Every listed packet must not have been delivered
  function void check_none_sent(tb_packet pkts[$], string what);
    int sent = 0;
    foreach (pkts[i]) begin
      if (!env.sb.pending.exists(pkts[i].id)) begin
        if (sent++ < 3) fail($sformatf("%s %s left port %0d at cycle %0d", what, pkts[i].describe(),
                                       pkts[i].rx_port, pkts[i].rx_cycle));
      end
    end
    if (sent != 0) fail($sformatf("%0d of %0d %s were sent", sent, pkts.size(), what));
  endfunction

  // End a phase with its verdict
  function void end_phase();
    if (phase_failures != 0) phases_failed++;
    note(phase_failures == 0 ? "passes" : $sformatf("FAILS with %0d errors", phase_failures));
  endfunction

  // Set HOQ_LIMIT alone and tell the model
  task set_hoq(int ticks);
    env.apb.write(REG_HOQ_LIMIT, 32'(ticks));
    if (ticks != 0) begin
      env.model.hoq_enabled = 1'b1;
      if (env.model.hoq_cycles == 0 || ticks < env.model.hoq_cycles) env.model.hoq_cycles = ticks;
    end
  endtask

  // Drop a link, or raise it and wait for its host to be active
  task drop(int p);
    env.change_link(p, 1'b0);
  endtask

  task raise(int p, bit wait_active = 1'b1);
    env.change_link(p, 1'b1);
    if (!wait_active) return;
    for (int waited = 0; waited < 20000 && env.host[p].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    if (env.host[p].state != HOST_ACTIVE) fail($sformatf("port %0d did not come back", p));
    env.wait_cycles(64);
  endtask

  // Poll DRAIN until port p's bit reads as given
  task wait_drain(int p, bit value, int limit, output longint seen);
    bit [31:0] data;
    longint stop = env.cycle + limit;
    seen = -1;
    do begin
      env.apb.read(REG_DRAIN, data);
      if (data[p] == value) begin
        seen = env.apb.last_cycle;
        return;
      end
    end while (env.cycle < stop);
  endtask

  // Give an output credit on VL 0 again
  function void give_credit(int p);
    env.host[p].grant[0] = 512;
    env.host[p].set_withhold(0, 1'b0);
    env.model.stalled[p] = 1'b0;
  endfunction

  // Drain, print the discards and reconcile the whole run
  task finish_cases();
    foreach (env.host[p]) env.host[p].source = null;
    env.drain();
    print_discards();
    env.final_check();
    env.print_hosts();
    tb_report::note($sformatf("%s: %0d phases failed", name, phases_failed));
  endtask
endclass
