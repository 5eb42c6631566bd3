// Recovery from a link drop with packets queued for the port
class tb_test_recovery extends tb_failure_test;
  localparam int HOQ_TICKS = 1024;
  localparam int MARGIN = 64;
  localparam int SPARE_BLOCK = 1000;
  localparam int NUM_INPUTS = 3;

  // The dropped port counts the packets it aborts in flight
  int down_port_of_round;
  int base_out;
  int out_flush;

  // DISC_FLUSH is counted at the output only, so the inputs' counts must not move
  int input_flush;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Discards of the failover reasons at the inputs and the dropped output, less the counts
  // before; the stranded counts are read last, as close to the deadline as they can be
  // With retry the dropped output flushes its replay buffer only at link init, so
  // while the link is down its count holds the packets it aborted at the drop alone.
  task read_failover(int inputs[$], int base[$], output int flush, output int hoq,
                     output int stranded, output longint round_end);
    int value;
    read_disc(down_port_of_round, DISC_FLUSH, value);
    out_flush = value - base_out;
    flush = out_flush;
    hoq = 0;
    stranded = 0;
    input_flush = 0;
    foreach (inputs[i]) begin
      read_disc(inputs[i], DISC_FLUSH, value);
      input_flush += value - base[3*i];
    end
    foreach (inputs[i]) begin
      read_disc(inputs[i], DISC_HOQ, value);
      hoq += value - base[3*i+1];
    end
    foreach (inputs[i]) begin
      read_disc(inputs[i], DISC_STRANDED, value);
      stranded += value - base[3*i+2];
    end
    round_end = env.apb.last_cycle;
  endtask

  // Print the oldest packets of an input that can no longer be delivered, which
  // are the ones it may have started toward the dropped port
  function void print_oldest_lost(int src, int count);
    tb_packet lost[$];
    foreach (env.sb.pending[id]) begin
      tb_packet pkt = env.sb.pending[id];
      if (pkt.src != src || pkt.arrival_cycle < 0) continue;
      if (env.model.predict(pkt, pkt.arrival_cycle, env.cycle).legal == '0) lost.push_back(pkt);
    end
    lost.sort(pkt) with (pkt.tx_cycle);
    foreach (lost[k]) begin
      if (k >= count) break;
      tb_report::note($sformatf(
                      "%s: input %0d oldest lost %s, arrived at %0d",
                      name,
                      src,
                      lost[k].describe(),
                      lost[k].arrival_cycle
                      ));
    end
  endfunction

  // Print each input's failover counts beside the packets it lost
  // A packet still pending now was either counted at its input or aborted at the dropped port
  task print_failover(int inputs[$], int base[$], int lost_at[$]);
    foreach (inputs[i]) begin
      int f, h, st;
      int waiting = 0;
      int live_left = 0;
      read_disc(inputs[i], DISC_FLUSH, f);
      read_disc(inputs[i], DISC_HOQ, h);
      read_disc(inputs[i], DISC_STRANDED, st);
      foreach (env.sb.pending[id]) begin
        tb_packet pkt = env.sb.pending[id];
        if (pkt.src != inputs[i] || pkt.arrival_cycle < 0) continue;
        waiting++;
        if (env.model.predict(pkt, pkt.arrival_cycle, env.cycle).legal != '0) begin
          if (live_left++ < 4)
            tb_report::note($sformatf(
                            "%s: input %0d still holds %s, arrived at %0d",
                            name,
                            inputs[i],
                            pkt.describe(),
                            pkt.arrival_cycle
                            ));
        end
      end
      tb_report::note($sformatf(
                      "%s: input %0d lost %0d at the drop and %0d are still pending (%0d with a live candidate), counts DISC_FLUSH %0d, DISC_HOQ %0d, DISC_STRANDED %0d",
                      name,
                      inputs[i],
                      lost_at[i],
                      waiting,
                      live_left,
                      f - base[3*i],
                      h - base[3*i+1],
                      st - base[3*i+2]
                      ));
    end
  endtask

  virtual task run();
    int n = env.num_ports;
    int down_port = n - 1;
    int live_a = n - 2;
    int live_b = n - 3;
    int inputs[$];
    int base[$];
    int sls[$] = '{0, 1, 2, 3};
    int dlids[$];
    int lost = 0;
    int live = 0;
    int flush, hoq, stranded;
    int hoq_before;
    int unacked_low, unacked_high;
    int flush_before_init;
    int lost_at[$];
    longint round_cycles = 80;
    longint last_short;
    int moved_before;
    longint fall, deadline, round_end;
    longint done_cycle = -1;
    longint next_note = HOQ_TICKS / 2;
    tb_report::cycle_limit = 300000;
    if (n != MAX_PORTS) begin
      tb_report::note($sformatf(
                      "%s: %0d ports; only a run at %0d ports counts for the recovery target",
                      name,
                      n,
                      MAX_PORTS
                      ));
    end
    start(env.adaptive_en ? 2 : 0);
    set_time_limits(0, HOQ_TICKS, 0);
    down_port_of_round = down_port;
    read_disc(down_port, DISC_FLUSH, base_out);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      for (int r = 0; r < 3; r++) begin
        int value;
        read_disc(i, (r == 0) ? DISC_FLUSH : (r == 1) ? DISC_HOQ : DISC_STRANDED, value);
        base.push_back(value);
      end
    end

    // Spare block: the dropped port and two live ones
    route(SPARE_BLOCK, down_port);
    route(SPARE_BLOCK + 1, live_a);
    route(SPARE_BLOCK + 2, down_port);
    route(SPARE_BLOCK + 3, live_b);

    // Inputs flood the port on four VLs, deterministic and adaptive
    for (int k = 0; k < 4; k++) dlids.push_back(lid_of(down_port) + k);
    for (int k = 1; k < 4; k++) dlids.push_back(SPARE_BLOCK + k);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      inputs.push_back(i);
      env.host[i].source = small_source(dlids, sls);
    end
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(1000);
      tb_report::note($sformatf(
                      "%s: %0d injected, %0d delivered, port %0d sent %0d",
                      name,
                      env.sb.total_injected,
                      env.sb.total_delivered,
                      down_port,
                      env.sb.delivered[down_port]
                      ));
    end

    // Hold the inputs so that every packet for the port is in the switch at the drop
    stop_sources();
    foreach (inputs[i]) env.host[inputs[i]].hold_tx = 1'b1;
    env.wait_cycles(2 * MAX_PKT_BEATS + 16);
    read_disc_sum(inputs, '{DISC_HOQ}, hoq_before);
    tb_report::note($sformatf(
                    "%s: %0d packets counted as DISC_HOQ before the drop", name, hoq_before));
    moved_before = env.sb.delivered[live_a] + env.sb.delivered[live_b];

    // Drop the link
    fall = env.cycle;
    unacked_low = env.chan[down_port].unacked_low(fall);
    unacked_high = env.chan[down_port].unacked_bound(fall, tb_env::ACK_SLACK);
    if (env.retry_en) begin
      string acks = "";
      int k = env.chan[down_port].ack_cycle.size();
      for (int i = (k > 6) ? k - 6 : 0; i < k; i++)
      acks = {
        acks,
        $sformatf(
            " %0d@%0d", env.chan[down_port].ack_lsn[i], env.chan[down_port].ack_cycle[i] - fall
        )
      };
      tb_report::note($sformatf(
                      "%s: port %0d sent LSN %0d last, ACKs taken before the drop (LSN@cycle):%s",
                      name,
                      down_port,
                      env.chan[down_port].last_tx_lsn,
                      acks
                      ));
    end
    env.change_link(down_port, 1'b0);
    deadline   = fall + HOQ_TICKS + MARGIN;
    last_short = fall;
    fork
      watch_tx_quiet(down_port, deadline + 4000);
    join_none
    foreach (inputs[i]) begin
      lost_at.push_back(pending_lost(inputs[i]));
      lost += lost_at[i];
      live += pending_live(inputs[i]);
    end
    tb_report::note($sformatf(
                    "%s: link %0d dropped at cycle %0d with %0d packets for it alone and %0d with a live candidate queued",
                    name,
                    down_port,
                    fall,
                    lost,
                    live
                    ));
    foreach (inputs[i]) print_oldest_lost(inputs[i], 4);
    if (lost < 50)
      tb_report::fail($sformatf(
                      "only %0d packets were queued for port %0d at the drop", lost, down_port));

    // Follow the counts until the read round that ends at the deadline
    env.wait_cycles(HOQ_TICKS / 2);
    while (env.cycle < deadline - 2 * round_cycles) begin
      longint round_start = env.cycle;
      read_failover(inputs, base, flush, hoq, stranded, round_end);
      if (round_end - round_start + 4 > round_cycles) round_cycles = round_end - round_start + 4;
      if (flush + hoq + stranded >= lost && done_cycle < 0) done_cycle = round_end;
      if (flush + hoq + stranded < lost) last_short = round_end;
      if (round_end - fall >= next_note) begin
        tb_report::note($sformatf(
                        "%s: %0d cycles after the drop, %0d of %0d stranded packets counted",
                        name,
                        round_end - fall,
                        flush + hoq + stranded,
                        lost
                        ));
        next_note += 128;
      end
    end

    // Read at the deadline and reconcile with the scoreboard
    while (env.cycle < deadline - round_cycles) env.wait_cycles(1);
    begin
      longint round_start = env.cycle;
      read_failover(inputs, base, flush, hoq, stranded, round_end);
      tb_report::note($sformatf(
                      "%s: deadline read round from %0d to %0d cycles after the drop (deadline %0d)",
                      name,
                      round_start - fall,
                      round_end - fall,
                      deadline - fall
                      ));
      if (round_end > deadline) tb_report::fail("the deadline read round ended after the deadline");
    end
    if (flush + hoq + stranded >= lost && done_cycle < 0) done_cycle = round_end;
    if (flush + hoq + stranded < lost) last_short = round_end;
    if (input_flush != 0)
      tb_report::fail($sformatf(
                      "%s: the inputs count %0d packets as DISC_FLUSH, which only the output counts",
                      name,
                      input_flush
                      ));

    // Follow the counts past the deadline to give the figure when they are late
    while (done_cycle < 0 && env.cycle < deadline + 4 * HOQ_TICKS) begin
      int f, h, st;
      read_failover(inputs, base, f, h, st, round_end);
      if (f + h + st >= lost) done_cycle = round_end;
      else last_short = round_end;
    end
    if (done_cycle < 0) begin
      tb_report::fail(
          $sformatf(
          "%s: stranded packets not all counted %0d cycles after the drop", name, env.cycle - fall
          ));
    end else begin
      tb_report::note($sformatf(
                      "%s: every stranded packet counted between %0d and %0d cycles after the drop (limit %0d)",
                      name,
                      last_short - fall,
                      done_cycle - fall,
                      HOQ_TICKS + MARGIN
                      ));
    end
    tb_report::note($sformatf(
                    "%s: at the deadline, DISC_STRANDED %0d, DISC_HOQ %0d (%0d before the drop), DISC_FLUSH %0d (%0d at port %0d)",
                    name,
                    stranded,
                    hoq,
                    hoq_before,
                    flush,
                    out_flush,
                    down_port
                    ));
    print_failover(inputs, base, lost_at);
    if (flush + hoq + stranded < lost || flush + hoq + stranded > lost + live) begin
      int shown = 0;
      tb_report::fail($sformatf(
                      "%s: %0d failover discards counted, expected %0d to %0d",
                      name,
                      flush + hoq + stranded,
                      lost,
                      lost + live
                      ));
      foreach (env.sb.pending[id]) begin
        tb_packet pkt = env.sb.pending[id];
        if (pkt.arrival_cycle < 0 || shown >= 8) continue;
        if (env.model.predict(pkt, pkt.arrival_cycle, env.cycle).legal != '0) continue;
        tb_report::note($sformatf(
                        "%s: lost %s, sent at %0d, arrived at %0d",
                        name,
                        pkt.describe(),
                        pkt.tx_cycle,
                        pkt.arrival_cycle
                        ));
        shown++;
      end
    end
    if (hoq - hoq_before > NUM_INPUTS * sls.size()) begin
      tb_report::fail($sformatf(
                      "%0d packets counted as DISC_HOQ after the drop, more than the %0d lane heads",
                      hoq - hoq_before,
                      NUM_INPUTS * sls.size()
                      ));
    end
    if (stranded == 0) tb_report::fail("no packet counted as DISC_STRANDED");

    // Follow the counts once more after the deadline
    if (done_cycle < 0) begin
      read_failover(inputs, base, flush, hoq, stranded, round_end);
      tb_report::note($sformatf(
                      "%s: %0d cycles after the drop, DISC_STRANDED %0d, DISC_HOQ %0d, DISC_FLUSH %0d (%0d at port %0d)",
                      name,
                      round_end - fall,
                      stranded,
                      hoq,
                      flush,
                      out_flush,
                      down_port
                      ));
      print_failover(inputs, base, lost_at);
      print_discards();
    end

    // Allocation to the port must have stopped within 4 cycles of its link falling
    begin
      longint commit_at = tb_cycle_stats::last_commit[down_port];
      longint fell_at = tb_cycle_stats::link_fall[down_port];
      tb_report::note($sformatf(
                      "%s: last commit to port %0d %0d cycles after its link fell (allocation must stop within 4)",
                      name,
                      down_port,
                      commit_at - fell_at
                      ));
      if (commit_at - fell_at >= 4)
        tb_report::fail(
            $sformatf(
            "port %0d took a commit %0d cycles after its link fell", down_port, commit_at - fell_at
            ));
      tb_report::note($sformatf(
                      "%s: %0d stranded packets, counted by %0d cycles after the drop (deadline %0d), last commit %0d cycles after the fall",
                      name,
                      lost,
                      (done_cycle < 0) ? -1 : done_cycle - fall,
                      HOQ_TICKS + MARGIN,
                      commit_at - fell_at
                      ));
    end

    // Adaptive packets leave on their live candidates
    foreach (inputs[i]) env.host[inputs[i]].hold_tx = 1'b0;
    env.wait_cycles(2000);
    tb_report::note($sformatf(
                    "%s: ports %0d and %0d sent %0d packets after the drop",
                    name,
                    live_a,
                    live_b,
                    env.sb.delivered[live_a] + env.sb.delivered[live_b] - moved_before
                    ));
    if (env.adaptive_en && live > 0 && env.sb.delivered[live_a] + env.sb.delivered[live_b] == moved_before)
      tb_report::fail("no adaptive packet left on a live candidate after the drop");

    // Bring the link back and drain
    // With retry the restart flushes the replay buffer, and the rise of the port's
    // count shows how many packets had an LSN at the drop
    read_disc(down_port, DISC_FLUSH, flush_before_init);
    env.change_link(down_port, 1'b1);
    env.wait_active();
    if (env.retry_en) begin
      int value;
      read_disc(down_port, DISC_FLUSH, value);
      tb_report::note($sformatf(
                      "%s: port %0d counts %0d DISC_FLUSH at link init, its host saw %0d to %0d packets unacknowledged at the drop",
                      name,
                      down_port,
                      value - flush_before_init,
                      unacked_low,
                      unacked_high
                      ));
    end
    finish();
  endtask
endclass
