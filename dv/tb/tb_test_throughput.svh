// Throughput under uniform random traffic
// The target run paces every host at 400 Gb/s. The saturated run lets the hosts
// send at the full beat rate as a stress test, and only reports its figure.
class tb_test_throughput extends tb_test;
  localparam int WARMUP = 2000;
  localparam int WINDOW = 50000;
  localparam real LINE_GBPS = 400.0;
  localparam real TARGET_GBPS = 0.9 * LINE_GBPS;
  localparam int PKT_BYTES = 256;

  // The weakest output's figure that the README gives for each build at seed 1
  // A run below it fails with its own message, which the known failure of the
  // target does not match, so a slowdown fails even while the target is missed.
  localparam real RELEASE_GBPS_DEFAULT = 303.7;
  localparam real RELEASE_GBPS_BASE = 302.0;

  // At 400 Gb/s a 256-byte packet fills two beat slots in 2.3 cycles and brings
  // 4 blocks, and at the reset threshold of 8 blocks each end would send a
  // control beat every third packet of a VL, up to 101% of the slots with the
  // data. The switch therefore runs with a threshold of 32 blocks.
  localparam int CTL_THRESHOLD = 32;

  // Partners advertising 1,500 blocks on every VL and returning credit once
  // 200 blocks have moved or at their interval
  localparam int PARTNER_BLOCKS = 1500;
  localparam int PARTNER_THRESHOLD = 200;

  bit saturate;

  function new(string name, tb_env env, bit saturate = 1'b0);
    super.new(name, env);
    this.saturate = saturate;
  endfunction

  virtual task run();
    int n = env.num_ports;
    tb_random_traffic sources[];
    longint start_bytes[];
    longint start_stalls[];
    longint start_sent[];
    longint start_ctl[];
    longint stalls = 0;
    longint total_bytes = 0;
    real offered_low = 1.0e9;
    real offered_high = 0.0;
    real ctl_share = 0.0;
    real pace_slack;
    real worst = 1.0e9;
    real release_gbps = (env.adaptive_en && env.retry_en) ? RELEASE_GBPS_DEFAULT : RELEASE_GBPS_BASE;
    real best = 0.0;
    string line = "";
    tb_report::cycle_limit = 400000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    foreach (env.host[p]) foreach (env.host[p].grant[v]) env.host[p].grant[v] = PARTNER_BLOCKS;
    start();
    set_ctl_threshold(CTL_THRESHOLD);
    foreach (env.host[p]) env.host[p].ctl_threshold = PARTNER_THRESHOLD;
    tb_report::note($sformatf("%s: partners advertise %0d blocks a VL and return credit every %0d blocks", name,
                              PARTNER_BLOCKS, PARTNER_THRESHOLD));

    // Offer 256-byte packets on eight VLs to uniform random other hosts
    sources = new[n];
    foreach (sources[p]) begin
      sources[p] = new();
      sources[p].sizes.push_back(PKT_BYTES);
      for (int q = 0; q < n; q++) if (q != p) sources[p].dlids.push_back(lid_of(q));
      env.host[p].source = sources[p];
      if (!saturate) pace(p, LINE_GBPS);
    end
    tb_report::note($sformatf("%s: hosts offer %s", name,
                              saturate ? "the full beat rate" : $sformatf("%.0f Gb/s", LINE_GBPS)));
    env.wait_cycles(WARMUP);
    tb_report::note(
        $sformatf(
        "%s: warm-up of %0d cycles done, %0d delivered", name, WARMUP, env.sb.total_delivered));

    // Measure every output over the window
    start_bytes  = new[n];
    start_stalls = new[n];
    start_sent = new[n];
    start_ctl = new[n];
    foreach (start_bytes[p]) begin
      start_bytes[p]  = env.sb.bytes_out[p];
      start_stalls[p] = env.host[p].credit_stalls;
      start_sent[p]   = env.host[p].data_sent;
      start_ctl[p]    = env.host[p].ctl_sent;
    end
    tb_cycle_stats::clear();
    tb_cycle_stats::on = 1'b1;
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
    tb_cycle_stats::on = 1'b0;

    // Check what each host offered: the pacing may run ahead or behind by its
    // burst allowance and one packet, and only waits for the switch's credit
    // may hold it below that
    pace_slack = (real'(MAX_PKT_BYTES) + real'(PKT_BYTES)) / (LINE_GBPS * 1.0e9 / 8.0 / CLOCK_HZ * real'(WINDOW));
    foreach (start_sent[p]) begin
      real gbps = real'(env.host[p].data_sent - start_sent[p]) * PKT_BYTES * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9;
      longint waits = env.host[p].credit_stalls - start_stalls[p];
      if (gbps < offered_low) offered_low = gbps;
      if (gbps > offered_high) offered_high = gbps;
      ctl_share += real'(env.host[p].ctl_sent - start_ctl[p]) / real'(WINDOW) / real'(n);
      if (!saturate && (gbps > LINE_GBPS * (1.0 + pace_slack) || (waits == 0 && gbps < LINE_GBPS * (1.0 - pace_slack))))
        tb_report::fail($sformatf("host %0d offered %.1f Gb/s with %0d credit waits, not %.0f Gb/s", p, gbps, waits,
                                  LINE_GBPS));
    end
    tb_report::note($sformatf("%s: hosts offered %.1f to %.1f Gb/s, with control beats in %.1f%% of their beat slots",
                              name, offered_low, offered_high, 100.0 * ctl_share));
    foreach (start_bytes[p]) begin
      real gbps = real'(env.sb.bytes_out[p] - start_bytes[p]) * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9;
      line = {line, $sformatf(" %0d:%.1f", p, gbps)};
      if (p % 8 == 7 || p == n - 1) begin
        tb_report::note($sformatf("%s: Gb/s by output%s", name, line));
        line = "";
      end
      if (gbps < worst) worst = gbps;
      if (gbps > best) best = gbps;
      total_bytes += env.sb.bytes_out[p] - start_bytes[p];
      stalls += env.host[p].credit_stalls - start_stalls[p];
    end
    tb_cycle_stats::print(name, n);
    tb_report::note($sformatf("%s: hosts waited for the switch's credit in %.1f%% of cycles", name,
                              100.0 * real'(stalls) / real'(WINDOW) / real'(n)));
    tb_report::note($sformatf("%s: outputs carried %.1f to %.1f Gb/s, %.1f on average", name, worst, best,
                              real'(total_bytes) * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9 / real'(n)));
    if (saturate) begin
      tb_report::note($sformatf("%s: minimum output %.1f Gb/s at the full beat rate", name, worst));
    end else begin
      tb_report::note($sformatf(
                      "%s: minimum output %.1f Gb/s (target %.1f Gb/s)", name, worst, TARGET_GBPS));
      if (worst < TARGET_GBPS)
        tb_report::fail($sformatf(
                        "minimum output %.1f Gb/s misses the %.1f Gb/s target", worst, TARGET_GBPS));
      if (worst < release_gbps - 0.05)
        tb_report::fail($sformatf("minimum output %.1f Gb/s is below the README's %.1f Gb/s for this build",
                                  worst, release_gbps));
    end

    // Stop and reconcile
    foreach (sources[p]) sources[p].running = 1'b0;
    finish();
  endtask
endclass
