// Packets committed before their verdicts
class tb_test_retire_verdict extends tb_test;
  localparam int NUM_SENDERS = 4;
  localparam int FIRST_OUT = 4;
  localparam int MIX_CYCLES = 24000;
  localparam int LONG_MIN_BYTES = 2000;
  localparam int SHORT_MAX_BYTES = 512;
  localparam int BAD_PCT = 40;
  localparam int BAD_SHORT_PCT = 30;
  localparam int INVALID_LID = 300;
  localparam int LONG_VLS = 4;
  localparam int VICTIM_LONG_PCT = 20;
  localparam int VICTIM_VL = 7;
  localparam int VICTIM_BYTES = 512;
  localparam int PRESCALE = 3;
  localparam int LIFETIME_TICKS = 150;
  localparam int CREDIT_LIMIT = 5000;
  localparam int ACK_LIMIT = 5000;
  localparam int EMPTY_LIMIT = 5000;
  localparam int SETTLE_LIMIT = 30000;
  localparam int FILL_LIMIT = 40000;
  localparam int HOLD_CYCLES = 1000;
  localparam int POLL_PERIOD = 500;

  // Fewest cycles from a commit to its packet's first beat on the transmit pins (START_LAT,
  // the crossbar, staging and the transmit link), less one as a margin on the testbench's
  // cycle stamps, so that a copy counted as committed early surely was
  localparam int COMMIT_TO_PINS = 5 + 3 + 1 + 4 - 1;

  // Fewest bad packets that must be seen committed before their verdicts
  localparam int MIN_CASES = 20;
  localparam int MIN_SHARED_CASES = 5;
  localparam int SHOWN_LATE = 3;

  // Credit an empty input offers with the reset buffer configuration
  localparam int RESERVED_CELLS = 80;
  localparam int VL_CELLS = RESERVED_CELLS + 128;
  localparam int CREDIT_CELLS = 896;
  localparam int VERDICT_CELLS = 140;
  localparam int MGMT_CELLS = 16;

  tb_packet longs[NUM_SENDERS][$];
  tb_packet shorts[NUM_SENDERS][$];
  tb_packet victims[NUM_SENDERS][$];
  tb_packet bads[NUM_SENDERS][$];
  int invalids[NUM_SENDERS];
  int batches[NUM_SENDERS];
  int refused[];
  bit mixing;
  bit victims_paused[NUM_SENDERS];
  int full_replays[NUM_SENDERS];

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function bit retry();
    return env.retry_en && env.host[0].retry;
  endfunction

  function int data_cells();
    return CREDIT_CELLS - (env.retry_en ? VERDICT_CELLS : 0) - MGMT_CELLS;
  endfunction

  // The output that input p's victims wait for, whose partner gives no credit on their VL
  function int victim_output(int p);
    return (p + 1) % NUM_SENDERS;
  endfunction

  function int short_output(int p);
    int q = $urandom_range(NUM_SENDERS - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  function tb_packet make(int p, int dlid, int vl, int bytes);
    return tb_traffic::make(p, lid_of(p), dlid, vl, vl, bytes);
  endfunction

  function tb_packet make_short(int p);
    int vl = $urandom_range(VICTIM_VL - 1, LONG_VLS);
    tb_packet pkt = make(
        p, lid_of(short_output(p)), vl, 4 * $urandom_range(SHORT_MAX_BYTES / 4, MIN_PKT_BYTES / 4)
    );
    shorts[p].push_back(pkt);
    return pkt;
  endfunction

  task automatic read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * reason)), data);
    value = int'(data);
  endtask

  task automatic read_sum(disc_e reason, output int total);
    total = 0;
    for (int p = 0; p < NUM_SENDERS; p++) begin
      int value;
      read_disc(p, reason, value);
      total += value;
    end
  endtask

  // The sender holds no copy of the packet for replay
  function bit acked(int p, tb_packet pkt);
    foreach (env.host[p].replay_q[i]) if (env.host[p].replay_q[i].id == pkt.id) return 1'b0;
    return 1'b1;
  endfunction

  // Keep the victims' lane queued while the mix runs
  task automatic run_victims();
    while (mixing) begin
      for (int p = 0; p < NUM_SENDERS; p++) begin
        if (victims_paused[p] || env.host[p].txq[VICTIM_VL].size() >= 2) continue;
        begin
          tb_packet pkt = make(p, lid_of(victim_output(p)), VICTIM_VL, VICTIM_BYTES);
          env.host[p].enqueue(pkt);
          victims[p].push_back(pkt);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  function int victims_sent_by(int p);
    int n = 0;
    for (int i = 0; i < victims[p].size(); i++) n += (victims[p][i].tx_cycle >= 0);
    return n;
  endfunction

  // Wait until every victim of the input has been sent and has timed out, so that a
  // long packet on their VL finds its lane empty
  task automatic empty_victims(int p, output bit ok);
    int waited = 0;
    int expired = 0;
    ok = 1'b0;
    while (waited < EMPTY_LIMIT) begin
      read_disc(p, DISC_LIFETIME, expired);
      if (env.host[p].txq[VICTIM_VL].size() == 0 && expired == victims_sent_by(p)) begin
        ok = 1'b1;
        return;
      end
      env.wait_cycles(50);
      waited += 50;
    end
    tb_report::fail($sformatf("input %0d: %0d of %0d victims timed out after %0d cycles", p, expired,
                              victims_sent_by(p), EMPTY_LIMIT));
  endtask

  // One batch: lookup discards and short packets, a long packet cut through to the
  // sender's own idle output, and short packets right behind it
  // A long packet on the victims' VL goes when their lane is empty, and the victims
  // then use the rest of the VL's credit, so that with retry its replay and theirs
  // need the credit promised at its rewind.
  task automatic send_batch(int p, output bit ok);
    tb_packet batch[$];
    tb_packet long_pkt;
    int need[NUM_DATA_VLS];
    int waited = 0;
    int ahead = $urandom_range(4, 0);
    int behind = $urandom_range(2, 0);
    int long_vl = $urandom_range(LONG_VLS - 1, 0);
    ok = 1'b0;

    // Empty the victims' lane for a long packet on their VL
    if ($urandom_range(99, 0) < VICTIM_LONG_PCT) begin
      long_vl = VICTIM_VL;
      victims_paused[p] = 1'b1;
      empty_victims(p, ok);
      if (!ok) return;
      ok = 1'b0;
    end

    // Build the batch
    for (int k = 0; k < ahead; k++) begin
      if ($urandom_range(1, 0)) begin
        batch.push_back(make(p, INVALID_LID, $urandom_range(VICTIM_VL - 1, 0), MIN_PKT_BYTES));
        invalids[p]++;
      end else begin
        batch.push_back(make_short(p));
      end
    end
    long_pkt = make(p, lid_of(FIRST_OUT + p), long_vl,
                    4 * $urandom_range(MAX_PKT_BYTES / 4, LONG_MIN_BYTES / 4));
    if ($urandom_range(99, 0) < BAD_PCT) long_pkt.fault = FAULT_CRC;
    longs[p].push_back(long_pkt);
    batch.push_back(long_pkt);
    for (int k = 0; k < behind; k++) batch.push_back(make_short(p));

    // Behind a good long packet, a short bad packet that is judged before its commit
    if (long_pkt.fault == FAULT_NONE && $urandom_range(99, 0) < BAD_SHORT_PCT) begin
      batch.push_back(make_short(p));
      batch[batch.size()-1].fault = FAULT_CRC;
    end
    foreach (batch[i]) if (batch[i].fault != FAULT_NONE) bads[p].push_back(batch[i]);

    // Send it within the credit the switch advertised
    foreach (need[v]) need[v] = 0;
    foreach (batch[i]) need[batch[i].hdr.vl] += batch[i].credits();
    forever begin
      bit fits = 1'b1;
      foreach (need[v]) if (env.host[p].credit_free(v) < need[v]) fits = 1'b0;
      if (fits) break;
      if (waited >= CREDIT_LIMIT) begin
        tb_report::fail($sformatf("input %0d waited %0d cycles for the credit of a batch", p, waited));
        return;
      end
      env.wait_cycles(1);
      waited++;
    end
    foreach (batch[i]) env.host[p].raw_q.push_back(batch[i]);
    waited = 0;
    while (batch[batch.size()-1].tx_cycle < 0 && waited < CREDIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (batch[batch.size()-1].tx_cycle < 0) begin
      tb_report::fail($sformatf("input %0d did not send its batch in %0d cycles", p, CREDIT_LIMIT));
      return;
    end
    victims_paused[p] = 1'b0;

    // With retry the next lookup discard and the next bad packet wait for this bad
    // packet's replay, so that every bad packet is in sequence at its first beat and
    // no lookup discard is dropped at its rewind
    if (retry() && bads[p].size() != 0 && !acked(p, bads[p][$])) begin
      tb_packet bad = bads[p][$];
      int least = env.host[p].credit_free(bad.hdr.vl);
      waited = 0;
      while (!acked(p, bad) && waited < ACK_LIMIT) begin
        env.wait_cycles(1);
        waited++;
        if (env.host[p].credit_free(bad.hdr.vl) < least) least = env.host[p].credit_free(bad.hdr.vl);
      end

      // Count the replays that came after the victims had used the VL's credit
      if (bad.hdr.vl == VICTIM_VL && least * BLOCK_BYTES < VICTIM_BYTES) full_replays[p]++;
      if (!acked(p, bad)) begin
        tb_report::fail($sformatf("input %0d: %s was not acknowledged within %0d cycles", p,
                                  bad.describe(), ACK_LIMIT));
        return;
      end
    end
    batches[p]++;
    ok = 1'b1;
  endtask

  task automatic run_sender(int p, longint stop_cycle);
    bit ok = 1'b1;
    while (ok && env.cycle < stop_cycle) send_batch(p, ok);
  endtask

  // No input may refuse a packet sent within its credit
  task check_refusals(string phase);
    for (int p = 0; p < env.num_ports; p++) begin
      int value;
      read_disc(p, DISC_NO_CREDIT, value);
      if (value <= refused[p]) continue;
      tb_report::fail($sformatf("input %0d refused %0d packets sent within its advertised credit %s",
                                p, value - refused[p], phase));
      refused[p] = value;
    end
  endtask

  // Packets the test must see leave whole, which without retry leaves out the bad ones
  function int undelivered(output string first);
    int n = 0;
    first = "";
    for (int p = 0; p < NUM_SENDERS; p++) begin
      for (int i = 0; i < longs[p].size(); i++) begin
        tb_packet pkt = longs[p][i];
        if (!env.sb.pending.exists(pkt.id) || (!retry() && pkt.fault != FAULT_NONE)) continue;
        if (first == "") first = pkt.describe();
        n++;
      end
      for (int i = 0; i < shorts[p].size(); i++) begin
        if (!env.sb.pending.exists(shorts[p][i].id) || (!retry() && shorts[p][i].fault != FAULT_NONE))
          continue;
        if (first == "") first = shorts[p][i].describe();
        n++;
      end
    end
    return n;
  endfunction

  function int victims_sent();
    int n = 0;
    for (int p = 0; p < NUM_SENDERS; p++) n += victims_sent_by(p);
    return n;
  endfunction

  // Wait until every packet of the mix has left, been dropped or timed out
  task automatic settle();
    int waited = 0;
    int expired = 0;
    int left = 0;
    string first;
    while (waited < SETTLE_LIMIT) begin
      env.wait_cycles(POLL_PERIOD);
      waited += POLL_PERIOD;
      read_sum(DISC_LIFETIME, expired);
      left = undelivered(first);
      if (env.hosts_busy() == 0 && left == 0 && expired == victims_sent()) break;
    end
    tb_report::note($sformatf(
                    "%s: mix settled after %0d cycles, %0d packets left, %0d of %0d victims counted as DISC_LIFETIME",
                    name, waited, left, expired, victims_sent()));
    if (left != 0) tb_report::fail($sformatf("%0d packets of the mix never left whole, first %s", left, first));
    if (expired != victims_sent())
      tb_report::fail($sformatf("%0d victims sent but %0d counted as DISC_LIFETIME", victims_sent(), expired));
  endtask

  // A copy whose first beat reached the pins at this cycle was committed before the
  // verdict that follows the packet's last beat
  function bit committed_early(tb_packet pkt, longint first_out);
    return first_out - COMMIT_TO_PINS < pkt.tail_cycle + VRD_LAT;
  endfunction

  // Bad packets are forwarded stomped when committed before their verdict and counted
  // as DISC_BAD_PKT otherwise, and every one is a CRC error at its input
  task check_bad(string phase, output int cases, output int shared_cases);
    int total_bad = 0;
    int shared_bad = 0;
    int total_stomped = 0;
    int cut_good = 0;
    int long_good = 0;
    int rewound = 0;
    cases = 0;
    shared_cases = 0;
    for (int p = 0; p < NUM_SENDERS; p++) begin
      int bad = 0;
      int bad_long = 0;
      int stomped = 0;
      int early = 0;
      int late = 0;
      int counted;
      int crc;
      bit [31:0] data;
      for (int i = 0; i < longs[p].size(); i++) begin
        tb_packet pkt = longs[p][i];
        if (pkt.tx_cycle < 0 || pkt.fault != FAULT_NONE) continue;
        long_good++;
        if (pkt.rx_port >= 0 && committed_early(pkt, pkt.rx_cycle)) cut_good++;
      end
      for (int i = 0; i < bads[p].size(); i++) begin
        tb_packet pkt = bads[p][i];
        if (pkt.tx_cycle < 0) continue;
        bad++;
        bad_long += (pkt.num_bytes >= LONG_MIN_BYTES);
        shared_bad += (pkt.num_bytes >= LONG_MIN_BYTES && pkt.hdr.vl == VICTIM_VL);
        if (!env.sb.stomped_copies.exists(pkt.id)) continue;
        if (env.sb.stomped_copies[pkt.id] != 1)
          tb_report::fail($sformatf("%s left stomped %0d times", pkt.describe(),
                                    env.sb.stomped_copies[pkt.id]));
        stomped += env.sb.stomped_copies[pkt.id];
        if (committed_early(pkt, env.sb.stomped_first[pkt.id])) begin
          early++;
          shared_cases += (pkt.hdr.vl == VICTIM_VL);
        end else if (phase == "after the mix" && late++ < SHOWN_LATE) begin
          tb_report::note($sformatf(
                          "%s: %s left stomped with its first beat out %0d cycles after its last beat in, too late to tell its commit from its verdict",
                          name, pkt.describe(), env.sb.stomped_first[pkt.id] - pkt.tail_cycle));
        end
      end
      for (int i = 0; i < shorts[p].size(); i++)
        rewound += (shorts[p][i].fault == FAULT_NONE && env.sb.stomped_copies.exists(shorts[p][i].id));
      read_disc(p, DISC_BAD_PKT, counted);
      env.apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * ERR_CRC)), data);
      crc = int'(data);
      tb_report::note($sformatf(
                      "%s: input %0d %s: %0d bad packets (%0d long), %0d forwarded stomped (%0d seen committed before their verdicts), DISC_BAD_PKT %0d, ERR_COUNT[CRC] %0d",
                      name, p, phase, bad, bad_long, stomped, early, counted, crc));
      if (counted != bad - stomped)
        tb_report::fail($sformatf(
                        "input %0d DISC_BAD_PKT reads %0d for %0d bad packets of which %0d were forwarded stomped %s",
                        p, counted, bad, stomped, phase));
      if (crc != bad)
        tb_report::fail($sformatf("input %0d ERR_COUNT[CRC] reads %0d for %0d bad packets %s", p, crc, bad, phase));
      total_bad += bad;
      total_stomped += stomped;
      cases += early;
    end
    tb_report::note($sformatf(
                    "%s: %0d bad packets, %0d forwarded stomped, %0d of them seen committed before their verdicts at their far hosts; %0d bad long packets on vl %0d, %0d of them seen so; %0d of %0d good long packets seen committed before their verdicts; %0d good short packets forwarded stomped after a rewind",
                    name, total_bad, total_stomped, cases, shared_bad, VICTIM_VL, shared_cases, cut_good,
                    long_good, rewound));
  endtask

  // Credit left and the next packet's need on each VL of a sender
  function string lanes(int p);
    string s = "";
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int need = env.host[p].txq[v].size() ? env.host[p].txq[v][0].credits() : 0;
      s = {s, $sformatf(" %0d/%0d", env.host[p].credit_free(v), need)};
    end
    return s;
  endfunction

  function bit credit_used(int p);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (env.host[p].txq[v].size() == 0) return 1'b0;
      if (env.host[p].credit_free(v) >= env.host[p].txq[v][0].credits()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function tb_packet make_fill(int p, int vl);
    int out = FIRST_OUT + $urandom_range(NUM_SENDERS - 1, 0);
    return make(p, lid_of(out), vl, 4 * $urandom_range(MAX_PKT_BYTES / 4, MIN_PKT_BYTES / 4));
  endfunction

  function void top_up(int p, ref int count);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      while (env.host[p].txq[v].size() < 2) begin
        env.host[p].enqueue(make_fill(p, v));
        count++;
      end
    end
  endfunction

  // Every credit comes back once the switch is empty
  function void check_returned();
    for (int p = 0; p < env.num_ports; p++) begin
      int sum = 0;
      string s = "";
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        int free = env.host[p].credit_free(v);
        sum += free;
        s = {s, $sformatf(" %0d", free)};
        if (free < RESERVED_CELLS || free > VL_CELLS)
          tb_report::fail($sformatf("input %0d offers %0d blocks of credit on vl %0d when empty, not %0d to %0d",
                                    p, free, v, RESERVED_CELLS, VL_CELLS));
      end
      tb_report::note($sformatf("%s: input %0d offers%s when empty, %0d in all", name, p, s, sum));
      if (sum != data_cells())
        tb_report::fail($sformatf("input %0d offers %0d blocks of credit when empty, not the %0d cells that back credit",
                                  p, sum, data_cells()));
    end
  endfunction

  virtual task run();
    longint stop_cycle;
    longint stall_start;
    int cases;
    int shared_cases;
    int queued = 0;
    int waited = 0;
    int value;
    tb_report::cycle_limit = 300000;
    refused = new[env.num_ports];
    foreach (refused[p]) refused[p] = 0;
    foreach (invalids[p]) begin
      invalids[p] = 0;
      batches[p] = 0;
      victims_paused[p] = 1'b0;
      full_replays[p] = 0;
    end

    // The victims' outputs give no credit on their VL, so the victims time out
    for (int p = 0; p < NUM_SENDERS; p++) env.host[victim_output(p)].grant[VICTIM_VL] = 0;
    start(0);
    for (int p = 0; p < NUM_SENDERS; p++) env.model.stalled[victim_output(p)] = 1'b1;
    env.apb.write(REG_TIME_PRESCALE, PRESCALE);
    env.apb.write(REG_HOQ_LIMIT, 0);
    env.apb.write(REG_LIFETIME, LIFETIME_TICKS);
    env.model.hoq_cycles = 0;
    env.model.lifetime_cycles = longint'(LIFETIME_TICKS) * (PRESCALE + 1);
    tb_report::note($sformatf(
                    "%s: inputs 0 to %0d cut long packets through to outputs %0d to %0d, %0d%% with a CRC error, retry %0d, LIFETIME %0d cycles",
                    name, NUM_SENDERS - 1, FIRST_OUT, FIRST_OUT + NUM_SENDERS - 1, BAD_PCT, retry(),
                    LIFETIME_TICKS * (PRESCALE + 1)));

    // Mix long packets with lookup discards, short packets and victims that time out
    mixing = 1'b1;
    stop_cycle = env.cycle + MIX_CYCLES;
    fork
      run_victims();
    join_none
    for (int p = 0; p < NUM_SENDERS; p++) begin
      automatic int sender = p;
      fork
        run_sender(sender, stop_cycle);
      join_none
    end
    while (env.cycle < stop_cycle) begin
      env.wait_cycles(POLL_PERIOD);
      check_refusals("during the mix");
    end
    mixing = 1'b0;
    settle();
    for (int p = 0; p < NUM_SENDERS; p++)
      tb_report::note($sformatf(
                      "%s: input %0d sent %0d batches, %0d long, %0d short, %0d lookup discards, %0d victims, %0d replays, %0d bad packets on vl %0d replayed with its credit used",
                      name, p, batches[p], longs[p].size(), shorts[p].size(), invalids[p],
                      victims[p].size(), env.host[p].replays, full_replays[p], VICTIM_VL));
    if (retry()) begin
      int full = 0;
      foreach (full_replays[p]) full += full_replays[p];
      if (full < MIN_SHARED_CASES)
        tb_report::fail($sformatf("only %0d bad packets on vl %0d were replayed after its credit was used, fewer than %0d",
                                  full, VICTIM_VL, MIN_SHARED_CASES));
    end
    read_sum(DISC_INVALID, value);
    tb_report::note($sformatf("%s: DISC_INVALID %0d over the inputs", name, value));
    check_refusals("after the mix");
    check_bad("after the mix", cases, shared_cases);
    if (cases < MIN_CASES)
      tb_report::fail($sformatf("only %0d bad packets were seen committed before their verdicts, fewer than %0d",
                                cases, MIN_CASES));
    if (shared_cases < MIN_SHARED_CASES)
      tb_report::fail($sformatf(
                      "only %0d bad packets on vl %0d were seen committed before their verdicts, fewer than %0d",
                      shared_cases, VICTIM_VL, MIN_SHARED_CASES));

    // Stall the long packets' outputs and use every credit on every VL
    env.apb.write(REG_LIFETIME, 0);
    for (int q = FIRST_OUT; q < FIRST_OUT + NUM_SENDERS; q++) env.chan[q].ready_pct = 0;
    stall_start = env.cycle;
    while (waited < FILL_LIMIT) begin
      int full = 0;
      for (int p = 0; p < NUM_SENDERS; p++) full += credit_used(p);
      if (full == NUM_SENDERS) break;
      for (int p = 0; p < NUM_SENDERS; p++) top_up(p, queued);
      env.wait_cycles(100);
      waited += 100;
    end
    for (int p = 0; p < NUM_SENDERS; p++) begin
      tb_report::note($sformatf("%s: input %0d credit left and next packet's need by VL:%s", name, p, lanes(p)));
      if (!credit_used(p)) tb_report::fail($sformatf("input %0d did not use its credit on every VL", p));
    end
    env.wait_cycles(HOLD_CYCLES);
    tb_report::note($sformatf("%s: every VL out of credit after %0d cycles, %0d packets queued for the stalled outputs",
                              name, waited, queued));
    check_refusals("with every VL full");

    // Release the outputs, drain and check that every credit came back
    for (int q = FIRST_OUT; q < FIRST_OUT + NUM_SENDERS; q++) env.chan[q].ready_pct = 100;
    env.ctl_gap_limit += int'(env.cycle - stall_start);
    env.drain();
    check_refusals("after the drain");
    check_bad("after the drain", cases, shared_cases);
    begin
      string first;
      int left = undelivered(first);
      if (left != 0) tb_report::fail($sformatf("%0d packets of the mix never left whole, first %s", left, first));
    end
    check_returned();
    env.final_check();
    env.print_hosts();
  endtask
endclass
