// Traffic source base
typedef class tb_host;

class tb_traffic;
  static int unsigned next_id = 1;
  static int unsigned flow_next[longint];

  // Build a data packet with the next identifier and flow sequence
  static function tb_packet make(int src, int slid, int dlid, int sl, int vl, int num_bytes);
    longint flow = (longint'(src) << 32) | (longint'(dlid) << 8) | longint'(sl);
    if (!flow_next.exists(flow)) flow_next[flow] = 0;
    return tb_packet::make_data(next_id++, src, vl, sl, dlid, slid, num_bytes, flow_next[flow]++);
  endfunction

  // Called when a host could start a packet
  virtual function void refill(tb_host host, longint cycle);
  endfunction

  // Packets still to come
  virtual function int remaining();
    return 0;
  endfunction
endclass
