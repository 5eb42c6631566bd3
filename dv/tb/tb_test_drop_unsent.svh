// Link drop with packets held in the transmit pipeline
class tb_test_drop_unsent extends tb_failure_test;
  localparam int HOQ_TICKS = 1024;
  localparam int MARGIN = 64;
  localparam int INPUT = 0;
  localparam int WARM = 8;
  localparam int BURST = 40;
  localparam int PKT_BYTES = 96;
  localparam int HOLD_CYCLES = 300;
  localparam int DOWN_AFTER = 3000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Failover discards of the input and the dropped output, less the counts before
  // A committed packet is flushed at the output, and one still queued is
  // counted at the input as DISC_HOQ or DISC_STRANDED.
  task read_lost_counts(int out, int base[MAX_PORTS][NUM_DISC], output int at_out,
                        output int at_input);
    int value;
    read_disc(out, DISC_FLUSH, value);
    at_out = value - base[out][DISC_FLUSH];
    read_disc(INPUT, DISC_HOQ, value);
    at_input = value - base[INPUT][DISC_HOQ];
    read_disc(INPUT, DISC_STRANDED, value);
    at_input += value - base[INPUT][DISC_STRANDED];
  endtask

  task read_all(output int counts[MAX_PORTS][NUM_DISC]);
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 1; r < NUM_DISC; r++) read_disc(p, disc_e'(r), counts[p][r]);
    end
  endtask

  virtual task run();
    int out = env.num_ports - 1;
    int base[MAX_PORTS][NUM_DISC];
    int later[MAX_PORTS][NUM_DISC];
    int lost, at_out, at_input;
    int unacked_low, unacked_high;
    int flush_before_init, flush_after_init;
    longint fall, deadline;
    longint done_cycle = -1;
    tb_list_traffic warm;
    tb_list_traffic burst;
    tb_report::cycle_limit = 120000;
    start(0);
    set_time_limits(0, HOQ_TICKS, 0);

    // Let a few packets through, so the output has sent and been acknowledged
    warm = new(env.sb);
    for (int i = 0; i < WARM; i++)
      warm.add(tb_traffic::make(INPUT, lid_of(INPUT), lid_of(out), 0, 0, PKT_BYTES));
    env.host[INPUT].source = warm;
    for (
        int waited = 0;
        (env.host[INPUT].busy() != 0 || env.sb.pending.num() != 0) && waited < 4000;
        waited += 50
    )
      env.wait_cycles(50);
    if (env.sb.pending.num() != 0)
      tb_report::fail($sformatf("%0d warm-up packets not delivered", env.sb.pending.num()));
    env.wait_cycles(200);

    // Hold the output's PCS, so the burst fills the transmit pipeline and stops there
    env.chan[out].ready_pct = 0;
    env.wait_cycles(2);
    burst = new(env.sb);
    for (int i = 0; i < BURST; i++)
      burst.add(tb_traffic::make(INPUT, lid_of(INPUT), lid_of(out), 0, 0, PKT_BYTES));
    env.host[INPUT].source = burst;
    for (int waited = 0; env.host[INPUT].busy() != 0 && waited < 4000; waited += 50)
      env.wait_cycles(50);
    env.wait_cycles(HOLD_CYCLES);
    if (env.sb.total_delivered != WARM)
      tb_report::fail(
          $sformatf(
          "%0d packets delivered while the PCS was held, %0d expected", env.sb.total_delivered, WARM
          ));
    read_all(base);

    // Drop the link with the PCS still held
    fall = env.cycle;
    unacked_low = env.chan[out].unacked_low(fall);
    unacked_high = env.chan[out].unacked_bound(fall, tb_env::ACK_SLACK);
    env.change_link(out, 1'b0);
    deadline = fall + HOQ_TICKS + MARGIN;
    lost = pending_lost(INPUT);
    tb_report::note($sformatf(
                    "%s: link %0d dropped at cycle %0d with %0d packets for it in the switch",
                    name,
                    out,
                    fall,
                    lost
                    ));
    if (lost != BURST)
      tb_report::fail($sformatf("%0d packets for port %0d at the drop, %0d sent", lost, out, BURST
                      ));

    // Poll the counts until every lost packet is counted
    while (env.cycle < deadline + 4 * HOQ_TICKS) begin
      read_lost_counts(out, base, at_out, at_input);
      if (at_out + at_input >= lost) begin
        done_cycle = env.apb.last_cycle;
        break;
      end
    end
    tb_report::note($sformatf(
                    "%s: %0d counted at port %0d and %0d at input %0d, %0d cycles after the drop (deadline %0d)",
                    name,
                    at_out,
                    out,
                    at_input,
                    INPUT,
                    env.apb.last_cycle - fall,
                    deadline - fall
                    ));
    if (done_cycle < 0)
      tb_report::fail($sformatf("%s: %0d of %0d lost packets counted", name, at_out + at_input, lost
                      ));
    else if (done_cycle > deadline)
      tb_report::fail($sformatf(
                      "%s: lost packets counted %0d cycles after the drop, over %0d",
                      name,
                      done_cycle - fall,
                      deadline - fall
                      ));
    if (at_out < 2)
      tb_report::fail(
          $sformatf(
          "port %0d counted %0d packets at the drop, so the pipeline held none", out, at_out));

    // Check every counter while the link stays down
    while (env.cycle < deadline + DOWN_AFTER) env.wait_cycles(50);
    read_all(later);
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        int delta = later[p][r] - base[p][r];
        bit failover = (p == out && r == int'(DISC_FLUSH)) ||
            (p == INPUT && (r == int'(DISC_HOQ) || r == int'(DISC_STRANDED)));
        if (!failover && delta != 0)
          tb_report::fail($sformatf("port %0d counted %0d %s after the drop", p, delta, disc_e'(r)
                          ));
      end
    end
    read_lost_counts(out, base, at_out, at_input);
    tb_report::note($sformatf(
                    "%s: %0d cycles after the drop, %0d counted at port %0d and %0d at input %0d",
                    name,
                    env.cycle - fall,
                    at_out,
                    out,
                    at_input,
                    INPUT
                    ));
    if (at_out + at_input != lost)
      tb_report::fail($sformatf("%0d discards counted for %0d lost packets", at_out + at_input, lost
                      ));

    // Raise the link; the restart flush counts only what was sent whole
    read_disc(out, DISC_FLUSH, flush_before_init);
    env.chan[out].ready_pct = 100;
    env.change_link(out, 1'b1);
    env.wait_active();
    env.wait_cycles(100);
    read_disc(out, DISC_FLUSH, flush_after_init);
    tb_report::note($sformatf(
                    "%s: port %0d counts %0d DISC_FLUSH at link init",
                    name,
                    out,
                    flush_after_init - flush_before_init
                    ));
    if (env.retry_en) begin
      tb_report::note($sformatf(
                      "%s: its host saw %0d to %0d packets unacknowledged at the drop",
                      name,
                      unacked_low,
                      unacked_high
                      ));
      if (flush_after_init - flush_before_init > unacked_high)
        tb_report::fail($sformatf(
                        "port %0d counted %0d at link init, more than the %0d it may hold",
                        out,
                        flush_after_init - flush_before_init,
                        unacked_high
                        ));
    end else if (flush_after_init != flush_before_init) begin
      tb_report::fail($sformatf("port %0d counted DISC_FLUSH at link init without retry", out));
    end
    finish();
  endtask
endclass
