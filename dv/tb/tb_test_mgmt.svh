// Management lane, management queues and software access to them
class tb_test_mgmt extends tb_failure_test;
  localparam int LOCAL_LID = 3000;
  localparam int QUEUE_DEPTH = 8;
  localparam int SENDER = 1;
  localparam int NO_CREDIT_OUT = 2;
  localparam int STALLED_OUT = 4;
  localparam int STAGE_DEPTH = 64;
  localparam int MGMT_REGION_CELLS = 16;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function tb_packet mgmt_packet(int src, int dlid, int num_bytes);
    return tb_traffic::make(src, lid_of(src), dlid, $urandom_range(15, 0), MGMT_VL, num_bytes);
  endfunction

  // Send a management packet from software and wait for GO to clear
  task send_mtx(int port, int num_bytes, output tb_packet pkt);
    bit [31:0] ctrl;
    pkt = tb_traffic::make(-1, 0, lid_of(port), 0, MGMT_VL, num_bytes);
    pkt.seal();
    for (int w = 0; w < num_bytes / 4 - 1; w++) env.apb.write(REG_MTX_DATA + 20'(4 * w), pkt.get_word(4 * w));
    env.sb.mtx_pending[pkt.id] = pkt;
    env.sb.mtx_port[pkt.id] = port;
    env.apb.write(REG_MTX_CTRL, {1'b1, 6'b0, 9'(num_bytes), 10'b0, 6'(port)});
    for (int waited = 0; waited < 5000; waited += 16) begin
      env.apb.read(REG_MTX_CTRL, ctrl);
      if (!ctrl[31]) break;
      env.wait_cycles(16);
    end
    if (ctrl[31]) tb_report::fail($sformatf("MTX_CTRL.GO still set for a packet to port %0d", port));
  endtask

  task run_local();
    tb_list_traffic list = new(env.sb);
    tb_packet sent[$];
    int count, full, base_full, region, base_region;
    route(LOCAL_LID, env.num_ports);
    read_disc(SENDER, DISC_LOCAL_FULL, base_full);
    read_disc(SENDER, DISC_MGMT_FULL, base_region);

    // Packets that wait for the full queue can fill the input's management region first
    env.model.mgmt_may_drop = 1'b1;

    // Send more than the queue holds, then read them back in order
    for (int i = 0; i < QUEUE_DEPTH + 4; i++) begin
      tb_packet pkt = mgmt_packet(SENDER, LOCAL_LID, 4 * $urandom_range(MGMT_MAX_BYTES / 4, MIN_PKT_BYTES / 4));
      list.add(pkt);
      sent.push_back(pkt);
    end
    env.host[SENDER].source = list;
    env.wait_cycles(1500);
    read_disc(SENDER, DISC_LOCAL_FULL, full);
    read_disc(SENDER, DISC_MGMT_FULL, region);
    tb_report::note($sformatf("%s: %0d management packets sent to the local port, %0d counted DISC_LOCAL_FULL and %0d DISC_MGMT_FULL",
                              name, sent.size(), full - base_full, region - base_region));
    if (full - base_full + region - base_region != sent.size() - QUEUE_DEPTH) begin
      tb_report::fail($sformatf("DISC_LOCAL_FULL and DISC_MGMT_FULL count %0d with %0d packets for a queue of %0d",
                                full - base_full + region - base_region, sent.size(), QUEUE_DEPTH));
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      pop_local(count);
      if (i == 0 && count != QUEUE_DEPTH) tb_report::fail($sformatf("MRX_STATUS shows %0d packets queued, expected %0d",
                                                                   count, QUEUE_DEPTH));
      if (count == 0) begin
        tb_report::fail($sformatf("management receive queue empty after %0d packets", i));
        break;
      end
      if (env.sb.pending.exists(sent[i].id)) tb_report::fail($sformatf("packet %0d read out of order", sent[i].id));
    end
    pop_local(count);
    if (count != 0) tb_report::fail($sformatf("MRX_STATUS shows %0d packets after the queue was read", count));

    // The queue takes packets again once read
    list.add(mgmt_packet(SENDER, LOCAL_LID, MIN_PKT_BYTES));
    env.wait_cycles(500);
    pop_local(count);
    if (count != 1) tb_report::fail($sformatf("MRX_STATUS shows %0d packets after one more was sent", count));
  endtask

  task run_send();
    for (int i = 0; i < 4; i++) begin
      tb_packet pkt;
      int port = 1 + 2 * i;
      send_mtx(port, 4 * $urandom_range(MGMT_MAX_BYTES / 4, MIN_PKT_BYTES / 4), pkt);
      env.wait_cycles(200);
      if (env.sb.mtx_pending.exists(pkt.id)) tb_report::fail($sformatf("management packet to port %0d not received",
                                                                       port));
    end
    tb_report::note($sformatf("%s: 4 management packets sent from software reached their ports", name));
  endtask

  task run_output();
    tb_list_traffic list = new(env.sb);
    tb_random_traffic flood;
    int base[NUM_DISC];
    int after[NUM_DISC];
    int sent = 0;
    int delivered_before, lost = 0;
    int data_alone, data_flood;

    // Management packets pass an output without data credit
    for (int i = 0; i < 4; i++) list.add(mgmt_packet(SENDER, lid_of(NO_CREDIT_OUT), MGMT_MAX_BYTES));
    env.host[SENDER].source = list;
    env.wait_cycles(800);
    tb_report::note($sformatf("%s: output %0d without data credit sent %0d management packets", name, NO_CREDIT_OUT,
                              env.sb.delivered_vl[NO_CREDIT_OUT][MGMT_LANE]));
    if (env.sb.delivered_vl[NO_CREDIT_OUT][MGMT_LANE] != 4)
      tb_report::fail("management packets waited for data credit");

    // A stalled output drops management packets and counts them
    env.model.mgmt_may_drop = 1'b1;
    for (int r = 1; r < NUM_DISC; r++) read_disc(SENDER, disc_e'(r), base[r]);
    env.chan[STALLED_OUT].ready_pct = 0;
    delivered_before = env.sb.delivered_vl[STALLED_OUT][MGMT_LANE];
    // Send twice what the stalled output's staging FIFO (2 beats a packet) and the
    // input's management region (2 cells a packet) hold together, so that the
    // region fills and drops while the output is stalled.
    for (int i = 0; i < STAGE_DEPTH + MGMT_REGION_CELLS; i++) begin
      list.add(mgmt_packet(SENDER, lid_of(STALLED_OUT), MGMT_MAX_BYTES));
      sent++;
    end
    env.wait_cycles(3000);
    env.chan[STALLED_OUT].ready_pct = 100;
    env.wait_cycles(2000);

    // The stall held the output's control beats too, so its widest gap is measured afresh
    env.host[STALLED_OUT].max_ctl_gap = 0;
    for (int r = 1; r < NUM_DISC; r++) begin
      disc_e reason = disc_e'(r);
      read_disc(SENDER, reason, after[r]);
      if (after[r] != base[r])
        tb_report::note($sformatf("%s: input %0d counted %0d as %s", name, SENDER, after[r] - base[r], reason.name()));
      lost += after[r] - base[r];
    end
    tb_report::note($sformatf("%s: %0d management packets for a stalled output, %0d delivered, %0d counted as discards",
                              name, sent, env.sb.delivered_vl[STALLED_OUT][MGMT_LANE] - delivered_before, lost));
    if (env.sb.delivered_vl[STALLED_OUT][MGMT_LANE] - delivered_before + lost != sent)
      tb_report::fail("management packets lost without a count at a stalled output");
    if (lost == 0) tb_report::fail("no management packet dropped at an output stalled for 3,000 cycles");

    // Management packets at line rate do not stall data on the other lanes
    flood = small_source('{lid_of(6)}, '{0}, 256);
    env.host[0].source = flood;
    env.wait_cycles(500);
    data_alone = env.sb.delivered_vl[6][0];
    env.wait_cycles(2000);
    data_alone = env.sb.delivered_vl[6][0] - data_alone;
    for (int i = 0; i < 200; i++) env.host[0].enqueue(mgmt_packet(0, lid_of(5), MGMT_MAX_BYTES));
    data_flood = env.sb.delivered_vl[6][0];
    env.wait_cycles(2000);
    data_flood = env.sb.delivered_vl[6][0] - data_flood;
    flood.running = 1'b0;
    tb_report::note($sformatf("%s: data on VL 0 from input 0, %0d packets in 2,000 cycles alone and %0d beside management packets at line rate",
                              name, data_alone, data_flood));
    if (data_flood < data_alone / 3) tb_report::fail("management packets at line rate stalled data");
  endtask

  function int data_from(int src);
    int n = 0;
    for (int l = 0; l < NUM_DATA_VLS; l++) n += env.sb.delivered_from_vl[src][l];
    return n;
  endfunction

  // Count the data packets of the other hosts over a window, and any left waiting
  task data_window(int window, int hosts[$], output int delivered[$]);
    int start[$];
    foreach (hosts[i]) start.push_back(data_from(hosts[i]));
    env.wait_cycles(window);
    delivered.delete();
    foreach (hosts[i]) delivered.push_back(data_from(hosts[i]) - start[i]);
  endtask

  // Data packets of the sender offered and delivered over a window, and the longest wait seen
  task own_window(int window, output int offered, output int taken, output int oldest);
    int injected = 0;
    int delivered = data_from(SENDER);
    for (int l = 0; l < NUM_DATA_VLS; l++) injected += env.sb.injected_vl[SENDER][l];
    oldest = 0;
    for (int waited = 0; waited < window; waited += 50) begin
      env.wait_cycles(50);
      foreach (env.sb.pending[id]) begin
        tb_packet pkt = env.sb.pending[id];
        if (pkt.src == SENDER && pkt.hdr.vl != MGMT_VL && pkt.arrival_cycle >= 0 &&
            env.cycle - pkt.arrival_cycle > oldest)
          oldest = int'(env.cycle - pkt.arrival_cycle);
      end
    end
    offered = -injected;
    for (int l = 0; l < NUM_DATA_VLS; l++) offered += env.sb.injected_vl[SENDER][l];
    taken = data_from(SENDER) - delivered;
  endtask

  task run_flood();
    localparam int FLOOD = 1600;
    localparam int MIXED = 800;
    int others[$] = '{2, 3};
    tb_random_traffic data[$];
    tb_random_traffic own;
    int alone[$], flooded[$];
    int offered[2], taken[2], oldest[2];
    int full_before, full, region_before, region, count, sent;
    bit [31:0] status;
    route(LOCAL_LID, env.num_ports);
    env.wait_cycles(20);

    // Fill the receive queue, one packet at a time
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      env.host[SENDER].enqueue(mgmt_packet(SENDER, LOCAL_LID, MGMT_MAX_BYTES));
      env.wait_cycles(100);
    end
    env.apb.read(REG_MRX_STATUS, status);
    if (int'(status[3:0]) != QUEUE_DEPTH)
      tb_report::fail($sformatf("MRX_STATUS shows %0d packets after %0d were sent", status[3:0], QUEUE_DEPTH));

    // Spaced packets for the full queue are each counted DISC_LOCAL_FULL
    read_disc(SENDER, DISC_LOCAL_FULL, full_before);
    read_disc(SENDER, DISC_MGMT_FULL, region_before);
    for (int i = 0; i < 6; i++) begin
      env.host[SENDER].enqueue(mgmt_packet(SENDER, LOCAL_LID, MGMT_MAX_BYTES));
      env.wait_cycles(150);
    end
    read_disc(SENDER, DISC_LOCAL_FULL, full);
    read_disc(SENDER, DISC_MGMT_FULL, region);
    tb_report::note($sformatf("%s: 6 spaced packets for the full queue, %0d counted DISC_LOCAL_FULL, %0d DISC_MGMT_FULL",
                              name, full - full_before, region - region_before));
    if (full - full_before != 6 || region != region_before)
      tb_report::fail("packets for the full receive queue not each counted once as DISC_LOCAL_FULL");

    // Data of other hosts, alone
    foreach (others[i]) begin
      int dlids[$];
      for (int q = 4; q < env.num_ports; q++) dlids.push_back(lid_of(q));
      dlids.push_back(lid_of(SENDER));
      data.push_back(small_source(dlids, '{0, 1, 2, 3, 4, 5, 6, 7}, 512));
      env.host[others[i]].source = data[$];
    end
    env.wait_cycles(500);
    data_window(3000, others, alone);

    // The same with the sender flooding the full queue at line rate
    env.model.mgmt_may_drop = 1'b1;
    read_disc(SENDER, DISC_LOCAL_FULL, full_before);
    read_disc(SENDER, DISC_MGMT_FULL, region_before);
    for (int i = 0; i < FLOOD; i++) env.host[SENDER].enqueue(mgmt_packet(SENDER, LOCAL_LID, MGMT_MAX_BYTES));
    sent = FLOOD;
    env.wait_cycles(100);
    data_window(3000, others, flooded);
    if (env.host[SENDER].txq[MGMT_LANE].size() == 0) tb_report::fail("the management flood ended before the window");
    foreach (others[i]) begin
      tb_report::note($sformatf("%s: host %0d delivered %0d data packets in 3,000 cycles alone and %0d beside the flood",
                                name, others[i], alone[i], flooded[i]));
      if (flooded[i] * 10 < alone[i] * 9)
        tb_report::fail($sformatf("host %0d data slowed by a management flood at input %0d", others[i], SENDER));
    end

    // The sender's own data lanes, alone and beside its flood, with the other hosts quiet
    // The host shares its link between the lanes, so the data it offers falls during the
    // flood, and the share of offered data delivered is compared with the share alone.
    foreach (data[i]) data[i].running = 1'b0;
    for (int waited = 0; waited < 20000 && env.host[SENDER].txq[MGMT_LANE].size() != 0; waited += 100)
      env.wait_cycles(100);
    own = small_source('{lid_of(4), lid_of(5), lid_of(6)}, '{0, 1, 2, 3, 4, 5, 6, 7}, 512);
    env.host[SENDER].source = own;
    env.wait_cycles(500);
    own_window(3000, offered[0], taken[0], oldest[0]);
    for (int i = 0; i < MIXED; i++) env.host[SENDER].enqueue(mgmt_packet(SENDER, LOCAL_LID, MGMT_MAX_BYTES));
    sent += MIXED;
    env.wait_cycles(100);
    own_window(3000, offered[1], taken[1], oldest[1]);
    for (int k = 0; k < 2; k++) begin
      tb_report::note($sformatf("%s: input %0d %s: %0d data packets offered, %0d delivered, oldest waiting %0d cycles",
                                name, SENDER, k ? "beside its management flood" : "alone", offered[k], taken[k],
                                oldest[k]));
    end
    if (longint'(taken[1]) * offered[0] * 10 < longint'(taken[0]) * offered[1] * 9)
      tb_report::fail($sformatf("input %0d delivered %0d of %0d data packets beside its management flood and %0d of %0d alone",
                                SENDER, taken[1], offered[1], taken[0], offered[0]));
    if (env.host[SENDER].txq[MGMT_LANE].size() == 0)
      tb_report::fail("the management flood ended before the window");
    own.running = 1'b0;
    for (int waited = 0; waited < 20000 && env.host[SENDER].txq[MGMT_LANE].size() != 0; waited += 100)
      env.wait_cycles(100);
    env.wait_cycles(2000);

    // Every flooded packet was dropped and counted, and the queue kept its eight
    read_disc(SENDER, DISC_LOCAL_FULL, full);
    read_disc(SENDER, DISC_MGMT_FULL, region);
    tb_report::note($sformatf("%s: %0d management packets for the full queue, %0d counted DISC_LOCAL_FULL, %0d DISC_MGMT_FULL",
                              name, sent, full - full_before, region - region_before));
    if (full - full_before + region - region_before != sent)
      tb_report::fail("management packets for the full queue lost or delivered without a count");
    for (int i = 0; i < QUEUE_DEPTH; i++) pop_local(count);
    pop_local(count);
    if (count != 0) tb_report::fail($sformatf("MRX_STATUS shows %0d packets after eight were read", count));
  endtask

  virtual task run();
    tb_report::cycle_limit = 200000;
    if (name == "mgmt_output") env.host[NO_CREDIT_OUT].grant = '{default: 0};
    start(env.adaptive_en ? 2 : 0);
    case (name)
      "mgmt_local": run_local();
      "mgmt_send": run_send();
      "mgmt_flood": run_flood();
      default: run_output();
    endcase
    if (name == "mgmt_output") begin
      foreach (env.host[NO_CREDIT_OUT].grant[v]) begin
        env.host[NO_CREDIT_OUT].grant[v] = 512;
        env.host[NO_CREDIT_OUT].set_withhold(v, 1'b0);
      end
    end
    finish();
  endtask
endclass
