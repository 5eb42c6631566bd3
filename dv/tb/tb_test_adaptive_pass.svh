// Adaptive packets may pass older packets, deterministic ones never do
class tb_test_adaptive_pass extends tb_test;
  localparam int VL = 1;
  localparam int SMALL_GRANT = 16;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function void release_credit(int port);
    env.host[port].grant[VL] = 512;
    env.host[port].set_withhold(VL, 1'b0);
  endfunction

  function tb_packet queue(tb_list_traffic list, int dlid, int bytes);
    tb_packet pkt = tb_traffic::make(0, lid_of(0), dlid, VL, VL, bytes);
    list.add(pkt);
    return pkt;
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = env.adaptive_en ? 2 : 0;
    tb_endpoint target;
    tb_list_traffic list;
    tb_packet big;
    tb_packet shorts[$];
    tb_packet quick;
    int base;
    tb_report::cycle_limit = 200000;
    if (n < 8) $fatal(1, "%s needs at least 8 ports", name);

    // Output 4 gives credit for short packets only, outputs 5 to 7 none
    env.host[4].grant[VL] = SMALL_GRANT;
    for (int p = 5; p <= 7; p++) env.host[p].grant[VL] = 0;
    env.bring_up();
    target = env.sm.add_endpoint("target", tb_env::host_lid(n));
    for (int p = 4; p <= 7; p++) target.attach(0, p);
    env.sm.set_adaptive(a);
    env.sm.program_tables();
    env.links_up();
    env.sb.track_passing = 1'b1;
    base = target.lid;

    // An adaptive 4,160-byte packet that fits nowhere, then short deterministic ones
    // The base build has no adaptive packets, so its large packet goes to the same entry.
    list = new(env.sb);
    big  = queue(list, a ? base + 1 : base, MAX_PKT_BYTES);
    for (int i = 0; i < 4; i++) shorts.push_back(queue(list, base, MIN_PKT_BYTES));
    env.host[0].source = list;
    while (env.hosts_busy() != 0) env.wait_cycles(20);
    env.wait_cycles(3000);
    foreach (shorts[i]) begin
      if (!env.sb.pending.exists(shorts[i].id))
        tb_report::fail($sformatf("deterministic %s left port %0d while the older %s waited",
                                  shorts[i].describe(), shorts[i].rx_port, big.describe()));
    end
    if (!env.sb.pending.exists(big.id)) tb_report::fail("the large packet left without credit");

    // Credit on output 5 lets the large packet go, and the short ones behind it
    release_credit(a ? 5 : 4);
    while (env.sb.pending.num() != 0 && env.cycle < 150000) env.wait_cycles(50);
    foreach (shorts[i]) begin
      if (shorts[i].rx_cycle >= 0 && shorts[i].rx_cycle < big.rx_cycle)
        tb_report::fail($sformatf("%s left at cycle %0d, before the older %s at cycle %0d",
                                  shorts[i].describe(), shorts[i].rx_cycle, big.describe(), big.rx_cycle));
    end
    tb_report::note($sformatf("%s: large packet left port %0d at cycle %0d, short ones from cycle %0d",
                              name, big.rx_port, big.rx_cycle, shorts[0].rx_cycle));

    // A large deterministic packet waits on output 4 and an adaptive one passes it
    if (a != 0) begin
      list = new(env.sb);
      big = queue(list, base, MAX_PKT_BYTES);
      quick = queue(list, base + 2, MIN_PKT_BYTES);
      env.host[0].source = list;
      while (env.hosts_busy() != 0) env.wait_cycles(20);
      env.wait_cycles(3000);
      if (env.sb.pending.exists(quick.id) || !env.sb.pending.exists(big.id)) begin
        tb_report::fail($sformatf("the adaptive %s did not pass the waiting %s", quick.describe(),
                                  big.describe()));
      end else begin
        tb_report::note($sformatf("%s: adaptive packet left port %0d at cycle %0d past the waiting one",
                                  name, quick.rx_port, quick.rx_cycle));
      end
      release_credit(4);
      if (env.sb.adaptive_passed == 0) tb_report::fail("no adaptive packet passed an older one");
    end else begin
      tb_report::note($sformatf("%s: adaptive routing is not built, only the deterministic case ran",
                                name));
    end
    finish();
  endtask
endclass
