// A good packet written behind a bad one, both held for credit
class tb_test_seq_after_write extends tb_failure_test;
  localparam int INPUT = 0;
  localparam int OUT = 6;
  localparam int HELD_VLS[3] = '{2, 4, 7};
  localparam int SETTLE = 600;
  localparam int WAIT_LIMIT = 2000;
  localparam int DELIVER_LIMIT = 4000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task read_counts(output int bad_pkt, output int seq, output int total);
    int value;
    read_disc(INPUT, DISC_BAD_PKT, bad_pkt);
    read_disc(INPUT, DISC_SEQ, seq);
    total = 0;
    for (int r = 1; r < NUM_DISC; r++) begin
      read_disc(INPUT, disc_e'(r), value);
      total += value;
    end
  endtask

  task one_pair(int vl);
    tb_host h = env.host[INPUT];
    tb_packet bad = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), vl, vl, MIN_PKT_BYTES);
    tb_packet good = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), vl, vl, MIN_PKT_BYTES);
    int bad_before, seq_before, total_before;
    int bad_after, seq_after, total_after;
    int want_seq = env.retry_en ? 1 : 0;
    read_counts(bad_before, seq_before, total_before);

    // Send the pair back to back, clear of the host's next control beat
    bad.fault = FAULT_CRC;
    h.hold_tx = 1'b1;
    h.enqueue(bad);
    h.enqueue(good);
    for (int waited = 0; waited < WAIT_LIMIT && env.cycle - h.last_ctl > 4; waited++) env.wait_cycles(1);
    h.hold_tx = 1'b0;
    env.wait_cycles(SETTLE);
    if (good.arrival_cycle < 0 || bad.tail_cycle < 0) begin
      tb_report::fail($sformatf("the pair on VL %0d did not reach input %0d", vl, INPUT));
      return;
    end
    if (good.arrival_cycle != bad.tail_cycle + 1)
      tb_report::fail($sformatf("packet %0d arrived %0d cycles after the last beat of packet %0d, not right behind it",
                                good.id, good.arrival_cycle - bad.tail_cycle, bad.id));
    read_counts(bad_after, seq_after, total_after);
    tb_report::note($sformatf("%s: VL %0d, a bad packet and a good one behind it held for credit: DISC_BAD_PKT +%0d, DISC_SEQ +%0d, %0d discards in all, %0d replays by the host",
                              name, vl, bad_after - bad_before, seq_after - seq_before, total_after - total_before,
                              h.replays));
    if (bad_after - bad_before != 1)
      tb_report::fail($sformatf("input %0d moved DISC_BAD_PKT by %0d, expected 1", INPUT, bad_after - bad_before));
    if (seq_after - seq_before != want_seq)
      tb_report::fail($sformatf("input %0d moved DISC_SEQ by %0d, expected %0d", INPUT, seq_after - seq_before,
                                want_seq));
    if (total_after - total_before != 1 + want_seq)
      tb_report::fail($sformatf("input %0d counted %0d discards for the pair, expected %0d", INPUT,
                                total_after - total_before, 1 + want_seq));

    // Release the credit; the pair leaves once, in order
    env.host[OUT].grant[vl] = 512;
    env.host[OUT].set_withhold(vl, 1'b0);
    for (int waited = 0; waited < DELIVER_LIMIT && good.rx_cycle < 0; waited += 10) env.wait_cycles(10);
    if (good.rx_cycle < 0) tb_report::fail($sformatf("%s never left after the credit returned", good.describe()));
    if (env.retry_en && (bad.rx_cycle < 0 || bad.rx_cycle > good.rx_cycle))
      tb_report::fail($sformatf("the replay of %s did not leave ahead of packet %0d", bad.describe(), good.id));
  endtask

  virtual task run();
    tb_report::cycle_limit = 100000;
    foreach (HELD_VLS[i]) env.host[OUT].grant[HELD_VLS[i]] = 0;
    start(0);
    tb_report::note($sformatf("%s: port %0d gives no credit on VLs %0d, %0d and %0d, retry %0d", name, OUT,
                              HELD_VLS[0], HELD_VLS[1], HELD_VLS[2], env.retry_en));
    foreach (HELD_VLS[i]) one_pair(HELD_VLS[i]);
    finish();
  endtask
endclass
