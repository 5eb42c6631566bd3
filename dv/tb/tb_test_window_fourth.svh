// Fourth window slot behind three packets without credit
class tb_test_window_fourth extends tb_test;
  localparam int SRC = 1;
  localparam int BLOCKED_OUT = 7;
  localparam int FIRST_IDLE = 2;
  localparam int NUM_IDLE = 4;
  localparam int VL = 2;
  localparam int NUM_BLOCKED = 3;
  localparam int NUM_PASSING = 12;
  localparam int TARGET = 40;
  localparam int RELEASE_LIMIT = 2000;

  // The three blocked packets hold three of the four window slots of the lane,
  // and the packets behind them belong to other blocks, so they pass the fourth
  // slot one at a time. Each is then an uncontended packet at an idle output and
  // leaves within the 40-cycle latency target, which frees the slot for the next.
  localparam int PASS_LIMIT = NUM_PASSING * TARGET;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function int count_pending(const ref tb_packet pkts[$]);
    int left = 0;
    foreach (pkts[i]) left += env.sb.pending.exists(pkts[i].id);
    return left;
  endfunction

  function string cycles_of(const ref tb_packet pkts[$]);
    string s = "";
    foreach (pkts[i]) s = {s, $sformatf(" %0d", pkts[i].rx_cycle)};
    return s;
  endfunction

  virtual task run();
    tb_packet blocked[$];
    tb_packet passing[$];
    longint first_in;
    longint last_out = -1;
    longint release_cycle;
    int waited = 0;
    tb_report::cycle_limit = 100000;

    // Keep output 7 without credit on VL 2
    env.host[BLOCKED_OUT].grant[VL] = 0;
    start(0);

    // Send three one-beat packets for output 7, then twelve for the idle outputs, back to back
    for (int i = 0; i < NUM_BLOCKED; i++)
      blocked.push_back(tb_traffic::make(
                        SRC, lid_of(SRC), lid_of(BLOCKED_OUT), VL, VL, MIN_PKT_BYTES));
    for (int i = 0; i < NUM_PASSING; i++) begin
      int out = FIRST_IDLE + i % NUM_IDLE;
      passing.push_back(tb_traffic::make(SRC, lid_of(SRC), lid_of(out), VL, VL, MIN_PKT_BYTES));
    end
    foreach (blocked[i]) env.host[SRC].enqueue(blocked[i]);
    foreach (passing[i]) env.host[SRC].enqueue(passing[i]);
    tb_report::note($sformatf(
                    "%s: input %0d sends %0d one-beat packets for output %0d on vl %0d, then %0d for outputs %0d to %0d",
                    name,
                    SRC,
                    NUM_BLOCKED,
                    BLOCKED_OUT,
                    VL,
                    NUM_PASSING,
                    FIRST_IDLE,
                    FIRST_IDLE + NUM_IDLE - 1
                    ));
    while ((passing[$].arrival_cycle < 0) && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (passing[$].arrival_cycle < 0) begin
      tb_report::fail("input 1 did not send its packets within 1,000 cycles");
      return;
    end
    first_in = passing[0].arrival_cycle;
    if (passing[$].tail_cycle - blocked[0].arrival_cycle > NUM_BLOCKED + NUM_PASSING + 4)
      tb_report::note($sformatf(
                      "%s: the host left gaps, %0d cycles from first to last beat in",
                      name,
                      passing[$].tail_cycle - blocked[0].arrival_cycle
                      ));

    // Check that the twelve leave while the three wait, by the cycle each left the switch
    env.wait_cycles(int'(first_in + PASS_LIMIT - env.cycle) + env.chan[FIRST_IDLE].delay_out + 8);
    foreach (passing[i]) begin
      if (!env.sb.pending.exists(passing[i].id) && passing[i].rx_cycle > last_out)
        last_out = passing[i].rx_cycle;
    end
    tb_report::note($sformatf(
                    "%s: %0d of %0d packets for the idle outputs left, the last %0d cycles after the first came in",
                    name,
                    NUM_PASSING - count_pending(
                        passing
                    ),
                    NUM_PASSING,
                    last_out >= 0 ? last_out - first_in : -1
                    ));
    if (count_pending(passing) != 0 || last_out - first_in > PASS_LIMIT)
      tb_report::fail($sformatf(
                      "%0d of %0d packets for the idle outputs did not leave within %0d cycles while %0d packets for output %0d waited for credit",
                      count_pending(
                          passing
                      ),
                      NUM_PASSING,
                      PASS_LIMIT,
                      NUM_BLOCKED,
                      BLOCKED_OUT
                      ));
    if (count_pending(blocked) != NUM_BLOCKED)
      tb_report::fail($sformatf(
                      "%0d packets for output %0d left without credit",
                      NUM_BLOCKED - count_pending(
                          blocked
                      ),
                      BLOCKED_OUT
                      ));

    // Give credit and check that the three leave in order
    env.host[BLOCKED_OUT].grant[VL] = 512;
    env.host[BLOCKED_OUT].set_withhold(VL, 1'b0);
    release_cycle = env.cycle;
    waited = 0;
    while ((count_pending(
        blocked
    ) != 0 || count_pending(
        passing
    ) != 0) && waited < RELEASE_LIMIT) begin
      env.wait_cycles(10);
      waited += 10;
    end
    foreach (blocked[i]) begin
      if (env.sb.pending.exists(blocked[i].id))
        tb_report::fail($sformatf(
                        "%s did not leave within %0d cycles of the credit's return",
                        blocked[i].describe(),
                        RELEASE_LIMIT
                        ));
      else if (i > 0 && blocked[i].rx_cycle <= blocked[i-1].rx_cycle)
        tb_report::fail($sformatf(
                        "packet %0d left at cycle %0d, not after packet %0d at cycle %0d",
                        blocked[i].id,
                        blocked[i].rx_cycle,
                        blocked[i-1].id,
                        blocked[i-1].rx_cycle
                        ));
    end
    tb_report::note($sformatf(
                    "%s: credit returned at cycle %0d, the packets for output %0d left at cycles%s",
                    name,
                    release_cycle,
                    BLOCKED_OUT,
                    cycles_of(
                        blocked
                    )
                    ));
    finish();
  endtask
endclass
