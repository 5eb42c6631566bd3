// Window discards in a covering or widened group, then the group's retire
class tb_test_strand_widened extends tb_strand_case;
  localparam int HOQ_TICKS = 300;
  localparam int IN = 0;
  localparam int BLOCK_BASE = 3000;
  localparam int LATE_PACKETS = 10;

  int next_block;

  function new(string name, tb_env env);
    super.new(name, env);
    next_block = 0;
  endfunction

  // Route a fresh block of four entries over a candidate set and return an adaptive DLID of it
  task route_block(int set[$], output int dlid);
    int base = BLOCK_BASE + 4 * next_block++;
    for (int k = 0; k < 4; k++) route(base + k, set[k%set.size()]);
    dlid = env.adaptive_en ? base + 1 : base;
  endtask

  // Fill the eight shared groups, then queue packets of {1, 2} that join the group named by its set
  task run_phase(string label, int fill[$][$], int joined[$]);
    int late_dlid, dlid;
    int dlids[$];
    int fill_outs[$];
    int drained[$] = '{1, 2};
    int rest[$];
    tb_packet late[$];
    longint fall, seen, after;
    int counted, first_count;

    begin_phase(label);
    foreach (fill[s, k]) if (!(fill[s][k] inside {fill_outs, joined})) fill_outs.push_back(fill[s][k]);
    foreach (joined[k]) if (!(joined[k] inside {drained})) rest.push_back(joined[k]);

    // One packet per filling set, the joined group's own set last, then the late packets
    foreach (fill[s]) begin
      route_block(fill[s], dlid);
      dlids.push_back(dlid);
    end
    route_block(joined, dlid);
    dlids.push_back(dlid);
    route_block(drained, late_dlid);
    env.wait_cycles(16);
    foreach (dlids[i]) void'(send(IN, dlids[i], MIN_PKT_BYTES));
    for (int i = 0; i < LATE_PACKETS; i++) late.push_back(send(IN, late_dlid, MIN_PKT_BYTES));
    env.wait_cycles(16);
    wait_sent();
    note($sformatf("%0d filling sets, the joined group's set {%s}, %0d packets of {1, 2}", fill.size(),
                   set_text(joined), late.size()));

    // Free the filling outputs, and drop 1 and 2 while the rest of the group stays up
    foreach (fill_outs[i]) give_credit(fill_outs[i]);
    fall = env.cycle;
    foreach (drained[i]) drop(drained[i]);

    // The window counts the packets of {1, 2} once the joined set's head has gone
    wait_counted('{IN}, '{DISC_STRANDED}, LATE_PACKETS, 4 * HOQ_TICKS, seen, first_count, after);
    if (seen < 0)
      note($sformatf("%0d of the %0d packets of {1, 2} counted before the rest of the group fell", first_count,
                     LATE_PACKETS));
    else
      note($sformatf("the %0d packets of {1, 2} counted %0d to %0d cycles after the drop", first_count, after - fall,
                     seen - fall));

    // Then the rest of the group drains and the group retires
    foreach (rest[i]) drop(rest[i]);
    env.wait_cycles(HOQ_TICKS + 4 * MARGIN);
    read_reason('{IN}, DISC_STRANDED, counted);
    note($sformatf("input counts %0d DISC_STRANDED after the whole group drained", counted));
    reconcile(0, '{DISC_STRANDED, DISC_HOQ});
    check_none_sent(late, "packets of {1, 2}");
    end_phase();

    // Raise the dropped outputs, and restart the freed ones so that they give no credit again
    foreach (drained[i]) raise(drained[i]);
    foreach (rest[i]) raise(rest[i]);
    foreach (fill_outs[i]) begin
      env.host[fill_outs[i]].grant[0] = 0;
      env.model.stalled[fill_outs[i]] = 1'b1;
      drop(fill_outs[i]);
      env.wait_cycles(1);
      raise(fill_outs[i]);
    end
  endtask

  function string set_text(int set[$]);
    string text = "";
    foreach (set[k]) text = {text, k == 0 ? "" : ", ", $sformatf("%0d", set[k])};
    return text;
  endfunction

  virtual task run();
    int covering[$][$] = '{'{4, 5}, '{4, 6}, '{5, 6}, '{4, 5, 6}, '{4, 7}, '{5, 7}, '{6, 7}};
    int widening[$][$] = '{'{4, 5}, '{4, 6}, '{5, 6}, '{4, 5, 6}, '{4, 7}, '{5, 7}, '{6, 7}};
    tb_report::cycle_limit = 200000;

    // Every output but the input's own gives no credit until its phase frees it
    for (int p = 1; p < env.num_ports; p++) env.host[p].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    for (int p = 1; p < env.num_ports; p++) env.model.stalled[p] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;
    if (!env.adaptive_en)
      tb_report::note($sformatf("%s: the build has no adaptive routing, so every packet has one candidate, no shared group is used and the phases check only the single-output groups",
                                name));

    // {1, 2, 3} covers {1, 2}, and {3, 4} is widened by it in the last shared group
    run_phase("covering group {1, 2, 3}", covering, '{1, 2, 3});
    run_phase("widened group {3, 4}", widening, '{3, 4});

    for (int p = 1; p < env.num_ports; p++) give_credit(p);
    finish_cases();
  endtask
endclass
