// Single-beat packets, alone and in a burst
class tb_test_single_beat extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_list_traffic lone;
    tb_list_traffic burst;
    tb_list_traffic spread;
    int burst_len = 256;
    tb_report::cycle_limit = 200000;
    if (env.num_ports < 6) $fatal(1, "%s needs at least 6 ports", name);
    start();

    // Send one single-beat packet on the idle switch
    lone = new(env.sb);
    lone.add(tb_traffic::make(0, lid_of(0), lid_of(1), 0, 0, MIN_PKT_BYTES));
    env.host[0].source = lone;
    env.wait_cycles(400);
    if (env.sb.total_delivered != 1 || env.host[1].data_rcvd != 1) begin
      tb_report::fail($sformatf(
                      "lone single-beat packet: %0d delivered, host 1 received %0d",
                      env.sb.total_delivered,
                      env.host[1].data_rcvd
                      ));
    end
    tb_report::note("lone single-beat packet delivered once");

    // Send a back-to-back burst from one input to one output on one SL
    burst = new(env.sb);
    for (int i = 0; i < burst_len; i++)
      burst.add(tb_traffic::make(2, lid_of(2), lid_of(3), 1, 1, MIN_PKT_BYTES));
    env.host[2].source = burst;
    wait_traffic(500, 20000);
    env.wait_cycles(500);
    if (env.host[3].data_rcvd != burst_len) begin
      tb_report::fail($sformatf(
                      "burst: host 3 received %0d of %0d", env.host[3].data_rcvd, burst_len));
    end
    tb_report::note($sformatf(
                    "burst of %0d single-beat packets delivered once each, in order", burst_len));

    // Send a burst from one input to rotating outputs on every VL
    spread = new(env.sb);
    for (int i = 0; i < burst_len; i++) begin
      int dst = 5 + i % (env.num_ports - 5);
      spread.add(tb_traffic::make(
                 4, lid_of(4), lid_of(dst), i % NUM_DATA_VLS, i % NUM_DATA_VLS, MIN_PKT_BYTES));
    end
    env.host[4].source = spread;
    wait_traffic(500, 20000);
    finish();
  endtask
endclass
