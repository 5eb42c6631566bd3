// Output VL arbitration weights, the high-priority limit and reprogramming
class tb_test_vl_arb extends tb_test;
  localparam int OUT = 1;
  localparam int WINDOW = 8000;
  localparam int SETTLE = 1500;
  localparam int DRAIN_LIMIT = 80000;

  tb_random_traffic sources[$];

  // Tables as last programmed, for the model
  int high_vls[$];
  int high_weights[$];
  int low_vls[$];
  int low_weights[$];
  int high_limit;
  int min_bytes;
  int max_bytes;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Program one table: entry e carries vls[e] with weights[e]; the other entries are cleared
  task program_table(bit [19:0] base, int vls[$], int weights[$]);
    if (base == PREG_ARB_HIGH) begin
      high_vls = vls;
      high_weights = weights;
    end else begin
      low_vls = vls;
      low_weights = weights;
    end
    for (int e = 0; e < 16; e++) begin
      int vl = (e < vls.size()) ? vls[e] : 0;
      int weight = (e < weights.size()) ? weights[e] : 0;
      env.apb.write(port_reg(OUT, base + 20'(4 * e)), {16'b0, 8'(weight), 4'b0, 4'(vl)});
    end
  endtask

  // Drain the switch, then restart every source with new packet sizes
  // The backlog of single-beat packets is some thousands of packets at a
  // fraction of the line rate, so the drain may take tens of thousands of cycles.
  task set_sizes(int min_bytes, int max_bytes);
    int waited = 0;
    this.min_bytes = min_bytes;
    this.max_bytes = max_bytes;
    foreach (sources[i]) sources[i].running = 1'b0;
    while (waited < DRAIN_LIMIT && (env.hosts_busy() != 0 || env.sb.pending.num() != 0)) begin
      env.wait_cycles(100);
      waited += 100;
    end
    tb_report::note($sformatf("%s: drained in %0d cycles before packets of %0d to %0d bytes", name, waited, min_bytes,
                              max_bytes));
    if (env.hosts_busy() != 0 || env.sb.pending.num() != 0)
      tb_report::fail($sformatf("%0d packets still in the switch %0d cycles after the sources stopped",
                                env.sb.pending.num(), DRAIN_LIMIT));
    foreach (sources[i]) begin
      sources[i].min_bytes = min_bytes;
      sources[i].max_bytes = max_bytes;
      sources[i].running = 1'b1;
    end
  endtask

  task set_high_limit(int units);
    high_limit = units;
    env.apb.write(port_reg(OUT, PREG_HIGH_LIMIT), 32'(units));
  endtask

  // Bytes sent on each data VL of the output over the window
  task measure(ref longint bytes[NUM_DATA_VLS], ref int packets[NUM_DATA_VLS]);
    longint start_bytes[NUM_DATA_VLS];
    int start_packets[NUM_DATA_VLS];
    env.wait_cycles(SETTLE);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      start_bytes[v] = env.sb.bytes_vl[OUT][v];
      start_packets[v] = env.sb.delivered_vl[OUT][v];
    end
    env.wait_cycles(WINDOW);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      bytes[v] = env.sb.bytes_vl[OUT][v] - start_bytes[v];
      packets[v] = env.sb.delivered_vl[OUT][v] - start_packets[v];
    end
  endtask

  // Mean bytes that the weights charge for a packet of the current sizes, its length rounded up to 64-byte units
  function real mean_charge();
    real sum = 0.0;
    int count = 0;
    for (int b = min_bytes; b <= max_bytes; b += 4) begin
      sum += real'(64 * ((b + 63) / 64));
      count++;
    end
    return sum / real'(count);
  endfunction

  function bit in_table(int vls[$], int weights[$], int v);
    foreach (vls[e]) if (vls[e] == v && weights[e] > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Shares follow the arbitration model within one packet per table pass
  // A pass of a table carries at least the table's weight, so the passes of
  // each table in the window are at most its VLs' charged bytes over that
  // weight, plus one for the pass cut at each end. A cut pass can leave a VL
  // short or ahead by up to its own weight whatever order the arbiter serves
  // the entries in, so each end adds the VL's weight to its margin.
  task check_shares(string phase);
    tb_arb_model model = new(high_vls, high_weights, low_vls, low_weights, high_limit);
    real share[NUM_DATA_VLS];
    int weights[NUM_DATA_VLS];
    longint bytes[NUM_DATA_VLS];
    int packets[NUM_DATA_VLS];
    longint total = 0;
    int table_weight[2];
    real charged[2];
    int passes = 2;
    longint margin;
    foreach (weights[v]) weights[v] = 0;
    foreach (high_vls[e]) weights[high_vls[e]] += high_weights[e];
    foreach (low_vls[e]) weights[low_vls[e]] += low_weights[e];
    foreach (model.mean_bytes[v]) begin
      model.mean_bytes[v]  = real'(min_bytes + max_bytes) / 2.0;
      model.mean_charge[v] = mean_charge();
    end
    model.shares(share);
    measure(bytes, packets);
    foreach (bytes[v]) total += bytes[v];
    table_weight = '{0, 0};
    charged = '{0.0, 0.0};
    foreach (high_weights[e]) table_weight[0] += high_weights[e];
    foreach (low_weights[e]) table_weight[1] += low_weights[e];
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (in_table(high_vls, high_weights, v)) charged[0] += real'(packets[v]) * mean_charge();
      if (in_table(low_vls, low_weights, v)) charged[1] += real'(packets[v]) * mean_charge();
    end
    foreach (table_weight[t])
      if (table_weight[t] > 0) passes += int'($ceil(charged[t] / real'(64 * table_weight[t])));
    margin = longint'(passes) * max_bytes;
    tb_report::note($sformatf("%s: %s, %0d bytes in at most %0d table passes, %0d bytes plus twice its weight allowed per VL",
                              name, phase, total, passes, margin));
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      real expected = real'(total) * share[v];
      longint allowed = margin + 2 * 64 * weights[v];
      tb_report::note($sformatf("%s: %s, VL %0d weight %0d sent %0d bytes in %0d packets, %0.0f expected", name, phase,
                                v, weights[v], bytes[v], packets[v], expected));
      if (real'(bytes[v]) < expected - real'(allowed) || real'(bytes[v]) > expected + real'(allowed)) begin
        tb_report::fail($sformatf("%s: VL %0d sent %0d bytes, expected %0.0f within %0d", phase, v, bytes[v],
                                  expected, allowed));
      end
    end
    if (total == 0) tb_report::fail($sformatf("%s: output %0d sent nothing", phase, OUT));
    tb_report::note($sformatf("%s: %s, output %0d carried %0.1f%% of its line rate", name, phase, OUT,
                              100.0 * real'(total) / (real'(WINDOW) * BEAT_BYTES)));
  endtask

  // With the high table's limit, one low packet follows each HIGH_LIMIT times 4 KB of high traffic
  // The limit counts each packet rounded up to 64-byte units, which adds less
  // than 64 bytes a packet to the bytes sent. The high table may pass the limit
  // by part of a packet, so a turn carries up to one packet more than the limit.
  task check_high_limit(int limit_units, int max_bytes);
    longint bytes[NUM_DATA_VLS];
    int packets[NUM_DATA_VLS];
    int low_packets = 0;
    real most;
    real least;
    measure(bytes, packets);
    for (int v = 1; v < NUM_DATA_VLS; v++) low_packets += packets[v];
    most = real'(bytes[0] + 63 * packets[0]) / (4096.0 * limit_units) + 1.0;
    least = real'(bytes[0]) / (4096.0 * limit_units + 64.0 * ((max_bytes + 63) / 64)) - 1.0;
    tb_report::note($sformatf("%s: high table sent %0d bytes on VL 0, low table %0d packets (%0.1f to %0.1f turns due)",
                              name, bytes[0], low_packets, least, most));
    if (bytes[0] == 0) tb_report::fail("high table sent nothing");
    if (real'(low_packets) < least || real'(low_packets) > most)
      tb_report::fail($sformatf("low table sent %0d packets beside %0.1f to %0.1f turns of the high-priority limit",
                                low_packets, least, most));
  endtask

  virtual task run();
    int inputs[$] = '{0, 2, 3, 4, 5};
    int sls[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int vls[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int weights[$] = '{16, 32, 48, 64, 16, 32, 48, 64};
    int swapped[$] = '{64, 56, 48, 40, 32, 24, 16, 8};
    int long_weights[$] = '{64, 128, 192, 255, 64, 128, 192, 255};
    int none[$];
    tb_report::cycle_limit = 700000;
    high_limit = 255;
    start(0);

    // Every input keeps every VL of the output backlogged
    foreach (inputs[i]) begin
      tb_random_traffic source = new();
      source.running = 1'b0;
      source.dlids.push_back(lid_of(OUT));
      source.sls = sls;
      source.depth = 8;
      sources.push_back(source);
      env.host[inputs[i]].source = source;
    end

    // Low table alone, single-beat and then long packets
    program_table(PREG_ARB_LOW, vls, weights);
    set_sizes(MIN_PKT_BYTES, BEAT_BYTES);
    check_shares("low table, single-beat packets");

    // Give long packets weights of one to four of them, or a pass would hold one of each VL
    program_table(PREG_ARB_LOW, vls, long_weights);
    set_sizes(MAX_PKT_BYTES, MAX_PKT_BYTES);
    check_shares("low table, 4,160-byte packets");

    // Mixed sizes from one beat to the largest
    set_sizes(MIN_PKT_BYTES, MAX_PKT_BYTES);
    check_shares("low table, mixed packets");

    // High table with a limit of 4 KB
    set_sizes(MIN_PKT_BYTES, BEAT_BYTES);
    program_table(PREG_ARB_LOW, '{1, 2, 3, 4, 5, 6, 7}, '{16, 16, 16, 16, 16, 16, 16});
    program_table(PREG_ARB_HIGH, '{0}, '{255});
    set_high_limit(1);
    check_high_limit(1, BEAT_BYTES);
    check_shares("high table limited to 4 KB, single-beat packets");

    // Two VLs in the high table with a limit of 8 KB, mixed packets
    set_sizes(MIN_PKT_BYTES, MAX_PKT_BYTES);
    program_table(PREG_ARB_LOW, '{1, 2, 3, 5, 6, 7}, '{64, 64, 128, 64, 64, 128});
    program_table(PREG_ARB_HIGH, '{0, 4}, '{128, 64});
    set_high_limit(2);
    check_shares("high table limited to 8 KB, mixed packets");

    // Reprogram both tables in mid-traffic
    set_sizes(MIN_PKT_BYTES, BEAT_BYTES);
    program_table(PREG_ARB_HIGH, none, none);
    set_high_limit(255);
    program_table(PREG_ARB_LOW, vls, swapped);
    check_shares("reprogrammed low table, single-beat packets");

    foreach (sources[i]) sources[i].running = 1'b0;
    finish();
  endtask
endclass
