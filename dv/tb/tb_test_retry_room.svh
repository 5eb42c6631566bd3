// Replay room used up by large packets while small ones wait
class tb_test_retry_room extends tb_test;
  localparam int BLACKOUT = 3000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int n = env.num_ports;
    int dst = n - 1;
    bit retry = env.host[0].retry;
    longint data_before;
    int data_beats;
    tb_random_traffic sources[];
    tb_report::cycle_limit = 500000;
    start();

    // Large packets from most hosts and small ones from one, all to one output
    sources = new[n - 1];
    for (int p = 0; p < n - 1; p++) begin
      sources[p] = new();
      sources[p].budget = (p == n - 2) ? 200 : 40;
      if (p == n - 2) sources[p].sizes.push_back(MIN_PKT_BYTES);
      else sources[p].sizes.push_back(MAX_PKT_BYTES);
      for (int k = 0; k < 4; k++) sources[p].dlids.push_back(lid_of(dst) + k);
      env.host[p].source = sources[p];
    end
    env.wait_cycles(1000);

    // Withhold the host's control beats, and with them its ACKs
    data_before = env.chan[dst].tx_data_beats;
    env.chan[dst].drop_ctl_in = 1'b1;
    env.wait_cycles(BLACKOUT);
    data_beats = int'(env.chan[dst].tx_data_beats - data_before);
    env.chan[dst].drop_ctl_in = 1'b0;
    tb_report::note($sformatf("%s: %0d data beats sent to host %0d in %0d cycles without ACKs, retry %0d", name,
                              data_beats, dst, BLACKOUT, retry));
    if (retry && data_beats > REPLAY_BEATS)
      tb_report::fail($sformatf("port %0d sent %0d beats with no ACK, past its replay buffer of %0d", dst,
                                data_beats, REPLAY_BEATS));
    if (retry && data_beats < REPLAY_BEATS - 2 * MAX_PKT_BEATS)
      tb_report::note($sformatf("%s: cover point missed: the replay room was not used up", name));
    wait_traffic(2000, 300000);
    finish();
  endtask
endclass
