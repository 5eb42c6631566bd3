// Random traffic across two switches with back-pressure
class tb_test_fabric_mixed extends tb_fabric_test;
  int per_host;

  function new(string name, tb_fabric_env env);
    super.new(name, env);
    if (!$value$plusargs("per_host=%d", per_host)) per_host = 60;
  endfunction

  virtual task run();
    int a = env.adaptive_en ? 2 : 0;
    tb_random_traffic sources[];
    tb_report::cycle_limit = 400000;
    env.bring_up();

    // Map SLs to VLs differently on every output of both switches
    foreach (env.apb[s]) begin
      for (int p = 0; p < env.num_ports; p++) begin
        bit [31:0] lo, hi;
        for (int sl = 0; sl < 16; sl++) begin
          bit [3:0] vl = 4'((sl + p + 3 * s) % NUM_DATA_VLS);
          env.model[s].sl2vl[p][sl] = vl;
          if (sl < 8) lo[4*sl+:4] = vl;
          else hi[4*(sl-8)+:4] = vl;
        end
        env.apb[s].write(port_reg(p, PREG_SL2VL_LO), lo);
        env.apb[s].write(port_reg(p, PREG_SL2VL_HI), hi);
      end
    end
    env.program_routes(a);
    env.links_up();

    // Every host sends every SL to every LID of every other host
    sources = new[env.num_hosts];
    foreach (sources[h]) begin
      sources[h] = new();
      sources[h].budget = per_host;
      sources[h].small_pct = 70;
      sources[h].sls.delete();
      for (int sl = 0; sl < 16; sl++) sources[h].sls.push_back(sl);
      for (int d = 0; d < env.num_hosts; d++)
        if (d != h) for (int k = 0; k < 4; k++) sources[h].dlids.push_back(lid_of(d) + k);
      env.host[h].source = sources[h];
      env.host[h].gap_pct = 10;
      env.chan[h].ready_pct = 80;
    end
    tb_report::note($sformatf("%s: %0d switches of %0d ports, %0d packets per host, A = %0d", name, 2,
                              env.num_ports, per_host, a));
    wait_traffic(2000, 300000);
    foreach (env.chan[h]) env.chan[h].ready_pct = 100;
    finish();
    tb_report::note($sformatf("%s: %0d hops taken adaptively", name, env.sb.adaptive_hops));
    if (a != 0 && env.sb.adaptive_hops == 0) tb_report::fail("no packet was routed adaptively");
  endtask
endclass
