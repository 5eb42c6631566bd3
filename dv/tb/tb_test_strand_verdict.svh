// Retire while a bad packet is still arriving
class tb_test_strand_verdict extends tb_strand_case;
  localparam int IN = 2;
  localparam int OUT = 5;
  localparam int BLOCKER_OUT = 6;
  localparam int BLOCKERS = 24;
  localparam int HOQ_TICKS = 16;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A largest packet for OUT with a CRC error, stretched by idle cycles between its beats
  function tb_packet send_bad();
    tb_packet pkt = send(IN, lid_of(OUT), MAX_PKT_BYTES);
    for (int b = 1; b < MAX_PKT_BYTES / BEAT_BYTES + 1; b++) pkt.idle_before[b] = MAX_RX_IDLE;
    pkt.fault = FAULT_CRC;
    env.sb.may_lose[pkt.id] = 1'b1;
    return pkt;
  endfunction

  // Each first copy is counted once, and with retry each replay is counted again at lookup
  task settle();
    int replays = 0;
    env.wait_cycles((BLOCKERS + 4) * (HOQ_TICKS + 4) + 4 * MAX_PKT_BEATS * (MAX_RX_IDLE + 1));
    for (int p = 0; p < env.num_ports; p++) replays += env.host[p].replays - replays_before[p];
    if (replays != 0) note($sformatf("%0d replayed copies, each counted again", replays));
    reconcile(replays, '{DISC_STRANDED, DISC_HOQ, DISC_DOWN, DISC_BAD_PKT, DISC_SEQ});
    raise(OUT);
  endtask

  virtual task run();
    int offsets[] = '{16, 64, 160};
    tb_report::cycle_limit = 300000;

    // Neither output gives credit, so no packet is committed before its verdict
    env.host[OUT].grant[0] = 0;
    env.host[BLOCKER_OUT].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    env.model.stalled[OUT] = 1'b1;
    env.model.stalled[BLOCKER_OUT] = 1'b1;
    set_time_limits(0, HOQ_TICKS, 0);
    env.model.hoq_enabled = 1'b1;

    // The blockers go one per limit, so the bad packet is not the lane head before its verdict
    for (int behind = 0; behind < 2; behind++) begin
      foreach (offsets[i]) begin
        tb_packet bad;
        longint fall;
        begin_phase($sformatf("retire during arrival%s, drop %0d cycles after the first beat",
                              behind ? " with a packet behind" : "", offsets[i]));
        for (int k = 0; k < BLOCKERS; k++) void'(send(IN, lid_of(BLOCKER_OUT), MIN_PKT_BYTES));
        bad = send_bad();
        if (behind) begin
          tb_packet next = send(IN, lid_of(OUT), MIN_PKT_BYTES);
          env.sb.may_lose[next.id] = 1'b1;
        end
        wait_arrival(bad);
        env.wait_cycles(offsets[i]);
        fall = env.cycle;
        drop(OUT);
        begin
          longint seen, after;
          int counted;
          longint last_beat = bad.arrival_cycle + MAX_PKT_BEATS * (MAX_RX_IDLE + 1);
          wait_counted('{IN}, '{DISC_STRANDED, DISC_BAD_PKT, DISC_SEQ}, 1, HOQ_TICKS + 4 * MARGIN, seen, counted,
                       after);
          if (seen < 0) note("the bad packet was not counted within the limit of the drop");
          else note($sformatf("link down at cycle %0d, the bad packet counted at cycles %0d to %0d, its last beat due about cycle %0d",
                              fall, after, seen, last_beat));
        end
        settle();
        end_phase();
      end
    end

    give_credit(OUT);
    give_credit(BLOCKER_OUT);
    finish_cases();
  endtask
endclass
