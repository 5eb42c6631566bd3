// Many packets stranded at once when several outputs go down together
class tb_test_strand extends tb_failure_test;
  localparam int HOQ_TICKS = 1024;
  localparam int MARGIN = 64;
  localparam int FLUSH_SETTLE = 128;
  localparam int BLOCK_BASE = 2000;
  localparam int QUEUED = 300;
  localparam int INPUT = 0;

  // Candidate sets, one per four-entry block
  int masks[$][$];

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Reserve room for the whole burst on VL 0 of the input, then reset the port to apply it
  task grow_input_vl0();
    env.apb.write(port_reg(INPUT, PREG_RESERVED), 32'd400);
    env.apb.write(port_reg(INPUT, PREG_SHARED_MAX), 32'd400);
    env.host[INPUT].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << INPUT));
    env.model.note_link(INPUT, 1'b0, env.cycle);
    env.wait_cycles(16);
    env.apb.write(REG_PORT_RESET, 32'h0);
    env.wait_cycles(600);
    env.host[INPUT].allow_cut = 1'b0;
    env.wait_active();
    env.model.note_link(INPUT, 1'b1, env.cycle);
  endtask

  virtual task run();
    bit fallback = (name == "strand_masks");
    int down_ports[$];
    int dlids[$];
    int lost = 0;
    int total = 0;
    int hoq = 0;
    int flush_early, flush_late;
    longint fall, done_cycle = -1;
    tb_list_traffic burst;
    tb_report::cycle_limit = 200000;

    // Candidate sets: four ports alone, or every set of one to four of six ports
    if (!fallback) begin
      masks.push_back('{1, 2, 3, 4});
    end else begin
      for (int bits = 1; bits < 64; bits++) begin
        int set[$];
        for (int k = 0; k < 6; k++) if (bits[k]) set.push_back(k + 1);
        if (set.size() <= NUM_CAND) masks.push_back(set);
      end
    end
    for (int m = 0; m < masks.size(); m++) begin
      for (int k = 0; k < masks[m].size(); k++) begin
        if (!(masks[m][k] inside {down_ports})) down_ports.push_back(masks[m][k]);
      end
    end

    // Outputs give no credit on VL 0, so the burst waits in the input
    foreach (down_ports[i]) env.host[down_ports[i]].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    grow_input_vl0();
    set_time_limits(0, HOQ_TICKS, 0);

    // One block per candidate set; without adaptive routing each entry is its own destination
    foreach (masks[m]) begin
      for (int k = 0; k < 4; k++) begin
        route(BLOCK_BASE + 4 * m + k, masks[m][k%masks[m].size()]);
        if (env.adaptive_en ? (k != 0) : (k < masks[m].size()))
          dlids.push_back(BLOCK_BASE + 4 * m + k);
      end
    end
    tb_report::note($sformatf(
                    "%s: %0d candidate sets over %0d outputs, %0d destinations",
                    name,
                    masks.size(),
                    down_ports.size(),
                    dlids.size()
                    ));

    // Queue the burst of single-beat packets on VL 0
    burst = new(env.sb);
    for (int i = 0; i < QUEUED; i++) begin
      burst.add(tb_traffic::make(INPUT, lid_of(INPUT), dlids[i%dlids.size()], 0, 0, MIN_PKT_BYTES));
    end
    env.host[INPUT].source = burst;
    for (int waited = 0; burst.remaining() != 0 && waited < 5000; waited += 50) env.wait_cycles(50);
    env.wait_cycles(100);
    if (burst.remaining() != 0)
      tb_report::fail($sformatf("%0d packets of the burst not sent", burst.remaining()));

    // Drop every candidate's link at once
    fall = env.cycle;
    foreach (down_ports[i]) env.change_link(down_ports[i], 1'b0);
    lost = pending_lost(INPUT);
    tb_report::note($sformatf(
                    "%s: %0d links dropped at cycle %0d with %0d packets queued for them",
                    name,
                    down_ports.size(),
                    fall,
                    lost
                    ));
    if (lost < QUEUED * 9 / 10)
      tb_report::fail($sformatf("only %0d of %0d packets queued at the drop", lost, QUEUED));

    // Read the outputs' DISC_FLUSH once their committed packets are discarded
    // The last committed beat reaches its output at most 45 cycles after the
    // drop. Only the input is polled after that, because reading all six outputs
    // too took 8 reads a pass and made the measured time late by tens of cycles.
    env.wait_cycles(int'(fall + FLUSH_SETTLE - env.cycle));
    read_disc_sum(down_ports, '{DISC_FLUSH}, flush_early);

    // Poll the input's counters until every packet is counted
    while (env.cycle < fall + 4 * HOQ_TICKS + 4 * QUEUED) begin
      int stranded;
      read_disc(INPUT, DISC_STRANDED, stranded);
      read_disc(INPUT, DISC_HOQ, hoq);
      total = stranded + hoq + flush_early;
      if (total >= lost) begin
        done_cycle = env.apb.last_cycle;
        break;
      end
    end
    read_disc_sum(down_ports, '{DISC_FLUSH}, flush_late);
    if (flush_late != flush_early)
      tb_report::fail($sformatf("%s: DISC_FLUSH of the downed outputs rose from %0d to %0d after cycle %0d",
                                name, flush_early, flush_late, fall + FLUSH_SETTLE));
    tb_report::note($sformatf("%s: %0d packets counted as DISC_FLUSH at the downed outputs", name, flush_early));
    if (done_cycle < 0) begin
      tb_report::fail($sformatf(
                      "%s: %0d of %0d packets counted %0d cycles after the drop",
                      name,
                      total,
                      lost,
                      env.cycle - fall
                      ));
    end else begin
      tb_report::note($sformatf(
                      "%s: %0d packets counted %0d cycles after the drop, %0d after the drain state began (limit %0d after the drop)",
                      name,
                      total,
                      done_cycle - fall,
                      done_cycle - fall - HOQ_TICKS,
                      HOQ_TICKS + MARGIN
                      ));
      if (done_cycle - fall > HOQ_TICKS + MARGIN) begin
        tb_report::fail($sformatf(
                        "%s: stranded packets counted %0d cycles after the drop, over %0d",
                        name,
                        done_cycle - fall,
                        HOQ_TICKS + MARGIN
                        ));
      end
      if (total != lost)
        tb_report::fail($sformatf("%0d discards counted for %0d packets", total, lost));
    end
    if (hoq > 1)
      tb_report::fail($sformatf("%0d packets counted as DISC_HOQ, more than the one head", hoq));

    // Raise the links, return the credit and drain
    foreach (down_ports[i]) begin
      env.host[down_ports[i]].grant[0] = 512;
      env.host[down_ports[i]].set_withhold(0, 1'b0);
      env.change_link(down_ports[i], 1'b1);
    end
    env.wait_active();
    finish();
  endtask
endclass
