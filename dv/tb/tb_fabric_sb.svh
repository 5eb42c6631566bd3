// Scoreboard for packets that cross two switches
class tb_fabric_sb extends tb_scoreboard;
  tb_ref_model models[2];
  int          hosts_per_switch;

  // Where each outstanding packet is: switch, input port, VL it arrived on,
  // arrival cycle at that switch and its order there
  int          hop_switch [int unsigned];
  int          hop_port   [int unsigned];
  int          hop_vl     [int unsigned];
  longint      hop_arrival[int unsigned];
  int unsigned hop_seq    [int unsigned];

  // A first beat can reach the next switch before the link has seen the last one
  longint      early_arrival[int unsigned];

  // Packets that crossed a link, by switch of origin
  int          crossed    [2];
  int          adaptive_hops;

  function new(tb_ref_model model0, tb_ref_model model1, int num_ports, int hosts_per_switch);
    super.new(model0, num_ports);
    models[0] = model0;
    models[1] = model1;
    this.hosts_per_switch = hosts_per_switch;
    crossed = '{0, 0};
    adaptive_hops = 0;
  endfunction

  function int switch_of(int host);
    return host / hosts_per_switch;
  endfunction

  function int port_of(int host);
    return host % hosts_per_switch;
  endfunction

  // Give the packet its place in the order of its input, VL and block at a switch
  function void enter_switch(tb_packet pkt, int sw, int port, int vl);
    longint key = order_key(64 * sw + port, vl, models[sw].block_of(pkt.hdr.dlid), -1);
    if (!order_next.exists(key)) order_next[key] = 0;
    hop_switch[pkt.id] = sw;
    hop_port[pkt.id] = port;
    hop_vl[pkt.id] = vl;
    hop_arrival[pkt.id] = -1;
    if (early_arrival.exists(pkt.id)) begin
      hop_arrival[pkt.id] = early_arrival[pkt.id];
      early_arrival.delete(pkt.id);
    end
    hop_seq[pkt.id] = order_next[key]++;
  endfunction

  virtual function void note_injected(tb_packet pkt, longint cycle);
    if (pending.exists(pkt.id)) fail($sformatf("%s injected twice", pkt.describe()));
    pkt.tx_cycle = cycle;
    pending[pkt.id] = pkt;
    sign(pkt, cycle);
    enter_switch(pkt, switch_of(pkt.src), port_of(pkt.src), pkt.hdr.vl);
    pkt.order_seq = hop_seq[pkt.id];
    injected[pkt.src]++;
    injected_vl[pkt.src][vl_lane(pkt.hdr.vl)]++;
    total_injected++;
  endfunction

  virtual function void note_arrival(int unsigned id, longint cycle);
    if (!pending.exists(id) || hop_arrival[id] >= 0) return;
    hop_arrival[id] = cycle;
    if (pending[id].arrival_cycle < 0) pending[id].arrival_cycle = cycle;
  endfunction

  // First beat of a packet taken by switch sw from a link
  function void note_link_arrival(int unsigned id, int sw, longint cycle);
    if (!pending.exists(id)) return;
    if (hop_switch[id] == sw) hop_arrival[id] = cycle;
    else early_arrival[id] = cycle;
  endfunction

  // Check a packet leaving switch sw on port out, on a link or to a host
  function bit check_exit(int sw, int out, tb_packet rx, bit stomped, longint cycle);
    tb_packet pkt;
    tb_expect x;
    longint key;
    string where = $sformatf("switch %0d port %0d", sw, out);
    if (!pending.exists(rx.id)) begin
      fail($sformatf("%s sent packet %0d (dlid %0d), which is not outstanding", where, rx.id,
                     rx.hdr.dlid));
      return 1'b0;
    end
    pkt = pending[rx.id];
    if (hop_switch[rx.id] != sw) begin
      fail($sformatf("%s left %s, but it is at switch %0d", pkt.describe(), where,
                     hop_switch[rx.id]));
      return 1'b0;
    end
    x = models[sw].predict(pkt, hop_arrival[rx.id], cycle);
    if (!x.legal[out]) begin
      fail($sformatf("%s left %s; expected %s", pkt.describe(), where, x.describe()));
    end else if (int'(rx.hdr.vl) != x.out_vl[out]) begin
      fail($sformatf("%s left %s on vl %0d; expected vl %0d", pkt.describe(), where, rx.hdr.vl,
                     x.out_vl[out]));
    end
    if (stomped) fail($sformatf("%s left %s with a stomped CRC", pkt.describe(), where));
    else compare(pkt, rx, out);

    // Deterministic order per input, VL and block at this output of this switch
    key = order_key(64 * sw + hop_port[rx.id], hop_vl[rx.id], x.block, out);
    if (det_newest.exists(key) && det_newest[key] > hop_seq[rx.id]) begin
      fail($sformatf("%s (order %0d) left %s after deterministic packet order %0d of its input, vl and block",
                     pkt.describe(), hop_seq[rx.id], where, det_newest[key]));
    end
    if (!x.adaptive && (!det_newest.exists(key) || det_newest[key] < hop_seq[rx.id]))
      det_newest[key] = hop_seq[rx.id];
    if (x.adaptive) adaptive_hops++;
    return 1'b1;
  endfunction

  // A packet sent by switch sw on a link to port in of the other switch
  function void note_link(int sw, int out, int in, tb_packet rx, bit stomped, longint cycle);
    if (!check_exit(sw, out, rx, stomped, cycle)) return;
    enter_switch(pending[rx.id], 1 - sw, in, rx.hdr.vl);
    crossed[sw]++;
  endfunction

  // A packet delivered to a host
  virtual function void note_delivered(int port, tb_packet rx, bit stomped, longint cycle);
    tb_packet pkt;
    if (!check_exit(switch_of(port), port_of(port), rx, stomped, cycle)) return;
    pkt = pending[rx.id];
    pkt.rx_port = port;
    pkt.rx_cycle = cycle;
    pending.delete(pkt.id);
    hop_switch.delete(pkt.id);
    hop_port.delete(pkt.id);
    hop_vl.delete(pkt.id);
    hop_arrival.delete(pkt.id);
    hop_seq.delete(pkt.id);
    delivered[port]++;
    delivered_vl[port][vl_lane(rx.hdr.vl)]++;
    delivered_from_vl[pkt.src][vl_lane(pkt.hdr.vl)]++;
    bytes_out[port] += rx.num_bytes;
    total_delivered++;
  endfunction

  // Expected discards of each outstanding packet at the switch that holds it
  function void fabric_discards(longint now, ref int exact[2][MAX_PORTS][NUM_DISC],
                                ref int slack[2][MAX_PORTS][NUM_DISC], ref int vague[2][MAX_PORTS]);
    foreach (exact[s, p, r]) begin
      exact[s][p][r] = 0;
      slack[s][p][r] = 0;
    end
    foreach (vague[s, p]) vague[s][p] = 0;
    foreach (pending[id]) begin
      tb_packet pkt = pending[id];
      int sw = hop_switch[id];
      int port = hop_port[id];
      tb_expect x;
      int reason;
      if (hop_arrival[id] < 0) begin
        fail($sformatf("%s never reached port %0d of switch %0d", pkt.describe(), port, sw));
        continue;
      end
      x = models[sw].predict(pkt, hop_arrival[id], now);
      if (x.must_deliver()) begin
        fail($sformatf("%s lost at switch %0d; expected %s", pkt.describe(), sw, x.describe()));
        continue;
      end
      reason = x.sure_reason();
      if (reason > 0) begin
        exact[sw][port][reason]++;
      end else begin
        for (int r = 1; r < NUM_DISC; r++) if (x.disc[r]) slack[sw][port][r]++;
        vague[sw][port]++;
      end
    end
  endfunction
endclass
