// HOQ and lifetime limits on a lane blocked by an output without credit
class tb_test_timeouts extends tb_failure_test;
  localparam int PRESCALE = 3;
  localparam int TICK = PRESCALE + 1;
  localparam int LIMIT_TICKS = 200;
  localparam int BLOCKED_OUT = 1;
  localparam int OPEN_OUT = 2;
  localparam int NUM_BLOCKED = 3;
  localparam int NUM_BEHIND = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    bit lifetime = (name == "lifetime");
    disc_e reason = lifetime ? DISC_LIFETIME : DISC_HOQ;
    int inputs[$] = lifetime ? '{0, 3} : '{0};
    tb_list_traffic lists[$];
    tb_packet blocked[$];
    tb_packet behind[$];
    longint first_arrival = -1;
    longint last_arrival = -1;
    longint first_count = -1;
    longint done_cycle = -1;
    int count = 0;
    int expected;
    longint limit_cycles = LIMIT_TICKS * TICK;
    tb_report::cycle_limit = 200000;

    // The blocked output gives no credit on VL 0
    env.host[BLOCKED_OUT].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    env.model.stalled[BLOCKED_OUT] = 1'b1;
    if (lifetime) set_time_limits(PRESCALE, 0, LIMIT_TICKS);
    else set_time_limits(PRESCALE, LIMIT_TICKS, 0);

    // Each input sends packets for the blocked output, then packets for an open one, all on VL 0
    foreach (inputs[i]) begin
      tb_list_traffic list = new(env.sb);
      int p = inputs[i];
      for (int k = 0; k < NUM_BLOCKED; k++) begin
        tb_packet pkt = tb_traffic::make(p, lid_of(p), lid_of(BLOCKED_OUT), 0, 0, 256);
        list.add(pkt);
        blocked.push_back(pkt);
      end
      for (int k = 0; k < NUM_BEHIND; k++) begin
        tb_packet pkt = tb_traffic::make(p, lid_of(p), lid_of(OPEN_OUT), 0, 0, 512);
        list.add(pkt);
        behind.push_back(pkt);
      end
      env.host[p].source = list;
      lists.push_back(list);
    end
    expected = blocked.size();

    // Watch the counters until every blocked packet is counted
    for (int waited = 0; waited < 20 * limit_cycles && done_cycle < 0; waited += 20) begin
      int total = 0;
      env.wait_cycles(20);
      foreach (blocked[i]) begin
        if (blocked[i].arrival_cycle >= 0 && (first_arrival < 0 || blocked[i].arrival_cycle < first_arrival))
          first_arrival = blocked[i].arrival_cycle;
        if (blocked[i].arrival_cycle > last_arrival) last_arrival = blocked[i].arrival_cycle;
      end
      foreach (inputs[i]) begin
        int value;
        read_disc(inputs[i], reason, value);
        total += value;
      end
      if (total > count && first_count < 0) first_count = env.apb.last_cycle;
      count = total;
      if (count >= expected) done_cycle = env.apb.last_cycle;
    end
    tb_report::note($sformatf("%s: %0d of %0d blocked packets counted as %s", name, count, expected, reason.name()));
    if (count != expected) tb_report::fail($sformatf("%0d packets counted as %s, expected %0d", count, reason.name(),
                                                     expected));

    // No packet goes before its limit, and the last one goes within a few ticks of it
    if (first_count >= 0 && first_count < first_arrival + limit_cycles - TICK) begin
      tb_report::fail($sformatf("first %s discard seen %0d cycles after the first blocked packet arrived, before the limit of %0d",
                                reason.name(), first_count - first_arrival, limit_cycles));
    end
    if (done_cycle >= 0) begin
      longint bound = lifetime ? last_arrival + limit_cycles : first_arrival + expected * limit_cycles;
      tb_report::note($sformatf("%s: first discard %0d cycles and last %0d cycles after the first blocked arrival (limit %0d cycles)",
                                name, first_count - first_arrival, done_cycle - first_arrival, limit_cycles));
      if (done_cycle > bound + 64 + 2 * TICK)
        tb_report::fail($sformatf("last %s discard at cycle %0d, after %0d", reason.name(), done_cycle, bound + 64 + 2 * TICK));
    end

    // The packets behind the blocked ones move
    env.wait_cycles(2000);
    begin
      int moved = 0;
      foreach (behind[i]) moved += !env.sb.pending.exists(behind[i].id);
      tb_report::note($sformatf("%s: %0d of %0d packets behind the blocked ones delivered", name, moved, behind.size()));
      if (moved != behind.size()) tb_report::fail("packets behind the blocked head did not move");
    end

    // Return the credit and drain
    env.host[BLOCKED_OUT].grant[0] = 512;
    env.host[BLOCKED_OUT].set_withhold(0, 1'b0);
    finish();
  endtask
endclass
