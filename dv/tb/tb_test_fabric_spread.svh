// Spreading over four links, uniform or periodic traffic
// Every host of switch 0 sends to the hosts of switch 1 at full load, each on
// one SL, so that the backlog of the overloaded phase drains in a few thousand
// cycles. The routes put every deterministic entry on link 0, so the
// deterministic phase overloads it. With periodic set, every host repeats one
// large and three small packets in step, the period of a tie-break pointer
// over four candidates.
class tb_test_fabric_spread extends tb_fabric_test;
  bit periodic;

  function new(string name, tb_fabric_env env, bit periodic);
    super.new(name, env);
    this.periodic = periodic;
  endfunction

  // Sources of switch 0's hosts toward switch 1, to the block base or to adaptive LIDs
  function void make_sources(bit adaptive, ref tb_traffic sources[]);
    int hps = env.hosts_per_switch;
    sources = new[hps];
    for (int h = 0; h < hps; h++) begin
      if (periodic) begin
        tb_periodic_traffic t = new(h % NUM_DATA_VLS);
        for (int k = 0; k < hps; k++) t.dlids.push_back(lid_of(hps + (h + k) % hps) + (adaptive ? 1 + k % 3 : 0));
        t.sizes = '{2048, 64, 64, 64};
        sources[h] = t;
      end else begin
        tb_random_traffic r = new();
        r.sizes.push_back(256);
        r.sls = '{h % NUM_DATA_VLS};
        for (int d = hps; d < 2 * hps; d++) begin
          if (adaptive) for (int k = 1; k < 4; k++) r.dlids.push_back(lid_of(d) + k);
          else r.dlids.push_back(lid_of(d));
        end
        sources[h] = r;
      end
      env.host[h].source = sources[h];
    end
  endfunction

  virtual task run();
    int a = env.adaptive_en ? 2 : 0;
    string kind = periodic ? "periodic" : "uniform";
    tb_traffic sources[];
    real gbps[];
    tb_report::cycle_limit = 200000;
    tb_report::note($sformatf("%s: %0d hosts on each of 2 switches of %0d ports, %0d links, A = %0d, %s traffic",
                              name, env.hosts_per_switch, env.num_ports, env.num_links, a, kind));
    start(a);

    // Deterministic entries only: every packet takes link 0
    make_sources(1'b0, sources);
    measure_links({kind, " deterministic"}, gbps);
    foreach (gbps[i]) if (i != 0 && gbps[i] != 0.0)
      tb_report::fail($sformatf("deterministic traffic used link %0d", i));
    stop_and_settle(sources);

    // Adaptive LIDs over the four links
    if (a != 0) begin
      make_sources(1'b1, sources);
      measure_links({kind, " adaptive"}, gbps);
      check_spread({kind, " adaptive"}, gbps);
      stop_and_settle(sources);
    end else begin
      tb_report::note($sformatf("%s: adaptive routing is not built, only the deterministic phase ran", name));
    end
    finish();
  endtask
endclass
