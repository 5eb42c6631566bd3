// Group retire against the window check and the HOQ limit
class tb_test_strand_retire extends tb_strand_case;
  localparam int HOQ_TICKS = 160;
  localparam int IN = 2;
  localparam int OUT = 5;
  localparam int QUEUED = 10;
  localparam int FIRST_OFFSET = 4;
  localparam int LAST_OFFSET = 15;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_report::cycle_limit = 200000;

    // The output gives no credit, so its packets wait and the lane head ages
    env.host[OUT].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    env.model.stalled[OUT] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;

    // The head turns HOQ about when the drain begins, for some offset of the drop
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      tb_packet first;
      longint fall, seen, after;
      int counted, hoq;
      begin_phase($sformatf("drop %0d cycles after the first arrival", offset));
      for (int i = 0; i < QUEUED; i++) begin
        tb_packet pkt = send(IN, lid_of(OUT), MIN_PKT_BYTES);
        if (i == 0) first = pkt;
      end
      wait_arrival(first);
      env.wait_cycles(offset);
      fall = env.cycle;
      drop(OUT);

      // Every packet is counted once within the limit
      wait_counted('{IN}, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN}, QUEUED, HOQ_TICKS + 4 * MARGIN, seen, counted,
                   after);
      check_deadline("packets for the downed output", counted, QUEUED, fall, seen, after, HOQ_TICKS + MARGIN);

      // Let any second count of the same packets show, then reconcile
      env.wait_cycles(2 * MARGIN);
      read_reason('{IN}, DISC_HOQ, hoq);
      if (hoq > 1) fail($sformatf("%0d packets counted as DISC_HOQ, more than the one head", hoq));
      reconcile(0, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN});
      check_none_sent(phase_pkts, "stranded packets");
      end_phase();
      raise(OUT);
    end

    give_credit(OUT);
    finish_cases();
  endtask
endclass
