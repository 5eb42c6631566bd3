// Every output falls at once with packets queued at every input
class tb_test_strand_all extends tb_strand_case;
  localparam int HOQ_TICKS = 400;
  localparam int PER_INPUT = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int expected[MAX_PORTS];
    longint done_at[MAX_PORTS];
    longint read_at[MAX_PORTS];
    longint fall, last_done = -1;
    int left, first;
    int proven = 0, late = 0, unknown = 0;
    tb_report::cycle_limit = 200000;

    // No output gives credit, so every packet waits in its input
    foreach (env.host[p]) env.host[p].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    foreach (env.host[p]) env.model.stalled[p] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;

    // Each input queues packets for eight other outputs, adaptive ones in several groups
    begin_phase("every output falls");
    foreach (env.host[p]) begin
      for (int i = 0; i < PER_INPUT; i++) begin
        int q = (p + 1 + i) % env.num_ports;
        void'(send(p, lid_of(q) + (i % 4), MIN_PKT_BYTES));
      end
    end
    wait_sent();

    // Let the hosts' ACKs come back before the links fall
    env.wait_cycles(300);

    // Drop every link in one cycle
    // The switch first samples the links low at the next edge
    fall = env.cycle + 1;
    foreach (env.host[p]) begin
      if (p == 0) env.change_link(p, 1'b0);
      else env.set_link(p, 1'b0);
    end
    note($sformatf("%0d links dropped at cycle %0d with %0d packets queued", env.num_ports, fall,
                   phase_pkts.size()));

    // Take each input's DISC_HOQ for its head, which reaches the limit about 100 cycles after the drop
    env.wait_cycles(HOQ_TICKS / 2 - MARGIN);
    foreach (env.host[p]) begin
      int hoq;
      read_reason('{p}, DISC_HOQ, hoq);
      expected[p] = PER_INPUT - hoq;
      done_at[p] = -1;
      read_at[p] = env.cycle;
    end
    first = $urandom_range(env.num_ports - 1, 0);
    left = env.num_ports;

    // Read one input, chosen at random, with the access phase in the deadline's cycle
    // Reads take several cycles, so only this read can decide the limit. The
    // other inputs are swept after it, and fail only if seen late after an
    // earlier read past the limit.
    begin
      longint asked, seen, after, deadline = fall + HOQ_TICKS + MARGIN;
      int lag, counted;
      asked = env.cycle;
      read_reason('{first}, DISC_HOQ, counted);
      lag = int'(env.apb.last_cycle - asked);
      while (env.cycle < deadline - lag) env.wait_cycles(1);
      read_reason('{first}, DISC_STRANDED, counted);
      note($sformatf("input %0d shows %0d of %0d DISC_STRANDED in a read at %0d cycles after the drop (limit %0d)",
                     first, counted, expected[first], env.apb.last_cycle - fall, HOQ_TICKS + MARGIN));
      if (env.apb.last_cycle > deadline) fail("the read meant for the deadline came late, so the limit was not checked");
      else if (counted < expected[first]) fail($sformatf("input %0d had not counted its packets by the limit", first));
      else proven++;
      done_at[first] = env.apb.last_cycle;
      last_done = done_at[first];
      left--;
      if (counted < expected[first]) begin
        wait_counted('{first}, '{DISC_STRANDED}, expected[first], 4 * HOQ_TICKS, seen, counted, after);
        check_deadline($sformatf("input %0d", first), counted, expected[first], fall, seen, after,
                       HOQ_TICKS + MARGIN);
      end
    end
    while (env.cycle < fall + HOQ_TICKS) env.wait_cycles(1);

    while (left != 0 && env.cycle < fall + 4 * HOQ_TICKS) begin
      for (int i = 0; i < env.num_ports; i++) begin
        int p = (first + i) % env.num_ports;
        int counted;
        if (done_at[p] >= 0) continue;
        read_reason('{p}, DISC_STRANDED, counted);
        if (counted >= expected[p]) begin
          done_at[p] = env.apb.last_cycle;
          left--;
          if (done_at[p] - fall <= HOQ_TICKS + MARGIN) proven++;
          else if (read_at[p] - fall > HOQ_TICKS + MARGIN) late++;
          else unknown++;
          if (done_at[p] > last_done) last_done = done_at[p];
        end
        read_at[p] = env.apb.last_cycle;
      end
    end
    if (left != 0) fail($sformatf("%0d inputs had not counted their packets %0d cycles after the drop", left,
                                  env.cycle - fall));
    note($sformatf("inputs from %0d on: %0d seen counted within %0d cycles of the drop, %0d seen only later with an earlier read after the limit, %0d that the reads cannot place; last seen %0d cycles after the drop",
                   first, proven, HOQ_TICKS + MARGIN, late, unknown, last_done - fall));
    if (late != 0) fail($sformatf("%0d inputs counted their packets after the limit of %0d cycles", late,
                                  HOQ_TICKS + MARGIN));
    env.wait_cycles(2 * MARGIN);
    reconcile(0, '{DISC_STRANDED, DISC_HOQ});
    end_phase();

    // Raise every link with credit and drain
    foreach (env.host[p]) begin
      give_credit(p);
      env.change_link(p, 1'b1);
    end
    env.wait_active();
    finish_cases();
  endtask
endclass
