// Link drops and returns during traffic
class tb_test_link_flap extends tb_failure_test;
  localparam int HOQ_TICKS = 1024;
  localparam int PORT = 3;
  localparam int FIRST_LIMIT = 20000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Wait until the port's host is active again
  task wait_port_active(int p);
    for (int waited = 0; waited < 20000 && env.host[p].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    if (env.host[p].state != HOST_ACTIVE) tb_report::fail($sformatf("port %0d did not come back", p));
  endtask

  virtual task run();
    bit rejoin = (name == "link_rejoin");
    int down_times[$] = rejoin ? '{1500} : '{100, 1500, 300, 40, 700};
    int up_times[$] = rejoin ? '{3000} : '{800, 600, 300, 1200, 2000};
    tb_random_traffic sources[];
    bit [31:0] data;
    longint fall;
    longint back;
    tb_report::cycle_limit = 300000;
    start(env.adaptive_en ? 2 : 0);
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_any = 1'b1;

    // Every port sends to every other, with adaptive destinations in each block
    sources = new[env.num_ports];
    foreach (sources[p]) begin
      int dlids[$];
      for (int q = 0; q < env.num_ports; q++) if (q != p) dlids.push_back(lid_of(q) + (q % 4));
      sources[p] = small_source(dlids, '{0, 1, 2, 3, 4, 5, 6, 7}, 1024);
      sources[p].small_pct = 80;
      env.host[p].source = sources[p];
      env.host[p].load_pct = 60;
    end
    env.wait_cycles(1500);

    // Drop and raise the link, some downs shorter than the HOQ limit
    fork
      watch_tx_quiet(PORT, 1 << 30);
    join_none
    foreach (down_times[i]) begin
      int sent_before = env.sb.delivered[PORT];
      int from_before = env.sb.injected[PORT];
      fall = env.cycle;
      env.change_link(PORT, 1'b0);
      env.wait_cycles(down_times[i]);
      env.change_link(PORT, 1'b1);
      wait_port_active(PORT);
      env.apb.read(REG_DRAIN, data);
      tb_report::note($sformatf("%s: port %0d active again, DRAIN reads %08h", name, PORT, data));
      back = env.cycle;
      env.wait_cycles(up_times[i]);
      tb_report::note($sformatf("%s: link %0d down %0d cycles (HOQ limit %0d), then port sent %0d and took %0d",
                                name, PORT, down_times[i], HOQ_TICKS, env.sb.delivered[PORT] - sent_before,
                                env.sb.injected[PORT] - from_before));

      // Wait on for the first packet to the port
      // The specification lets packets for a returning port leave once it is
      // ACTIVE and gives no time for it. They queue behind the other inputs'
      // backlog, which grows while the switch carries less than the offered load.
      for (int waited = 0; waited < FIRST_LIMIT && env.sb.delivered[PORT] == sent_before; waited += 50)
        env.wait_cycles(50);
      if (env.sb.delivered[PORT] == sent_before) begin
        tb_report::fail($sformatf("no packet sent to the port in %0d cycles after it came back", env.cycle - back));
      end else if (env.cycle - back > up_times[i]) begin
        tb_report::note($sformatf("%s: first packet to port %0d within %0d cycles of its return", name, PORT,
                                  env.cycle - back));
      end
    end

    // Stop and drain; the credit check shows that nothing leaked
    stop_sources();
    env.drain();
    print_discards();
    env.final_check();
    env.print_hosts();
  endtask
endclass
