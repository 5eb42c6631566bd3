// Adaptive block rewritten while its packets wait
class tb_test_adaptive_rewrite extends tb_test;
  localparam int BATCH = 16;
  localparam int VL = 1;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Queue one batch of packets from inputs 0 and 1 to every LID of the block
  function void send_batch(int base, ref tb_packet sent[$]);
    for (int src = 0; src < 2; src++) begin
      tb_list_traffic list = new(env.sb);
      for (int i = 0; i < BATCH; i++) begin
        tb_packet pkt = tb_traffic::make(src, lid_of(src), base + i % 4, VL, VL,
                                         4 * $urandom_range(64, 16));
        list.add(pkt);
        sent.push_back(pkt);
      end
      env.host[src].source = list;
    end
  endfunction

  virtual task run();
    int n = env.num_ports;
    int a = env.adaptive_en ? 2 : 0;
    tb_endpoint mover;
    tb_packet old_batch[$];
    tb_packet new_batch[$];
    int passed = 0;
    int waiting;
    tb_report::cycle_limit = 300000;
    if (n < 8) $fatal(1, "%s needs at least 8 ports", name);

    // Outputs 4 and 5 give no credit on the test VL until released
    env.host[4].grant[VL] = 0;
    env.host[5].grant[VL] = 0;
    env.bring_up();
    mover = env.sm.add_endpoint("mover", tb_env::host_lid(n));
    mover.attach(0, 4);
    mover.attach(0, 5);
    env.sm.set_adaptive(a);
    env.sm.program_tables();
    env.links_up();
    env.sb.track_passing = 1'b1;

    // Fill the window with packets whose every option is out of credit
    send_batch(mover.lid, old_batch);
    while (env.hosts_busy() != 0) env.wait_cycles(50);
    env.wait_cycles(500);
    waiting = 0;
    foreach (old_batch[i]) waiting += env.sb.pending.exists(old_batch[i].id);
    tb_report::note($sformatf("%s: %0d of %0d packets wait for outputs 4 and 5", name, waiting,
                              old_batch.size()));
    if (waiting != old_batch.size())
      tb_report::fail("packets left outputs 4 and 5 without credit");

    // Move the block to outputs 6 and 7 and send a second batch
    for (int k = 0; k < 4; k++) env.sm.write_entry(mover.lid + k, 1'b1, 6 + k % 2);
    env.wait_cycles(20);
    send_batch(mover.lid, new_batch);
    while (env.hosts_busy() != 0) env.wait_cycles(50);
    env.wait_cycles(3000);

    // No deterministic packet of the new batch may pass the old batch
    foreach (new_batch[i]) begin
      tb_packet pkt = new_batch[i];
      int older = 0;
      if (env.sb.pending.exists(pkt.id)) continue;
      foreach (old_batch[j]) begin
        tb_packet q = old_batch[j];
        if (env.sb.pending.exists(q.id) && q.src == pkt.src &&
            env.model.block_of(q.hdr.dlid) == env.model.block_of(pkt.hdr.dlid))
          older++;
      end
      if (older == 0) continue;
      if (env.model.is_adaptive(pkt.hdr)) passed++;
      else
        tb_report::fail($sformatf("deterministic %s left port %0d ahead of %0d older packets of its block",
                                  pkt.describe(), pkt.rx_port, older));
    end
    tb_report::note($sformatf("%s: %0d adaptive packets of the new batch passed the waiting batch",
                              name, passed));

    // Return the credit and drain
    foreach (env.host[p]) if (p == 4 || p == 5) begin
      env.host[p].grant[VL] = 512;
      env.host[p].set_withhold(VL, 1'b0);
    end
    finish();
    tb_report::note($sformatf("%s: outputs 4 to 7 received %0d, %0d, %0d and %0d packets", name,
                              env.host[4].data_rcvd, env.host[5].data_rcvd, env.host[6].data_rcvd,
                              env.host[7].data_rcvd));
    if (env.host[4].data_rcvd + env.host[5].data_rcvd == 0 ||
        env.host[6].data_rcvd + env.host[7].data_rcvd == 0)
      tb_report::fail("the old and the new options were not both used");
  endtask
endclass
