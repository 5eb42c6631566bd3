// Restart of an output on its partner's INIT with packets committed to it
class tb_test_restart_flush extends tb_failure_test;
  localparam int INPUT = 0;
  localparam int OUT = 3;
  localparam int BURST = 150;
  localparam int HOLD_AFTER = 150;
  localparam int FILL_LIMIT = 4000;
  localparam int SETTLE = 300;
  localparam int DELIVER_LIMIT = 8000;

  // Beats seen at OUT from the restart to its first control beat of ACTIVE
  bit        watching;
  bit        active_seen;
  int        data_beats;
  int        first_data_beat;
  int        beats_seen;
  tb_beat_t  offered;
  bit        offered_valid;
  longint    active_beat_cycle;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Classify every beat that OUT transfers while watching
  task watch_out();
    virtual tb_port_if vif = env.chan[OUT].vif;
    forever begin
      @(posedge env.apb_vif.clk);
      if (!watching || active_seen || vif.tx_valid !== 1'b1 || vif.tx_ready !== 1'b1) continue;
      beats_seen++;
      if (vif.tx_start === 1'b1 && vif.tx_end === 1'b1 && vif.tx_data[0] == KIND_CTL) begin
        ctl_t c = vif.tx_data[CTL_OFFSET+:$bits(ctl_t)];
        if (!c.flags.init) begin
          active_seen = 1'b1;
          active_beat_cycle = env.apb_vif.cycle;
        end
        continue;
      end

      // Only the beat offered before the restart may leave
      data_beats++;
      if (data_beats == 1) first_data_beat = beats_seen;
      if (!(data_beats == 1 && beats_seen == 1 && offered_valid &&
            {vif.tx_start, vif.tx_end, vif.tx_bytes, vif.tx_data} ==
            {offered.start, offered.last, offered.bytes, offered.data}) && data_beats <= 3) begin
        tb_report::fail($sformatf(
                        "port %0d sent data beat %0d (packet %0d) after its restart and before its first control beat of ACTIVE",
                        OUT, data_beats, vif.tx_data[95:64]));
      end
    end
  endtask

  virtual task run();
    tb_list_traffic burst;
    tb_packet pkts[$];
    int flush_before, flush_after;
    int delivered = 0;
    int lost;
    bit sent_offered;
    longint restart_cycle;
    virtual tb_port_if vif = env.chan[OUT].vif;
    tb_report::cycle_limit = 100000;

    // The PCS hold also holds OUT's control beats
    env.ctl_gap_limit += FILL_LIMIT;
    start(0);
    watching = 1'b0;
    active_seen = 1'b0;
    data_beats = 0;
    beats_seen = 0;
    offered_valid = 1'b0;
    fork
      watch_out();
    join_none

    // Fill OUT's transmit path with its PCS held
    env.chan[OUT].ready_pct = 0;
    env.wait_cycles(2);
    burst = new(env.sb);
    for (int i = 0; i < BURST; i++) begin
      tb_packet pkt = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), 0, 0, MIN_PKT_BYTES);
      burst.add(pkt);
      pkts.push_back(pkt);
    end
    env.host[INPUT].source = burst;
    for (int waited = 0; env.host[INPUT].busy() != 0 && waited < FILL_LIMIT; waited += 10)
      env.wait_cycles(10);
    if (env.host[INPUT].busy() != 0)
      tb_report::fail($sformatf("input %0d still holds %0d packets", INPUT, env.host[INPUT].busy()));
    env.wait_cycles(SETTLE);
    if (env.sb.delivered[OUT] != 0)
      tb_report::fail($sformatf("%0d packets left port %0d with its PCS held", env.sb.delivered[OUT], OUT));
    read_disc(OUT, DISC_FLUSH, flush_before);

    // The partner restarts, and OUT's PCS takes beats again later
    offered_valid = (vif.tx_valid === 1'b1);
    offered = {offered_valid, vif.tx_start, vif.tx_end, vif.tx_bytes, vif.tx_data};
    restart_cycle = env.cycle;
    env.host[OUT].allow_inactive = 1'b1;
    env.restart_host(OUT);
    watching = 1'b1;
    tb_report::note($sformatf("%s: host %0d restarts with %0d packets sent to port %0d, which offers %s",
                              name, OUT, BURST, OUT,
                              !offered_valid ? "nothing" :
                              (offered.data[0] == KIND_CTL && offered.start && offered.last) ?
                              "a control beat" : $sformatf("a beat of packet %0d", offered.data[95:64])));
    env.wait_cycles(HOLD_AFTER);
    env.chan[OUT].ready_pct = 100;

    // Wait for the handshake and for the packets still queued at the input
    for (int waited = 0; waited < DELIVER_LIMIT && !active_seen; waited += 10) env.wait_cycles(10);
    if (!active_seen) tb_report::fail($sformatf("port %0d sent no control beat of ACTIVE", OUT));
    for (int waited = 0; waited < DELIVER_LIMIT; waited += 100) begin
      int last = env.sb.delivered[OUT];
      env.wait_cycles(100);
      if (env.sb.delivered[OUT] == last && env.host[OUT].state == HOST_ACTIVE) break;
    end
    env.wait_cycles(SETTLE);
    read_disc(OUT, DISC_FLUSH, flush_after);
    foreach (pkts[i]) delivered += (pkts[i].rx_cycle >= 0 && pkts[i].rx_cycle > restart_cycle);
    sent_offered = (data_beats > 0 && first_data_beat == 1 && offered_valid && offered.data[0] == KIND_DATA);
    tb_report::note($sformatf(
                    "%s: from the restart to the first control beat of ACTIVE (cycle %0d), port %0d sent %0d data beats; then %0d packets were delivered and DISC_FLUSH moved by %0d",
                    name, active_beat_cycle, OUT, data_beats, delivered, flush_after - flush_before));
    if (data_beats > 1)
      tb_report::fail($sformatf("port %0d sent %0d data beats between its restart and its first control beat of ACTIVE, at most the one offered before may go",
                                OUT, data_beats));

    // Every other committed packet is counted once as DISC_FLUSH
    // With retry the offered beat's packet holds an LSN, so the restart's
    // replay flush counts it even though it leaves.
    lost = BURST - delivered - ((sent_offered && !env.retry_en) ? 1 : 0);
    if (flush_after - flush_before != lost)
      tb_report::fail($sformatf("port %0d counts %0d DISC_FLUSH, expected %0d: %0d packets sent to it, %0d delivered after the restart%s",
                                OUT, flush_after - flush_before, lost, BURST, delivered,
                                (sent_offered && !env.retry_en) ? " and one sent before the handshake" : ""));
    if (flush_after - flush_before < 2)
      tb_report::fail($sformatf("port %0d counted %0d DISC_FLUSH, so its transmit path held no packet at the restart",
                                OUT, flush_after - flush_before));

    // The offered packet reached a partner outside ACTIVE, which drops it
    if (sent_offered) env.sb.may_lose[offered.data[95:64]] = 1'b1;
    watching = 1'b0;
    finish();
  endtask
endclass
