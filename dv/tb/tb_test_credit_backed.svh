// Credit after drops at the verdict
class tb_test_credit_backed extends tb_test;
  localparam int BAD_PER_SENDER = 3;
  localparam int BAD_MIN_BYTES = 300;
  localparam int SETTLE_LIMIT = 20000;
  localparam int FILL_LIMIT = 40000;
  localparam int HOLD_CYCLES = 1000;

  // Cells a VL can hold with the reset buffer configuration, RESERVED and SHARED_MAX
  localparam int VL_CELLS = 80 + 128;

  // The lower half of the ports send to the upper half
  int first_out;
  int num_senders;
  tb_packet sent[$];
  int refused_seen[];

  function new(string name, tb_env env);
    super.new(name, env);
    num_senders = env.num_ports / 2;
    first_out = num_senders;
    refused_seen = new[num_senders];
  endfunction

  function int idle_output();
    return first_out + $urandom_range(num_senders - 1, 0);
  endfunction

  // Every lane of the sender is queued and short of credit
  function bit credit_used(int p);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (env.host[p].txq[v].size() == 0) return 1'b0;
      if (env.host[p].credit_free(v) >= env.host[p].txq[v][0].credits()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * reason)), data);
    value = int'(data);
  endtask

  // No sender may find its input without credit
  task check_refusals(string phase);
    for (int p = 0; p < num_senders; p++) begin
      int refused;
      read_disc(p, DISC_NO_CREDIT, refused);
      tb_report::note($sformatf("%s: input %0d DISC_NO_CREDIT %0d %s", name, p, refused, phase));
      if (refused != refused_seen[p])
        tb_report::fail($sformatf(
                        "input %0d refused %0d packets sent within its advertised credit %s",
                        p,
                        refused - refused_seen[p],
                        phase
                        ));
      refused_seen[p] = refused;
    end
  endtask

  // Credit left and the next packet's need on each VL of a sender
  function string lanes(int p);
    string s = "";
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int need = env.host[p].txq[v].size() ? env.host[p].txq[v][0].credits() : 0;
      s = {s, $sformatf(" %0d/%0d", env.host[p].credit_free(v), need)};
    end
    return s;
  endfunction

  // Three bad packets, each with a short good packet right behind it on another VL
  task automatic send_bad(int p);
    for (int k = 0; k < BAD_PER_SENDER; k++) begin
      int bad_vl = $urandom_range(NUM_DATA_VLS - 1, 0);
      int good_vl = (bad_vl + $urandom_range(NUM_DATA_VLS - 1, 1)) % NUM_DATA_VLS;
      int bytes = 4 * $urandom_range(MAX_PKT_BYTES / 4, BAD_MIN_BYTES / 4);
      tb_packet bad = tb_traffic::make(p, lid_of(p), lid_of(idle_output()), bad_vl, bad_vl, bytes);
      tb_packet good = tb_traffic::make(
          p, lid_of(p), lid_of(idle_output()), good_vl, good_vl, MIN_PKT_BYTES
      );
      bad.fault = FAULT_CRC;
      env.host[p].enqueue(bad);
      while (bad.tx_cycle < 0) env.wait_cycles(1);
      env.host[p].enqueue(good);
      while (good.tx_cycle < 0) env.wait_cycles(1);
      sent.push_back(bad);
      sent.push_back(good);
      tb_report::note($sformatf(
                      "%s: input %0d sent bad %s and good packet %0d on vl %0d behind it",
                      name,
                      p,
                      bad.describe(),
                      good.id,
                      good_vl
                      ));
    end
  endtask

  function tb_packet make_any(int p, int vl);
    int bytes = 4 * $urandom_range(MAX_PKT_BYTES / 4, MIN_PKT_BYTES / 4);
    return tb_traffic::make(p, lid_of(p), lid_of(idle_output()), vl, vl, bytes);
  endfunction

  // Packets of every VL to the stalled outputs, more on each VL than its cells can take
  function void fill(int p, ref int count);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int cells = 0;
      while (cells <= VL_CELLS) begin
        tb_packet pkt = make_any(p, v);
        env.host[p].enqueue(pkt);
        cells += pkt.num_beats();
        count++;
      end
    end
  endfunction

  // Keep every lane queued, so that only credit can stop it
  function void top_up(int p, ref int count);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (env.host[p].txq[v].size() != 0) continue;
      env.host[p].enqueue(make_any(p, v));
      count++;
    end
  endfunction

  virtual task run();
    bit retry = env.retry_en && env.host[0].retry;
    int waited = 0;
    int queued = 0;
    int stomped = 0;
    int replays = 0;
    longint stall_start;
    tb_report::cycle_limit = 300000;
    foreach (refused_seen[p]) refused_seen[p] = 0;
    start(0);

    // Cut bad packets through to the idle outputs
    tb_report::note($sformatf(
                    "%s: %0d bad packets from each of inputs 0 to %0d, retry %0d",
                    name,
                    BAD_PER_SENDER,
                    num_senders - 1,
                    retry
                    ));

    // Wait for the senders alone, because the environment runs in a sibling thread
    fork
      begin
        for (int p = 0; p < num_senders; p++) begin
          automatic int sender = p;
          fork
            send_bad(sender);
          join_none
        end
        wait fork;
      end
    join

    // Wait for the replays, or without retry for the drops and stomped copies
    while (waited < SETTLE_LIMIT) begin
      int left = 0;
      foreach (sent[i])
      left += env.sb.pending.exists(sent[i].id) && (retry || sent[i].fault == FAULT_NONE);
      if (left == 0 && env.hosts_busy() == 0) break;
      env.wait_cycles(50);
      waited += 50;
    end
    if (waited >= SETTLE_LIMIT)
      tb_report::fail($sformatf("the bad packets' round did not settle in %0d cycles", SETTLE_LIMIT
                      ));
    env.wait_cycles(200);
    for (int p = 0; p < num_senders; p++) begin
      stomped += env.sb.stomped_rx[p];
      replays += env.host[p].replays;
    end
    tb_report::note($sformatf(
                    "%s: bad round settled after %0d cycles, %0d stomped copies cut through, %0d replays",
                    name,
                    waited,
                    stomped,
                    replays
                    ));
    if (stomped == 0) tb_report::fail("no bad packet was cut through before its verdict");
    check_refusals("after the bad packets");

    // Stall the outputs and use every credit on every VL
    for (int q = first_out; q < first_out + num_senders; q++) env.chan[q].ready_pct = 0;
    stall_start = env.cycle;
    for (int p = 0; p < num_senders; p++) fill(p, queued);
    tb_report::note($sformatf(
                    "%s: outputs %0d to %0d stalled, %0d packets queued on the inputs' eight VLs",
                    name,
                    first_out,
                    first_out + num_senders - 1,
                    queued
                    ));
    waited = 0;
    while (waited < FILL_LIMIT) begin
      int full = 0;
      for (int p = 0; p < num_senders; p++) full += credit_used(p);
      if (full == num_senders) break;
      for (int p = 0; p < num_senders; p++) top_up(p, queued);
      env.wait_cycles(100);
      waited += 100;
    end
    for (int p = 0; p < num_senders; p++) begin
      tb_report::note($sformatf(
                      "%s: input %0d credit left and next packet's need by VL:%s", name, p, lanes(p)
                      ));
      if (!credit_used(p))
        tb_report::fail($sformatf("input %0d did not use its credit on every VL", p));
    end
    env.wait_cycles(HOLD_CYCLES);
    tb_report::note($sformatf(
                    "%s: every VL out of credit after %0d cycles, %0d packets queued in all, %0d held",
                    name,
                    waited,
                    queued,
                    env.sb.pending.num()
                    ));
    check_refusals("with every VL full");

    // Release the outputs and check that nothing was lost
    for (int q = first_out; q < first_out + num_senders; q++) env.chan[q].ready_pct = 100;
    env.ctl_gap_limit += int'(env.cycle - stall_start);
    finish();
  endtask
endclass
