// Port reset of an input whose lane passes over packets without credit
class tb_test_window_reset extends tb_strand_case;
  localparam int SRC = 1;
  localparam int BLOCKED_OUT = 7;
  localparam int FIRST_IDLE = 2;
  localparam int NUM_IDLE = 4;
  localparam int VL = 2;
  localparam int NUM_BLOCKED = 3;
  localparam int NUM_PASSING = 12;
  localparam int NUM_STREAM = 24;
  localparam int TARGET = 40;
  localparam int PASS_BOUND = NUM_PASSING * TARGET;
  localparam int RESET_CYCLES = 64;
  localparam int RESET_SETTLE = 8;
  localparam int RELEASE_LIMIT = 2000;

  // The three packets for the output without credit hold three of the lane's
  // four window slots, and each packet behind them for an idle output is
  // passed over until it is urgent. The reset lands this many cycles after
  // the stream behind them has been taken, so it finds pass counts and urgent
  // slots in every state of that rotation.
  int offsets[] = '{0, 1, 2, 3, 4, 5, 7, 9, 12, 16, 21, 28, 40, 60, 90, 130, 180, 400};

  int resets;
  int resets_passing;
  int baseline[$];

  function new(string name, tb_env env);
    super.new(name, env);
    resets = 0;
    resets_passing = 0;
  endfunction

  function int count_pending(const ref tb_packet pkts[$]);
    int left = 0;
    foreach (pkts[i]) left += env.sb.pending.exists(pkts[i].id);
    return left;
  endfunction

  // Queue the packets for the output without credit, then the ones for the idle outputs
  function void send_blocked(ref tb_packet blocked[$]);
    blocked.delete();
    for (int i = 0; i < NUM_BLOCKED; i++) blocked.push_back(send(SRC, lid_of(BLOCKED_OUT), MIN_PKT_BYTES, VL));
  endfunction

  function void send_passing(ref tb_packet passing[$], input int count);
    passing.delete();
    for (int i = 0; i < count; i++) passing.push_back(send(SRC, lid_of(FIRST_IDLE + i % NUM_IDLE), MIN_PKT_BYTES, VL));
  endfunction

  // Check that the packets for the idle outputs pass the blocked ones in time
  // The cycles from the first arrival to each departure are kept from the first
  // batch, before any port reset, and every later batch is compared with them.
  task check_batch(ref tb_packet blocked[$], ref tb_packet passing[$]);
    longint first_in = blocked[0].arrival_cycle;
    int left_at[$];
    int differ = 0;
    string cycles = "";
    env.wait_cycles(int'(first_in + PASS_BOUND - env.cycle) + env.chan[FIRST_IDLE].delay_out + 8);
    foreach (passing[i]) begin
      if (env.sb.pending.exists(passing[i].id)) begin
        left_at.push_back(-1);
      end else begin
        left_at.push_back(int'(passing[i].rx_cycle - first_in));
        cycles = {cycles, $sformatf(" %0d", left_at[i])};
      end
    end
    note($sformatf("packets for the idle outputs left at%s cycles after the first came in", cycles));
    if (count_pending(passing) != 0)
      fail($sformatf("%0d of %0d packets for the idle outputs did not leave within %0d cycles while %0d waited for credit",
                     count_pending(passing), NUM_PASSING, PASS_BOUND, NUM_BLOCKED));
    if (count_pending(blocked) != NUM_BLOCKED)
      fail($sformatf("%0d packets for output %0d left without credit", NUM_BLOCKED - count_pending(blocked),
                     BLOCKED_OUT));

    // Compare with the batch before any reset
    if (baseline.size() == 0) begin
      baseline = left_at;
      return;
    end
    foreach (left_at[i]) if (left_at[i] != baseline[i]) differ++;
    note($sformatf("%0d of %0d departures differ from the batch before any reset", differ, NUM_PASSING));
  endtask

  // Hold the input in reset, then wait for its link
  task reset_input();
    int restarts = env.host[SRC].restarts;
    env.host[SRC].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << SRC));
    env.model.note_link(SRC, 1'b0, env.apb.last_cycle + RESET_SETTLE);
    note($sformatf("input %0d in reset at cycle %0d", SRC, env.apb.last_cycle));
    env.wait_cycles(RESET_CYCLES);
    env.apb.write(REG_PORT_RESET, 32'h0);
    env.model.note_link(SRC, 1'b1, env.apb.last_cycle + RESET_SETTLE);
    for (int waited = 0; waited < 20000 && env.host[SRC].restarts == restarts; waited += 8) env.wait_cycles(8);
    for (int waited = 0; waited < 20000 && env.host[SRC].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    if (env.host[SRC].restarts != restarts + 1)
      fail($sformatf("host %0d restarted %0d times for one reset", SRC, env.host[SRC].restarts - restarts));
    if (env.host[SRC].state != HOST_ACTIVE) fail($sformatf("port %0d did not come back from its reset", SRC));
    env.wait_cycles(64);
    env.host[SRC].allow_cut = 1'b0;
  endtask

  virtual task run();
    tb_packet blocked[$];
    tb_packet passing[$];
    tb_packet stream[$];
    int reset_count;
    longint release_cycle;
    int waited;
    tb_report::cycle_limit = 400000;

    // Keep output 7 without credit on VL 2
    env.host[BLOCKED_OUT].grant[VL] = 0;
    start(0);

    foreach (offsets[k]) begin
      int waiting_blocked, waiting_stream, stream_left;
      begin_phase($sformatf("reset %0d cycles into the stream", offsets[k]));

      // Send a batch behind three packets without credit and check it passes them
      send_blocked(blocked);
      send_passing(passing, NUM_PASSING);
      wait_sent();
      check_batch(blocked, passing);

      // Send a longer stream past the same three and reset the input in it
      send_passing(stream, NUM_STREAM);
      wait_sent();
      env.wait_cycles(offsets[k]);
      if (env.host[SRC].queued() != 0) fail("the host still holds packets of the phase at the reset");
      waiting_blocked = count_pending(blocked);
      waiting_stream = count_pending(stream);
      stream_left = NUM_STREAM - waiting_stream;
      foreach (env.sb.pending[id]) if (env.sb.pending[id].src == SRC) env.sb.may_lose[id] = 1'b1;
      read_disc(SRC, DISC_RESET, reset_count);
      note($sformatf("reset with %0d packets without credit and %0d of the stream not yet out, %0d of the stream out",
                     waiting_blocked, waiting_stream, stream_left));
      reset_input();

      // Every packet that did not leave is counted once as DISC_RESET
      env.wait_cycles(MARGIN);
      check_none_sent(blocked, "packets without credit");
      begin
        int value;
        read_disc(SRC, DISC_RESET, value);
        note($sformatf("DISC_RESET +%0d for %0d packets lost", value - reset_count, phase_lost()));
        if (value - reset_count != phase_lost())
          fail($sformatf("input %0d counts %0d DISC_RESET for %0d packets lost to its reset", SRC,
                         value - reset_count, phase_lost()));
      end
      reconcile(0, '{DISC_RESET});

      // Count the resets that took packets of the stream from the lane
      resets++;
      if (count_pending(stream) >= 2) resets_passing++;
      note($sformatf("the reset took %0d packets of the stream from the lane", count_pending(stream)));
      end_phase();
    end

    // Check the lane once more, then give credit and check the three leave in order
    begin_phase("after the last reset");
    send_blocked(blocked);
    send_passing(passing, NUM_PASSING);
    wait_sent();
    check_batch(blocked, passing);
    env.host[BLOCKED_OUT].grant[VL] = 512;
    env.host[BLOCKED_OUT].set_withhold(VL, 1'b0);
    release_cycle = env.cycle;
    waited = 0;
    while (count_pending(blocked) != 0 && waited < RELEASE_LIMIT) begin
      env.wait_cycles(10);
      waited += 10;
    end
    foreach (blocked[i]) begin
      if (env.sb.pending.exists(blocked[i].id))
        fail($sformatf("%s did not leave within %0d cycles of the credit's return", blocked[i].describe(),
                       RELEASE_LIMIT));
      else if (i > 0 && blocked[i].rx_cycle <= blocked[i-1].rx_cycle)
        fail($sformatf("packet %0d left at cycle %0d, not after packet %0d at cycle %0d", blocked[i].id,
                       blocked[i].rx_cycle, blocked[i-1].id, blocked[i-1].rx_cycle));
    end
    note($sformatf("credit returned at cycle %0d, %0d of %0d packets for output %0d left", release_cycle,
                   NUM_BLOCKED - count_pending(blocked), NUM_BLOCKED, BLOCKED_OUT));
    reconcile(0, '{DISC_RESET});
    end_phase();

    // Most resets must find the stream still passing the three
    tb_report::note($sformatf("%s: %0d port resets, %0d of them took two or more packets of the stream", name, resets,
                              resets_passing));
    if (resets_passing < resets / 2)
      tb_report::fail($sformatf("%s: only %0d of %0d resets found the stream waiting in the lane", name,
                                resets_passing, resets));
    finish_cases();
  endtask
endclass
