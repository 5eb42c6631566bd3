// Table rewrites during single-beat line-rate traffic
class tb_test_table_rewrite extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = env.adaptive_en ? 2 : 0;
    tb_endpoint mover;
    tb_random_traffic sources[4];
    int writes = 0;
    int at_port[2];
    bit done = 1'b0;
    tb_report::cycle_limit = 300000;
    if (n < 8) $fatal(1, "%s needs at least 8 ports", name);
    env.bring_up();

    // The moving endpoint starts on port 4 and is written to 4 or 5 from here on
    mover = env.sm.add_endpoint("mover", tb_env::host_lid(n));
    mover.attach(0, 4);
    env.sm.set_adaptive(a);
    env.sm.program_tables();
    env.links_up();

    // Inputs 0 to 3 send single-beat packets back to back
    foreach (sources[i]) begin
      sources[i] = new();
      sources[i].budget = 1500;
      sources[i].sizes.push_back(MIN_PKT_BYTES);
      for (int k = 0; k < 4; k++) sources[i].dlids.push_back(mover.lid + k);
      sources[i].dlids.push_back(lid_of(6));
      sources[i].dlids.push_back(lid_of(7) + 1);
      env.host[i].source = sources[i];
    end

    // Rewrite the mover's block and, with their own values, hosts 6 and 7
    fork
      begin
        while (!done) begin
          for (int k = 0; k < 4 && !done; k++) begin
            env.sm.write_entry(mover.lid + k, 1'b1, 4 + $urandom_range(1, 0));
            writes++;
          end
          env.sm.write_entry(lid_of(6), 1'b1, 6);
          env.sm.write_entry(lid_of(7) + 1, 1'b1, 7);
          writes += 2;
        end
      end
    join_none
    wait_traffic(2000, 200000);
    done = 1'b1;
    env.wait_cycles(100);
    tb_report::note($sformatf("%s: %0d table entries written during the traffic", name, writes));
    finish();

    // Cover points: the mover's packets left on both ports
    at_port[0] = env.host[4].data_rcvd;
    at_port[1] = env.host[5].data_rcvd;
    tb_report::note(
        $sformatf("%s: ports 4 and 5 received %0d and %0d packets", name, at_port[0], at_port[1]));
    if (at_port[0] == 0 || at_port[1] == 0)
      tb_report::fail("the rewrites never moved traffic between ports 4 and 5");
  endtask
endclass
