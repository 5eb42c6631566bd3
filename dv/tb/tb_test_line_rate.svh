// Line rate on a permutation of 128-byte packets and on one flow of each size
class tb_test_line_rate extends tb_test;
  localparam int WARMUP = 2000;
  localparam int WINDOW = 20000;
  localparam real LINE_GBPS = 400.0;
  localparam real TOLERANCE = 0.01;

  // A 128-byte packet at 400 Gb/s fills 86.8% of the beat slots and brings 2
  // blocks. At the reset threshold of 8 blocks each end would send a control
  // beat every fifth packet, 17.4% more slots, so the link could carry only
  // 384 Gb/s of data. The switch and the hosts therefore run with a threshold of
  // 32 blocks, one control beat every 17 packets (5.1% of the slots).
  localparam int CTL_THRESHOLD = 32;

  // Packet size and VLs of each flow, 128 bytes on VL 0 unless +line_bytes and
  // +line_vls ask for others to check the pacing
  int pkt_bytes;
  int num_vls;

  // Sizes of the single flow
  int flow_sizes[$] = '{128, 256, 384, MAX_PKT_BYTES};

  function new(string name, tb_env env);
    super.new(name, env);
    if (!$value$plusargs("line_bytes=%d", pkt_bytes)) pkt_bytes = 128;
    if (!$value$plusargs("line_vls=%d", num_vls)) num_vls = 1;
  endfunction

  // Run the flows from inputs to outputs, and return the worst ratio of carried to offered
  task run_flows(string phase, int inputs[$], int outputs[$], output real worst);
    int n = inputs.size();
    tb_random_traffic sources[];
    longint sent_start[];
    longint out_start[];
    longint stall_start[];
    longint ctl_start[];
    real pace_slack;
    worst = 1.0e9;
    sources = new[n];
    sent_start = new[n];
    out_start = new[n];
    stall_start = new[n];
    ctl_start = new[n];

    // Pace every flow at the line rate
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].sizes.push_back(pkt_bytes);
      sources[i].dlids.push_back(lid_of(outputs[i]));
      sources[i].sls.delete();
      for (int v = 0; v < num_vls; v++) sources[i].sls.push_back(v);
      env.host[inputs[i]].source = sources[i];
      pace(inputs[i], LINE_GBPS);
    end
    env.wait_cycles(WARMUP);
    foreach (inputs[i]) begin
      sent_start[i]  = env.host[inputs[i]].data_sent;
      out_start[i]   = env.sb.bytes_out[outputs[i]];
      stall_start[i] = env.host[inputs[i]].credit_stalls;
      ctl_start[i]   = env.host[inputs[i]].ctl_sent;
    end
    tb_cycle_stats::clear();
    tb_cycle_stats::on = 1'b1;
    env.wait_cycles(WINDOW);
    tb_cycle_stats::on = 1'b0;

    // The pacing may run ahead or behind by its burst allowance and one packet
    pace_slack = (real'(MAX_PKT_BYTES) + real'(pkt_bytes)) / (LINE_GBPS * 1.0e9 / 8.0 / CLOCK_HZ * real'(WINDOW));

    // Compare what each output carried with what its input offered
    foreach (inputs[i]) begin
      real offered = real'(env.host[inputs[i]].data_sent - sent_start[i]) * pkt_bytes;
      real carried = real'(env.sb.bytes_out[outputs[i]] - out_start[i]);
      real ratio = carried / offered;
      real offered_gbps = offered * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9;
      real data_slots = real'(env.host[inputs[i]].data_sent - sent_start[i]) * real'((pkt_bytes + BEAT_BYTES - 1) / BEAT_BYTES)
          / real'(WINDOW);
      real ctl_slots = real'(env.host[inputs[i]].ctl_sent - ctl_start[i]) / real'(WINDOW);
      longint stalls = env.host[inputs[i]].credit_stalls - stall_start[i];
      if (ratio < worst) worst = ratio;
      tb_report::note($sformatf(
                      "%s %s: input %0d to output %0d offered %.1f Gb/s, carried %.1f Gb/s, %0d credit waits",
                      name, phase, inputs[i], outputs[i], offered_gbps,
                      carried * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9, stalls));
      tb_report::note($sformatf("%s %s: input %0d used %.1f%% of its beat slots for data and %.1f%% for control beats",
                                name, phase, inputs[i], 100.0 * data_slots, 100.0 * ctl_slots));
      if (offered_gbps > LINE_GBPS * (1.0 + pace_slack) || (stalls == 0 && offered_gbps < LINE_GBPS * (1.0 - pace_slack)))
        tb_report::fail($sformatf("input %0d offered %.1f Gb/s, not the line rate of %.0f Gb/s", inputs[i],
                                  offered_gbps, LINE_GBPS));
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
    tb_report::cycle_limit = 400000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    if (pkt_bytes != 128 || num_vls != 1)
      tb_report::fail($sformatf("%s is measured with 128-byte packets on one VL, this run has %0d bytes on %0d", name,
                                pkt_bytes, num_vls));
    tb_report::note($sformatf("%s: %0d-byte packets on %0d VLs at %.0f Gb/s", name, pkt_bytes, num_vls, LINE_GBPS));
    start();
    set_ctl_threshold(CTL_THRESHOLD);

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

    // One flow alone, one size after another
    foreach (flow_sizes[i]) begin
      pkt_bytes = flow_sizes[i];
      run_flows($sformatf("one flow of %0d-byte packets", pkt_bytes), '{0}, '{perm[0]}, worst);
      tb_report::note($sformatf("%s: one flow of %0d-byte packets at %.2f%% of the offered load", name, pkt_bytes,
                                100.0 * worst));
    end
    finish();
  endtask
endclass
