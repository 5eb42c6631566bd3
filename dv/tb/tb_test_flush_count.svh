// Replay buffer flush count at a link drop
class tb_test_flush_count extends tb_failure_test;
  localparam int INPUT = 0;
  localparam int OUT = 4;
  localparam int OUTSTANDING = 511;
  localparam int HOQ_TICKS = 100;
  localparam int PRESCALE = 0;
  localparam int MARGIN = 64;
  localparam int SEND_LIMIT = 6000;
  localparam int DOWN_AFTER = 2000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_list_traffic burst;
    int expected = env.retry_en ? OUTSTANDING : 0;
    int flush_before, flush_now, flush_later, flush_init;
    int by_deadline = 0;
    longint fall, deadline;
    longint done_cycle = -1;
    tb_report::cycle_limit = 100000;
    start(0);

    // Lose every control beat of OUT's host, so nothing sent to it is acknowledged
    env.chan[OUT].drop_ctl_in = 1'b1;
    env.wait_cycles(2 * env.host[OUT].ctl_interval);
    burst = new(env.sb);
    for (int i = 0; i < OUTSTANDING; i++)
      burst.add(tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), 0, 0, MIN_PKT_BYTES));
    env.host[INPUT].source = burst;
    for (int waited = 0; waited < SEND_LIMIT && env.host[OUT].data_rcvd < OUTSTANDING; waited += 10)
      env.wait_cycles(10);
    env.wait_cycles(100);
    tb_report::note($sformatf("%s: host %0d took %0d packets with none of its control beats reaching port %0d", name,
                              OUT, env.host[OUT].data_rcvd, OUT));
    if (env.host[OUT].data_rcvd != OUTSTANDING)
      tb_report::fail($sformatf("host %0d took %0d packets, %0d sent", OUT, env.host[OUT].data_rcvd, OUTSTANDING));

    // Drop the link and poll DISC_FLUSH until every outstanding packet is counted
    set_time_limits(PRESCALE, HOQ_TICKS, 0);
    read_disc(OUT, DISC_FLUSH, flush_before);
    fall = env.cycle;
    env.change_link(OUT, 1'b0);
    deadline = fall + HOQ_TICKS * (PRESCALE + 1) + MARGIN;
    while (env.cycle < deadline + 4 * OUTSTANDING) begin
      read_disc(OUT, DISC_FLUSH, flush_now);
      if (env.apb.last_cycle <= deadline) by_deadline = flush_now - flush_before;
      if (flush_now - flush_before >= expected) begin
        done_cycle = env.apb.last_cycle;
        break;
      end
    end
    tb_report::note($sformatf("%s: port %0d counted %0d of %0d DISC_FLUSH %0d cycles after the drop (deadline %0d)", name,
                              OUT, flush_now - flush_before, expected, env.apb.last_cycle - fall, deadline - fall));
    if (done_cycle < 0)
      tb_report::fail($sformatf("port %0d counted %0d of %0d outstanding packets", OUT, flush_now - flush_before,
                                expected));
    else if (done_cycle > deadline)
      tb_report::fail($sformatf("port %0d counted its %0d outstanding packets %0d cycles after the drop, over %0d, with %0d counted by then",
                                OUT, expected, done_cycle - fall, deadline - fall, by_deadline));

    // Nothing more while the link stays down, nor at the next link init
    env.wait_cycles(DOWN_AFTER);
    read_disc(OUT, DISC_FLUSH, flush_later);
    if (flush_later - flush_before != expected)
      tb_report::fail($sformatf("port %0d counted %0d DISC_FLUSH after the drop, expected %0d", OUT,
                                flush_later - flush_before, expected));
    set_time_limits(0, 0, 0);
    env.chan[OUT].drop_ctl_in = 1'b0;
    env.change_link(OUT, 1'b1);
    env.wait_active();
    env.wait_cycles(200);
    read_disc(OUT, DISC_FLUSH, flush_init);
    tb_report::note($sformatf("%s: port %0d counted %0d DISC_FLUSH at link init", name, OUT, flush_init - flush_later));
    if (flush_init != flush_later)
      tb_report::fail($sformatf("port %0d counted %0d DISC_FLUSH at link init, after the drop had flushed its replay buffer",
                                OUT, flush_init - flush_later));
    finish();
  endtask
endclass
