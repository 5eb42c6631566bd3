// Two bad packets back to back behind a held lane
class tb_test_rewind_pair extends tb_rewind_test;
  localparam int HOLD_CYCLES = 2000;

  int pair_vl[ROUNDS][NUM_SENDERS][2];
  tb_packet bad[$];

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Hold the first packet's lane, and in even rounds the second's, then send the bad pair
  task automatic arm(int round, int p);
    int out = FIRST_HELD_OUT + round;
    int first_vl = pair_vl[round][p][0];
    int second_vl = pair_vl[round][p][1];
    bit hold_second = (round % 2 == 0);
    tb_packet head[$];
    tb_packet first;
    tb_packet second;
    bit ok;

    // Queue the heads of the held lanes at the round's output
    for (int k = 0; k < LANE_HEAD_PACKETS; k++) begin
      head.push_back(make(p, out, first_vl, MIN_PKT_BYTES));
      if (hold_second) head.push_back(make(p, out, second_vl, MIN_PKT_BYTES));
    end
    send_wait(p, head, ok);
    if (!ok) return;

    // Leave one to two largest packets of credit on each held lane, pinning again if
    // the first lane was granted more while the second settled
    for (int attempt = 0; attempt < 3; attempt++) begin
      pin_held(p, first_vl, out, ok);
      if (ok && hold_second) pin_held(p, second_vl, out, ok);
      if (!ok) return;
      if (env.host[p].credit_free(first_vl) < 2 * LARGEST_CREDITS) break;
    end

    // The first packet's replays need the credit that its drop gives back
    if (env.host[p].credit_free(first_vl) >= 2 * LARGEST_CREDITS) begin
      tb_report::fail($sformatf(
                      "input %0d would keep %0d credits on vl %0d beside its bad packet",
                      p,
                      env.host[p].credit_free(
                          first_vl
                      ) - LARGEST_CREDITS,
                      first_vl
                      ));
      return;
    end

    // Send the two bad packets back to back
    first  = make(p, open_output(p), first_vl, MAX_PKT_BYTES, FAULT_CRC);
    second = make(p, open_output(p), second_vl, MAX_PKT_BYTES, FAULT_CRC);
    send_pair(p, first, second, ok);
    if (!ok) return;
    bad.push_back(first);
    bad.push_back(second);
    tb_report::note($sformatf(
                    "%s: input %0d sent bad %s behind its held lane and bad %s %0d cycles after its last beat%s",
                    name,
                    p,
                    first.describe(),
                    second.describe(),
                    second.arrival_cycle - first.tail_cycle,
                    hold_second ? ", also behind a held lane" : ""
                    ));

    // Use every credit from here on
    feed_all(p, 1'b1);
  endtask

  virtual task run();
    tb_report::cycle_limit = 600000;

    // Pair the VLs of the senders anew each round, every VL once
    for (int r = 0; r < ROUNDS; r++) begin
      int order[NUM_DATA_VLS];
      foreach (order[v]) order[v] = v;
      order.shuffle();
      for (int p = 0; p < NUM_SENDERS; p++) begin
        pair_vl[r][p][0] = order[2*p];
        pair_vl[r][p][1] = order[2*p+1];
      end
    end

    // Outputs 4 to 7 give no credit until their round
    for (int q = FIRST_HELD_OUT; q < FIRST_HELD_OUT + ROUNDS; q++)
      foreach (env.host[q].grant[v]) env.host[q].grant[v] = 0;
    refused_seen = '{default: 0};
    refused_hold = '{default: 0};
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
                      "%s: round %0d, input %0d holds vl %0d at output %0d, second vl %0d%s",
                      name,
                      r,
                      p,
                      pair_vl[r][p][0],
                      out,
                      pair_vl[r][p][1],
                      (r % 2 == 0) ? " also held" : " flowing"
                      ));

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

      // Keep the lanes held while the senders replay and use their credit
      env.wait_cycles(HOLD_CYCLES);
      note_refusals($sformatf("after %0d cycles held", HOLD_CYCLES));

      // Release the round's output and drain
      for (int p = 0; p < NUM_SENDERS; p++) feed_all(p, 1'b0);
      foreach (env.host[out].grant[v]) release_vl(out, v);
      drain_round(r);
      count_refusals($sformatf("in round %0d", r));
    end
    feeding = 1'b0;
    tb_report::note(
        $sformatf(
        "%s: %0d bad packets, %0d packets fed, %0d replays", name, bad.size(), fed, replays()));
    if (bad.size() != 2 * ROUNDS * NUM_SENDERS)
      tb_report::fail($sformatf(
                      "only %0d of %0d bad pairs were sent", bad.size() / 2, ROUNDS * NUM_SENDERS));
    check_refusals();
    finish();
  endtask
endclass
