// Link channel between two switch ports
class tb_link;
  int                index;
  virtual tb_port_if vif    [2];
  int                port   [2];
  tb_fabric_sb       sb;
  int                delay;
  bit                up;

  // Beats in flight from side d to the other side
  tb_beat_t          q      [2][$];
  longint            due    [2][$];

  // Packet being sent by side d, and what each side has sent
  tb_beat_t          cur    [2][$];
  longint            cur_cycle[2];
  longint            data_bytes[2];
  int                pkts_vl[2][NUM_LANES];

  function new(int index, virtual tb_port_if vif0, int port0, virtual tb_port_if vif1, int port1,
               tb_fabric_sb sb);
    this.index = index;
    vif[0] = vif0;
    vif[1] = vif1;
    port[0] = port0;
    port[1] = port1;
    this.sb = sb;
    delay = 4;
    up = 1'b0;
    foreach (data_bytes[d]) begin
      data_bytes[d] = 0;
      cur_cycle[d] = -1;
      for (int l = 0; l < NUM_LANES; l++) pkts_vl[d][l] = 0;
    end
  endfunction

  function void set_link(bit value);
    up = value;
    foreach (vif[d]) begin
      vif[d].link_up <= value;
      if (!value) begin
        q[d].delete();
        due[d].delete();
        cur[d].delete();
      end
    end
  endfunction

  // Take what each side sent at this edge and drive the other side's input
  function void step(longint cycle);
    for (int d = 0; d < 2; d++) begin
      if (vif[d].tx_valid === 1'b1 && vif[d].tx_ready === 1'b1 && up) begin
        tb_beat_t beat;
        beat.valid = 1'b1;
        beat.start = vif[d].tx_start;
        beat.last  = vif[d].tx_end;
        beat.bytes = vif[d].tx_bytes;
        beat.data  = vif[d].tx_data;
        q[d].push_back(beat);
        due[d].push_back(cycle + delay);
        collect(d, beat, cycle);
      end
      vif[d].tx_ready <= 1'b1;
    end
    for (int d = 0; d < 2; d++) begin
      tb_beat_t beat = '0;
      virtual tb_port_if rx = vif[1-d];
      if (q[d].size() != 0 && due[d][0] <= cycle) begin
        beat = q[d].pop_front();
        void'(due[d].pop_front());
        if (beat.start && beat.data[0] == KIND_DATA) sb.note_link_arrival(beat.data[95:64], 1 - d, cycle + 1);
      end
      rx.rx_valid <= beat.valid;
      rx.rx_start <= beat.start;
      rx.rx_end   <= beat.last;
      rx.rx_bytes <= beat.bytes;
      rx.rx_data  <= beat.data;
    end
  endfunction

  // Rebuild each packet a side sends and hand data packets to the scoreboard
  function void collect(int d, tb_beat_t beat, longint cycle);
    tb_packet pkt;
    bit [31:0] crc;
    if (beat.start) begin
      if (cur[d].size() != 0)
        tb_report::fail($sformatf("link %0d side %0d: start beat inside a packet", index, d));
      cur[d].delete();
      cur_cycle[d] = cycle;
    end else if (cur[d].size() == 0) begin
      tb_report::fail($sformatf("link %0d side %0d: beat outside a packet", index, d));
      return;
    end
    cur[d].push_back(beat);
    if (!beat.last) return;
    pkt = tb_packet::from_beats(cur[d]);
    cur[d].delete();
    if (pkt.is_ctl()) return;
    crc = pkt.calc_crc();
    if (pkt.stored_crc() != crc && pkt.stored_crc() != (crc ^ CRC_STOMP)) begin
      tb_report::fail($sformatf("link %0d side %0d: bad CRC on packet %0d", index, d, pkt.id));
      return;
    end
    data_bytes[d] += pkt.num_bytes;
    pkts_vl[d][vl_lane(pkt.hdr.vl)]++;
    sb.note_link(d, port[d], port[1-d], pkt, pkt.stored_crc() != crc, cur_cycle[d]);
  endfunction
endclass
