// Testbench environment around one switch
class tb_env;
  // Cycles after which an ACK that the switch took has surely taken effect
  localparam int ACK_SLACK = 32;

  int               num_ports;
  bit               adaptive_en;
  bit               retry_en;
  virtual tb_apb_if apb_vif;

  tb_ref_model      model;
  tb_scoreboard     sb;
  tb_channel        chan                [];
  tb_host           host                [];
  tb_apb_driver     apb;
  tb_subnet_manager sm;
  tb_endpoint       host_ep             [];
  longint           cycle;
  longint           init_low_cycle;
  bit               underrun_unreadable;

  // Final checks that a test may turn off, with the reason printed
  bit               check_rx_pkts;
  bit               check_tx_pkts;
  bit               check_credit;
  int               drain_quiet;
  int               ctl_gap_limit;
  int               flush_slack         [MAX_PORTS];
  int               flush_low           [MAX_PORTS];
  int               restart_low         [MAX_PORTS];
  int               restart_slack       [MAX_PORTS];

  function new(int num_ports, bit adaptive_en, bit retry_en, virtual tb_apb_if apb_vif);
    this.num_ports = num_ports;
    this.adaptive_en = adaptive_en;
    this.retry_en = retry_en;
    this.apb_vif = apb_vif;
    cycle = 0;
    init_low_cycle = -1;
    underrun_unreadable = 1'b0;
    check_rx_pkts = 1'b1;
    check_tx_pkts = 1'b1;
    check_credit = 1'b1;
    drain_quiet = 3000;
    foreach (flush_slack[p]) begin
      flush_slack[p] = 0;
      flush_low[p] = 0;
      restart_low[p] = 0;
      restart_slack[p] = 0;
    end
    ctl_gap_limit = CTL_INTERVAL_RESET + MAX_PKT_BEATS + 8;
    model = new(num_ports, adaptive_en, retry_en);
    sb = new(model, num_ports);
    sb.retry = retry_en;
    apb = new(apb_vif);
    sm = new(apb, model, num_ports);
    chan = new[num_ports];
    host = new[num_ports];
    host_ep = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      chan[p] = new(p, null, sb);
      host[p] = new(p, host_lid(p), retry_en, chan[p], sb);
      host_ep[p] = sm.add_endpoint($sformatf("host%0d", p), host_lid(p));
      host_ep[p].attach(0, p);
    end
  endfunction

  function void set_port_if(int p, virtual tb_port_if vif);
    chan[p].vif = vif;
  endfunction

  // Every endpoint owns an aligned block of four LIDs
  static function int host_lid(int port);
    return 4 * (port + 1);
  endfunction

  // Advance the hosts and channels at every edge
  task run();
    forever begin
      @(posedge apb_vif.clk);
      cycle = apb_vif.cycle;
      tb_report::cycle = cycle;
      for (int p = 0; p < num_ports; p++) step_port(p);
    end
  endtask

  function void step_port(int p);
    tb_beat_t beat;
    longint   sent_cycle;
    chan[p].sample_out(cycle);
    while (chan[p].pull_out(cycle, beat, sent_cycle)) host[p].rx_beat(beat, sent_cycle);
    beat = chan[p].up ? host[p].tx_step(cycle) : tb_beat_t'('0);
    tb_cycle_stats::sample_in(p, beat.valid, beat.start && beat.last && beat.data[0] == KIND_CTL,
                              host[p].cur.size() != 0, host[p].queued() != 0);
    chan[p].push_in(beat, cycle);
    chan[p].drive(cycle);
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge apb_vif.clk);
  endtask

  // Global reset; with first_access set, an APB access starts in the first
  // cycle after the reset ends and must complete with the reset values
  task reset(int cycles, bit first_access = 1'b0);
    @(posedge apb_vif.clk);
    apb_vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge apb_vif.clk);
    model.reset(apb_vif.cycle);
    foreach (chan[p]) model.note_link(p, chan[p].up, apb_vif.cycle);
    apb_vif.rst_n <= 1'b1;
    init_low_cycle = apb_vif.cycle;
    if (first_access) begin
      bit [31:0] data;
      bit err;
      longint start = apb_vif.cycle;
      apb.access(1'b0, REG_CTL_INTERVAL, 32'h0, data, err, 1'b1);
      if (err || data != CTL_INTERVAL_RESET) begin
        tb_report::fail(
            $sformatf(
            "read of CTL_INTERVAL in the first cycle after reset gave %0d, error %0d", data, err));
      end
      if (apb.last_cycle - start > 2 + tb_apb_driver::MAX_WAIT_STATES) begin
        tb_report::fail(
            $sformatf("read in the first cycle after reset took %0d cycles", apb.last_cycle - start
            ));
      end
      apb.access(1'b0, REG_ID, 32'h0, data, err, 1'b1);
      if (err || data != ID_VALUE)
        tb_report::fail($sformatf("ID read after reset gave %08h", data));
      tb_report::note("APB access in the first cycle after reset completed with reset values");
    end
  endtask

  // Identity of the block against the build
  task check_ids();
    bit [31:0] data;
    apb.read(REG_ID, data);
    if (data != ID_VALUE) tb_report::fail($sformatf("ID reads %08h", data));
    apb.read(REG_BUILD, data);
    if (data[7:0] != 8'(num_ports) || data[8] != adaptive_en || data[9] != retry_en) begin
      tb_report::fail($sformatf(
                      "BUILD reads %08h for %0d ports, adaptive %0d, retry %0d",
                      data,
                      num_ports,
                      adaptive_en,
                      retry_en
                      ));
    end
  endtask

  task wait_init_done();
    bit [31:0] data;
    for (int i = 0; i < 400; i++) begin
      apb.read(REG_STATUS, data);
      if (data[0]) begin
        tb_report::note("switch initialized");
        return;
      end
      init_low_cycle = apb.last_cycle;
      wait_cycles(32);
    end
    tb_report::fail("STATUS.INIT_DONE did not rise");
  endtask

  // Reset, check identity and wait for the tables and free lists
  task bring_up();
    reset(16);
    check_ids();
    wait_init_done();
  endtask

  // Drop or raise a link
  // Beats that the switch sent before a drop still reach the host. Packets on
  // their way in are lost on the wire, and one the switch was taking arrives
  // truncated, which it may count as a receive error.
  function void set_link(int p, bit up);
    if (!up && chan[p].up) begin
      tb_beat_t beat;
      longint sent_cycle;
      int unsigned ids[$];
      bit cut;
      int unacked_high;
      int unacked_low;
      while (chan[p].pull_out(
          64'h3FFF_FFFF_FFFF_FFFF, beat, sent_cycle
      ))
      host[p].rx_beat(beat, sent_cycle);
      chan[p].inbound_ids(ids);
      if (host[p].rx_beats.size() != 0) begin
        int unsigned cut_id = host[p].rx_beats[0].data[95:64];
        tb_report::note($sformatf(
                        "link %0d drops with packet %0d cut short after %0d beats toward its host%s",
                        p,
                        cut_id,
                        host[p].rx_beats.size(),
                        sb.pending.exists(
                            cut_id
                        ) ? {": ", sb.pending[cut_id].describe()} : ""
                        ));
      end

      // The beat driven at this edge is for the next one, where the switch already
      // sees the link down and ignores it. The packet in progress is cut short if
      // that beat continues it, or if the pins idle inside it. A packet that would
      // start on that beat never arrives.
      if (chan[p].next_beat.valid) begin
        cut = !chan[p].next_beat.start;
        if (chan[p].next_beat.start && chan[p].next_beat.data[0] == KIND_DATA)
          ids.push_back(chan[p].next_beat.data[95:64]);

        // A continuing last beat has already closed its packet in the channel
        if (cut && chan[p].driving_id < 0 && chan[p].next_beat_id >= 0)
          ids.push_back(chan[p].next_beat_id[31:0]);
      end else begin
        cut = chan[p].driving_id >= 0;
      end
      if (cut) begin
        sb.truncated[p]++;
        tb_report::note($sformatf(
                        "link %0d drops inside a packet toward the switch, which it may count as a receive error",
                        p
                        ));
      end
      foreach (ids[i]) sb.may_lose[ids[i]] = 1'b1;

      // With retry the restart at the next link init flushes the replay buffer,
      // and every packet sent whole and not acknowledged at the drop counts then
      // as DISC_FLUSH, also one the host took. The packet cut short on the wire
      // was counted at the drop, unless it was a replayed copy.
      if (retry_en) begin
        unacked_high = chan[p].unacked_bound(cycle, ACK_SLACK);
        unacked_low  = chan[p].unacked_low(cycle);
        if (host[p].rx_beats.size() != 0 && unacked_low > 0) unacked_low--;
        restart_low[p]   = unacked_low;
        restart_slack[p] = unacked_high - unacked_low;
        tb_report::note(
            $sformatf(
            "link %0d drops with %0d to %0d packets unacknowledged", p, unacked_low, unacked_high));
      end
    end

    // Expect the restart flush once the link is back
    if (up && !chan[p].up) begin
      flush_low[p] += restart_low[p];
      flush_slack[p] += restart_slack[p];
      restart_low[p]   = 0;
      restart_slack[p] = 0;
    end
    chan[p].set_link(up);
    host[p].link_change(up, cycle);
    model.note_link(p, up, cycle);
  endfunction

  // Restart a host's link while the link stays up, as after a reset of the host
  // Packets committed to the port before it takes the host's INIT may be flushed there.
  function void restart_host(int p);
    host[p].restart_link(cycle);
    model.note_restart(p, cycle);
    sb.allow_loss_from(p);
  endfunction

  // Drop or raise a link from a test, after the hosts have taken this edge's beats
  // The testbench sets no time unit, so the delay may round to zero and the
  // pins may still show the beat of this edge. The drop therefore reads the
  // beat that the channel drove for the next edge, and not the pins.
  task change_link(int p, bit up);
    #1ps;
    set_link(p, up);
  endtask

  // Raise every link and wait for the init handshake on each
  task links_up();
    for (int p = 0; p < num_ports; p++) set_link(p, 1'b1);
    wait_active();
  endtask

  task wait_active();
    bit [31:0] lo, hi;
    int waited = 0;
    forever begin
      int n = 0;
      foreach (host[p]) n += (host[p].state == HOST_ACTIVE);
      if (n == num_ports) break;
      if (waited > 20000) begin
        tb_report::fail($sformatf(
                        "only %0d of %0d links active after %0d cycles", n, num_ports, waited));
        return;
      end
      wait_cycles(16);
      waited += 16;
    end

    // The switch side reaches ACTIVE once the hosts' beats arrive
    wait_cycles(64);
    apb.read(REG_LINK_STATE_LO, lo);
    apb.read(REG_LINK_STATE_HI, hi);
    for (int p = 0; p < num_ports; p++) begin
      int state = (p < 16) ? lo[2*p+:2] : hi[2*(p-16)+:2];
      if (state != 2)
        tb_report::fail($sformatf("LINK_STATE of port %0d reads %0d, not ACTIVE", p, state));
    end
    tb_report::note($sformatf("all %0d links active", num_ports));
  endtask

  function int hosts_busy();
    int n = 0;
    foreach (host[p]) n += host[p].busy();
    return n;
  endfunction

  // Wait until the hosts have sent everything and deliveries stop
  task drain(int limit = 200000);
    int quiet = 0;
    int last = sb.total_delivered;
    int waited = 0;
    while (hosts_busy() != 0 && waited < limit) begin
      wait_cycles(50);
      waited += 50;
    end
    if (hosts_busy() != 0)
      tb_report::fail($sformatf(
                      "hosts still hold %0d packets after %0d cycles", hosts_busy(), waited));
    while (sb.pending.num() != 0 && quiet < drain_quiet) begin
      wait_cycles(50);
      quiet = (sb.total_delivered == last) ? quiet + 50 : 0;
      last  = sb.total_delivered;
    end

    // Let the last control beats carry the final limits
    wait_cycles(4 * host[0].ctl_interval + 64);
    tb_report::note($sformatf(
                    "drained: %0d injected, %0d delivered, %0d outstanding",
                    sb.total_injected,
                    sb.total_delivered,
                    sb.pending.num()
                    ));
  endtask

  // Receive error classes each fault may be counted under
  static function bit [NUM_RX_ERR-1:0] fault_classes(fault_e kind);
    case (kind)
      FAULT_CRC: return 7'b0000001;
      FAULT_LEN: return 7'b0000010;
      FAULT_RUNT: return 7'b0000110;
      FAULT_GIANT: return 7'b0001010;
      FAULT_FRAME_BYTES, FAULT_FRAME_CUT: return 7'b0010011;
      FAULT_LEN_BEAT: return 7'b0000010;
      FAULT_STOMP: return 7'b0100000;
      FAULT_CTL_CRC, FAULT_CTL_FLAGS: return 7'b1000000;
      default: return '0;
    endcase
  endfunction

  // Read every counter and reconcile it with the scoreboard
  task final_check();
    int exact[MAX_PORTS][NUM_DISC];
    int slack[MAX_PORTS][NUM_DISC];
    int vague[MAX_PORTS];
    int lossy[MAX_PORTS];
    int spread[MAX_PORTS];
    int spread_total;
    bit [31:0] data;
    int total = 0;
    int total_low = 0;
    int total_lossy = 0;
    sb.expected_discards(cycle, exact, slack, vague, lossy, spread, spread_total);

    // A restart flushes packets that the partner may already have taken
    for (int p = 0; p < num_ports; p++) begin
      exact[p][DISC_FLUSH] += flush_low[p];
      slack[p][DISC_FLUSH] += flush_slack[p];
      lossy[p] += flush_slack[p];
    end

    // With retry the bad copies and the packets dropped behind them are not
    // predicted one by one, so those two reasons are bounded from below only
    if (sb.retry) begin
      for (int p = 0; p < num_ports; p++) begin
        int bad_copies = 0;
        int counted = sb.stomped_rx[p];
        for (int k = FAULT_CRC; k < FAULT_STOMP; k++) begin
          if (sb.faults[p].exists(fault_e'(k))) bad_copies += sb.faults[p][fault_e'(k)];
        end
        apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_BAD_PKT)), data);
        counted += data;
        apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_SEQ)), data);
        counted += data;

        // A bad copy whose group retired before its verdict was counted once, as
        // DISC_STRANDED, so every stranded count not predicted for a good packet may be one
        apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_STRANDED)), data);
        if (int'(data) > exact[p][DISC_STRANDED]) counted += int'(data) - exact[p][DISC_STRANDED];
        if (counted < bad_copies) begin
          tb_report::fail($sformatf(
                          "port %0d counts %0d bad or out-of-sequence packets for %0d damaged ones",
                          p,
                          counted,
                          bad_copies
                          ));
        end
        slack[p][DISC_BAD_PKT] += 1_000_000;
        slack[p][DISC_SEQ] += 1_000_000;
        lossy[p] += 1_000_000;

        // A replayed copy is a new arrival, so one that finds its output drained is
        // counted again at lookup as DISC_DOWN
        slack[p][DISC_DOWN] += host[p].replays;
      end
    end
    for (int p = 0; p < num_ports; p++) slack[p][DISC_FLUSH] += sb.aborted_max[p];
    for (int p = 0; p < num_ports; p++) begin
      int sum = 0;
      int sum_exact = 0;
      int low;
      int must[NUM_RX_ERR];
      int may[NUM_RX_ERR];
      int faults_total = sb.stray_beats[p];
      int errs_total = 0;

      // Discards by reason
      for (int r = 1; r < NUM_DISC; r++) begin
        disc_e reason = disc_e'(r);
        apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
        sum += data;
        sum_exact += exact[p][r];
        if (int'(data) < exact[p][r] || int'(data) > exact[p][r] + slack[p][r]) begin
          tb_report::fail($sformatf(
                          "port %0d DISC_COUNT[%s] reads %0d, expected %0d%s",
                          p,
                          reason.name(),
                          data,
                          exact[p][r],
                          slack[p][r] ? $sformatf(
                              " to %0d", exact[p][r] + slack[p][r]
                          ) : ""
                          ));
          print_pending(p);
        end
      end
      low = sum_exact + vague[p];
      if (sum < low || sum > low + lossy[p] + spread[p] + sb.aborted_max[p]) begin
        tb_report::fail($sformatf(
                        "port %0d counts %0d discards, expected %0d to %0d",
                        p,
                        sum,
                        low,
                        low + lossy[p] + spread[p] + sb.aborted_max[p]
                        ));
      end
      total += sum;
      total_low += sum_exact + vague[p];
      total_lossy += lossy[p] + sb.aborted_max[p];

      // Receive errors: each fault counted once under one of its classes
      foreach (must[c]) begin
        must[c] = 0;
        may[c]  = 0;
      end
      may[ERR_FRAMING] += sb.stray_beats[p];
      must[ERR_FRAMING] += sb.stray_beats[p];
      may[ERR_FRAMING] += sb.orphan_max[p];
      foreach (may[c]) if (c <= ERR_FRAMING) may[c] += sb.truncated[p];
      for (int k = 0; k <= FAULT_CTL_FLAGS; k++) begin
        fault_e kind = fault_e'(k);
        bit [NUM_RX_ERR-1:0] classes = fault_classes(kind);
        if (!sb.faults[p].exists(kind)) continue;
        faults_total += sb.faults[p][kind];
        for (int c = 0; c < NUM_RX_ERR; c++) begin
          if (classes[c]) may[c] += sb.faults[p][kind];
          if (classes == (1 << c)) must[c] += sb.faults[p][kind];
        end
      end
      for (int c = 0; c < NUM_ERR; c++) begin
        err_index_e index = err_index_e'(c);
        apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * c)), data);
        if (c < NUM_RX_ERR) begin
          errs_total += data;
          if (int'(data) < must[c] || int'(data) > may[c]) begin
            tb_report::fail($sformatf(
                            "port %0d ERR_COUNT[%s] reads %0d, expected %0d%s",
                            p,
                            index.name(),
                            data,
                            must[c],
                            may[c] != must[c] ? $sformatf(
                                " to %0d", may[c]
                            ) : ""
                            ));
          end
        end else if (int'(data) != sb.ecc_expect[p][c-ERR_ECC_SINGLE]) begin
          tb_report::fail($sformatf(
                          "port %0d ERR_COUNT[%s] reads %0d, %0d errors injected",
                          p,
                          index.name(),
                          data,
                          sb.ecc_expect[p][c-ERR_ECC_SINGLE]
                          ));
        end
      end
      check_underruns(p);
      if (errs_total < faults_total || errs_total > faults_total + sb.truncated[p] + sb.orphan_max[p]) begin
        tb_report::fail($sformatf(
                        "port %0d counts %0d receive errors for %0d faults put on its link",
                        p,
                        errs_total,
                        faults_total
                        ));
      end

      // Packets per lane at each end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (check_tx_pkts) begin
          apb.read(port_reg(p, PREG_TX_PKTS + 20'(4 * l)), data);
          if (sb.retry && int'(data) >= sb.delivered_vl[p][l]
              && int'(data) <= host[p].all_rcvd[l] + host[p].bad_rcvd + chan[p].out_faults) begin
          end else if (int'(data) != sb.delivered_vl[p][l] + host[p].inactive_rcvd[l]) begin
            tb_report::fail($sformatf(
                            "port %0d TX_PKTS[%0d] reads %0d, host received %0d",
                            p,
                            l,
                            data,
                            sb.delivered_vl[p][l] + host[p].inactive_rcvd[l]
                            ));
          end
        end
        if (check_rx_pkts) begin
          int low = sb.delivered_from_vl[p][l];
          int high = sb.injected_vl[p][l];
          apb.read(port_reg(p, PREG_RX_PKTS + 20'(4 * l)), data);
          if (int'(data) < low || int'(data) > high) begin
            tb_report::fail($sformatf(
                            "port %0d RX_PKTS[%0d] reads %0d, expected %0d%s",
                            p,
                            l,
                            data,
                            high,
                            low != high ? $sformatf(
                                " or down to the %0d delivered", low
                            ) : ""
                            ));
          end
        end
      end

      // Credit left toward each host
      if (check_credit) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          apb.read(port_reg(p, PREG_CREDIT + 20'(4 * v)), data);
          if (int'(data[11:0]) != host[p].expected_credit(v)) begin
            tb_report::fail($sformatf(
                            "port %0d CREDIT[%0d] reads %0d, host advertised %0d beyond what it received",
                            p,
                            v,
                            data[11:0],
                            host[p].expected_credit(
                                v
                            )
                            ));
          end
        end
      end
    end
    total_low += spread_total;
    if (total < total_low || total > total_low + total_lossy) begin
      tb_report::fail($sformatf(
                      "the switch counts %0d discards over all ports, expected %0d to %0d",
                      total,
                      total_low,
                      total_low + total_lossy
                      ));
    end

    // Control beats at least every CTL_INTERVAL cycles, allowing for the
    // packet in progress when the interval ran out
    if (ctl_gap_limit > 0) begin
      foreach (host[p]) begin
        if (host[p].max_ctl_gap > ctl_gap_limit) begin
          tb_report::fail($sformatf(
                          "port %0d left %0d cycles between control beats, over %0d",
                          p,
                          host[p].max_ctl_gap,
                          ctl_gap_limit
                          ));
        end
      end
    end
    if (apb.slow_accesses > 1) begin
      tb_report::note(
          $sformatf(
          "%0d of %0d APB register accesses had wait states", apb.slow_accesses, apb.accesses));
    end
    tb_report::note($sformatf("counters reconciled on %0d ports", num_ports));
    if (sb.late_stomped != 0) begin
      tb_report::note(
          $sformatf(
          "%0d stale stomped copies left after their adaptive packet's good copy", sb.late_stomped
          ));
    end
    if (sb.adaptive_delivered != 0) begin
      tb_report::note($sformatf(
                      "%0d adaptive packets delivered, %0d on another entry than their block's first",
                      sb.adaptive_delivered,
                      sb.adaptive_moved
                      ));
    end
  endtask

  // Only a packet sent with more than MAX_RX_IDLE idle cycles can underrun, and
  // every such packet that left stomped did
  task check_underruns(int p);
    bit [31:0] data;
    bit err;
    if (underrun_unreadable) return;
    apb.access(1'b0, port_reg(p, PREG_ERR_COUNT + 20'(4 * ERR_RD_UNDERRUN)), 32'h0, data, err);
    if (err) begin
      underrun_unreadable = 1'b1;
      tb_report::fail($sformatf("ERR_COUNT[RD_UNDERRUN] of port %0d answers with o_pslverr", p));
      return;
    end
    if (int'(data) < sb.underrun_stomped[p] || int'(data) > sb.slow_injected[p]) begin
      tb_report::fail($sformatf(
                      "port %0d ERR_COUNT[RD_UNDERRUN] reads %0d, expected %0d to %0d: %0d sent past MAX_RX_IDLE, %0d of them stomped",
                      p,
                      data,
                      sb.underrun_stomped[p],
                      sb.slow_injected[p],
                      sb.slow_injected[p],
                      sb.underrun_stomped[p]
                      ));
    end
  endtask

  // Show a few packets of an input that never left, with their predictions
  function void print_pending(int src);
    int shown = 0;
    foreach (sb.pending[id]) begin
      tb_packet pkt = sb.pending[id];
      if (pkt.src != src || shown >= 6) continue;
      tb_report::note($sformatf(
                      "pending %s, taken at cycle %0d: %s",
                      pkt.describe(),
                      pkt.arrival_cycle,
                      model.predict(
                          pkt, pkt.arrival_cycle, cycle
                      ).describe()
                      ));
      shown++;
    end
  endfunction

  function void print_hosts();
    foreach (host[p]) begin
      tb_report::note($sformatf(
                      "host %0d: sent %0d, received %0d, out of sequence %0d, replays %0d",
                      p,
                      host[p].data_sent,
                      host[p].data_rcvd,
                      host[p].dup_dropped,
                      host[p].replays
                      ));
      tb_report::note($sformatf(
                      "host %0d: control beats %0d out, %0d in, widest gap %0d cycles",
                      p,
                      host[p].ctl_sent,
                      host[p].ctl_rcvd,
                      host[p].max_ctl_gap
                      ));
    end
  endfunction
endclass
