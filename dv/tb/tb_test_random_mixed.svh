// Random mixed traffic with back-pressure and receive gaps
class tb_test_random_mixed extends tb_test;
  int per_host;
  int adaptive_bits;

  // A is 2 on the default build unless the test names another value
  function new(string name, tb_env env, int adaptive_bits = -1);
    super.new(name, env);
    per_host = 250;
    this.adaptive_bits = adaptive_bits;
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = (adaptive_bits >= 0) ? adaptive_bits : (env.adaptive_en ? 2 : 0);
    tb_endpoint left;
    tb_endpoint right;
    tb_random_traffic sources[];
    tb_report::cycle_limit = 600000;
    env.bring_up();

    // Add two endpoints reached over several ports, so adaptive blocks spread
    left = env.sm.add_endpoint("left", tb_env::host_lid(n));
    for (int p = 0; p < 4; p++) left.attach(0, p);
    right = env.sm.add_endpoint("right", tb_env::host_lid(n + 1));
    right.attach(0, 4);
    right.attach(0, 5);

    // Map SLs to VLs differently on every output
    for (int p = 0; p < n; p++) begin
      bit [3:0] map[16];
      foreach (map[s]) map[s] = 4'((s + p) % NUM_DATA_VLS);
      env.sm.set_sl2vl(p, map);
    end
    env.sm.set_adaptive(a);
    env.sm.program_tables();
    env.links_up();

    // Send every SL to every other block, with random sizes
    sources = new[n];
    for (int p = 0; p < n; p++) begin
      sources[p] = new();
      sources[p].budget = per_host;
      sources[p].small_pct = 70;
      sources[p].sls.delete();
      for (int s = 0; s < 16; s++) sources[p].sls.push_back(s);
      for (int q = 0; q < n; q++) begin
        if (q == p) continue;
        for (int k = 0; k < 4; k++) sources[p].dlids.push_back(lid_of(q) + k);
      end
      if (p >= 4) for (int k = 0; k < 4; k++) sources[p].dlids.push_back(left.lid + k);
      if (p != 4 && p != 5) for (int k = 0; k < 4; k++) sources[p].dlids.push_back(right.lid + k);
      env.host[p].source = sources[p];
      env.host[p].gap_pct = 15;
      env.chan[p].ready_pct = 75;
    end
    tb_report::note($sformatf(
                    "%s: %0d packets per host, A = %0d, i_tx_ready high 75%%, receive gaps 15%%",
                    name,
                    per_host,
                    a
                    ));
    env.ctl_gap_limit = 0;
    wait_traffic(2000, 500000);
    foreach (env.chan[p]) env.chan[p].ready_pct = 100;
    finish();
  endtask
endclass
