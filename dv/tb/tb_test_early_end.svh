// Packets cut short at their input, then largest packets at full rate
class tb_test_early_end extends tb_failure_test;
  localparam int SRC = 2;
  localparam int OTHER = 6;
  localparam int OUT = 5;
  localparam int CUTS = 30;
  localparam int FIRST_CUT_BEAT = 14;
  localparam int WARMUP = 1000;
  localparam int WINDOW = 4000;
  localparam real IDLE_LIMIT = 0.01;
  localparam int LOOKUP_SETTLE = 8;
  localparam int DOWN_CYCLES = 20;
  localparam int RESET_CYCLES = 100;
  localparam int SETTLE_CYCLES = 400;
  localparam int ACK_SLACK = 32;

  bit by_reset;

  function new(string name, tb_env env);
    super.new(name, env);
    by_reset = (name == "early_end_reset");
  endfunction

  // Wait until the hosts are idle and nothing but lost packets is outstanding
  task wait_quiet(int limit);
    int waited = 0;
    forever begin
      int live = 0;
      foreach (env.sb.pending[id]) live += !env.sb.may_lose.exists(id);
      if ((env.hosts_busy() == 0 && live == 0) || waited >= limit) break;
      env.wait_cycles(10);
      waited += 10;
    end
  endtask

  // Feed OUT with largest packets from SRC and OTHER, and check that it never idles
  task check_full_rate(string phase);
    tb_random_traffic sources[2];
    int inputs[2] = '{SRC, OTHER};
    longint beats_start;
    longint ctl_start;
    longint beats;
    longint ctl;
    real idle_share;
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].sizes.push_back(MAX_PKT_BYTES);
      sources[i].dlids.push_back(lid_of(OUT));
      sources[i].sls = '{i};
      env.host[inputs[i]].source = sources[i];
    end
    env.wait_cycles(WARMUP);
    beats_start = env.chan[OUT].tx_beats;
    ctl_start   = env.host[OUT].ctl_rcvd;
    env.wait_cycles(WINDOW);
    beats = env.chan[OUT].tx_beats - beats_start;
    ctl = env.host[OUT].ctl_rcvd - ctl_start;
    idle_share = 1.0 - real'(beats) / real'(WINDOW);
    tb_report::note($sformatf(
                    "%s: %s, port %0d sent %0d data and %0d control beats in %0d cycles, idle %.2f%%",
                    name,
                    phase,
                    OUT,
                    beats - ctl,
                    ctl,
                    WINDOW,
                    100.0 * idle_share
                    ));
    if (idle_share > IDLE_LIMIT) begin
      tb_report::fail($sformatf(
                      "%s: port %0d idled in %.2f%% of %0d cycles with largest packets waiting for it",
                      phase,
                      OUT,
                      100.0 * idle_share,
                      WINDOW
                      ));
    end
    foreach (sources[i]) sources[i].running = 1'b0;
    wait_quiet(20000);
  endtask

  // Read the sum of the given counters of one port
  task read_sum(int port, bit [19:0] offsets[$], output int total);
    bit [31:0] data;
    total = 0;
    foreach (offsets[i]) begin
      env.apb.read(port_reg(port, offsets[i]), data);
      total += int'(data);
    end
  endtask

  // Discards of every reason at every port, the reason expected for a dropped packet at SRC apart
  task read_discards(disc_e expected, output int at_src, output int others);
    int value;
    at_src = 0;
    others = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        read_disc(p, disc_e'(r), value);
        if (p == SRC && r == int'(expected)) at_src += value;
        else others += value;
      end
    end
  endtask

  // Cut SRC's link, or reset the port, with the packet part way in
  task cut_input();
    int restarts = env.host[SRC].restarts;
    if (!by_reset) begin
      env.change_link(SRC, 1'b0);
      env.wait_cycles(DOWN_CYCLES);
      env.change_link(SRC, 1'b1);
      for (int waited = 0; waited < 20000 && env.host[SRC].state != HOST_ACTIVE; waited += 8)
      env.wait_cycles(8);
    end else begin
      env.apb.write(REG_PORT_RESET, 32'(1 << SRC));
      env.model.note_link(SRC, 1'b0, env.apb.last_cycle + LOOKUP_SETTLE);
      env.model.note_either(SRC, env.apb.last_cycle - LOOKUP_SETTLE, env.apb.last_cycle);
      if (env.retry_en)
        env.flush_slack[SRC] += env.chan[SRC].unacked_bound(env.apb.last_cycle, ACK_SLACK);
      env.wait_cycles(RESET_CYCLES);
      env.apb.write(REG_PORT_RESET, 32'h0);
      env.model.note_link(SRC, 1'b1, env.apb.last_cycle + LOOKUP_SETTLE);
      env.model.note_either(SRC, env.apb.last_cycle - LOOKUP_SETTLE, env.apb.last_cycle);
      for (int waited = 0; waited < 20000 && env.host[SRC].restarts == restarts; waited += 8)
      env.wait_cycles(8);
      for (int waited = 0; waited < 20000 && env.host[SRC].state != HOST_ACTIVE; waited += 8)
      env.wait_cycles(8);
    end
    if (env.host[SRC].state != HOST_ACTIVE)
      tb_report::fail($sformatf("port %0d did not come back", SRC));
  endtask

  virtual task run();
    disc_e drop_reason = by_reset ? DISC_RESET : DISC_BAD_PKT;
    bit [19:0] err_offsets[$];
    int disc_src_before, disc_others_before, disc_src_after, disc_others_after;
    int errs_before, errs_after;
    int underruns_before, underruns_after;
    int stomped = 0;
    int dropped = 0;
    int whole = 0;
    tb_report::cycle_limit = 300000;
    start(0);
    for (int c = ERR_CRC; c <= ERR_FRAMING; c++) err_offsets.push_back(PREG_ERR_COUNT + 20'(4 * c));

    // Measure the output before any cut
    check_full_rate("before the cuts");

    // Cut packets part way in, each alone on the idle switch
    read_discards(drop_reason, disc_src_before, disc_others_before);
    read_sum(SRC, err_offsets, errs_before);
    read_underruns(SRC, underruns_before);
    for (int i = 0; i < CUTS; i++) begin
      int cut_beat = FIRST_CUT_BEAT + 2 * (i % 10);
      tb_packet pkt = tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), i % 2, i % 2, MAX_PKT_BYTES);
      int waited = 0;
      env.host[SRC].enqueue(pkt);
      while (!(env.chan[SRC].driving_id == longint'(pkt.id) && env.chan[SRC].driving_beats >= cut_beat) &&
             waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (waited >= 2000) begin
        tb_report::fail($sformatf("packet %0d never reached beat %0d on the wire", pkt.id, cut_beat
                        ));
        break;
      end
      env.sb.may_lose[pkt.id] = 1'b1;
      tb_report::note($sformatf(
                      "%s: cut %0d, packet %0d at beat %0d of 33 by %s",
                      name,
                      i,
                      pkt.id,
                      cut_beat,
                      by_reset ? "a port reset" : "a link drop"
                      ));
      cut_input();
      for (int w = 0; w < SETTLE_CYCLES && env.sb.pending.exists(pkt.id); w += 10)
      env.wait_cycles(10);

      // Sort the outcome: a short stomped packet at OUT, or a discard at SRC
      if (env.sb.pending.exists(pkt.id)) begin
        dropped++;
      end else if (!pkt.stomped) begin
        whole++;
        tb_report::fail($sformatf(
                        "packet %0d, cut at beat %0d, left port %0d with a good CRC",
                        pkt.id,
                        cut_beat,
                        pkt.rx_port
                        ));
      end else begin
        stomped++;
        if (pkt.rx_bytes >= pkt.num_bytes)
          tb_report::fail($sformatf(
                          "packet %0d, cut at beat %0d, left stomped with all %0d bytes",
                          pkt.id,
                          cut_beat,
                          pkt.rx_bytes
                          ));
      end
    end
    tb_report::note($sformatf(
                    "%s: %0d cut packets left stomped, %0d were dropped, %0d left whole",
                    name,
                    stomped,
                    dropped,
                    whole
                    ));

    // Count the drops at SRC under their reason and nothing else anywhere
    read_discards(drop_reason, disc_src_after, disc_others_after);
    read_sum(SRC, err_offsets, errs_after);
    read_underruns(SRC, underruns_after);
    if (underruns_after >= 0) errs_after += underruns_after - underruns_before;
    tb_report::note($sformatf(
                    "%s: port %0d counts %0d %s, other discards %0d, receive errors and RD_UNDERRUN %0d",
                    name,
                    SRC,
                    disc_src_after - disc_src_before,
                    drop_reason.name(),
                    disc_others_after - disc_others_before,
                    errs_after - errs_before
                    ));
    if (disc_src_after - disc_src_before != dropped)
      tb_report::fail($sformatf(
                      "port %0d counts %0d %s for %0d dropped packets",
                      SRC,
                      disc_src_after - disc_src_before,
                      drop_reason.name(),
                      dropped
                      ));
    if (disc_others_after != disc_others_before)
      tb_report::fail($sformatf(
                      "the cuts added %0d other discards", disc_others_after - disc_others_before));
    if (by_reset && errs_after != errs_before)
      tb_report::fail($sformatf(
                      "port %0d counts %0d receive errors or underruns for packets its reset cut",
                      SRC,
                      errs_after - errs_before
                      ));
    if (!by_reset && (errs_after - errs_before < stomped || errs_after - errs_before > CUTS))
      tb_report::fail($sformatf(
                      "port %0d counts %0d receive errors or underruns for %0d stomped of %0d cut packets",
                      SRC,
                      errs_after - errs_before,
                      stomped,
                      CUTS
                      ));

    // Nothing leaked: the output still carries largest packets back to back
    check_full_rate("after the cuts");
    finish();
  endtask
endclass
