// Bad headers in sequence with good packets behind them
class tb_test_bad_hdr_seq extends tb_failure_test;
  localparam int GOOD = 5;
  localparam int DELIVER_LIMIT = 3000;
  localparam int SETTLE = 3000;
  localparam int BAD_VL = 9;
  localparam int MGMT_BYTES = 400;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int inputs[2] = '{0, 1};
    int outputs[2] = '{4, 5};
    string what[2] = '{"a one-beat data packet on VL 9", "a 400-byte management packet"};
    tb_packet good[2][$];
    int hdr_before[2];
    int naks_before[2];
    int replays_before[2];
    int value;
    tb_report::cycle_limit = 200000;
    start(0);

    // Queue each bad packet with good one-beat packets right behind it
    foreach (inputs[i]) begin
      int p = inputs[i];
      tb_packet bad;
      read_disc(p, DISC_BAD_HDR, hdr_before[i]);
      naks_before[i] = env.host[p].naks_rcvd;
      replays_before[i] = env.host[p].replays;
      if (i == 0)
        bad = tb_traffic::make(p, lid_of(p), lid_of(outputs[i]), 0, BAD_VL, MIN_PKT_BYTES);
      else
        bad = tb_traffic::make(p, lid_of(p), lid_of(outputs[i]), 0, MGMT_VL, MGMT_BYTES);
      for (int k = 0; k < GOOD; k++)
        good[i].push_back(tb_traffic::make(p, lid_of(p), lid_of(outputs[i]), 0, 0, MIN_PKT_BYTES));
      env.host[p].hold_tx = 1'b1;
      env.host[p].raw_q.push_back(bad);
      for (int k = 0; k < GOOD; k++) env.host[p].enqueue(good[i][k]);
      tb_report::note($sformatf("%s: input %0d sends %s (packet %0d, LEN %0d) and %0d good packets to port %0d",
                                name, p, what[i], bad.id, bad.hdr.len, GOOD, outputs[i]));
    end
    foreach (inputs[i]) env.host[inputs[i]].hold_tx = 1'b0;

    // Every good packet must leave once, in order, without a replay
    for (int waited = 0; waited < DELIVER_LIMIT; waited += 10) begin
      int left = 0;
      foreach (good[i, k]) left += (good[i][k].rx_cycle < 0);
      if (left == 0) break;
      env.wait_cycles(10);
    end
    foreach (good[i, k]) begin
      if (good[i][k].rx_cycle < 0)
        tb_report::fail($sformatf("%s behind %s never left port %0d", good[i][k].describe(), what[i],
                                  outputs[i]));
      else if (k > 0 && good[i][k-1].rx_cycle >= 0 && good[i][k].rx_cycle < good[i][k-1].rx_cycle)
        tb_report::fail($sformatf("%s left ahead of packet %0d", good[i][k].describe(), good[i][k-1].id));
    end
    env.wait_cycles(SETTLE);

    // One DISC_BAD_HDR per bad packet, and no NAK for it
    foreach (inputs[i]) begin
      int p = inputs[i];
      int naks = env.host[p].naks_rcvd - naks_before[i];
      int replays = env.host[p].replays - replays_before[i];
      read_disc(p, DISC_BAD_HDR, value);
      tb_report::note($sformatf("%s: input %0d counts %0d DISC_BAD_HDR, its host took %0d NAKs and replayed %0d packets",
                                name, p, value - hdr_before[i], naks, replays));
      if (value - hdr_before[i] != 1)
        tb_report::fail($sformatf("input %0d counts %0d DISC_BAD_HDR for %s, expected 1", p,
                                  value - hdr_before[i], what[i]));
      if (naks != 0 || replays != 0)
        tb_report::fail($sformatf("input %0d sent %0d NAKs and its host replayed %0d packets for %s with a good CRC",
                                  p, naks, replays, what[i]));
    end
    finish();
  endtask
endclass
