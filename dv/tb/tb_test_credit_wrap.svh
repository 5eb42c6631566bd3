// Credit counts of every VL wrapping past 4,096 blocks in both directions
class tb_test_credit_wrap extends tb_test;
  localparam int WRAP_BLOCKS = 4096 + 256;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Fewest blocks any host has sent or received on any VL
  function longint fewest_blocks();
    longint fewest = -1;
    foreach (env.host[p]) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        longint sent = longint'(env.sb.injected_vl[p][v]) * ((MAX_PKT_BYTES + 63) / 64);
        longint rcvd = env.host[p].raw_blocks[v];
        if (fewest < 0 || sent < fewest) fewest = sent;
        if (rcvd < fewest) fewest = rcvd;
      end
    end
    return fewest;
  endfunction

  virtual task run();
    tb_random_traffic sources[];
    int waited = 0;
    tb_report::cycle_limit = 400000;
    start();

    // Every host sends the largest packets on all eight VLs to random others
    sources = new[env.num_ports];
    foreach (sources[p]) begin
      sources[p] = new();
      sources[p].sizes.push_back(MAX_PKT_BYTES);
      for (int q = 0; q < env.num_ports; q++) if (q != p) sources[p].dlids.push_back(lid_of(q));
      env.host[p].source = sources[p];
    end
    while (fewest_blocks() < WRAP_BLOCKS && waited < 300000) begin
      env.wait_cycles(2000);
      waited += 2000;
      tb_report::note($sformatf("%s: fewest blocks on one VL %0d after %0d cycles", name,
                                fewest_blocks(), waited));
    end
    if (fewest_blocks() < WRAP_BLOCKS)
      tb_report::fail($sformatf("counts reached only %0d blocks", fewest_blocks()));
    tb_report::note($sformatf("%s: every VL of every port carried %0d blocks or more each way",
                              name, WRAP_BLOCKS));

    // Stop, then reconcile every credit counter
    foreach (sources[p]) sources[p].running = 1'b0;
    finish();
  endtask
endclass
