// Port reset of an input whose groups have retired
class tb_test_strand_reset extends tb_strand_case;
  localparam int HOQ_TICKS = 600;
  localparam int IN = 2;
  localparam int OUT = 5;
  localparam int BLOCKER_OUT = 6;
  localparam int BLOCKERS = 8;
  localparam int QUEUED = 40;
  localparam int RESET_CYCLES = 200;
  localparam int RESET_SETTLE = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Hold the input in reset for a while, then wait for its link
  task reset_input();
    env.host[IN].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << IN));
    env.model.note_link(IN, 1'b0, env.apb.last_cycle + RESET_SETTLE);
    note($sformatf("input %0d in reset at cycle %0d", IN, env.apb.last_cycle));
    env.wait_cycles(RESET_CYCLES);
    env.apb.write(REG_PORT_RESET, 32'h0);
    env.model.note_link(IN, 1'b1, env.apb.last_cycle + RESET_SETTLE);
    for (int waited = 0; waited < 20000 && env.host[IN].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    if (env.host[IN].state != HOST_ACTIVE) fail($sformatf("port %0d did not come back from its reset", IN));
    env.wait_cycles(600);
    env.host[IN].allow_cut = 1'b0;
  endtask

  // Queue blockers and the packets for OUT behind them, then drop OUT
  task strand(ref tb_packet stranded[$], output longint fall);
    stranded.delete();
    for (int i = 0; i < BLOCKERS; i++) void'(send(IN, lid_of(BLOCKER_OUT), MIN_PKT_BYTES));
    for (int i = 0; i < QUEUED; i++) stranded.push_back(send(IN, lid_of(OUT), MIN_PKT_BYTES));
    wait_sent();
    env.wait_cycles(100);
    fall = env.cycle;
    drop(OUT);
  endtask

  // Every packet of the phase is counted once, as DISC_STRANDED, DISC_HOQ or DISC_RESET
  task check_counts(tb_packet stranded[$]);
    int counts[3];
    disc_e reasons[3] = '{DISC_STRANDED, DISC_HOQ, DISC_RESET};
    foreach (reasons[r]) read_reason('{IN}, reasons[r], counts[r]);
    note($sformatf("input counts %0d DISC_STRANDED, %0d DISC_HOQ and %0d DISC_RESET for %0d packets", counts[0],
                   counts[1], counts[2], phase_pkts.size()));
    reconcile(0, '{DISC_STRANDED, DISC_HOQ, DISC_RESET});
    check_none_sent(stranded, "packets for the drained output");
  endtask

  virtual task run();
    tb_packet stranded[$];
    longint fall, seen, after;
    int counted;
    int offsets[] = '{-6, -4, -2, 0, 2, 4, 6};
    tb_report::cycle_limit = 300000;

    env.host[BLOCKER_OUT].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    env.model.stalled[BLOCKER_OUT] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;

    // Reset the input after its group retired, with the counted packets still queued
    begin_phase("input reset after the retire");
    strand(stranded, fall);
    wait_counted('{IN}, '{DISC_STRANDED}, QUEUED, HOQ_TICKS + 4 * MARGIN, seen, counted, after);
    check_deadline("retire before the reset", counted, QUEUED, fall, seen, after, HOQ_TICKS + MARGIN);
    begin
      int hoq;
      read_reason('{IN}, DISC_HOQ, hoq);
      if (hoq > BLOCKERS - 4) fail("the counted packets may have left the lane before the reset, so the case was missed");
    end
    reset_input();
    check_counts(stranded);
    end_phase();
    raise(OUT);

    // Reset the input around the cycle the drain begins, the limit after the drop
    foreach (offsets[i]) begin
      begin_phase($sformatf("input reset %0d cycles from the drain", offsets[i]));
      strand(stranded, fall);
      env.wait_cycles(HOQ_TICKS + offsets[i] - int'(env.cycle - fall));
      reset_input();
      check_counts(stranded);
      end_phase();
      raise(OUT);
    end

    // Hold the output in reset past the limit, so its packets strand as for a link down
    begin_phase("output reset past the limit");
    stranded.delete();
    for (int i = 0; i < BLOCKERS; i++) void'(send(IN, lid_of(BLOCKER_OUT), MIN_PKT_BYTES));
    for (int i = 0; i < QUEUED; i++) stranded.push_back(send(IN, lid_of(OUT), MIN_PKT_BYTES));
    wait_sent();
    env.wait_cycles(100);
    env.host[OUT].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << OUT));
    fall = env.apb.last_cycle;
    env.model.note_link(OUT, 1'b0, fall + RESET_SETTLE);
    wait_counted('{IN}, '{DISC_STRANDED}, QUEUED, HOQ_TICKS + 4 * MARGIN, seen, counted, after);
    check_deadline("packets for the output in reset", counted, QUEUED, fall, seen, after, HOQ_TICKS + MARGIN);
    env.apb.write(REG_PORT_RESET, 32'h0);
    env.model.note_link(OUT, 1'b1, env.apb.last_cycle + RESET_SETTLE);
    for (int waited = 0; waited < 20000 && env.host[OUT].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    env.wait_cycles(BLOCKERS * HOQ_TICKS);
    env.host[OUT].allow_cut = 1'b0;
    check_counts(stranded);
    end_phase();

    give_credit(BLOCKER_OUT);
    finish_cases();
  endtask
endclass
