// Line rate of 128-byte packets, on a permutation and on one flow alone
class tb_test_line_rate extends tb_test;
  localparam int WARMUP = 2000;
  localparam int WINDOW = 20000;
  localparam int PKT_BYTES = 128;
  localparam real CLOCK_HZ = 450.0e6;
  localparam real LINE_GBPS = 400.0;
  localparam real TOLERANCE = 0.01;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Run the flows from inputs to outputs, and return the worst ratio of carried to offered
  task run_flows(string phase, int inputs[$], int outputs[$], output real worst);
    int n = inputs.size();
    tb_random_traffic sources[];
    longint sent_start[];
    longint out_start[];
    longint stall_start[];
    worst = 1.0e9;
    sources = new[n];
    sent_start = new[n];
    out_start = new[n];
    stall_start = new[n];

    // Pace every flow at the line rate on VL 0
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].sizes.push_back(PKT_BYTES);
      sources[i].dlids.push_back(lid_of(outputs[i]));
      sources[i].sls = '{0};
      env.host[inputs[i]].source = sources[i];
      env.host[inputs[i]].pace_bytes = LINE_GBPS * 1.0e9 / 8.0 / CLOCK_HZ;
      env.host[inputs[i]].pace_tokens = 0.0;
      env.host[inputs[i]].pace_cycle = env.cycle;
    end
    env.wait_cycles(WARMUP);
    foreach (inputs[i]) begin
      sent_start[i]  = env.host[inputs[i]].data_sent;
      out_start[i]   = env.sb.bytes_out[outputs[i]];
      stall_start[i] = env.host[inputs[i]].credit_stalls;
    end
    tb_cycle_stats::clear();
    tb_cycle_stats::on = 1'b1;
    env.wait_cycles(WINDOW);
    tb_cycle_stats::on = 1'b0;

    // Compare what each output carried with what its input offered
    foreach (inputs[i]) begin
      real offered = real'(env.host[inputs[i]].data_sent - sent_start[i]) * PKT_BYTES;
      real carried = real'(env.sb.bytes_out[outputs[i]] - out_start[i]);
      real ratio = carried / offered;
      longint stalls = env.host[inputs[i]].credit_stalls - stall_start[i];
      if (ratio < worst) worst = ratio;
      tb_report::note($sformatf(
                      "%s %s: input %0d to output %0d offered %.1f Gb/s, carried %.1f Gb/s, %0d credit waits",
                      name, phase, inputs[i], outputs[i],
                      offered * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9,
                      carried * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9, stalls));
      if (offered * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9 < LINE_GBPS * (1.0 - TOLERANCE))
        tb_report::fail($sformatf("input %0d offered less than the line rate", inputs[i]));
      if (stalls != 0)
        tb_report::fail($sformatf(
                        "input %0d waited %0d cycles for credit: its buffer filled", inputs[i], stalls));
    end
    if (n > 1) tb_cycle_stats::print($sformatf("%s %s", name, phase), env.num_ports);
    tb_report::note($sformatf("%s %s: worst output carried %.2f%% of its offered load", name,
                              phase, 100.0 * worst));
    if (worst < 1.0 - TOLERANCE)
      tb_report::fail($sformatf(
                      "%s: an output carried %.2f%% of its offered load, short of %.0f%%",
                      phase, 100.0 * worst, 100.0 * (1.0 - TOLERANCE)));

    // Stop the flows and let the switch empty
    foreach (sources[i]) sources[i].running = 1'b0;
    foreach (inputs[i]) env.host[inputs[i]].pace_bytes = 0.0;
    wait_traffic(1000, 20000);
  endtask

  virtual task run();
    int n = env.num_ports;
    int perm[$];
    int inputs[$];
    real worst;
    tb_report::cycle_limit = 300000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    start();

    // Draw a permutation that sends no input to its own port
    for (int p = 0; p < n; p++) begin
      inputs.push_back(p);
      perm.push_back(p);
    end
    do begin
      bit fixed = 1'b0;
      perm.shuffle();
      foreach (perm[p]) fixed |= perm[p] == p;
      if (!fixed) break;
    end while (1);
    run_flows("permutation", inputs, perm, worst);
    tb_report::note($sformatf("%s: permutation, worst output at %.2f%% of the offered load", name,
                              100.0 * worst));

    // One flow alone
    run_flows("one flow", '{0}, '{perm[0]}, worst);
    tb_report::note($sformatf("%s: one flow at %.2f%% of the offered load", name, 100.0 * worst));
    finish();
  endtask
endclass
