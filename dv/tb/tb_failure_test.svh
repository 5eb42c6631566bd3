// Base of the failover, reset and ECC tests
class tb_failure_test extends tb_test;
  int quiet_faults;
  bit underrun_unreadable;

  function new(string name, tb_env env);
    super.new(name, env);
    quiet_faults = 0;
    underrun_unreadable = 1'b0;
  endfunction

  // Read RD_UNDERRUN of a port, -1 when the register does not answer
  // The first refused read fails the test. Later ones return -1 at once, so
  // that the test's other checks still run and print their results.
  task read_underruns(int port, output int value);
    bit [31:0] data;
    bit err;
    value = -1;
    if (underrun_unreadable) return;
    env.apb.access(1'b0, port_reg(port, PREG_ERR_COUNT + 20'(4 * ERR_RD_UNDERRUN)), 32'h0, data, err);
    if (err) begin
      underrun_unreadable = 1'b1;
      tb_report::fail($sformatf("RD_UNDERRUN of port %0d answers with o_pslverr", port));
      return;
    end
    value = int'(data);
  endtask

  // Set the time base and the HOQ and lifetime limits, and tell the model
  task set_time_limits(int prescale, int hoq, int lifetime);
    env.apb.write(REG_TIME_PRESCALE, 32'(prescale));
    env.apb.write(REG_HOQ_LIMIT, 32'(hoq));
    env.apb.write(REG_LIFETIME, 32'(lifetime));
    env.model.hoq_cycles = longint'(hoq) * (prescale + 1);
    env.model.lifetime_cycles = longint'(lifetime) * (prescale + 1);
    tb_report::note($sformatf("%s: tick of %0d cycles, HOQ_LIMIT %0d ticks, LIFETIME %0d ticks", name,
                              prescale + 1, hoq, lifetime));
  endtask

  task read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * int'(reason))), data);
    value = int'(data);
  endtask

  // Sum of the given discard counters over the given inputs
  task read_disc_sum(int ports[$], disc_e reasons[$], output int total);
    total = 0;
    foreach (ports[i]) begin
      foreach (reasons[j]) begin
        int value;
        read_disc(ports[i], reasons[j], value);
        total += value;
      end
    end
  endtask

  // Point one table entry at a port
  task route(int index, int port);
    env.sm.write_entry(index, 1'b1, port);
  endtask

  // Random source of small packets to the given LIDs on the given SLs
  function tb_random_traffic small_source(int dlids[$], int sls[$], int max_bytes = 512);
    tb_random_traffic source = new();
    source.dlids = dlids;
    source.sls = sls;
    source.max_bytes = max_bytes;
    return source;
  endfunction

  // Check that port p offers nothing on its transmit side while its link is down
  task watch_tx_quiet(int p, longint until_cycle);
    while (env.cycle < until_cycle) begin
      @(posedge env.apb_vif.clk);
      if (!env.chan[p].up && env.chan[p].vif.tx_valid === 1'b1) begin
        if (quiet_faults++ < 3)
          tb_report::fail($sformatf("port %0d offers a beat while its link is down", p));
      end
    end
  endtask

  // Pending packets from the given input whose prediction now includes a reason
  function int pending_with(int src, disc_e reason, bit sure = 1'b0);
    int n = 0;
    foreach (env.sb.pending[id]) begin
      tb_packet pkt = env.sb.pending[id];
      tb_expect x;
      if (pkt.src != src || pkt.arrival_cycle < 0) continue;
      x = env.model.predict(pkt, pkt.arrival_cycle, env.cycle);
      if (sure ? (x.sure_reason() == int'(reason)) : x.disc[reason]) n++;
    end
    return n;
  endfunction

  // Pending packets from an input that can no longer be delivered
  function int pending_lost(int src);
    int n = 0;
    foreach (env.sb.pending[id]) begin
      tb_packet pkt = env.sb.pending[id];
      tb_expect x;
      if (pkt.src != src || pkt.arrival_cycle < 0) continue;
      x = env.model.predict(pkt, pkt.arrival_cycle, env.cycle);
      if (x.legal == '0) n++;
    end
    return n;
  endfunction

  // Pending packets from an input that may still be delivered or were flushed
  function int pending_live(int src);
    int n = 0;
    foreach (env.sb.pending[id]) begin
      tb_packet pkt = env.sb.pending[id];
      tb_expect x;
      if (pkt.src != src || pkt.arrival_cycle < 0) continue;
      x = env.model.predict(pkt, pkt.arrival_cycle, env.cycle);
      if (x.legal != '0) n++;
    end
    return n;
  endfunction

  // Print the discards of every port by reason
  task print_discards();
    for (int r = 1; r < NUM_DISC; r++) begin
      disc_e reason = disc_e'(r);
      int total = 0;
      string ports = "";
      for (int p = 0; p < env.num_ports; p++) begin
        int value;
        read_disc(p, reason, value);
        total += value;
        if (value != 0) ports = {ports, $sformatf(" %0d:%0d", p, value)};
      end
      if (total != 0) tb_report::note($sformatf("%s: %0d discards counted as %s, by port%s", name, total, reason.name(),
                                                ports));
    end
  endtask

  // Stop every source
  function void stop_sources();
    foreach (env.host[p]) begin
      tb_random_traffic source;
      if (env.host[p].source != null && $cast(source, env.host[p].source)) source.running = 1'b0;
    end
  endfunction

  // Read the head packet of the management receive queue and pop it
  task pop_local(output int count);
    bit [31:0] status, word;
    int num_bytes, in_port;
    tb_packet rx = new();
    env.apb.read(REG_MRX_STATUS, status);
    count = int'(status[3:0]);
    if (count == 0) return;
    num_bytes = int'(status[24:16]);
    in_port = int'(status[15:10]);
    if (num_bytes < MIN_PKT_BYTES || num_bytes > MGMT_MAX_BYTES || num_bytes % 4 != 0) begin
      tb_report::fail($sformatf("MRX_STATUS shows a head packet of %0d bytes", num_bytes));
      num_bytes = MIN_PKT_BYTES;
    end
    rx.num_bytes = num_bytes;
    rx.beat = new[(num_bytes + BEAT_BYTES - 1) / BEAT_BYTES];
    foreach (rx.beat[b]) rx.beat[b] = '0;
    for (int w = 0; w < num_bytes / 4; w++) begin
      env.apb.read(REG_MRX_DATA + 20'(4 * w), word);
      rx.set_word(4 * w, word);
    end
    rx.hdr = rx.beat[0][HDR_W-1:0];
    rx.id = rx.get_word(8);
    env.sb.note_local(rx, in_port);
    env.apb.write(REG_MRX_POP, 32'h0);
  endtask
endclass
