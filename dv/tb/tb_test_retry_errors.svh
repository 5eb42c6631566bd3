// Bit errors on every link under random mixed traffic
class tb_test_retry_errors extends tb_test;
  int per_host;

  function new(string name, tb_env env);
    super.new(name, env);
    per_host = 200;
  endfunction

  // Damage the newest queued packet of a random lane before it is sent
  function int damage_one(int p);
    int l = $urandom_range(NUM_DATA_VLS - 1, 0);
    tb_packet pkt;
    if (env.host[p].txq[l].size() == 0) return 0;
    pkt = env.host[p].txq[l][$];
    if (pkt.fault != FAULT_NONE) return 0;
    pkt.fault = FAULT_CRC;
    return 1;
  endfunction

  virtual task run();
    int n = env.num_ports;
    bit retry = env.host[0].retry;
    int faulted = 0;
    int waited = 0;
    tb_random_traffic sources[];
    tb_report::cycle_limit = 900000;
    start(env.adaptive_en ? 2 : 0);

    // Every host sends to every other block, with errors both ways
    sources = new[n];
    for (int p = 0; p < n; p++) begin
      sources[p] = new();
      sources[p].budget = per_host;
      sources[p].small_pct = 60;
      sources[p].sls.delete();
      for (int s = 0; s < 16; s++) sources[p].sls.push_back(s);
      for (int q = 0; q < n; q++) begin
        if (q == p) continue;
        for (int k = 0; k < 4; k++) sources[p].dlids.push_back(lid_of(q) + k);
      end
      env.host[p].source = sources[p];
      env.host[p].gap_pct = 10;
      env.host[p].replay_timeout = 2000;
      env.chan[p].ready_pct = 85;
      env.chan[p].ctl_faults = 4;
      if (retry) env.chan[p].out_corrupt_pm = 20;
    end
    tb_report::note($sformatf("%s: %0d packets per host, retry %0d, CRC errors toward the switch%s", name,
                              per_host, retry, retry ? " and toward the hosts" : ""));
    env.ctl_gap_limit = 0;

    // Damage about one packet in thirty as the hosts queue them
    while (env.hosts_busy() != 0 && waited < 600000) begin
      env.wait_cycles(100);
      waited += 100;
      for (int p = 0; p < n; p++) if ($urandom_range(99, 0) < 25) faulted += damage_one(p);
      if (waited % 10000 == 0) begin
        tb_report::note($sformatf("%s: %0d injected, %0d delivered, %0d outstanding, %0d damaged", name,
                                  env.sb.total_injected, env.sb.total_delivered, env.sb.pending.num(), faulted));
      end
    end
    foreach (env.chan[p]) begin
      env.chan[p].ready_pct = 100;
      env.chan[p].out_corrupt_pm = 0;
    end
    finish();
    if (retry) check_replays();
  endtask

  // Every retransmission by a host shows in its port's counters: each data
  // packet taken is accepted, dropped out of sequence, bad or refused, or forwarded stomped
  task check_replays();
    bit [31:0] data;
    int out_faults = 0;
    int host_replays = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      int sent = env.host[p].data_sent + env.host[p].replays;
      int taken = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        env.apb.read(port_reg(p, PREG_RX_PKTS + 20'(4 * l)), data);
        taken += data;
      end
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_BAD_PKT)), data);
      taken += data;
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_SEQ)), data);
      taken += data;
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_NO_CREDIT)), data);
      taken += data;
      if (taken > sent || taken + env.sb.stomped_rx[p] < sent) begin
        tb_report::fail($sformatf("port %0d took %0d packets (%0d stomped on) where host %0d sent %0d with %0d replays",
                                  p, taken, env.sb.stomped_rx[p], p, sent, env.host[p].replays));
      end
      out_faults += env.chan[p].out_faults;
      host_replays += env.host[p].replays;
    end
    tb_report::note($sformatf("%s: %0d packets damaged toward the hosts, %0d packets replayed by the hosts",
                              name, out_faults, host_replays));
    if (out_faults == 0 || host_replays == 0) tb_report::fail("no error was replayed in one of the two directions");
  endtask
endclass
