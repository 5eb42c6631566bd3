// Every adaptive candidate out of credit while the deterministic link is down
class tb_test_adaptive_no_credit extends tb_test;
  localparam int HOLD_VL = 2;
  localparam int DROP_VL = 3;
  localparam int PER_INPUT = 6;
  localparam int TICK = 64;
  localparam int HOQ_TICKS = 40;
  localparam int HOLD_CYCLES = 15000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task automatic read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * reason)), data);
    value = int'(data);
  endtask

  // Inputs 0 and 1 send to the adaptive LIDs of the block on one VL
  function void send(int base, int vl, ref tb_packet sent[$]);
    for (int src = 0; src < 2; src++) begin
      tb_list_traffic list = new(env.sb);
      for (int i = 0; i < PER_INPUT; i++) begin
        tb_packet pkt = tb_traffic::make(src, lid_of(src), base + 1 + i % 3, vl, vl,
                                         4 * $urandom_range(128, 16));
        list.add(pkt);
        sent.push_back(pkt);
      end
      env.host[src].source = list;
    end
  endfunction

  function int count_pending(const ref tb_packet pkts[$]);
    int k = 0;
    foreach (pkts[i]) k += env.sb.pending.exists(pkts[i].id);
    return k;
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = env.adaptive_en ? 2 : 0;
    tb_endpoint target;
    tb_packet held[$];
    tb_packet dropped[$];
    int hoq[2];
    int other;
    longint start;
    longint limit_cycles = longint'(HOQ_TICKS) * TICK;
    tb_report::cycle_limit = 400000;
    if (n < 8) $fatal(1, "%s needs at least 8 ports", name);

    // The block's first entry is port 3, the others ports 4 to 6, which give no credit
    foreach (env.host[p]) if (p >= 4 && p <= 6) begin
      env.host[p].grant[HOLD_VL] = 0;
      env.host[p].grant[DROP_VL] = 0;
    end
    env.bring_up();
    target = env.sm.add_endpoint("target", tb_env::host_lid(n));
    env.sm.set_adaptive(a);
    env.sm.program_tables();
    for (int k = 0; k < 4; k++) env.sm.write_entry(target.lid + k, 1'b1, 3 + k);
    env.links_up();
    env.set_link(3, 1'b0);
    env.apb.write(REG_TIME_PRESCALE, TICK - 1);
    tb_report::note($sformatf("%s: A = %0d, link 3 down, outputs 4 to 6 give no credit on VLs %0d and %0d",
                              name, a, HOLD_VL, DROP_VL));

    // Packets wait without a discard, with the limit off
    send(target.lid, HOLD_VL, held);
    while (env.hosts_busy() != 0) env.wait_cycles(50);
    env.wait_cycles(HOLD_CYCLES);
    tb_report::note($sformatf("%s: %0d of %0d packets still wait after %0d cycles", name,
                              count_pending(held), held.size(), HOLD_CYCLES));
    if (count_pending(held) != held.size()) tb_report::fail("packets left without credit");
    for (int src = 0; src < 2; src++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        int value;
        read_disc(src, disc_e'(r), value);
        if (value != 0)
          tb_report::fail($sformatf("input %0d discarded %0d packets as %s while they waited", src,
                                    value, disc_e'(r)));
      end
    end

    // Credit returns and every packet leaves
    foreach (env.host[p]) if (p >= 4 && p <= 6) begin
      env.host[p].grant[HOLD_VL] = 512;
      env.host[p].set_withhold(HOLD_VL, 1'b0);
    end
    start = env.cycle;
    while (count_pending(held) != 0 && env.cycle - start < 20000) env.wait_cycles(50);
    tb_report::note($sformatf("%s: %0d held packets left within %0d cycles of the credit's return",
                              name, held.size() - count_pending(held), env.cycle - start));
    if (count_pending(held) != 0) tb_report::fail("held packets did not leave when credit returned");

    // With the limit on and no credit ever, each packet is discarded at the limit
    env.apb.write(REG_HOQ_LIMIT, HOQ_TICKS);
    env.model.hoq_enabled = 1'b1;
    send(target.lid, DROP_VL, dropped);
    while (env.hosts_busy() != 0) env.wait_cycles(10);
    start = env.cycle;
    env.wait_cycles(int'(limit_cycles) - 2 * TICK - 200);
    hoq = '{0, 0};
    for (int src = 0; src < 2; src++) read_disc(src, DISC_HOQ, hoq[src]);
    if (hoq[0] + hoq[1] != 0)
      tb_report::fail($sformatf("%0d packets discarded as DISC_HOQ before %0d ticks at the head",
                                hoq[0] + hoq[1], HOQ_TICKS));
    while (count_pending(dropped) != 0 && env.cycle - start < (PER_INPUT + 2) * 2 * limit_cycles)
      env.wait_cycles(100);
    for (int src = 0; src < 2; src++) read_disc(src, DISC_HOQ, hoq[src]);
    tb_report::note($sformatf("%s: DISC_HOQ reads %0d and %0d at inputs 0 and 1, %0d cycles after the last arrival",
                              name, hoq[0], hoq[1], env.cycle - start));
    if (hoq[0] != PER_INPUT || hoq[1] != PER_INPUT)
      tb_report::fail($sformatf("expected %0d DISC_HOQ at each input", PER_INPUT));
    other = 0;
    for (int src = 0; src < 2; src++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        int value;
        if (r == DISC_HOQ) continue;
        read_disc(src, disc_e'(r), value);
        other += value;
      end
    end
    if (other != 0) tb_report::fail($sformatf("%0d discards under other reasons", other));

    // Bring link 3 back so the counters reconcile on an active port
    env.apb.write(REG_HOQ_LIMIT, 0);
    env.set_link(3, 1'b1);
    env.wait_active();
    finish();
  endtask
endclass
