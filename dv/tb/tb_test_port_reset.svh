// Per-port reset in mid-traffic
class tb_test_port_reset extends tb_failure_test;
  localparam int PORT = 2;
  localparam int HOT_OUT = 5;
  localparam int RESET_CYCLES = 200;
  localparam bit [7:0] HIGH_LIMIT_MARK = 8'd7;

  localparam int BLACKOUT = 3000;
  localparam int ACK_SLACK = 32;
  localparam int LOOKUP_SETTLE = 8;
  localparam int FILL_PACKETS = 120;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // The host of p has just taken the first beats of a packet of 16 beats or more
  function bit long_packet_starting(int p);
    hdr_t h;
    if (env.host[p].rx_beats.size() == 0 || env.host[p].rx_beats.size() > 2) return 1'b0;
    h = env.host[p].rx_beats[0].data[HDR_W-1:0];
    return h.kind == KIND_DATA && len_beats(h.len) >= 16;
  endfunction

  // Fill the port's replay buffer with single-beat packets while its host's
  // control beats are lost, and with them every ACK
  // REPLAY_TIMEOUT is 4,096 cycles, so no replay starts within the blackout.
  task check_replay_room(int port);
    longint data_before;
    int data_beats;
    if (!env.retry_en) begin
      tb_report::note($sformatf("%s: replay room not checked, the build has no retry", name));
      return;
    end
    for (int p = 0; p < env.num_ports; p++) begin
      tb_random_traffic source;
      if (p == port) continue;
      source = small_source('{lid_of(port)}, '{0, 1, 2, 3, 4, 5, 6, 7});
      source.sizes.push_back(MIN_PKT_BYTES);
      source.budget = FILL_PACKETS;
      env.host[p].source = source;
    end
    // Count the data beats at the port's output
    // All beats less the control beats that the host took is off by one when a
    // control beat is on the link at either end of the blackout.
    data_before = env.chan[port].tx_data_beats;
    env.chan[port].drop_ctl_in = 1'b1;
    env.wait_cycles(BLACKOUT);
    data_beats = int'(env.chan[port].tx_data_beats - data_before);
    env.chan[port].drop_ctl_in = 1'b0;

    // Fewer than 512 packets are ever outstanding, so 511 single-beat packets fill it
    tb_report::note($sformatf(
                    "%s: port %0d sent %0d data beats without an ACK, replay buffer of %0d beats",
                    name,
                    port,
                    data_beats,
                    REPLAY_BEATS
                    ));
    if (data_beats != REPLAY_BEATS - 1) begin
      tb_report::fail($sformatf(
                      "port %0d sent %0d single-beat packets without an ACK after its reset, expected %0d",
                      port,
                      data_beats,
                      REPLAY_BEATS - 1
                      ));
    end
    env.drain();
  endtask

  virtual task run();
    bit as_input = (name != "port_reset_output");
    bit as_output = (name != "port_reset_input");
    tb_random_traffic sources[];
    int unsigned queued_ids[$];
    int restarts_before[MAX_PORTS];
    int base_reset;
    int rx_before = 0;
    int rx_after = 0;
    int left = 0;
    int value;
    int sent_before, took_before;
    bit [31:0] data;
    bit err;
    longint start_cycle;
    tb_report::cycle_limit = 300000;
    start(env.adaptive_en ? 2 : 0);

    // Mark a configuration register, which the port reset must keep
    env.apb.write(port_reg(PORT, PREG_HIGH_LIMIT), 32'(HIGH_LIMIT_MARK));

    // Every other port runs at full load; the reset port sends, receives or both
    sources = new[env.num_ports];
    foreach (sources[p]) begin
      int dlids[$];
      for (int q = 0; q < env.num_ports; q++) begin
        if (q == p) continue;
        if (q == PORT && !as_output) continue;
        dlids.push_back(lid_of(q) + (q % 4));
      end
      if (p == PORT && !as_output) dlids = '{lid_of(HOT_OUT), lid_of(HOT_OUT) + 1};
      if (p == PORT && !as_input) continue;
      sources[p] = small_source(dlids, '{0, 1, 2, 3, 4, 5, 6, 7}, as_output ? MAX_PKT_BYTES : 512);
      sources[p].small_pct = 50;
      env.host[p].source = sources[p];
    end
    env.wait_cycles(3000);

    // Let the port's host finish the packet on the wire, so the port takes no packet half way
    env.host[PORT].hold_tx = 1'b1;
    env.wait_cycles(MAX_PKT_BEATS + 8);
    for (int l = 0; l < NUM_LANES; l++) begin
      env.apb.read(port_reg(PORT, PREG_RX_PKTS + 20'(4 * l)), data);
      rx_before += int'(data);
    end
    read_disc(PORT, DISC_RESET, base_reset);

    // Time the reset into the first beats of a long packet leaving the port
    // The port that is both is reset at its fixed point instead, which finds
    // packets of the port committed to other outputs and not started.
    if (as_output && !as_input) begin
      for (int waited = 0; waited < 4000 && !long_packet_starting(PORT); waited++)
      env.wait_cycles(1);
    end

    // Hold the port in reset; its packets in the switch are discarded or finish
    foreach (env.sb.pending[id]) begin
      if (env.sb.pending[id].src == PORT && env.sb.pending[id].arrival_cycle >= 0) begin
        queued_ids.push_back(id);
        env.sb.may_lose[id] = 1'b1;
      end
    end
    sent_before = env.sb.delivered[PORT];
    took_before = env.sb.injected[PORT];
    for (int p = 0; p < env.num_ports; p++) restarts_before[p] = env.host[p].restarts;
    env.host[PORT].allow_cut = 1'b1;

    // Lookups 8 or more cycles after either write see the new state
    // A lookup may come up to 8 cycles after the first beat, so a packet that
    // arrives within 8 cycles of the write on either side may see either state.
    env.apb.write(REG_PORT_RESET, 32'(1 << PORT));
    env.model.note_link(PORT, 1'b0, env.apb.last_cycle + LOOKUP_SETTLE);
    env.model.note_either(PORT, env.apb.last_cycle - LOOKUP_SETTLE, env.apb.last_cycle);

    // The reset flushes the port's replay buffer, and each packet in it counts
    // as DISC_FLUSH even when its host had taken it
    if (env.retry_en) begin
      int unacked = env.chan[PORT].unacked_bound(env.apb.last_cycle, ACK_SLACK);
      env.flush_slack[PORT] += unacked;
      tb_report::note(
          $sformatf(
          "%s: port %0d may flush up to %0d packets from its replay buffer", name, PORT, unacked));
    end
    tb_report::note($sformatf(
                    "%s: port %0d reset at cycle %0d with %0d of its packets in the switch",
                    name,
                    PORT,
                    env.apb.last_cycle,
                    queued_ids.size()
                    ));
    env.wait_cycles(RESET_CYCLES);

    // Release it; a register access in the next cycle completes at once
    env.apb.write(REG_PORT_RESET, 32'h0);
    start_cycle = env.apb_vif.cycle;
    env.model.note_link(PORT, 1'b1, env.apb.last_cycle + LOOKUP_SETTLE);
    env.model.note_either(PORT, env.apb.last_cycle - LOOKUP_SETTLE, env.apb.last_cycle);
    env.apb.access(1'b0, port_reg(PORT, PREG_HIGH_LIMIT), 32'h0, data, err, 1'b1);
    if (err || data[7:0] != HIGH_LIMIT_MARK) begin
      tb_report::fail($sformatf(
                      "HIGH_LIMIT of port %0d reads %0d after its reset, error %0d, written %0d",
                      PORT,
                      data[7:0],
                      err,
                      HIGH_LIMIT_MARK
                      ));
    end
    if (env.apb.last_cycle - start_cycle > 2 + tb_apb_driver::MAX_WAIT_STATES) begin
      tb_report::fail($sformatf(
                      "access in the first cycle after the port reset took %0d cycles",
                      env.apb.last_cycle - start_cycle
                      ));
    end
    tb_report::note($sformatf(
                    "%s: APB access in the first cycle after the port reset ended in %0d cycles",
                    name,
                    env.apb.last_cycle - start_cycle
                    ));

    // The link comes back through the init handshake
    for (int waited = 0; waited < 20000 && env.host[PORT].restarts == 0; waited += 8)
      env.wait_cycles(8);
    if (env.host[PORT].restarts != 1)
      tb_report::fail($sformatf("host %0d restarted %0d times", PORT, env.host[PORT].restarts));
    for (int waited = 0; waited < 20000 && env.host[PORT].state != HOST_ACTIVE; waited += 8)
      env.wait_cycles(8);
    env.host[PORT].hold_tx   = 1'b0;
    env.host[PORT].allow_cut = 1'b0;
    tb_report::note($sformatf(
                    "%s: port %0d active again, %0d packets cut short at its output",
                    name,
                    PORT,
                    env.host[PORT].cut_packets
                    ));
    if (as_output && env.host[PORT].cut_packets == 0)
      tb_report::note(
          $sformatf(
          "%s: cover point missed: no packet was leaving port %0d at its reset", name, PORT));
    env.wait_cycles(3000);
    for (int p = 0; p < env.num_ports; p++) begin
      if (p != PORT && env.host[p].restarts != restarts_before[p])
        tb_report::fail($sformatf("the reset of port %0d restarted the link of port %0d", PORT, p));
    end
    if (as_output && env.sb.delivered[PORT] == sent_before)
      tb_report::fail("nothing sent to the port after its reset");
    if (as_input && env.sb.injected[PORT] == took_before)
      tb_report::fail("the port sent nothing after its reset");

    // Counters of the port survive its reset
    for (int l = 0; l < NUM_LANES; l++) begin
      env.apb.read(port_reg(PORT, PREG_RX_PKTS + 20'(4 * l)), data);
      rx_after += int'(data);
    end
    if (rx_after < rx_before)
      tb_report::fail(
          $sformatf(
          "RX_PKTS of port %0d fell from %0d to %0d over its reset", PORT, rx_before, rx_after));

    // Stop, drain, and count the port's lost packets as reset discards
    stop_sources();
    env.drain();
    foreach (queued_ids[i]) left += env.sb.pending.exists(queued_ids[i]);
    read_disc(PORT, DISC_RESET, value);
    tb_report::note($sformatf(
                    "%s: %0d of the port's %0d packets were lost, DISC_RESET counts %0d",
                    name,
                    left,
                    queued_ids.size(),
                    value - base_reset
                    ));
    if (value - base_reset != left) begin
      tb_report::fail($sformatf(
                      "port %0d DISC_RESET counts %0d for %0d packets lost to its reset",
                      PORT,
                      value - base_reset,
                      left
                      ));
      foreach (queued_ids[i]) begin
        if (env.sb.pending.exists(queued_ids[i])) begin
          tb_packet pkt = env.sb.pending[queued_ids[i]];
          tb_report::note($sformatf(
                          "%s: lost %s, taken at cycle %0d", name, pkt.describe(), pkt.arrival_cycle
                          ));
        end
      end
      print_discards();
    end
    check_replay_room(PORT);
    env.final_check();
    env.print_hosts();
  endtask
endclass
