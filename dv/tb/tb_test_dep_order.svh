// Order behind a packet held without credit
class tb_test_dep_order extends tb_test;
  localparam int SRC = 0;
  localparam int OUT = 3;
  localparam int HELD_CREDIT = 8;
  localparam int HOLD_CYCLES = 3000;
  localparam int DELIVER_LIMIT = 20000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Wait until none of the packets is outstanding
  task wait_delivered(tb_packet pkts[$], int limit);
    int waited = 0;
    forever begin
      int left = 0;
      foreach (pkts[i]) left += env.sb.pending.exists(pkts[i].id);
      if (left == 0 || waited >= limit) break;
      env.wait_cycles(10);
      waited += 10;
    end
  endtask

  // One round on one VL: A and D of block B1, the held packet H and C of block B2, all to OUT
  task run_round(int vl, int singles);
    bit [LID_W-1:0] block_one = LID_W'(lid_of(OUT));
    bit [LID_W-1:0] block_two = LID_W'(lid_of(OUT) + 1);
    tb_packet first;
    tb_packet held;
    tb_packet behind[$];
    tb_packet passing[$];
    tb_packet all[$];
    int passed = 0;

    // Queue the lane: A, H, then singles of both blocks in turn
    first = tb_traffic::make(SRC, lid_of(SRC), block_one, vl, vl, MIN_PKT_BYTES);
    held  = tb_traffic::make(SRC, lid_of(SRC), block_two, vl, vl, MAX_PKT_BYTES);
    all   = '{first, held};
    for (int i = 0; i < singles; i++) begin
      tb_packet own = tb_traffic::make(
          SRC, lid_of(SRC), block_two, vl, vl, (i % 2) ? BEAT_BYTES : MIN_PKT_BYTES
      );
      tb_packet other = tb_traffic::make(SRC, lid_of(SRC), block_one, vl, vl, MIN_PKT_BYTES);
      behind.push_back(own);
      passing.push_back(other);
      all.push_back(own);
      all.push_back(other);
    end
    foreach (all[i]) env.host[SRC].enqueue(all[i]);
    tb_report::note($sformatf(
                    "%s: vl %0d, packet %0d of %0d credits held by %0d credits at port %0d, %0d behind it",
                    name,
                    vl,
                    held.id,
                    held.credits(),
                    HELD_CREDIT,
                    OUT,
                    behind.size()
                    ));

    // Hold H and check that nothing of its block passes it
    env.wait_cycles(HOLD_CYCLES);
    if (!env.sb.pending.exists(held.id))
      tb_report::fail($sformatf(
                      "vl %0d: packet %0d of %0d credits left with %0d credits granted",
                      vl,
                      held.id,
                      held.credits(),
                      HELD_CREDIT
                      ));
    if (env.sb.pending.exists(first.id))
      tb_report::fail($sformatf(
                      "vl %0d: packet %0d, ahead of the held packet, did not leave", vl, first.id));
    foreach (behind[i]) begin
      if (!env.sb.pending.exists(behind[i].id)) begin
        tb_report::fail($sformatf(
                        "vl %0d: packet %0d of the held packet's block left ahead of it at cycle %0d",
                        vl,
                        behind[i].id,
                        behind[i].rx_cycle
                        ));
      end
    end
    foreach (passing[i]) passed += !env.sb.pending.exists(passing[i].id);
    tb_report::note($sformatf(
                    "%s: vl %0d, %0d of %0d packets of the other block left while the packet was held",
                    name,
                    vl,
                    passed,
                    passing.size()
                    ));

    // Return the credit and check the held block's order
    env.host[OUT].grant[vl] = 512;
    env.host[OUT].set_withhold(vl, 1'b0);
    wait_delivered(all, DELIVER_LIMIT);
    foreach (all[i]) begin
      if (env.sb.pending.exists(all[i].id))
        tb_report::fail($sformatf(
                        "vl %0d: packet %0d not delivered once credit returned", vl, all[i].id));
    end
    for (int i = 0; i < behind.size(); i++) begin
      tb_packet ahead = (i == 0) ? held : behind[i-1];
      if (behind[i].rx_cycle >= 0 && behind[i].rx_cycle <= ahead.rx_cycle) begin
        tb_report::fail($sformatf(
                        "vl %0d: packet %0d left at cycle %0d, not after packet %0d at cycle %0d",
                        vl,
                        behind[i].id,
                        behind[i].rx_cycle,
                        ahead.id,
                        ahead.rx_cycle
                        ));
      end
    end
    tb_report::note($sformatf(
                    "%s: vl %0d, held packet left at cycle %0d, the last of its block at cycle %0d",
                    name,
                    vl,
                    held.rx_cycle,
                    behind[$].rx_cycle
                    ));
  endtask

  virtual task run();
    int vls[$] = '{0, 3, 7};
    int singles[$] = '{1, 3, 6};
    tb_report::cycle_limit = 200000;

    // The output grants too little credit on each tested VL for a largest packet
    foreach (vls[i]) env.host[OUT].grant[vls[i]] = HELD_CREDIT;
    start(0);
    foreach (vls[i]) run_round(vls[i], singles[i]);
    finish();
  endtask
endclass
