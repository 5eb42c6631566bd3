// Packet on a link
class tb_packet;
  int unsigned id;
  int          src;
  hdr_t        hdr;
  int          num_bytes;
  beat_data_t  beat          [];

  // Flow and order keys, set by the traffic source
  int unsigned flow_seq;
  int unsigned order_seq;

  // Life of the packet in the testbench
  longint      tx_cycle;
  longint      arrival_cycle;
  fault_e      fault;
  bit          stomped;
  int          rx_port;
  longint      rx_cycle;
  int          rx_bytes;
  longint      tail_cycle;

  // Idle cycles the host leaves before beat b of the first transmission
  int          idle_before   [int];

  function new();
    id = 0;
    src = -1;
    hdr = '0;
    num_bytes = 0;
    flow_seq = 0;
    order_seq = 0;
    tx_cycle = -1;
    arrival_cycle = -1;
    fault = FAULT_NONE;
    stomped = 1'b0;
    rx_port = -1;
    rx_cycle = -1;
    rx_bytes = 0;
    tail_cycle = -1;
  endfunction

  function int num_beats();
    return (num_bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function int credits();
    return (int'(hdr.len) * 4 + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function bit is_ctl();
    return hdr.kind == KIND_CTL;
  endfunction

  // Byte and word access, least significant byte first
  function byte unsigned get_byte(int k);
    return beat[k/BEAT_BYTES][8*(k%BEAT_BYTES)+:8];
  endfunction

  function void set_byte(int k, byte unsigned value);
    beat[k/BEAT_BYTES][8*(k%BEAT_BYTES)+:8] = value;
  endfunction

  function bit [31:0] get_word(int k);
    return {get_byte(k + 3), get_byte(k + 2), get_byte(k + 1), get_byte(k)};
  endfunction

  function void set_word(int k, bit [31:0] value);
    for (int i = 0; i < 4; i++) set_byte(k + i, value[8*i+:8]);
  endfunction

  // CRC over every byte before the last four
  function bit [31:0] calc_crc();
    int unsigned crc = 0;
    int covered = num_bytes - 4;
    for (int b = 0; b < beat.size(); b++) begin
      int n = covered - b * BEAT_BYTES;
      if (n > BEAT_BYTES) n = BEAT_BYTES;
      if (n < 0) n = 0;
      crc = iw_dpi_crc32(crc, beat[b], n);
    end
    return crc;
  endfunction

  function bit [31:0] stored_crc();
    return get_word(num_bytes - 4);
  endfunction

  // Write the header and the CRC
  function void seal(bit stomp = 1'b0);
    beat[0][HDR_W-1:0] = hdr;
    set_word(num_bytes - 4, calc_crc() ^ (stomp ? CRC_STOMP : 32'h0));
  endfunction

  // Build a data packet with a random payload
  // Bytes 8 to 11 carry the packet identifier and bytes 12 to 15 its flow
  // sequence, so the receiver can find the packet whatever the switch rewrote.
  static function tb_packet make_data(int unsigned id, int src, int vl, int sl, int dlid, int slid,
                                      int num_bytes, int unsigned flow_seq);
    tb_packet p = new();
    int nb;
    p.id = id;
    p.src = src;
    p.num_bytes = num_bytes;
    p.flow_seq = flow_seq;
    p.hdr.kind = KIND_DATA;
    p.hdr.vl = VL_W'(vl);
    p.hdr.sl = SL_W'(sl);
    p.hdr.len = LEN_W'(num_bytes / 4);
    p.hdr.lsn = '0;
    p.hdr.dlid = LID_W'(dlid);
    p.hdr.slid = LID_W'(slid);
    nb = p.num_beats();
    p.beat = new[nb];

    // Fill the payload, then clear bytes past the end
    for (int b = 0; b < nb; b++) begin
      for (int w = 0; w < BEAT_W / 32; w++) p.beat[b][32*w+:32] = $urandom;
    end
    for (int k = num_bytes; k < nb * BEAT_BYTES; k++) p.set_byte(k, 8'h00);
    p.set_word(8, id);
    p.set_word(12, flow_seq);
    p.seal();
    return p;
  endfunction

  // Build a link control beat
  static function tb_packet make_ctl(ctl_t body);
    tb_packet p = new();
    p.num_bytes = CTL_BYTES;
    p.hdr = '0;
    p.hdr.kind = KIND_CTL;
    p.hdr.len = LEN_W'(CTL_BYTES / 4);
    p.beat = new[1];
    p.beat[0] = '0;
    p.beat[0][CTL_OFFSET+:$bits(ctl_t)] = body;
    p.seal();
    return p;
  endfunction

  // Build a packet from received beats
  static function tb_packet from_beats(const ref tb_beat_t beats[$]);
    tb_packet p = new();
    p.beat = new[beats.size()];
    p.num_bytes = 0;
    foreach (beats[b]) begin
      p.beat[b] = beats[b].data;
      p.num_bytes += int'(beats[b].bytes);
    end
    p.hdr = p.beat[0][HDR_W-1:0];
    p.id = p.get_word(8);
    p.flow_seq = p.get_word(12);
    return p;
  endfunction

  function ctl_t get_ctl();
    return beat[0][CTL_OFFSET+:$bits(ctl_t)];
  endfunction

  // Beat b as it goes on the wire
  function tb_beat_t get_beat(int b);
    tb_beat_t t;
    int nb = num_beats();
    t.valid = 1'b1;
    t.start = (b == 0);
    t.last  = (b == nb - 1);
    t.bytes = BYTES_W'((b == nb - 1) ? num_bytes - b * BEAT_BYTES : BEAT_BYTES);
    t.data  = beat[b];
    return t;
  endfunction

  function tb_packet clone();
    tb_packet p = new();
    p.id = id;
    p.src = src;
    p.hdr = hdr;
    p.num_bytes = num_bytes;
    p.beat = new[beat.size()];
    foreach (beat[b]) p.beat[b] = beat[b];
    p.flow_seq = flow_seq;
    p.order_seq = order_seq;
    p.tx_cycle = tx_cycle;
    p.arrival_cycle = arrival_cycle;
    p.fault = fault;
    return p;
  endfunction

  function string describe();
    return $sformatf(
        "packet %0d (src %0d, dlid %0d, sl %0d, vl %0d, %0d bytes)",
        id,
        src,
        hdr.dlid,
        hdr.sl,
        hdr.vl,
        num_bytes
    );
  endfunction
endclass
