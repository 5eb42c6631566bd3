// Throughput target under uniform random traffic
class tb_test_throughput extends tb_test;
  localparam int WARMUP = 5000;
  localparam int WINDOW = 50000;
  localparam real CLOCK_HZ = 450.0e6;
  localparam real TARGET_GBPS = 0.9 * 400.0;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int n = env.num_ports;
    tb_random_traffic sources[];
    longint start_bytes[];
    real worst = 1.0e9;
    tb_report::cycle_limit = 400000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    start();

    // Every host offers 256-byte packets on eight VLs to uniform random others
    sources = new[n];
    foreach (sources[p]) begin
      sources[p] = new();
      sources[p].sizes.push_back(256);
      for (int q = 0; q < n; q++) if (q != p) sources[p].dlids.push_back(lid_of(q));
      env.host[p].source = sources[p];
    end
    env.wait_cycles(WARMUP);
    tb_report::note(
        $sformatf(
        "%s: warm-up of %0d cycles done, %0d delivered", name, WARMUP, env.sb.total_delivered));

    // Measure every output over the window
    start_bytes = new[n];
    foreach (start_bytes[p]) start_bytes[p] = env.sb.bytes_out[p];
    for (int i = 0; i < 10; i++) begin
      env.wait_cycles(WINDOW / 10);
      tb_report::note($sformatf(
                      "%s: %0d of %0d cycles measured, %0d delivered",
                      name,
                      (i + 1) * WINDOW / 10,
                      WINDOW,
                      env.sb.total_delivered
                      ));
    end
    foreach (start_bytes[p]) begin
      real gbps = real'(env.sb.bytes_out[p] - start_bytes[p]) * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9;
      tb_report::note($sformatf("%s: output %0d carried %.1f Gb/s", name, p, gbps));
      if (gbps < worst) worst = gbps;
    end
    tb_report::note($sformatf(
                    "%s: minimum output %.1f Gb/s (target %.1f Gb/s)", name, worst, TARGET_GBPS));
    if (worst < TARGET_GBPS)
      tb_report::fail($sformatf(
                      "minimum output %.1f Gb/s misses the %.1f Gb/s target", worst, TARGET_GBPS));

    // Stop and reconcile
    foreach (sources[p]) sources[p].running = 1'b0;
    finish();
  endtask
endclass
