// Retire within a few cycles of the link falling, against commits and late queueing
class tb_test_strand_fall extends tb_strand_case;
  localparam int IN = 2;
  localparam int OTHER_IN = 3;
  localparam int OUT = 5;
  localparam int BLOCKER_OUT = 6;
  localparam int BLOCKERS = 4;
  localparam int STREAM = 24;
  localparam int DROP_AT = 12;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // One drop of OUT with the given limit, the limit written just before it
  task run_case(int ticks, int offset, bit late);
    tb_packet marker;
    longint fall, seen, after;
    int counted;
    int bytes = late ? MIN_PKT_BYTES : 2 * BEAT_BYTES;
    begin_phase($sformatf("HOQ_LIMIT %0d, drop %0d cycles after the limit is set", ticks, offset));

    // Stream to OUT, behind blockers when checking late queueing
    if (late)
      for (int i = 0; i < BLOCKERS; i++) void'(send(IN, lid_of(BLOCKER_OUT), MIN_PKT_BYTES));
    for (int i = 0; i < STREAM; i++) begin
      tb_packet pkt = send(IN, lid_of(OUT), bytes);
      if (i == DROP_AT) marker = pkt;
      if (!late) void'(send(OTHER_IN, lid_of(OUT), bytes));
    end

    // Aim the drain a few cycles after the fall, inside the allocator's stop time or the lookup
    wait_arrival(marker);
    set_hoq(ticks);
    env.wait_cycles(offset);
    fall = env.cycle;
    drop(OUT);
    wait_sent();

    // Every packet is lost, those for the downed output within its limit
    // The blockers go one per limit from the write, so they lengthen the deadline.
    if (late) begin
      wait_counted('{IN}, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN}, phase_pkts.size(),
                   4 * (BLOCKERS + 1) * MARGIN, seen, counted, after);
      check_deadline("packets behind the blockers", counted, phase_pkts.size(), fall, seen, after,
                     ticks + MARGIN + BLOCKERS * ticks);
    end
    env.wait_cycles(ticks + 4 * MARGIN);
    set_hoq(0);

    // A restart flushes OUT's replay buffer, which the reconciliation allows for
    raise(OUT);
    env.wait_cycles(2 * MARGIN);
    if (late) begin
      reconcile(0, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN});
    end else begin
      int at_inputs;
      reconcile(0, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN, DISC_FLUSH});

      read_reason('{IN, OTHER_IN}, DISC_FLUSH, at_inputs);
      if (at_inputs != 0)
        fail($sformatf(
             "the inputs count %0d DISC_FLUSH, which only the downed output counts", at_inputs));
    end
    end_phase();
  endtask

  virtual task run();
    bit late = (name == "strand_late");
    int limits[] = late ? '{2, 4, 8, 16} : '{1, 2, 3, 4, 6};
    tb_report::cycle_limit = 300000;

    // Late queueing keeps every packet waiting, commits need the credit
    if (late) begin
      env.host[OUT].grant[0] = 0;
      env.host[BLOCKER_OUT].grant[0] = 0;
    end
    start(env.adaptive_en ? 2 : 0);
    if (late) begin
      env.model.stalled[OUT] = 1'b1;
      env.model.stalled[BLOCKER_OUT] = 1'b1;
    end
    set_time_limits(0, 0, 0);
    foreach (limits[i])
      for (int offset = 0; offset < 4; offset++) run_case(limits[i], offset, late);

    if (late) begin
      give_credit(OUT);
      give_credit(BLOCKER_OUT);
    end
    finish_cases();
  endtask
endclass
