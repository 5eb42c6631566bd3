// Dependent packets behind a predecessor that loses its credit at commit
class tb_test_dep_fail extends tb_test;
  localparam int SRC = 0;
  localparam int RIVAL = 5;
  localparam int OUT = 3;
  localparam int VL = 2;
  localparam int HOLD_CYCLES = 200;
  localparam int SETTLE_CYCLES = 300;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Raise OUT's advertised limit on VL by a number of 64-byte credits
  function void give_credit(int credits);
    env.host[OUT].limit_now[VL] += credits;
  endfunction

  function int count_sent(tb_packet pkts[$]);
    int n = 0;
    foreach (pkts[i]) n += (pkts[i].rx_cycle >= 0);
    return n;
  endfunction

  // Credit OUT has advertised on VL and not yet received
  function int unused_credit();
    return int'(env.host[OUT].limit_now[VL] - env.host[OUT].rx_blocks[VL]);
  endfunction

  // The rival's packet and SRC's chain wait for credit, then credit comes in two
  // steps so that one of them takes what the other was matched for
  task run_phase(int rival_bytes, int gap);
    tb_packet rival = tb_traffic::make(RIVAL, lid_of(RIVAL), lid_of(OUT), VL, VL, rival_bytes);
    tb_packet chain[$];
    tb_packet all[$];
    int first_step = (rival_bytes + 63) / 64;
    string order = "";
    for (int i = 0; i < 3; i++)
      chain.push_back(tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), VL, VL, MIN_PKT_BYTES));
    all = chain;
    all.push_back(rival);
    env.host[RIVAL].enqueue(rival);
    foreach (chain[i]) env.host[SRC].enqueue(chain[i]);
    env.wait_cycles(HOLD_CYCLES);
    if (unused_credit() != 0)
      tb_report::fail(
          $sformatf(
          "port %0d holds %0d unused credits at the start of the phase", OUT, unused_credit()));
    if (count_sent(all) != 0)
      tb_report::fail($sformatf("%0d packets left without credit", count_sent(all)));

    // Credit for the rival's packet, then one more credit after the gap
    give_credit(first_step);
    env.wait_cycles(gap);
    give_credit(1);
    env.wait_cycles(SETTLE_CYCLES);
    if (count_sent(all) == 0)
      tb_report::fail($sformatf("nothing left with %0d credits given", first_step + 1));

    // Exactly enough credit for the rest, which must leave with the chain in order
    begin
      int needed = 0;
      foreach (all[i]) if (all[i].rx_cycle < 0) needed += all[i].credits();
      give_credit(needed - unused_credit());
    end
    env.wait_cycles(SETTLE_CYCLES);
    foreach (all[i]) begin
      if (env.sb.pending.exists(all[i].id))
        tb_report::fail($sformatf("%s never left", all[i].describe()));
    end
    all.sort(pkt) with (pkt.rx_cycle);
    foreach (all[i]) begin
      string label = " rival";
      foreach (chain[k]) if (chain[k] == all[i]) label = $sformatf(" chain%0d", k);
      order = {order, label};
    end
    tb_report::note($sformatf(
                    "%s: rival of %0d bytes, second credit after %0d cycles: left in the order%s",
                    name,
                    rival_bytes,
                    gap,
                    order
                    ));
  endtask

  virtual task run();
    tb_report::cycle_limit  = 100000;
    env.host[OUT].grant[VL] = 0;
    start(0);
    env.host[OUT].set_withhold(VL, 1'b1);
    for (int gap = 0; gap <= 6; gap++) begin
      run_phase(MIN_PKT_BYTES, gap);
      run_phase(2 * MIN_PKT_BYTES, gap);
    end
    env.host[OUT].grant[VL] = 512;
    env.host[OUT].set_withhold(VL, 1'b0);
    finish();
  endtask
endclass
