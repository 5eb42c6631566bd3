// Every VL bursting to its full credit at once
class tb_test_vl_burst extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Every lane of the input is queued and short of credit
  function bit credit_used(int p);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (env.host[p].txq[v].size() == 0) return 1'b0;
      if (env.host[p].credit_free(v) >= env.host[p].txq[v][0].credits()) return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual task run();
    int inputs[] = '{0, 2};
    int outputs[] = '{1, 3};
    tb_random_traffic sources[2];
    int waited = 0;
    bit [31:0] data;
    tb_report::cycle_limit = 300000;

    // The two outputs give no credit until released
    foreach (outputs[i]) for (int v = 0; v < NUM_DATA_VLS; v++) env.host[outputs[i]].grant[v] = 0;
    start();

    // Each input sends on all eight VLs, single-beat packets on four of them
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].dlids.push_back(lid_of(outputs[i]));
      sources[i].depth = 2;
      sources[i].small_pct = 50;
      for (int v = 0; v < 4; v++) sources[i].lane_bytes[v] = MIN_PKT_BYTES;
      env.host[inputs[i]].source = sources[i];
    end
    while (!(credit_used(
        0
    ) && credit_used(
        2
    )) && waited < 50000) begin
      env.wait_cycles(500);
      waited += 500;
    end
    if (!(credit_used(0) && credit_used(2)))
      tb_report::fail("the inputs did not use all their credit");
    tb_report::note(
        $sformatf(
        "%s: inputs 0 and 2 used their credit on all eight VLs after %0d cycles", name, waited));
    env.wait_cycles(500);

    // Nothing may be dropped with every VL full
    foreach (inputs[i]) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        env.apb.read(port_reg(inputs[i], PREG_DISC_COUNT + 20'(4 * r)), data);
        if (data != 0)
          tb_report::fail($sformatf(
                          "input %0d discarded %0d packets as %s with every VL full",
                          inputs[i],
                          data,
                          disc_e'(r)
                          ));
      end
    end
    tb_report::note(
        $sformatf("%s: %0d packets held in the switch, none dropped", name, env.sb.pending.num()));

    // Release the outputs and drain
    foreach (sources[i]) sources[i].running = 1'b0;
    foreach (outputs[i]) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        env.host[outputs[i]].grant[v] = 512;
        env.host[outputs[i]].set_withhold(v, 1'b0);
      end
    end
    finish();
  endtask
endclass
