// Two-switch test base
typedef class tb_periodic_traffic;

class tb_fabric_test;
  localparam real CLOCK_HZ = 450.0e6;
  localparam real LINK_GBPS = 400.0;

  string        name;
  tb_fabric_env env;
  int           warmup;
  int           window;

  function new(string name, tb_fabric_env env);
    this.name = name;
    this.env  = env;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1500;
    if (!$value$plusargs("window=%d", window)) window = 3000;
  endfunction

  virtual task run();
  endtask

  task start(int adaptive_bits);
    env.bring_up();
    env.program_routes(adaptive_bits);
    env.links_up();
  endtask

  task finish();
    env.drain();
    env.final_check();
  endtask

  function int lid_of(int h);
    return tb_fabric_env::host_lid(h);
  endfunction

  // Print progress every period cycles until the hosts are idle
  task wait_traffic(int period, int limit);
    int waited = 0;
    while (env.hosts_busy() != 0 && waited < limit) begin
      env.wait_cycles(period);
      waited += period;
      tb_report::note($sformatf("%s: %0d injected, %0d delivered, %0d outstanding", name,
                                env.sb.total_injected, env.sb.total_delivered, env.sb.pending.num()));
    end
  endtask

  // Data carried from switch 0 to switch 1 on each link over the window, in Gb/s
  task measure_links(string label, output real gbps[]);
    longint start_bytes[];
    real total = 0.0;
    gbps = new[env.num_links];
    start_bytes = new[env.num_links];
    env.wait_cycles(warmup);
    foreach (start_bytes[i]) start_bytes[i] = env.link[i].data_bytes[0];
    for (int k = 0; k < 4; k++) begin
      env.wait_cycles(window / 4);
      tb_report::note($sformatf("%s: %s, %0d of %0d cycles measured, %0d delivered", name, label,
                                (k + 1) * (window / 4), window, env.sb.total_delivered));
    end
    foreach (gbps[i]) begin
      gbps[i] = real'(env.link[i].data_bytes[0] - start_bytes[i]) * 8.0 * CLOCK_HZ /
          real'(4 * (window / 4)) / 1.0e9;
      total += gbps[i];
      tb_report::note($sformatf("%s: %s, link %0d carried %.1f Gb/s", name, label, i, gbps[i]));
    end
    tb_report::note($sformatf("%s: %s, links together %.1f Gb/s, %.2f links' worth", name, label, total,
                              total / LINK_GBPS));
  endtask

  // The spreading target: 3.6 links' worth together, each link within 10% of the mean
  function void check_spread(string label, const ref real gbps[]);
    real total = 0.0;
    real mean;
    real worst = 0.0;
    foreach (gbps[i]) total += gbps[i];
    mean = total / gbps.size();
    foreach (gbps[i]) begin
      real off = (gbps[i] > mean) ? gbps[i] - mean : mean - gbps[i];
      if (mean > 0.0 && off / mean > worst) worst = off / mean;
    end
    tb_report::note($sformatf("%s: %s, total %.1f Gb/s (target %.1f), widest link %.1f%% from the mean (target 10%%)",
                              name, label, total, 3.6 * LINK_GBPS, 100.0 * worst));
    if (total < 3.6 * LINK_GBPS)
      tb_report::fail($sformatf("%s: links carried %.1f Gb/s, under %.1f Gb/s", label, total,
                                3.6 * LINK_GBPS));
    if (mean == 0.0 || worst > 0.10)
      tb_report::fail($sformatf("%s: a link is %.1f%% from the mean, over 10%%", label, 100.0 * worst));
  endfunction

  // Stop every source and let the fabric empty before the next phase
  task stop_and_settle(tb_traffic sources[]);
    int waited = 0;
    foreach (sources[h]) begin
      tb_random_traffic r;
      tb_periodic_traffic t;
      if ($cast(r, sources[h])) r.running = 1'b0;
      if ($cast(t, sources[h])) t.running = 1'b0;
    end
    while ((env.hosts_busy() != 0 || env.sb.pending.num() != 0) && waited < 100000) begin
      env.wait_cycles(200);
      waited += 200;
    end
    tb_report::note($sformatf("%s: settled after %0d cycles, %0d outstanding", name, waited,
                              env.sb.pending.num()));
  endtask
endclass

// Traffic that repeats a fixed list of destinations and sizes
class tb_periodic_traffic extends tb_traffic;
  int dlids[$];
  int sizes[$];
  int sl;
  int depth;
  int pos;
  bit running;

  function new(int sl);
    this.sl = sl;
    depth = 4;
    pos = 0;
    running = 1'b1;
  endfunction

  virtual function int remaining();
    return running ? 1 : 0;
  endfunction

  virtual function void refill(tb_host host, longint cycle);
    int l = sl % NUM_DATA_VLS;
    if (!running) return;
    while (host.txq[l].size() < depth) begin
      host.enqueue(make(host.port, host.lid, dlids[pos % dlids.size()], sl, l, sizes[pos % sizes.size()]));
      pos++;
    end
  endfunction
endclass
