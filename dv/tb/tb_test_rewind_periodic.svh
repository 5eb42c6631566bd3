// Rewinds back to back
class tb_test_rewind_periodic extends tb_test;
  localparam int NUM_SENDERS = 4;
  localparam int FIRST_OUT = 4;
  localparam int BATCHES = 48;

  // A batch is a bad largest packet, two single-beat packets and a largest one
  localparam int BATCH_CYCLES = 2 * MAX_PKT_BEATS + 2;
  localparam int BATCH_CREDITS = 2 * (MAX_PKT_BYTES / BLOCK_BYTES) + 2;
  localparam int ROUND_TRIP_MAX = 35;

  // The senders' control beats and replay timeout are spaced out during the
  // batches, so that only a NAK starts a replay and every batch takes 68 cycles
  localparam int SENDER_CTL_INTERVAL = 4096;
  localparam int SENDER_REPLAY_TIMEOUT = 16384;

  localparam int POLL_PERIOD = 500;
  localparam int LOOP_LIMIT = 20000;

  // Credit an input may offer on one VL with the reset RESERVED and
  // SHARED_MAX, and over its data VLs: the 896 cells that back credit, less
  // the 140 kept with retry and the reset MGMT_CELLS
  localparam int VL_CELLS = 80 + 128;
  localparam int CREDIT_CELLS = 896;
  localparam int VERDICT_CELLS = 140;
  localparam int MGMT_CELLS = 16;

  bit held;
  int batch_vl[NUM_SENDERS];
  tb_packet bad[NUM_SENDERS][$];
  int bad_start[NUM_SENDERS];
  int seq_start[NUM_SENDERS];
  int ctl_interval_reset;
  int replay_timeout_reset;
  int refused[];
  int ctl_start[NUM_SENDERS];
  bit [11:0] limit_start[NUM_SENDERS];
  int hold_cycles;

  function new(string name, tb_env env);
    super.new(name, env);
    held = (name == "rewind_periodic_held");
  endfunction

  function tb_packet make(int p, int bytes, fault_e fault = FAULT_NONE);
    tb_packet pkt = tb_traffic::make(p, lid_of(p), lid_of(FIRST_OUT + p), batch_vl[p], batch_vl[p],
                                     bytes);
    pkt.fault = fault;
    return pkt;
  endfunction

  // Queue one batch on a sender's lane, the bad packet first
  function tb_packet queue_batch(int p);
    tb_packet first = make(p, MAX_PKT_BYTES, FAULT_CRC);
    env.host[p].enqueue(first);
    env.host[p].enqueue(make(p, MIN_PKT_BYTES));
    env.host[p].enqueue(make(p, MIN_PKT_BYTES));
    env.host[p].enqueue(make(p, MAX_PKT_BYTES));
    bad[p].push_back(first);
    return first;
  endfunction

  task automatic read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * reason)), data);
    value = int'(data);
  endtask

  // No input may refuse a packet sent within its credit
  task check_refusals();
    for (int p = 0; p < env.num_ports; p++) begin
      int count;
      read_disc(p, DISC_NO_CREDIT, count);
      if (count <= refused[p]) continue;
      tb_report::fail($sformatf(
                      "input %0d refused %0d packets sent within its advertised credit (DISC_NO_CREDIT %0d)",
                      p,
                      count - refused[p],
                      count
                      ));
      refused[p] = count;
    end
  endtask

  // No input may offer credit that its cells do not back
  function void check_offers();
    int cells = CREDIT_CELLS - (env.retry_en ? VERDICT_CELLS : 0) - MGMT_CELLS;
    foreach (env.host[p]) begin
      foreach (env.host[p].offer_peak[v])
      if (env.host[p].offer_peak[v] > VL_CELLS)
        tb_report::fail($sformatf(
                        "input %0d offered %0d blocks of credit on vl %0d, more than its %0d cells",
                        p,
                        env.host[p].offer_peak[v],
                        v,
                        VL_CELLS
                        ));
      if (env.host[p].offer_peak_sum > cells)
        tb_report::fail($sformatf(
                        "input %0d offered %0d blocks of credit over its data VLs, more than the %0d cells that back them",
                        p,
                        env.host[p].offer_peak_sum,
                        cells
                        ));
    end
    tb_report::note($sformatf("%s: input 0 offered at most %0d blocks of credit over its data VLs",
                              name, env.host[0].offer_peak_sum));
  endfunction

  // Pick the sender's VL with the most credit, which must take a whole batch
  function bit pick_vl(int p);
    int best = 0;
    for (int v = 1; v < NUM_DATA_VLS; v++)
    if (env.host[p].credit_free(v) > env.host[p].credit_free(best)) best = v;
    batch_vl[p] = best;
    if (env.host[p].credit_free(best) >= BATCH_CREDITS) return 1'b1;
    tb_report::fail($sformatf(
                    "input %0d offers at most %0d credits on one VL, fewer than the %0d of a batch",
                    p,
                    env.host[p].credit_free(
                        best
                    ),
                    BATCH_CREDITS
                    ));
    return 1'b0;
  endfunction

  // Give the held outputs their credit back
  function void release_credit();
    for (int q = FIRST_OUT; q < FIRST_OUT + NUM_SENDERS; q++)
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      env.host[q].grant[v] = 512;
      env.host[q].set_withhold(v, 1'b0);
    end
  endfunction

  function void hold_pcs(bit value);
    for (int q = FIRST_OUT; q < FIRST_OUT + NUM_SENDERS; q++) env.chan[q].ready_pct = value ? 0 : 100;
  endfunction

  // Run the batches with retry: one set of packets, whose bad packet is damaged
  // again on every replay until the last
  task automatic run_replayed();
    longint loop_start = env.cycle;
    longint next_poll = env.cycle + POLL_PERIOD;
    int done;
    bit pcs_held = 1'b0;
    for (int p = 0; p < NUM_SENDERS; p++) begin
      tb_packet first = queue_batch(p);
      env.chan[p].marked_id = first.id;
      env.chan[p].marked_bad = BATCHES - 1;
    end

    // Wait for the last copies, which are good
    do begin
      env.wait_cycles(1);
      done = 0;
      for (int p = 0; p < NUM_SENDERS; p++) done += (env.chan[p].marked_first.size() > BATCHES);
      if (held && !pcs_held && env.cycle - loop_start >= hold_cycles) begin
        hold_pcs(1'b1);
        release_credit();
        pcs_held = 1'b1;
        tb_report::note($sformatf(
                        "%s: outputs %0d to %0d take their credit back and stop their PCS",
                        name,
                        FIRST_OUT,
                        FIRST_OUT + NUM_SENDERS - 1
                        ));
      end
      if (env.cycle >= next_poll) begin
        check_refusals();
        next_poll += POLL_PERIOD;
      end
    end while (done < NUM_SENDERS && env.cycle - loop_start < LOOP_LIMIT);
    if (done < NUM_SENDERS)
      tb_report::fail($sformatf(
                      "only %0d of %0d senders sent their %0d batches in %0d cycles",
                      done,
                      NUM_SENDERS,
                      BATCHES + 1,
                      LOOP_LIMIT
                      ));
    env.wait_cycles(BATCH_CYCLES);
    if (held && !pcs_held) release_credit();
    hold_pcs(1'b0);
    for (int p = 0; p < NUM_SENDERS; p++) judge_loop(p);
  endtask

  // Run the batches without retry: new packets every batch, as credit allows
  task automatic run_new();
    longint loop_start = env.cycle;
    longint next_poll = env.cycle + POLL_PERIOD;
    int sent;
    bit pcs_held = 1'b0;
    do begin
      env.wait_cycles(1);
      sent = 0;
      for (int p = 0; p < NUM_SENDERS; p++) begin
        if (bad[p].size() < BATCHES && env.host[p].txq[batch_vl[p]].size() == 0) void'(queue_batch(p));
        sent += bad[p].size();
      end
      if (held && !pcs_held && env.cycle - loop_start >= hold_cycles) begin
        hold_pcs(1'b1);
        release_credit();
        pcs_held = 1'b1;
      end
      if (held && pcs_held && env.cycle - loop_start >= 2 * hold_cycles) hold_pcs(1'b0);
      if (env.cycle >= next_poll) begin
        check_refusals();
        next_poll += POLL_PERIOD;
      end
    end while (sent < NUM_SENDERS * BATCHES && env.cycle - loop_start < LOOP_LIMIT);
    if (held && !pcs_held) release_credit();
    hold_pcs(1'b0);
    if (sent < NUM_SENDERS * BATCHES)
      tb_report::fail($sformatf(
                      "the senders queued %0d of %0d batches in %0d cycles",
                      sent,
                      NUM_SENDERS * BATCHES,
                      LOOP_LIMIT
                      ));
    for (int p = 0; p < NUM_SENDERS; p++) begin
      longint low = 1_000_000;
      longint high = 0;
      for (int k = 1; k < bad[p].size(); k++) begin
        longint step = bad[p][k].arrival_cycle - bad[p][k-1].arrival_cycle;
        if (bad[p][k].arrival_cycle < 0 || bad[p][k-1].arrival_cycle < 0) continue;
        if (step < low) low = step;
        if (step > high) high = step;
      end
      tb_report::note($sformatf(
                      "%s: input %0d sent %0d batches on vl %0d, a bad packet every %0d to %0d cycles",
                      name,
                      p,
                      bad[p].size(),
                      batch_vl[p],
                      low,
                      high
                      ));
    end
  endtask

  // The batches must have come every 68 cycles, each replay within the round trip
  function void judge_loop(int p);
    tb_channel c = env.chan[p];
    int long_batches = 0;
    int rt_low = 1_000_000;
    int rt_high = 0;
    int naks = 0;
    if (c.marked_first.size() != BATCHES + 1 || c.marked_last.size() < BATCHES) begin
      tb_report::fail($sformatf(
                      "input %0d took %0d copies of its bad packet, not %0d",
                      p,
                      c.marked_first.size(),
                      BATCHES + 1
                      ));
      return;
    end

    // A sender's own control beat may lengthen a batch by one cycle
    for (int k = 1; k <= BATCHES; k++) begin
      longint step = c.marked_first[k] - c.marked_first[k-1];
      if (step == BATCH_CYCLES + 1) long_batches++;
      else if (step != BATCH_CYCLES)
        tb_report::fail($sformatf(
                        "input %0d took batch %0d %0d cycles after the one before, not %0d",
                        p,
                        k,
                        step,
                        BATCH_CYCLES
                        ));
    end

    // Round trip from the bad packet's last beat to the earliest replay the NAK allows
    for (int k = 0; k < BATCHES; k++) begin
      int rt = -1;
      foreach (c.nak_cycle[i]) begin
        if (c.nak_cycle[i] < c.marked_last[k]) continue;
        rt = int'(c.nak_cycle[i] - c.marked_last[k]) + c.delay_out + c.delay_in + 1;
        break;
      end
      if (rt < 0) begin
        tb_report::fail($sformatf("input %0d sent no NAK after bad copy %0d", p, k));
        continue;
      end
      naks++;
      if (rt < rt_low) rt_low = rt;
      if (rt > rt_high) rt_high = rt;
      if (rt >= ROUND_TRIP_MAX)
        tb_report::fail($sformatf(
                        "input %0d replay round trip of batch %0d is %0d cycles, not under %0d",
                        p,
                        k,
                        rt,
                        ROUND_TRIP_MAX
                        ));
    end
    tb_report::note($sformatf(
                    "%s: input %0d took %0d bad batches on vl %0d every %0d cycles (%0d one cycle longer), replay round trip %0d to %0d cycles over %0d NAKs",
                    name,
                    p,
                    BATCHES,
                    batch_vl[p],
                    BATCH_CYCLES,
                    long_batches,
                    rt_low,
                    rt_high,
                    naks
                    ));
  endfunction

  // Every bad copy is counted or forwarded stomped once, and with retry every
  // packet behind it is dropped out of sequence
  task check_discards();
    for (int p = 0; p < NUM_SENDERS; p++) begin
      int bad_pkt;
      int seq;
      int stomped = env.sb.stomped_rx[p];
      read_disc(p, DISC_BAD_PKT, bad_pkt);
      read_disc(p, DISC_SEQ, seq);
      bad_pkt -= bad_start[p];
      seq -= seq_start[p];
      tb_report::note($sformatf(
                      "%s: input %0d counted %0d DISC_BAD_PKT and %0d DISC_SEQ, %0d bad copies left stomped, DISC_NO_CREDIT %0d; its host took %0d control beats, limit of vl %0d from %0d to %0d",
                      name,
                      p,
                      bad_pkt,
                      seq,
                      stomped,
                      refused[p],
                      env.host[p].ctl_rcvd - ctl_start[p],
                      batch_vl[p],
                      limit_start[p],
                      env.host[p].limit[batch_vl[p]]
                      ));
      if (bad_pkt + stomped != BATCHES)
        tb_report::fail($sformatf(
                        "input %0d counted %0d bad packets and left %0d stomped for %0d bad copies",
                        p,
                        bad_pkt,
                        stomped,
                        BATCHES
                        ));
      if (seq != (env.retry_en ? 3 * BATCHES : 0))
        tb_report::fail($sformatf(
                        "input %0d counted %0d DISC_SEQ, expected %0d",
                        p,
                        seq,
                        env.retry_en ? 3 * BATCHES : 0
                        ));
      if (env.host[p].ctl_rcvd == ctl_start[p])
        tb_report::fail($sformatf("host %0d took no control beat during the batches", p));
    end
  endtask

  // Nothing stays behind: every packet left and every input offers all its cells again
  // Without retry a bad packet that was dropped stays outstanding in the scoreboard.
  function void check_empty();
    int cells = CREDIT_CELLS - (env.retry_en ? VERDICT_CELLS : 0) - MGMT_CELLS;
    int left = 0;
    foreach (env.sb.pending[id]) left += (env.retry_en || env.sb.pending[id].fault == FAULT_NONE);
    if (left != 0) tb_report::fail($sformatf("%0d packets never left the switch", left));
    foreach (env.host[p]) begin
      int sum = 0;
      string lanes = "";
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        sum += env.host[p].credit_free(v);
        lanes = {lanes, $sformatf(" %0d", env.host[p].credit_free(v))};
      end
      tb_report::note($sformatf("%s: input %0d offers%s when empty, %0d in all", name, p, lanes, sum));
      if (sum != cells)
        tb_report::fail($sformatf(
                        "input %0d offers %0d blocks of credit when empty, not the %0d cells that back credit",
                        p,
                        sum,
                        cells
                        ));
    end
  endfunction

  virtual task run();
    tb_report::cycle_limit = 200000;
    refused = new[env.num_ports];
    foreach (refused[p]) refused[p] = 0;
    hold_cycles = (BATCHES / 2) * BATCH_CYCLES;

    // Shortest link channels, so that a NAK comes back within the batch
    foreach (env.chan[p]) begin
      env.chan[p].delay_in  = 0;
      env.chan[p].delay_out = 0;
    end

    // In the held run the outputs give no credit at first
    if (held)
      for (int q = FIRST_OUT; q < FIRST_OUT + NUM_SENDERS; q++)
      foreach (env.host[q].grant[v]) env.host[q].grant[v] = 0;
    start(0);
    env.apb.write(REG_HOQ_LIMIT, 0);
    env.apb.write(REG_LIFETIME, 0);
    if (held) env.ctl_gap_limit += hold_cycles + 4 * BATCH_CYCLES;
    env.wait_cycles(200);

    // Take the starting counts and space out the senders' own control beats
    for (int p = 0; p < NUM_SENDERS; p++) begin
      if (!pick_vl(p)) return;
      read_disc(p, DISC_BAD_PKT, bad_start[p]);
      read_disc(p, DISC_SEQ, seq_start[p]);
      ctl_start[p] = env.host[p].ctl_rcvd;
      ctl_interval_reset = env.host[p].ctl_interval;
      replay_timeout_reset = env.host[p].replay_timeout;
      limit_start[p] = env.host[p].limit[batch_vl[p]];
      env.host[p].ctl_interval = SENDER_CTL_INTERVAL;
      env.host[p].replay_timeout = SENDER_REPLAY_TIMEOUT;
    end
    tb_report::note($sformatf(
                    "%s: inputs 0 to %0d each send %0d batches to outputs %0d to %0d, retry %0d, channel delay %0d, outputs %s",
                    name,
                    NUM_SENDERS - 1,
                    BATCHES,
                    FIRST_OUT,
                    FIRST_OUT + NUM_SENDERS - 1,
                    env.retry_en,
                    env.chan[0].delay_in,
                    held ? $sformatf(
                        "without credit for %0d cycles, then with their PCS stopped for as long", hold_cycles
                    ) : "at full rate"
                    ));

    if (env.retry_en) run_replayed();
    else run_new();

    // Drain and judge
    for (int p = 0; p < NUM_SENDERS; p++) begin
      env.host[p].ctl_interval = ctl_interval_reset;
      env.host[p].replay_timeout = replay_timeout_reset;
    end
    env.drain();
    check_refusals();
    check_offers();
    check_discards();
    check_empty();
    env.final_check();
    env.print_hosts();
  endtask
endclass
