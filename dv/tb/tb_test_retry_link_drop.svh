// A link drop in mid-traffic with retry on
class tb_test_retry_link_drop extends tb_test;
  localparam int DROPPED = 2;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Packets to the dropped host's block may be flushed from here on
  function int allow_loss_to(int port);
    int n = 0;
    foreach (env.sb.pending[id]) begin
      tb_packet pkt = env.sb.pending[id];
      if (pkt.hdr.dlid / 4 == lid_of(port) / 4) begin
        env.sb.may_lose[id] = 1'b1;
        n++;
      end
    end
    return n;
  endfunction

  virtual task run();
    int n = env.num_ports;
    int lost_to = 0;
    int lost_from = 0;
    int flushed = 0;
    int refused = 0;
    bit [31:0] data;
    tb_random_traffic sources[];
    tb_report::cycle_limit = 600000;
    start();

    // Every host sends to the others; only host 0 sends to the dropped one
    sources = new[n];
    for (int p = 0; p < n; p++) begin
      sources[p] = new();
      sources[p].budget = 500;
      sources[p].small_pct = 50;
      for (int q = 0; q < n; q++) begin
        if (q == p || (q == DROPPED && p != 0)) continue;
        for (int k = 0; k < 4; k++) sources[p].dlids.push_back(lid_of(q) + k);
      end
      env.host[p].source = sources[p];
    end
    env.wait_cycles(1500);

    // Drop the link in mid-traffic at a packet boundary of the host, with
    // host 0's traffic to it held
    sources[0].running = 1'b0;
    env.host[DROPPED].hold_tx = 1'b1;
    env.wait_cycles(50);
    while (env.host[DROPPED].cur.size() != 0 || env.chan[DROPPED].in_q.size() != 0) env.wait_cycles(1);
    tb_report::note($sformatf("%s: link %0d drops with %0d packets outstanding", name, DROPPED,
                              env.sb.pending.num()));
    if (env.sb.pending.num() == 0) tb_report::fail("the link dropped with no traffic outstanding");
    env.sb.allow_loss_from(DROPPED);
    void'(allow_loss_to(DROPPED));
    env.set_link(DROPPED, 1'b0);
    env.wait_cycles(400);
    env.set_link(DROPPED, 1'b1);
    env.host[DROPPED].hold_tx = 1'b0;
    env.wait_active();

    // DISC_FLUSH may count packets that the host took before the drop, up to
    // a full replay buffer of single-beat packets
    env.flush_slack[DROPPED] = REPLAY_BEATS;
    sources[0].running = 1'b1;
    wait_traffic(2000, 400000);
    finish();

    // Every packet lost at the drop is counted as DISC_FLUSH, or as DISC_DOWN
    // when host 0 had already queued it and it reached the lookup during the drop
    foreach (env.sb.pending[id]) begin
      if (env.sb.pending[id].src == DROPPED) lost_from++;
      else lost_to++;
    end
    for (int p = 0; p < n; p++) begin
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_FLUSH)), data);
      flushed += data;
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_DOWN)), data);
      refused += data;
    end

    // Print where the discards were counted
    for (int p = 0; p < n; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        disc_e reason = disc_e'(r);
        env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
        if (data != 0) tb_report::note($sformatf("%s: port %0d counts %0d as %s", name, p, data, reason.name()));
      end
    end
    tb_report::note($sformatf("%s: %0d packets to port %0d lost, %0d from it, %0d counted as DISC_FLUSH and %0d as DISC_DOWN",
                              name, lost_to, DROPPED, lost_from, flushed, refused));
    if (lost_to > flushed + refused)
      tb_report::fail($sformatf("%0d packets to port %0d lost and only %0d counted as DISC_FLUSH or DISC_DOWN", lost_to,
                                DROPPED, flushed + refused));
  endtask
endclass
