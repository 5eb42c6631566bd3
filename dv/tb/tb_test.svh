// Test base
class tb_test;
  localparam real CLOCK_HZ = 450.0e6;

  string name;
  tb_env env;

  function new(string name, tb_env env);
    this.name = name;
    this.env  = env;
  endfunction

  virtual task run();
  endtask

  // Reset, route every host block and bring the links up
  task start(int adaptive_bits = 0);
    env.bring_up();
    env.sm.set_adaptive(adaptive_bits);
    env.sm.program_tables();
    env.links_up();
  endtask

  // Drain and reconcile
  task finish();
    env.drain();
    env.final_check();
    env.print_hosts();
  endtask

  // Print deliveries every period cycles until the hosts are idle
  task wait_traffic(int period, int limit);
    int waited = 0;
    while (env.hosts_busy() != 0 && waited < limit) begin
      env.wait_cycles(period);
      waited += period;
      tb_report::note($sformatf(
                      "%s: %0d injected, %0d delivered, %0d outstanding",
                      name,
                      env.sb.total_injected,
                      env.sb.total_delivered,
                      env.sb.pending.num()
                      ));
    end
  endtask

  // Set the control beat threshold of the switch and of every host
  task set_ctl_threshold(int blocks);
    env.apb.write(REG_CTL_THRESHOLD, 32'(blocks));
    foreach (env.host[p]) env.host[p].ctl_threshold = blocks;
    tb_report::note($sformatf("%s: control beats at a limit move of more than %0d blocks", name, blocks));
  endtask

  // Pace a host to an average rate of packet bytes, header and CRC included
  function void pace(int p, real gbps);
    env.host[p].pace_bytes = gbps * 1.0e9 / 8.0 / CLOCK_HZ;
    env.host[p].pace_tokens = 0.0;
    env.host[p].pace_cycle = env.cycle;
  endfunction

  // Another port than p, chosen at random
  function int other_port(int p);
    int q = $urandom_range(env.num_ports - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  function int lid_of(int port);
    return tb_env::host_lid(port);
  endfunction
endclass
