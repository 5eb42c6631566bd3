// Second retire of a group while its counted packets still wait
class tb_test_strand_twice extends tb_strand_case;
  localparam int HOQ_TICKS = 600;
  localparam int IN = 2;
  localparam int OUT = 5;
  localparam int BLOCKER_OUT = 6;
  localparam int BLOCKERS = 8;
  localparam int QUEUED = 40;
  localparam int UP_CYCLES = 100;
  localparam int FRESH = 10;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Queue blockers for the output without credit, then the packets for OUT behind them
  // The blockers fill the lane's window slots and go one per limit, so the
  // packets behind them stay queued until the last four blockers go.
  task queue_behind_blockers(ref tb_packet blockers[$], ref tb_packet stranded[$]);
    blockers.delete();
    stranded.delete();
    for (int i = 0; i < BLOCKERS; i++) blockers.push_back(send(IN, lid_of(BLOCKER_OUT), MIN_PKT_BYTES));
    for (int i = 0; i < QUEUED; i++) stranded.push_back(send(IN, lid_of(OUT), MIN_PKT_BYTES));
    wait_sent();

    // Let the last lookups see the output up
    env.wait_cycles(MARGIN);
  endtask

  // Drop OUT and check that its packets are counted within the limit
  task strand_once(output longint fall);
    longint seen, after;
    int counted;
    fall = env.cycle;
    drop(OUT);
    wait_counted('{IN}, '{DISC_STRANDED}, QUEUED, HOQ_TICKS + 4 * MARGIN, seen, counted, after);
    check_deadline("first retire", counted, QUEUED, fall, seen, after, HOQ_TICKS + MARGIN);
  endtask

  // Raise OUT briefly, queue fresh packets for it if asked, drop it again and wait for the second drain
  task flap_and_drain(longint first_fall, int fresh = 0);
    longint drained;
    longint fall;
    raise(OUT, 1'b0);
    env.wait_cycles(UP_CYCLES);

    // Send the fresh packets after the quiet time, and drop once they are looked up
    if (fresh != 0) begin
      for (int i = 0; i < fresh; i++) void'(send(IN, lid_of(OUT), MIN_PKT_BYTES));
      wait_sent();
      env.wait_cycles(MARGIN);
    end
    fall = env.cycle;
    drop(OUT);
    wait_drain(OUT, 1'b1, HOQ_TICKS + 4 * MARGIN, drained);
    if (drained < 0) fail("DRAIN never shows the second drain");
    else note($sformatf("second drain seen %0d cycles after the second drop, %0d after the first", drained - fall,
                        drained - first_fall));

    // The counted packets are still queued only while four blockers hold the window
    begin
      int hoq;
      read_reason('{IN}, DISC_HOQ, hoq);
      note($sformatf("%0d of %0d blockers gone at the second drain", hoq, BLOCKERS));
      if (hoq > BLOCKERS - 4) fail("the counted packets may have left the lane before the second drain, so the case was missed");
    end
  endtask

  // Wait for every blocker to go and the counted packets to reach the head, then reconcile
  task settle(tb_packet blockers[$], tb_packet stranded[$], int fresh = 0);
    int stranded_count, hoq;
    for (int waited = 0; waited < (BLOCKERS + 2) * HOQ_TICKS; waited += 100) begin
      env.wait_cycles(100);
      read_reason('{IN}, DISC_HOQ, hoq);
      if (hoq >= BLOCKERS) break;
    end
    env.wait_cycles(HOQ_TICKS);
    read_reason('{IN}, DISC_STRANDED, stranded_count);
    read_reason('{IN}, DISC_HOQ, hoq);
    note($sformatf("input counts %0d DISC_STRANDED for %0d packets and %0d DISC_HOQ for %0d blockers",
                   stranded_count, QUEUED + fresh, hoq, BLOCKERS));
    if (stranded_count + hoq != QUEUED + fresh + BLOCKERS)
      fail($sformatf("input counts %0d DISC_STRANDED and %0d DISC_HOQ, expected %0d together", stranded_count, hoq,
                     QUEUED + fresh + BLOCKERS));
    reconcile(0, '{DISC_STRANDED, DISC_HOQ});
    check_none_sent(stranded, "counted packets");
  endtask

  virtual task run();
    tb_packet blockers[$];
    tb_packet stranded[$];
    longint fall;
    tb_report::cycle_limit = 200000;

    // The blockers' output gives no credit, OUT gives credit throughout
    env.host[BLOCKER_OUT].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    env.model.stalled[BLOCKER_OUT] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;

    // The output stays drained when the counted packets reach the head
    begin_phase("second retire, output down at the head");
    queue_behind_blockers(blockers, stranded);
    strand_once(fall);
    flap_and_drain(fall);
    settle(blockers, stranded);
    end_phase();
    raise(OUT);

    // The output is up again when the counted packets reach the head
    begin_phase("second retire, output up at the head");
    queue_behind_blockers(blockers, stranded);
    strand_once(fall);
    flap_and_drain(fall);
    raise(OUT);
    note($sformatf("output up again at cycle %0d, %0d cycles after the first drop", env.cycle, env.cycle - fall));
    settle(blockers, stranded);
    end_phase();

    // Fresh packets for OUT join the group between the two drains, and only they are counted again
    begin_phase("second retire with fresh packets queued between the drains");
    queue_behind_blockers(blockers, stranded);
    strand_once(fall);
    flap_and_drain(fall, FRESH);
    settle(blockers, stranded, FRESH);
    end_phase();
    raise(OUT);

    give_credit(BLOCKER_OUT);
    finish_cases();
  endtask
endclass
