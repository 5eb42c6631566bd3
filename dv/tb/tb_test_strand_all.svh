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
    longint fall, last_done = -1;
    longint sweep_start, sweep_cycles = 0;
    int left;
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
      expected[p] = PER_INPUT;
      done_at[p] = -1;
    end
    wait_sent();

    // Let the hosts' ACKs come back before the links fall
    env.wait_cycles(300);

    // Drop every link in one cycle
    fall = env.cycle + 1;
    foreach (env.host[p]) begin
      if (p == 0) env.change_link(p, 1'b0);
      else env.set_link(p, 1'b0);
    end
    note($sformatf("%0d links dropped at cycle %0d with %0d packets queued", env.num_ports, fall,
                   phase_pkts.size()));

    // Sweep the inputs' counters from just before the limit until each input has counted its packets
    env.wait_cycles(HOQ_TICKS - 2 * MARGIN);
    left = env.num_ports;
    while (left != 0 && env.cycle < fall + 4 * HOQ_TICKS) begin
      sweep_start = env.cycle;
      foreach (env.host[p]) begin
        int counted, value;
        if (done_at[p] >= 0) continue;
        read_reason('{p}, DISC_STRANDED, counted);
        read_reason('{p}, DISC_HOQ, value);
        counted += value;
        if (counted >= expected[p]) begin
          done_at[p] = env.apb.last_cycle;
          left--;
          if (done_at[p] > last_done) last_done = done_at[p];
        end
      end
      if (env.cycle - sweep_start > sweep_cycles) sweep_cycles = env.cycle - sweep_start;
    end

    // A sweep reads the inputs one after another, so a count can be seen up to one sweep late
    if (left != 0) begin
      fail($sformatf("%0d inputs had not counted their packets %0d cycles after the drop", left, env.cycle - fall));
    end else begin
      note($sformatf("every input counted its packets by cycle %0d, %0d cycles after the drop (limit %0d, sweeps of %0d cycles)",
                     last_done, last_done - fall, HOQ_TICKS + MARGIN, sweep_cycles));
      if (last_done - fall > HOQ_TICKS + MARGIN + sweep_cycles)
        fail($sformatf("last input's packets seen counted %0d cycles after the drop, over %0d plus a sweep of %0d",
                       last_done - fall, HOQ_TICKS + MARGIN, sweep_cycles));
    end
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
