// Global reset in mid-traffic
class tb_test_reset_traffic extends tb_test;
  localparam int RX_SLACK = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task program_switch();
    env.sm.set_adaptive(env.adaptive_en ? 2 : 0);
    env.sm.program_tables();
  endtask

  // Every host has restarted its link and is active again
  function bit restarted();
    foreach (env.host[p]) if (env.host[p].restarts == 0 || env.host[p].state != HOST_ACTIVE) return 1'b0;
    return 1'b1;
  endfunction

  virtual task run();
    tb_random_traffic sources[];
    int delivered_before;
    tb_report::cycle_limit = 400000;
    env.bring_up();
    program_switch();
    env.links_up();

    // Start random traffic on every port
    sources = new[env.num_ports];
    foreach (sources[p]) begin
      sources[p] = new();
      sources[p].small_pct = 70;
      for (int q = 0; q < env.num_ports; q++)
      if (q != p) sources[p].dlids.push_back(lid_of(q) + (q % 4));
      env.host[p].source = sources[p];
      env.host[p].hold_after_restart = 1'b1;
    end
    env.wait_cycles(3000);
    delivered_before = env.sb.total_delivered;
    tb_report::note($sformatf("%s: %0d delivered before the reset", name, delivered_before));

    // Reset the switch; the hosts keep sending and restart when the switch does
    // A packet the switch was sending is cut short, which its host takes as a framing error.
    foreach (env.host[p]) env.host[p].allow_cut = 1'b1;
    foreach (env.chan[p]) env.chan[p].start_log();
    env.sb.allow_loss_all();
    env.reset(8, 1'b1);
    env.check_ids();
    env.wait_init_done();
    program_switch();

    // Release the hosts once each has restarted and is active again
    for (int waited = 0; waited < 20000 && !restarted(); waited += 16) env.wait_cycles(16);
    foreach (env.host[p]) begin
      if (env.host[p].restarts != 1) begin
        tb_report::fail($sformatf("host %0d restarted its link %0d times for one reset", p, env.host[p].restarts));
      end
      env.host[p].hold_tx   = 1'b0;
      env.host[p].allow_cut = 1'b0;
    end
    env.wait_active();

    // Bound the beats each port may count as outside a packet
    // A port ignores beats in DOWN. When it leaves DOWN in the middle of a host
    // packet, the rest of that packet are beats outside a packet, each a
    // framing error. It leaves DOWN after the last read of STATUS with
    // INIT_DONE low and before the first INIT beat, which restarts the host.
    foreach (env.chan[p]) begin
      env.sb.orphan_max[p] = env.chan[p].orphan_bound(env.init_low_cycle, env.host[p].restart_cycle + RX_SLACK);
      env.chan[p].log_beats = 1'b0;
      tb_report::note($sformatf("%s: port %0d may count up to %0d beats outside a packet", name, p,
                                env.sb.orphan_max[p]));
    end
    begin
      int cut = 0;
      foreach (env.host[p]) cut += env.host[p].cut_packets;
      tb_report::note($sformatf("%s: %0d packets cut short by the reset at the switch outputs", name, cut));
    end

    // Traffic resumes and drains
    env.wait_cycles(3000);
    foreach (sources[p]) sources[p].running = 1'b0;
    if (env.sb.total_delivered == delivered_before)
      tb_report::fail("no packet delivered after the reset");
    tb_report::note($sformatf("%s: %0d delivered in all", name, env.sb.total_delivered));

    // Lane counters restarted with the reset, so they are not compared
    env.check_tx_pkts = 1'b0;
    env.check_rx_pkts = 1'b0;
    tb_report::note($sformatf(
                    "%s: TX_PKTS and RX_PKTS are not compared, the reset cleared them", name));
    finish();
  endtask
endclass
