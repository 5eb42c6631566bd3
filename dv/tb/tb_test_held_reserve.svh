// Drops on one VL while a held lane keeps dropped packets
class tb_test_held_reserve extends tb_rewind_test;
  localparam int HOLD_CYCLES = 2000;
  localparam int EARLIER_DROPS = 2;

  // Least credit of each earlier dropped packet, 8 cells
  localparam int EARLIER_MIN_CREDITS = 16;

  // Partners of the senders' outputs offer 80 blocks a VL and free 8 every 16 cycles
  localparam int PARTNER_CREDIT = 80;
  localparam int FREE_BLOCKS = 8;
  localparam int FREE_PERIOD = 16;

  int held_vl[ROUNDS][NUM_SENDERS];
  int short_vl[ROUNDS][NUM_SENDERS];
  int flow_vl[ROUNDS][NUM_SENDERS];
  tb_packet biggest[NUM_SENDERS];
  int flowed[NUM_SENDERS];
  int bad_sent;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Wait for a VL's credit to reach a count
  task automatic wait_credit(int p, int vl, int credits, output bit ok);
    int waited = 0;
    while (env.host[p].credit_free(
        vl
    ) < credits && waited < PIN_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    ok = (env.host[p].credit_free(vl) >= credits);
    if (!ok)
      tb_report::fail($sformatf(
                      "input %0d has %0d credits on vl %0d after %0d cycles, %0d needed",
                      p,
                      env.host[p].credit_free(
                          vl
                      ),
                      vl,
                      PIN_LIMIT,
                      credits
                      ));
  endtask

  // Wait until a sender has nothing left to send or replay
  task automatic wait_quiet(int p);
    int waited = 0;
    while ((env.host[p].queued() != 0 || env.host[p].replay_pos >= 0 || env.host[p].replay_wanted)
           && waited < SEND_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(SETTLE_CYCLES);
  endtask

  task automatic arm(int round, int p);
    int out = FIRST_HELD_OUT + round;
    int held = held_vl[round][p];
    int short_lane = short_vl[round][p];
    int flow = flow_vl[round][p];
    int flow_out = open_output(p);
    tb_packet head[$];
    tb_packet first;
    tb_packet second;
    bit ok;

    // Queue the head of the held lane at the round's output
    for (int k = 0; k < LANE_HEAD_PACKETS; k++) head.push_back(make(p, out, held, MIN_PKT_BYTES));
    send_wait(p, head, ok);
    if (!ok) return;

    // Drop packets behind the held lane's head, each with the VL's credit up to a largest
    // packet, and let their replays in
    for (int k = 0; k < EARLIER_DROPS; k++) begin
      int credits;
      wait_credit(p, held, EARLIER_MIN_CREDITS, ok);
      if (!ok) return;
      credits = env.host[p].credit_free(held);
      if (credits > LARGEST_CREDITS) credits = LARGEST_CREDITS;
      first  = make(p, open_output(p), held, BLOCK_BYTES * credits, FAULT_CRC);
      second = make(p, open_output(p), short_lane, MIN_PKT_BYTES);
      send_pair(p, first, second, ok);
      if (!ok) return;
      bad_sent++;
      wait_quiet(p);
    end

    // Fill the held VL
    feed[p][held] = 1'b1;

    // Wait on the flowing VL for the credit of one largest packet, and little more
    pin_flowing(p, flow, flow_out, ok);
    if (!ok) return;

    // A short bad packet, and right behind it a largest packet that uses the flowing VL's credit
    first  = make(p, open_output(p), short_lane, MIN_PKT_BYTES, FAULT_CRC);
    second = make(p, flow_out, flow, MAX_PKT_BYTES);
    send_pair(p, first, second, ok);
    if (!ok) return;
    bad_sent++;
    biggest[p] = second;
    flowed[p]  = env.sb.delivered_from_vl[p][flow];
    tb_report::note($sformatf(
                    "%s: input %0d sent bad %s and %s %0d cycles after its last beat, %0d credits left on vl %0d",
                    name,
                    p,
                    first.describe(),
                    second.describe(),
                    second.arrival_cycle - first.tail_cycle,
                    env.host[p].credit_free(
                        flow
                    ),
                    flow
                    ));

    // Use every credit from here on
    feed_all(p, 1'b1);
  endtask

  virtual task run();
    tb_report::cycle_limit = 600000;

    // Give each sender its own held VL a round, and two other VLs
    for (int r = 0; r < ROUNDS; r++) begin
      int order[NUM_DATA_VLS];
      foreach (order[v]) order[v] = v;
      order.shuffle();
      for (int p = 0; p < NUM_SENDERS; p++) begin
        held_vl[r][p]  = order[p];
        flow_vl[r][p]  = order[NUM_SENDERS+p];
        short_vl[r][p] = order[NUM_SENDERS+(p+1)%NUM_SENDERS];
      end
    end

    // Outputs 4 to 7 give no credit on their round's held VLs until the round ends
    for (int r = 0; r < ROUNDS; r++)
      for (int p = 0; p < NUM_SENDERS; p++) env.host[FIRST_HELD_OUT+r].grant[held_vl[r][p]] = 0;

    // Congest the senders' own outputs on every VL
    for (int q = 0; q < NUM_SENDERS; q++) begin
      foreach (env.host[q].grant[v]) env.host[q].grant[v] = PARTNER_CREDIT;
      env.host[q].free_blocks = FREE_BLOCKS;
      env.host[q].free_period = FREE_PERIOD;
    end
    refused_seen = '{default: 0};
    refused_hold = '{default: 0};
    bad_sent = 0;
    start(0);
    env.apb.write(REG_HOQ_LIMIT, 0);
    env.apb.write(REG_LIFETIME, 0);
    tb_report::note($sformatf(
                    "%s: %0d rounds on inputs 0 to %0d, retry %0d, credit at the start by VL:%s",
                    name,
                    ROUNDS,
                    NUM_SENDERS - 1,
                    env.retry_en,
                    lanes(
                        0
                    )
                    ));
    feeding = 1'b1;
    fork
      run_feeder();
    join_none

    for (int r = 0; r < ROUNDS; r++) begin
      int out = FIRST_HELD_OUT + r;
      for (int p = 0; p < NUM_SENDERS; p++)
      tb_report::note($sformatf(
                      "%s: round %0d, input %0d holds vl %0d at output %0d, short bad packets on vl %0d, flowing vl %0d",
                      name,
                      r,
                      p,
                      held_vl[r][p],
                      out,
                      short_vl[r][p],
                      flow_vl[r][p]
                      ));
      foreach (biggest[p]) biggest[p] = null;

      // Arm every sender, and wait for them alone
      fork
        begin
          for (int p = 0; p < NUM_SENDERS; p++) begin
            automatic int sender = p;
            fork
              arm(r, sender);
            join_none
          end
          wait fork;
        end
      join

      // The flowing VL must keep flowing while the held lane keeps its dropped packets
      env.wait_cycles(HOLD_CYCLES);
      note_refusals($sformatf("after %0d cycles held", HOLD_CYCLES));
      for (int p = 0; p < NUM_SENDERS; p++) begin
        int flow = flow_vl[r][p];
        int moved = env.sb.delivered_from_vl[p][flow] - flowed[p];
        if (biggest[p] == null) continue;
        tb_report::note($sformatf(
                        "%s: input %0d delivered %0d packets of vl %0d while vl %0d was held",
                        name,
                        p,
                        moved,
                        flow,
                        held_vl[r][p]
                        ));
        if (env.sb.pending.exists(biggest[p].id))
          tb_report::fail($sformatf(
                          "%s did not leave in %0d cycles while vl %0d was held",
                          biggest[p].describe(),
                          HOLD_CYCLES,
                          held_vl[r][p]
                          ));
        else if (moved < 2)
          tb_report::fail($sformatf(
                          "input %0d delivered only %0d packets of vl %0d in %0d cycles while vl %0d was held",
                          p,
                          moved,
                          flow,
                          HOLD_CYCLES,
                          held_vl[r][p]
                          ));
      end

      // Release the round's held VLs and drain
      for (int p = 0; p < NUM_SENDERS; p++) begin
        feed_all(p, 1'b0);
        release_vl(out, held_vl[r][p]);
      end
      drain_round(r);
      count_refusals($sformatf("in round %0d", r));
    end
    feeding = 1'b0;
    tb_report::note(
        $sformatf(
        "%s: %0d bad packets, %0d packets fed, %0d replays", name, bad_sent, fed, replays()));
    if (bad_sent != (EARLIER_DROPS + 1) * ROUNDS * NUM_SENDERS)
      tb_report::fail($sformatf(
                      "only %0d of %0d bad packets were sent",
                      bad_sent,
                      (EARLIER_DROPS + 1) * ROUNDS * NUM_SENDERS
                      ));
    check_refusals();
    finish();
  endtask
endclass
