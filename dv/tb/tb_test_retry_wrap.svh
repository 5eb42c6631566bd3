// A NAK lost while the LSN wraps, in both directions
class tb_test_retry_wrap extends tb_test;
  int packets;

  function new(string name, tb_env env);
    super.new(name, env);
    packets = 4300;
  endfunction

  virtual task run();
    bit retry = env.host[0].retry;
    int waited = 0;
    tb_random_traffic source;
    tb_report::cycle_limit = 700000;
    start();
    env.apb.write(REG_REPLAY_TIMEOUT, 32'd600);

    // Host 0 sends small packets to host 1, so both links wrap their LSN
    source = new();
    source.budget = packets;
    source.sizes.push_back(MIN_PKT_BYTES);
    for (int k = 0; k < 4; k++) source.dlids.push_back(lid_of(1) + k);
    env.host[0].source = source;
    env.host[0].replay_timeout = 600;
    if (retry) begin
      env.host[0].fault_lsn = 4095;
      env.chan[1].out_corrupt_lsn = 4095;
    end
    tb_report::note($sformatf("%s: %0d packets from host 0 to host 1, retry %0d", name, packets, retry));

    // Lose every NAK while the window spans LSN 4,095 and LSN 0
    while (retry && env.host[0].next_lsn < 12'd4000 && waited < 400000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    if (retry) begin
      env.chan[0].drop_naks_out = 1000;
      env.chan[1].drop_naks_in = 1000;
      tb_report::note($sformatf("%s: NAKs lost from LSN %0d on", name, env.host[0].next_lsn));
      env.wait_cycles(6000);
      env.chan[0].drop_naks_out = 0;
      env.chan[1].drop_naks_in = 0;
      tb_report::note($sformatf("%s: NAKs pass again, host 0 replayed %0d packets, host 1 dropped %0d damaged",
                                name, env.host[0].replays, env.host[1].bad_rcvd));
    end
    wait_traffic(5000, 600000);
    finish();
    if (retry && (env.host[0].replays == 0 || env.host[1].bad_rcvd != 1))
      tb_report::fail("the damaged LSN 4,095 was not replayed in both directions");
  endtask
endclass
