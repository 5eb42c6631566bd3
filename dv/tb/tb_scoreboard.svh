// Scoreboard for delivery, order and discards
class tb_scoreboard;
  tb_ref_model model;
  int          num_ports;
  int          errors;
  bit          retry;

  // Packets injected and not yet delivered, by identifier
  tb_packet    pending[int unsigned];
  bit          may_lose[int unsigned];

  // Order state: sequence per input, VL and block, and the newest
  // deterministic packet seen per input, VL, block and output
  int unsigned order_next[longint];
  int unsigned det_newest[longint];

  // Receive faults put on each input, by fault kind
  int          faults                      [MAX_PORTS] [  fault_e];
  int          stray_beats                 [MAX_PORTS];
  int          truncated                   [MAX_PORTS];
  int          orphan_max                  [MAX_PORTS];

  // Packets that a test lets an output count as DISC_FLUSH beyond the model's prediction
  int          aborted_max                 [MAX_PORTS];

  // Totals
  int          injected                    [MAX_PORTS];
  int          delivered                   [MAX_PORTS];
  int          delivered_vl                [MAX_PORTS] [NUM_LANES];
  int          delivered_from_vl           [MAX_PORTS] [NUM_LANES];
  int          injected_vl                 [MAX_PORTS] [NUM_LANES];
  int          stomped_rx                  [MAX_PORTS];

  // Stomped copies of each outstanding packet, and the pin cycle of the first one's first beat
  int          stomped_copies[int unsigned];
  longint      stomped_first[int unsigned];

  // Transmissions with more than MAX_RX_IDLE idle cycles inside them, replays
  // included, and the slow packets that left stomped, each an underrun
  int          slow_injected               [MAX_PORTS];
  int          underrun_stomped            [MAX_PORTS];
  bit          slow_ids[int unsigned];
  longint      bytes_out                   [MAX_PORTS];
  longint      bytes_vl                    [MAX_PORTS] [NUM_LANES];

  // Inputs of adaptive packets delivered with retry, whose stale stomped copy may
  // still leave after them on another candidate
  int          adaptive_done[int unsigned];
  int          late_stomped;

  // Management packets that software sent, by identifier, with their output
  tb_packet    mtx_pending[int unsigned];
  int          mtx_port[int unsigned];

  // ECC errors each port must count, single and double
  int          ecc_expect                  [MAX_PORTS] [        2];
  int          local_delivered;
  int          total_delivered;
  int          adaptive_delivered;
  int          adaptive_moved;

  // Adaptive packets that left ahead of an older packet of their input, VL
  // and block; counted only when a test sets track_passing
  bit          track_passing;
  int          adaptive_passed;
  int          total_injected;
  bit          quiet;

  // Hash of every first transmission, which shows whether two runs offered the same traffic
  int unsigned signature;
  int          signed_packets;

  function new(tb_ref_model model, int num_ports);
    this.model = model;
    this.num_ports = num_ports;
    errors = 0;
    retry = 1'b0;
    quiet = 1'b0;
    track_passing = 1'b0;
    signature = 32'h811C_9DC5;
    signed_packets = 0;
    clear_totals();
  endfunction

  function void clear_totals();
    foreach (injected[p]) begin
      injected[p] = 0;
      delivered[p] = 0;
      stomped_rx[p] = 0;
      slow_injected[p] = 0;
      underrun_stomped[p] = 0;
      bytes_out[p] = 0;
      stray_beats[p] = 0;
      truncated[p] = 0;
      orphan_max[p] = 0;
      aborted_max[p] = 0;
      ecc_expect[p][0] = 0;
      ecc_expect[p][1] = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        bytes_vl[p][l] = 0;
        delivered_vl[p][l] = 0;
        delivered_from_vl[p][l] = 0;
        injected_vl[p][l] = 0;
      end
    end
    foreach (faults[p]) faults[p].delete();
    total_delivered = 0;
    adaptive_delivered = 0;
    adaptive_moved = 0;
    adaptive_passed = 0;
    late_stomped = 0;
    total_injected = 0;
    local_delivered = 0;
  endfunction

  function void fail(string msg);
    errors++;
    tb_report::fail(msg);
  endfunction

  function longint order_key(int src, int vl, int block, int out);
    return (longint'(src) << 40) | (longint'(vl) << 32) | (longint'(block) << 8) | longint'(out + 1);
  endfunction

  // Fold a packet's source, header, size, first data word and cycle into the signature
  function void sign(tb_packet pkt, longint cycle);
    bit [31:0] words[$] = '{
        32'(pkt.src),
        pkt.hdr[31:0],
        pkt.hdr[63:32],
        32'(pkt.num_bytes),
        32'(cycle)
    };
    if (pkt.beat.size() != 0) words.push_back(pkt.beat[0][HDR_W+:32]);
    foreach (words[i]) signature = (signature ^ words[i]) * 32'h0100_0193;
    signed_packets++;
  endfunction

  // First transmission of a packet by its host
  virtual function void note_injected(tb_packet pkt, longint cycle);
    longint key = order_key(pkt.src, pkt.hdr.vl, model.block_of(pkt.hdr.dlid), -1);
    if (pending.exists(pkt.id)) fail($sformatf("%s injected twice", pkt.describe()));
    if (!order_next.exists(key)) order_next[key] = 0;
    pkt.order_seq = order_next[key]++;
    pkt.tx_cycle = cycle;
    pending[pkt.id] = pkt;
    sign(pkt, cycle);
    injected[pkt.src]++;
    if (lane_or_none(pkt.hdr.vl) < NUM_LANES) injected_vl[pkt.src][lane_or_none(pkt.hdr.vl)]++;
    total_injected++;
  endfunction

  // Last beat taken by the switch
  function void note_tail(int unsigned id, longint cycle);
    if (pending.exists(id) && pending[id].tail_cycle < 0) pending[id].tail_cycle = cycle;
  endfunction

  // First beat taken by the switch
  virtual function void note_arrival(int unsigned id, longint cycle);
    if (pending.exists(id) && pending[id].arrival_cycle < 0) pending[id].arrival_cycle = cycle;
  endfunction

  virtual function void note_fault(int port, fault_e kind);
    if (!faults[port].exists(kind)) faults[port][kind] = 0;
    faults[port][kind]++;
  endfunction

  // A transmission of a packet with more than MAX_RX_IDLE idle cycles inside it
  function void note_slow(int port, int unsigned id);
    slow_injected[port]++;
    slow_ids[id] = 1'b1;
  endfunction

  // Every packet in the switch may be lost from here on, as in a global reset
  function void allow_loss_all();
    foreach (pending[id]) may_lose[id] = 1'b1;
  endfunction

  // Packets of one input not yet taken by the switch may be lost
  function void allow_loss_from(int src);
    foreach (pending[id]) if (pending[id].src == src) may_lose[id] = 1'b1;
  endfunction

  // Check one packet delivered by the switch at an output
  virtual function void note_delivered(int port, tb_packet rx, bit stomped, longint cycle);
    tb_packet pkt;
    tb_expect x;
    longint   key;
    bit       lost_at_input;
    if (mtx_pending.exists(rx.id)) begin
      note_mtx(port, rx, stomped);
      return;
    end
    if (!pending.exists(rx.id) && retry && stomped && adaptive_done.exists(rx.id)) begin
      stomped_rx[adaptive_done[rx.id]]++;
      late_stomped++;
      return;
    end
    if (!pending.exists(rx.id)) begin
      fail($sformatf(
           "port %0d received packet %0d (dlid %0d, %0d bytes), which is not outstanding: duplicate or never sent",
           port,
           rx.id,
           rx.hdr.dlid,
           rx.num_bytes
           ));
      return;
    end
    pkt = pending[rx.id];
    x   = model.predict(pkt, pkt.arrival_cycle, cycle);
    if (stomped) begin
      if (!stomped_copies.exists(rx.id)) begin
        stomped_copies[rx.id] = 0;
        stomped_first[rx.id]  = cycle;
      end
      stomped_copies[rx.id]++;
    end

    // Output and VL
    if (!x.legal[port]) begin
      fail($sformatf(
           "%s, taken at cycle %0d, left on port %0d; expected %s",
           pkt.describe(),
           pkt.arrival_cycle,
           port,
           x.describe()
           ));
    end else if (int'(rx.hdr.vl) != x.out_vl[port]) begin
      fail($sformatf(
           "%s left port %0d on vl %0d; expected vl %0d",
           pkt.describe(),
           port,
           rx.hdr.vl,
           x.out_vl[port]
           ));
    end

    // A slow packet whose writer fell behind its reader leaves stomped, and
    // with retry it is not replayed, because its input took it whole
    if (stomped && pkt.fault == FAULT_NONE && slow_ids.exists(
            pkt.id
        ) && !may_lose.exists(
            pkt.id
        )) begin
      if (rx.num_bytes > pkt.num_bytes)
        fail($sformatf(
             "%s left stomped with %0d bytes, past its length", pkt.describe(), rx.num_bytes));
      underrun_stomped[pkt.src]++;
    end else begin
      // Content, or a stomp for a packet the channel damaged
      // With retry a damaged packet comes again intact, after any stomped copy
      // that was cut through before its verdict.
      // The same holds for a packet dropped out of sequence behind a bad one.
      // A packet that a test lets be lost gets no replay, so its stomped copy is final.
      if (retry && pkt.fault != FAULT_STOMP && stomped && !may_lose.exists(pkt.id)) begin
        stomped_rx[pkt.src]++;
        return;
      end
      if (retry && pkt.fault != FAULT_NONE && pkt.fault != FAULT_STOMP) begin
        compare(pkt, rx, port);
      end else if (pkt.fault != FAULT_NONE) begin
        if (!stomped)
          fail($sformatf("%s with fault %s left with a good CRC", pkt.describe(), pkt.fault.name()
               ));
        stomped_rx[pkt.src]++;
      end else if (stomped) begin
        if (!may_lose.exists(pkt.id)) fail($sformatf("%s left with a stomped CRC", pkt.describe()));
        stomped_rx[pkt.src]++;
      end else begin
        compare(pkt, rx, port);
      end
    end

    // Deterministic order per input, VL and destination block at this output
    key = order_key(pkt.src, pkt.hdr.vl, x.block, port);
    if (det_newest.exists(key) && det_newest[key] > pkt.order_seq) begin
      fail($sformatf(
           "%s (order %0d) left port %0d after deterministic packet order %0d of its input, vl and block",
           pkt.describe(),
           pkt.order_seq,
           port,
           det_newest[key]
           ));
    end
    if (!x.adaptive && (!det_newest.exists(key) || det_newest[key] < pkt.order_seq)) begin
      det_newest[key] = pkt.order_seq;
    end

    // Cover adaptive packets that left on another entry than the block's first
    if (x.adaptive) begin
      fwd_entry_t first = model.current_entry(int'(x.block));
      adaptive_delivered++;
      if (int'(first.port) != port) adaptive_moved++;
      if (track_passing && older_pending(pkt, x.block) != 0) adaptive_passed++;
    end

    pkt.rx_port  = port;
    pkt.rx_cycle = cycle;
    pkt.rx_bytes = rx.num_bytes;
    pkt.stomped  = stomped;
    if (retry && x.adaptive) adaptive_done[pkt.id] = pkt.src;
    lost_at_input = may_lose.exists(pkt.id);
    pending.delete(pkt.id);
    if (may_lose.exists(pkt.id)) may_lose.delete(pkt.id);
    delivered[port]++;
    delivered_vl[port][vl_lane(rx.hdr.vl)]++;

    // Count packets their input accepted
    // A stomped copy is left out when a cut or a reset at its input may have ended it bad
    // there, or when it carried a fault other than a stomp that retry accepts.
    if (!stomped || !(lost_at_input || (pkt.fault != FAULT_NONE && !(retry && pkt.fault == FAULT_STOMP))))
      delivered_from_vl[pkt.src][vl_lane(pkt.hdr.vl)]++;
    bytes_out[port] += rx.num_bytes;
    bytes_vl[port][vl_lane(rx.hdr.vl)] += rx.num_bytes;
    total_delivered++;
  endfunction

  // A management packet that software sent on a port
  function void note_mtx(int port, tb_packet rx, bit stomped);
    tb_packet pkt = mtx_pending[rx.id];
    if (port != mtx_port[rx.id])
      fail($sformatf(
           "management packet %0d left port %0d, sent to %0d", rx.id, port, mtx_port[rx.id]));
    if (stomped) fail($sformatf("management packet %0d left with a stomped CRC", rx.id));
    if (rx.hdr.vl != MGMT_VL)
      fail($sformatf("management packet %0d left on vl %0d", rx.id, rx.hdr.vl));
    compare(pkt, rx, port);
    mtx_pending.delete(rx.id);
    mtx_port.delete(rx.id);
    delivered_vl[port][MGMT_LANE]++;
  endfunction

  // A management packet taken from the management receive queue, as software read it
  function void note_local(tb_packet rx, int in_port);
    tb_packet pkt;
    tb_expect x;
    if (!pending.exists(rx.id)) begin
      fail($sformatf("management receive queue holds packet %0d, which is not outstanding", rx.id));
      return;
    end
    pkt = pending[rx.id];
    x   = model.predict(pkt, pkt.arrival_cycle, tb_report::cycle);
    if (!x.legal[model.num_ports])
      fail($sformatf(
           "%s reached the management receive queue; expected %s", pkt.describe(), x.describe()));
    if (in_port != pkt.src)
      fail($sformatf("%s shows input port %0d in MRX_STATUS", pkt.describe(), in_port));
    compare(pkt, rx, model.num_ports);
    pending.delete(pkt.id);
    if (may_lose.exists(pkt.id)) may_lose.delete(pkt.id);
    delivered_from_vl[pkt.src][MGMT_LANE]++;
    local_delivered++;
    total_delivered++;
  endfunction

  // Packets still outstanding that are older than pkt in its input, VL and block
  function int older_pending(tb_packet pkt, bit [LID_W-1:0] block);
    int n = 0;
    foreach (pending[id]) begin
      tb_packet q = pending[id];
      if (q.src == pkt.src && q.hdr.vl == pkt.hdr.vl && q.order_seq < pkt.order_seq &&
          model.block_of(
              q.hdr.dlid
          ) == block)
        n++;
    end
    return n;
  endfunction

  // Compare everything the switch must not change
  function void compare(tb_packet pkt, tb_packet rx, int port);
    hdr_t a = pkt.hdr;
    hdr_t b = rx.hdr;
    int   last;
    if (rx.num_bytes != pkt.num_bytes) begin
      fail($sformatf("%s arrived at port %0d with %0d bytes", pkt.describe(), port, rx.num_bytes));
      return;
    end
    if (a.kind != b.kind || a.sl != b.sl || a.len != b.len || a.dlid != b.dlid || a.slid != b.slid) begin
      fail($sformatf("%s arrived at port %0d with header %h, sent %h", pkt.describe(), port, b, a));
    end
    last = pkt.num_bytes - 5;
    for (int k = HDR_W / 8; k <= last; k++) begin
      if (rx.get_byte(k) != pkt.get_byte(k)) begin
        fail($sformatf(
             "%s arrived at port %0d with byte %0d = %02h, sent %02h",
             pkt.describe(),
             port,
             k,
             rx.get_byte(
                 k
             ),
             pkt.get_byte(
                 k
             )
             ));
        return;
      end
    end
  endfunction

  // Expected discard counts of every packet still outstanding
  // A packet with one sure port and reason adds to exact. One with several
  // reasons at one port adds to slack for each and to vague at that port once.
  // One that may be counted at one of several ports, at its input or as
  // DISC_FLUSH at an output, adds to slack and to spread at each of them and to
  // spread_total once. A packet that may be lost adds to slack for every reason
  // and to lossy.
  function void expected_discards(longint now, ref int exact[MAX_PORTS][NUM_DISC],
                                  ref int slack[MAX_PORTS][NUM_DISC], ref int vague[MAX_PORTS],
                                  ref int lossy[MAX_PORTS], ref int spread[MAX_PORTS],
                                  ref int spread_total);
    foreach (exact[p, r]) begin
      exact[p][r] = 0;
      slack[p][r] = 0;
    end
    foreach (vague[p]) begin
      vague[p]  = 0;
      lossy[p]  = 0;
      spread[p] = 0;
    end
    spread_total = 0;
    foreach (pending[id]) begin
      tb_packet pkt = pending[id];
      tb_expect x;
      int ports[$];
      disc_e reasons[$];
      int unique_ports[$];

      // A packet that may be lost is counted at its input, or at an output it was flushed at
      if (may_lose.exists(id)) begin
        for (int r = 1; r < NUM_DISC; r++) if (r != int'(DISC_FLUSH)) slack[pkt.src][r]++;
        lossy[pkt.src]++;
        if (pkt.arrival_cycle >= 0) begin
          x = model.predict(pkt, pkt.arrival_cycle, now);
          for (int q = 0; q < num_ports; q++) begin
            if (!x.flush_at[q]) continue;
            slack[q][DISC_FLUSH]++;
            lossy[q]++;
          end
        end
        continue;
      end
      if (pkt.arrival_cycle < 0) begin
        fail($sformatf("%s was sent but never reached the switch", pkt.describe()));
        continue;
      end
      if (retry && pkt.fault != FAULT_NONE && pkt.fault != FAULT_STOMP) begin
        fail($sformatf(
             "%s with fault %s never came again after its replay", pkt.describe(), pkt.fault.name()
             ));
        continue;
      end
      if (pkt.fault != FAULT_NONE) begin
        exact[pkt.src][DISC_BAD_PKT]++;
        continue;
      end
      x = model.predict(pkt, pkt.arrival_cycle, now);
      if (x.must_deliver()) begin
        fail($sformatf(
             "%s, taken at cycle %0d, lost; expected %s",
             pkt.describe(),
             pkt.arrival_cycle,
             x.describe()
             ));
        continue;
      end
      x.count_places(pkt.src, ports, reasons);
      if (ports.size() == 0) begin
        fail($sformatf(
             "%s, taken at cycle %0d, lost with no port to count it; expected %s",
             pkt.describe(),
             pkt.arrival_cycle,
             x.describe()
             ));
        continue;
      end
      if (ports.size() == 1) begin
        exact[ports[0]][reasons[0]]++;
        continue;
      end
      foreach (ports[i]) slack[ports[i]][reasons[i]]++;
      unique_ports = ports.unique();
      if (unique_ports.size() == 1) begin
        vague[unique_ports[0]]++;
      end else begin
        foreach (unique_ports[i]) spread[unique_ports[i]]++;
        spread_total++;
      end
    end
  endfunction
endclass
