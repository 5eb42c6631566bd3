// Receive link layer testbench
module tb_rx_link;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int CHECK_IDLE = 12;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_PACKETS = 4000;
  // A data packet that follows a control beat this closely outside ACTIVE is
  // judged at its verdict, which the link-pair testbench checks. Here the
  // state is driven directly, so the traffic leaves this gap.
  localparam int CTL_SETTLE_IDLE = VRD_LAT + 4;

  // Wire beat and test operations
  typedef struct {
    bit          start;
    bit          last;
    int          bytes;
    bit [1023:0] data;
  } wbeat_t;

  typedef enum {
    OP_BEAT,
    OP_IDLE,
    OP_DROP,
    OP_STATE,
    OP_RESTART,
    OP_PORT_RST,
    OP_CHECK
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    wbeat_t      beat;
    int          count;
    link_state_e state;
  } op_t;

  typedef enum {
    CLASS_CTL,
    CLASS_FWD,
    CLASS_DROP
  } model_class_e;

  // Expected buffer write beat
  typedef struct {
    bit          start;
    bit          last;
    int          bytes;
    bit [1023:0] data;
    int          lane;
    int          credits;
    int          idle;
  } wr_exp_t;

  // Event counts at a checkpoint
  typedef struct {
    int crc_err;
    int len_err;
    int runt;
    int giant;
    int framing;
    int stomp_rcvd;
    int ctl_bad;
    int bad_hdr;
    int rx_pkt[NUM_LANES];
    bit [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks;
  } counts_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_port_rst = 1'b0;
  logic i_link_up = 1'b0;
  logic i_rx_valid = 1'b0;
  logic i_rx_start = 1'b0;
  logic i_rx_end = 1'b0;
  logic [BYTES_W-1:0] i_rx_bytes = '0;
  logic [BEAT_W-1:0] i_rx_data = '0;
  cfg_t i_cfg = '0;
  link_state_e i_link_state = LINK_ACTIVE;
  logic i_link_restart = 1'b0;

  logic o_wr_valid;
  logic o_wr_start;
  logic o_wr_last;
  logic [BYTES_W-1:0] o_wr_bytes;
  logic [BEAT_W-1:0] o_wr_data;
  logic [LANE_W-1:0] o_wr_lane;
  logic [PKT_CREDITS_W-1:0] o_wr_credits;
  logic [RX_IDLE_W-1:0] o_wr_idle;
  logic o_hdr_valid;
  hdr_t o_hdr;
  logic o_vrd_valid;
  verdict_e o_vrd;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_blocks_rcvd;
  logic o_ctl_valid;
  ctl_t o_ctl;
  logic [LSN_W-1:0] o_ack_lsn;
  logic o_nak_req;
  logic [LSN_W-1:0] o_nak_lsn;
  rx_err_t o_rx_err;
  logic [NUM_DISC-1:0] o_disc_evt;
  logic o_rx_pkt;
  logic [LANE_W-1:0] o_rx_pkt_lane;

  iw_rx_link #(
      .RETRY_EN(1'b0)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (i_port_rst),
      .i_link_up        (i_link_up),
      .i_port           (PORT_W'(3)),
      .i_rx_valid       (i_rx_valid),
      .i_rx_start       (i_rx_start),
      .i_rx_end         (i_rx_end),
      .i_rx_bytes       (i_rx_bytes),
      .i_rx_data        (i_rx_data),
      .i_cfg            (i_cfg),
      .i_link_state     (i_link_state),
      .i_link_confirm   (1'b0),
      .i_link_active_nxt(i_link_state == LINK_ACTIVE),
      .i_link_restart   (i_link_restart),
      .o_wr_valid       (o_wr_valid),
      .o_wr_start       (o_wr_start),
      .o_wr_last        (o_wr_last),
      .o_wr_bytes       (o_wr_bytes),
      .o_wr_data        (o_wr_data),
      .o_wr_lane        (o_wr_lane),
      .o_wr_credits     (o_wr_credits),
      .o_wr_idle        (o_wr_idle),
      .i_wr_refused     (1'b0),
      .o_hdr_valid      (o_hdr_valid),
      .o_hdr            (o_hdr),
      .o_vrd_valid      (o_vrd_valid),
      .o_vrd            (o_vrd),
      .o_vrd_rewind     (),
      .o_blocks_rcvd    (o_blocks_rcvd),
      .o_ctl_valid      (o_ctl_valid),
      .o_ctl            (o_ctl),
      .o_ack_lsn        (o_ack_lsn),
      .o_nak_req        (o_nak_req),
      .o_nak_lsn        (o_nak_lsn),
      .o_rx_err         (o_rx_err),
      .o_disc_evt       (o_disc_evt),
      .o_rx_pkt         (o_rx_pkt),
      .o_rx_pkt_lane    (o_rx_pkt_lane)
  );

  always #5 i_clk = !i_clk;

  // Test state
  op_t          ops              [$];
  wr_exp_t      exp_wr           [$];
  verdict_e     exp_vrd          [$];
  ctl_t         exp_ctl          [$];
  counts_t      exp_checks       [$];
  int           last_cycles      [$];
  int           cycle = 0;
  int           errors = 0;
  counts_t      seen;

  // Reference model state
  counts_t      model;
  bit           model_open;
  wbeat_t       model_pkt        [$];
  link_state_e  model_state;
  model_class_e model_class;
  bit           model_first_held;
  int           model_first_idle;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Model helpers, written from the wire format
  function automatic int words_to_beats(int words);
    return (words * 4 + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int words_to_blocks(int words);
    return (words * 4 + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function automatic int lane_of(int vl);
    return (vl == 15) ? MGMT_LANE : vl;
  endfunction

  function automatic bit [63:0] make_hdr(bit kind, int vl, int sl, int len, int lsn, int dlid,
                                         int slid);
    bit [63:0] h;
    h[0]     = kind;
    h[4:1]   = 4'(vl);
    h[8:5]   = 4'(sl);
    h[19:9]  = 11'(len);
    h[31:20] = 12'(lsn);
    h[47:32] = 16'(dlid);
    h[63:48] = 16'(slid);
    return h;
  endfunction

  function automatic bit [1023:0] random_beat();
    bit [1023:0] d;
    for (int w = 0; w < 32; w++) begin
      d[w*32+:32] = $urandom();
    end
    return d;
  endfunction

  // CRC over a packet's bytes before its last 4
  function automatic int unsigned packet_crc(wbeat_t pkt[$]);
    int unsigned crc = 0;
    for (int i = 0; i < pkt.size(); i++) begin
      if (i < pkt.size() - 1) begin
        crc = iw_dpi_crc32(crc, pkt[i].data, 128);
      end else begin
        crc = iw_dpi_crc32(crc, pkt[i].data, pkt[i].bytes - 4);
      end
    end
    return crc;
  endfunction

  function automatic bit [31:0] tail_word(wbeat_t b);
    bit [31:0] v;
    for (int k = 0; k < 4; k++) begin
      v[8*k+:8] = b.data[8*(b.bytes-4+k)+:8];
    end
    return v;
  endfunction

  // Place a CRC in the last 4 bytes of the last beat
  function automatic void put_crc(ref wbeat_t pkt[$], input bit [31:0] crc);
    int n = pkt.size() - 1;
    for (int k = 0; k < 4; k++) begin
      pkt[n].data[8*(pkt[n].bytes-4+k)+:8] = crc[8*k+:8];
    end
  endfunction

  // Model: classify a packet at its first beat, as the header checks do
  function automatic void model_open_packet(wbeat_t b);
    bit [63:0] h = b.data[63:0];
    int vl = int'(h[4:1]);
    int len = int'(h[19:9]);
    model_pkt.delete();
    model_pkt.push_back(b);
    model_open = 1'b1;
    model_first_held = !b.last;
    model_first_idle = 0;
    if (h[0]) begin
      model_class = CLASS_CTL;
    end else if ((vl < 8 || vl == 15) && len >= 16 && len <= 1040 && (vl != 15 || len <= 64)
                 && model_state == LINK_ACTIVE) begin
      model_class = CLASS_FWD;
      if (vl < 8) model.blocks[vl] = model.blocks[vl] + CREDIT_W'(words_to_blocks(len));
    end else begin
      model_class = CLASS_DROP;
      model.bad_hdr++;
    end
  endfunction

  // Model: close a packet, ended by its end beat or cut short
  function automatic void model_close(bit ended);
    bit [63:0] h;
    int n, vl, len, lb, fwd, total, end_bytes;
    bit legal_end, inner_bad, giant_cut;
    bit [31:0] calc, rcv;
    ctl_t body;
    verdict_e v;

    model_open = 1'b0;
    n = model_pkt.size();
    h = model_pkt[0].data[63:0];
    vl = int'(h[4:1]);
    len = int'(h[19:9]);

    // Control beats
    if (model_class == CLASS_CTL) begin
      if (ended && n == 1 && model_pkt[0].bytes == 64 && h[63:1] == 63'(16 << 8) && packet_crc(
              model_pkt
          ) == tail_word(
              model_pkt[0]
          )) begin
        body = ctl_t'(model_pkt[0].data[307:64]);
        // A beat with neither INIT nor INIT_ACK is ignored and counted
        if (!body.flags.init && !body.flags.init_ack) begin
          model.ctl_bad++;
          return;
        end
        exp_ctl.push_back(body);
        // Only an active port resynchronizes, and only from an active partner
        if (body.flags.resync_vld && !body.flags.init && model_state == LINK_ACTIVE) begin
          model.blocks = body.sent;
        end
      end else begin
        model.ctl_bad++;
      end
      return;
    end
    if (model_class == CLASS_DROP) return;
    model.rx_pkt[lane_of(vl)]++;

    // Beats written
    lb = words_to_beats(len);
    giant_cut = n > lb;
    fwd = giant_cut ? lb : n;
    end_bytes = model_pkt[n-1].bytes;
    legal_end = ended && end_bytes >= 4 && end_bytes <= 128 && end_bytes % 4 == 0;
    for (int i = 0; i < fwd; i++) begin
      wr_exp_t w;
      w.start = (i == 0);
      w.last = (i == fwd - 1);
      w.bytes = (w.last && !giant_cut && legal_end) ? end_bytes : 128;
      w.data = model_pkt[i].data;
      w.lane = lane_of(vl);
      w.credits = words_to_blocks(len);
      w.idle = (model_first_idle > MAX_RX_IDLE) ? MAX_RX_IDLE + 1 : model_first_idle;
      exp_wr.push_back(w);
    end

    // Verdict
    inner_bad = 1'b0;
    for (int i = 0; i < n - 1; i++) begin
      if (model_pkt[i].bytes != 128) inner_bad = 1'b1;
    end
    total = (n - 1) * 128 + end_bytes;
    calc  = '0;
    rcv   = '1;
    if (legal_end) begin
      calc = packet_crc(model_pkt);
      rcv  = tail_word(model_pkt[n-1]);
    end
    if (giant_cut) begin
      // Counted as a whole once its last beat is in, framing first
      v = VRD_BAD;
      if (!ended || inner_bad || !legal_end) model.framing++;
      else if (total > MAX_PKT_BYTES) model.giant++;
      else model.len_err++;
    end else if (!ended) begin
      v = VRD_BAD;
      model.framing++;
    end else if (legal_end && rcv == (calc ^ CRC_STOMP)) begin
      v = VRD_STOMP;
      model.stomp_rcvd++;
    end else if (inner_bad || !legal_end) begin
      v = VRD_BAD;
      model.framing++;
    end else if (total > MAX_PKT_BYTES) begin
      v = VRD_BAD;
      model.giant++;
    end else if (total < MIN_PKT_BYTES) begin
      v = VRD_BAD;
      model.runt++;
    end else if (total != len * 4) begin
      v = VRD_BAD;
      model.len_err++;
    end else if (rcv != calc) begin
      v = VRD_BAD;
      model.crc_err++;
    end else begin
      v = VRD_GOOD;
    end
    exp_vrd.push_back(v);
  endfunction

  // Model: one wire beat with the link up
  function automatic void model_beat(wbeat_t b);
    model_first_held = 1'b0;
    if (b.start) begin
      if (model_open) model_close(1'b0);
      model_open_packet(b);
    end else if (!model_open) begin
      model.framing++;
      return;
    end else begin
      model_pkt.push_back(b);
    end
    if (b.last) model_close(1'b1);
  endfunction

  // Operation builders, each applied to the model in wire order
  function automatic void add_beat(wbeat_t b);
    op_t op;
    op.kind = OP_BEAT;
    op.beat = b;
    ops.push_back(op);
    model_beat(b);
  endfunction

  function automatic void add_idle(int n);
    op_t op;
    if (n <= 0) return;
    op.kind  = OP_IDLE;
    op.count = n;
    ops.push_back(op);
    if (model_first_held) model_first_idle += n;
  endfunction

  function automatic void add_drop(int n);
    op_t op;
    op.kind  = OP_DROP;
    op.count = n;
    ops.push_back(op);
    model_first_held = 1'b0;
    if (model_open) model_close(1'b0);
  endfunction

  // Link state and restarts change only with the wire_len quiet, as the
  // transmit link changes them
  function automatic void add_state(link_state_e s, bit restart, int gap = 0);
    op_t op;
    if (model_open) add_drop(1);
    // A restart cancels the counts still in flight, so it may follow a packet
    // closely; a plain state change waits for the resynchronizations.
    if (gap == 0) gap = restart ? $urandom_range(1, 2) : VRD_LAT + 2;
    add_idle(gap);
    op.kind  = restart ? OP_RESTART : OP_STATE;
    op.state = s;
    ops.push_back(op);
    model_state = s;
    if (restart) model.blocks = '0;
    if (s != LINK_ACTIVE) add_idle(CTL_SETTLE_IDLE);
  endfunction

  function automatic void add_port_reset(int n);
    op_t op;
    if (model_open) add_drop(1);
    add_idle(CHECK_IDLE);
    op.kind  = OP_PORT_RST;
    op.count = n;
    ops.push_back(op);
    model.blocks = '0;
  endfunction

  // A start beat waits in the DUT for the beat after it, so a checkpoint
  // first closes an open packet
  function automatic void add_check();
    op_t op;
    if (model_open) add_drop(1);
    op.kind  = OP_CHECK;
    op.count = exp_checks.size();
    ops.push_back(op);
    exp_checks.push_back(model);
  endfunction

  function automatic int inner_idle();
    return ($urandom_range(0, 9) == 0) ? $urandom_range(1, 4) : 0;
  endfunction

  // Build the beats of a data packet of a given wire_len length
  function automatic void build_data(ref wbeat_t pkt[$], input int wire_bytes,
                                     input bit [63:0] hdr);
    int n = (wire_bytes + 127) / 128;
    pkt.delete();
    for (int i = 0; i < n; i++) begin
      wbeat_t b;
      b.start = (i == 0);
      b.last  = (i == n - 1);
      b.bytes = (i == n - 1) ? wire_bytes - 128 * (n - 1) : 128;
      b.data  = random_beat();
      pkt.push_back(b);
    end
    pkt[0].data[63:0] = hdr;
  endfunction

  // Send beats 0 to upto-1 with random idles
  function automatic void send_beats(wbeat_t pkt[$], int upto);
    for (int i = 0; i < upto; i++) begin
      if (i > 0) add_idle(inner_idle());
      add_beat(pkt[i]);
    end
  endfunction

  function automatic int random_vl();
    return ($urandom_range(0, 7) == 0) ? 15 : $urandom_range(0, 7);
  endfunction

  // A good data packet of LEN words
  function automatic void send_good(int len, int vl);
    wbeat_t pkt[$];
    build_data(pkt, len * 4, make_hdr(
               1'b0, vl, $urandom_range(0, 15), len, 0, $urandom(), $urandom()));
    put_crc(pkt, packet_crc(pkt));
    send_beats(pkt, pkt.size());
  endfunction

  // A good data packet of at least two beats with a stretch of idle cycles after its first
  function automatic void send_gapped(int len, int vl, int gap);
    wbeat_t pkt[$];
    build_data(pkt, len * 4, make_hdr(
               1'b0, vl, $urandom_range(0, 15), len, 0, $urandom(), $urandom()));
    put_crc(pkt, packet_crc(pkt));
    add_beat(pkt[0]);
    add_idle(gap);
    for (int i = 1; i < pkt.size(); i++) begin
      if (i > 1) add_idle(inner_idle());
      add_beat(pkt[i]);
    end
  endfunction

  // A packet of wire_bytes with a good CRC and a LEN of len_bytes
  function automatic void send_past_len(int wire_bytes, int len_bytes);
    wbeat_t pkt[$];
    build_data(pkt, wire_bytes, make_hdr(
               1'b0, $urandom_range(0, 7), 0, len_bytes / 4, 0, $urandom(), $urandom()));
    put_crc(pkt, packet_crc(pkt));
    send_beats(pkt, pkt.size());
  endfunction

  // Control beat, good or spoiled in one of several ways
  function automatic void send_ctl(int flaw);
    wbeat_t pkt[$];
    wbeat_t b;
    ctl_t body;
    bit [1023:0] d;
    bit [255:0] r;
    int bit_pos;
    d = '0;
    for (int k = 0; k < 8; k++) r[k*32+:32] = $urandom();
    body = ctl_t'(r[$bits(ctl_t)-1:0]);
    d[63:0] = make_hdr(1'b1, 0, 0, 16, 0, 0, 0);
    d[307:64] = body;
    b.start = 1'b1;
    b.last = 1'b1;
    b.bytes = 64;
    b.data = d;
    pkt.push_back(b);
    put_crc(pkt, packet_crc(pkt));
    bit_pos = (flaw == 1) ? $urandom_range(0, 479) : $urandom_range(0, 63);
    case (flaw)
      1, 2: pkt[0].data[bit_pos] = !pkt[0].data[bit_pos];
      3: begin
        pkt[0].bytes = 68;
        put_crc(pkt, packet_crc(pkt));
      end
      4: begin
        wbeat_t extra;
        pkt[0].last  = 1'b0;
        pkt[0].bytes = 128;
        extra.start  = 1'b0;
        extra.last   = 1'b1;
        extra.bytes  = 64;
        extra.data   = random_beat();
        pkt.push_back(extra);
      end
      default: ;
    endcase
    send_beats(pkt, pkt.size());
    if (model_state != LINK_ACTIVE) add_idle(CTL_SETTLE_IDLE);
  endfunction

  // One random packet or event of the error mix
  function automatic void send_random();
    wbeat_t pkt[$];
    int kind, len, vl, wire_len, n, cut, beat_pos, bit_pos;
    bit [63:0] h;
    kind = $urandom_range(0, 99);
    vl = random_vl();
    len = (vl == 15) ? $urandom_range(16, 64) : $urandom_range(16, 1040);
    h = make_hdr(1'b0, vl, $urandom_range(0, 15), len, 0, $urandom(), $urandom());
    if (kind < 30) begin
      send_good(len, vl);
    end else if (kind < 36) begin
      // CRC error
      build_data(pkt, len * 4, h);
      put_crc(pkt, packet_crc(pkt));
      n = pkt.size();
      if ($urandom_range(0, 1) == 1) begin
        beat_pos = $urandom_range(0, n - 1);
        bit_pos  = $urandom_range(64, 1023);
      end else begin
        beat_pos = n - 1;
        bit_pos  = 8 * (pkt[n-1].bytes - 4) + $urandom_range(0, 31);
      end
      pkt[beat_pos].data[bit_pos] = !pkt[beat_pos].data[bit_pos];
      send_beats(pkt, n);
    end else if (kind < 42) begin
      // Length error, good CRC over what is sent
      wire_len = 4 * $urandom_range(16, 1040);
      if (wire_len == len * 4) wire_len = (len > 16) ? wire_len - 4 : wire_len + 4;
      build_data(pkt, wire_len, h);
      put_crc(pkt, packet_crc(pkt));
      send_beats(pkt, pkt.size());
    end else if (kind < 46) begin
      // Runt
      build_data(pkt, 4 * $urandom_range(1, 15), h);
      put_crc(pkt, packet_crc(pkt));
      send_beats(pkt, 1);
    end else if (kind < 51) begin
      // Giant, past LEN's beats or past 4,160 bytes
      if ($urandom_range(0, 1) == 1) begin
        h[19:9]  = 11'd1040;
        wire_len = 4 * $urandom_range(1041, 1056);
      end else begin
        len = $urandom_range(16, 700);
        h[19:9] = 11'(len);
        wire_len = 4 * $urandom_range(len + 32, 1400);
      end
      build_data(pkt, wire_len, h);
      put_crc(pkt, packet_crc(pkt));
      send_beats(pkt, pkt.size());
    end else if (kind < 57) begin
      // Stomped, sometimes cut short by the sender
      wire_len = len * 4;
      if ($urandom_range(0, 2) == 0) wire_len = 4 * $urandom_range(1, len);
      build_data(pkt, wire_len, h);
      put_crc(pkt, packet_crc(pkt) ^ CRC_STOMP);
      send_beats(pkt, pkt.size());
    end else if (kind < 61) begin
      // Byte count framing errors
      build_data(pkt, len * 4, h);
      n = pkt.size();
      case ($urandom_range(
          0, 2
      ))
        0: if (n > 1) pkt[$urandom_range(0, n-2)].bytes = $urandom_range(0, 127);
        1: pkt[n-1].bytes = 4 * $urandom_range(0, 31) + $urandom_range(1, 3);
        default: pkt[n-1].bytes = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(129, 255);
      endcase
      if (pkt[n-1].bytes >= 4 && pkt[n-1].bytes <= 128) put_crc(pkt, packet_crc(pkt));
      send_beats(pkt, n);
    end else if (kind < 65) begin
      // Cut by a new start
      build_data(pkt, len * 4, h);
      n = pkt.size();
      cut = (n > 1) ? $urandom_range(1, n - 1) : 1;
      pkt[cut-1].last = 1'b0;
      pkt[cut-1].bytes = 128;
      send_beats(pkt, cut);
      add_idle(inner_idle());
    end else if (kind < 68) begin
      // Stray beats
      for (int i = 0; i < $urandom_range(1, 3); i++) begin
        wbeat_t b;
        b.start = 1'b0;
        b.last  = 1'($urandom_range(0, 1));
        b.bytes = 128;
        b.data  = random_beat();
        add_beat(b);
      end
    end else if (kind < 73) begin
      // Link drop, maybe mid-packet, then the rest as strays
      build_data(pkt, len * 4, h);
      put_crc(pkt, packet_crc(pkt));
      n   = pkt.size();
      cut = $urandom_range(0, n);
      send_beats(pkt, cut);
      add_drop($urandom_range(1, 6));
      if (cut < n && $urandom_range(0, 1) == 1) begin
        for (int i = cut; i < n; i++) add_beat(pkt[i]);
      end
    end else if (kind < 78) begin
      // Bad header
      case ($urandom_range(
          0, 3
      ))
        0: h[4:1] = 4'($urandom_range(8, 14));
        1: h[19:9] = 11'($urandom_range(0, 15));
        2: h[19:9] = 11'($urandom_range(1041, 2047));
        default: begin
          h[4:1]  = 4'd15;
          h[19:9] = 11'($urandom_range(65, 1040));
        end
      endcase
      build_data(pkt, 4 * $urandom_range(16, 1040), h);
      put_crc(pkt, packet_crc(pkt));
      send_beats(pkt, pkt.size());
    end else if (kind < 90) begin
      send_ctl(0);
    end else if (kind < 96) begin
      send_ctl($urandom_range(1, 4));
    end else begin
      // Link state changes, a restart or a port reset
      case ($urandom_range(
          0, 4
      ))
        0: add_state(LINK_INIT, 1'b1);
        1: add_state(LINK_INIT, 1'b0);
        2: add_port_reset($urandom_range(1, 5));
        default: add_state(LINK_ACTIVE, 1'b0);
      endcase
    end
    add_idle(($urandom_range(0, 3) == 0) ? $urandom_range(1, 5) : 0);
  endfunction

  // Driver
  task automatic drive_idle();
    @(negedge i_clk);
    i_rx_valid     = 1'b0;
    i_link_restart = 1'b0;
  endtask

  task automatic run_ops();
    int k = 0;
    foreach (ops[i]) begin
      op_t op = ops[i];
      case (op.kind)
        OP_BEAT: begin
          @(negedge i_clk);
          i_link_restart = 1'b0;
          i_rx_valid = 1'b1;
          i_rx_start = op.beat.start;
          i_rx_end = op.beat.last;
          i_rx_bytes = BYTES_W'(op.beat.bytes);
          i_rx_data = op.beat.data;
        end
        OP_IDLE: repeat (op.count) drive_idle();
        OP_DROP: begin
          for (int c = 0; c < op.count; c++) begin
            @(negedge i_clk);
            i_link_up  = 1'b0;
            // Beats while the link is down must be ignored
            i_rx_valid = 1'($urandom_range(0, 1));
            i_rx_start = 1'($urandom_range(0, 1));
            i_rx_end   = 1'($urandom_range(0, 1));
            i_rx_bytes = 128;
            i_rx_data  = random_beat();
          end
          @(negedge i_clk);
          i_link_up  = 1'b1;
          i_rx_valid = 1'b0;
        end
        OP_STATE: begin
          @(negedge i_clk);
          i_rx_valid   = 1'b0;
          i_link_state = op.state;
        end
        OP_RESTART: begin
          @(negedge i_clk);
          i_rx_valid     = 1'b0;
          i_link_state   = op.state;
          i_link_restart = 1'b1;
        end
        OP_PORT_RST: begin
          for (int c = 0; c < op.count; c++) begin
            @(negedge i_clk);
            i_rx_valid = 1'b0;
            i_port_rst = 1'b1;
          end
          @(negedge i_clk);
          i_port_rst = 1'b0;
        end
        OP_CHECK: begin
          repeat (CHECK_IDLE) drive_idle();
          compare_counts(exp_checks[op.count], op.count);
          k++;
          if (k % 20 == 0) begin
            $display("[%0d] checkpoint %0d of %0d, %0d errors", cycle, k, exp_checks.size(),
                     errors);
          end
        end
        default: ;
      endcase
    end
    drive_idle();
  endtask

  function automatic void clear_counts(ref counts_t c);
    c.crc_err = 0;
    c.len_err = 0;
    c.runt = 0;
    c.giant = 0;
    c.framing = 0;
    c.stomp_rcvd = 0;
    c.ctl_bad = 0;
    c.bad_hdr = 0;
    foreach (c.rx_pkt[l]) c.rx_pkt[l] = 0;
    c.blocks = '0;
  endfunction

  function automatic void compare_counts(counts_t e, int idx);
    string where = $sformatf("checkpoint %0d", idx);
    if (seen.crc_err != e.crc_err)
      fail($sformatf("%s: crc_err %0d, expected %0d", where, seen.crc_err, e.crc_err));
    if (seen.len_err != e.len_err)
      fail($sformatf("%s: len_err %0d, expected %0d", where, seen.len_err, e.len_err));
    if (seen.runt != e.runt)
      fail($sformatf("%s: runt %0d, expected %0d", where, seen.runt, e.runt));
    if (seen.giant != e.giant)
      fail($sformatf("%s: giant %0d, expected %0d", where, seen.giant, e.giant));
    if (seen.framing != e.framing)
      fail($sformatf("%s: framing %0d, expected %0d", where, seen.framing, e.framing));
    if (seen.stomp_rcvd != e.stomp_rcvd)
      fail($sformatf("%s: stomp_rcvd %0d, expected %0d", where, seen.stomp_rcvd, e.stomp_rcvd));
    if (seen.ctl_bad != e.ctl_bad)
      fail($sformatf("%s: ctl_bad %0d, expected %0d", where, seen.ctl_bad, e.ctl_bad));
    if (seen.bad_hdr != e.bad_hdr)
      fail($sformatf("%s: DISC_BAD_HDR %0d, expected %0d", where, seen.bad_hdr, e.bad_hdr));
    for (int l = 0; l < NUM_LANES; l++) begin
      if (seen.rx_pkt[l] != e.rx_pkt[l])
        fail($sformatf(
             "%s: rx_pkt lane %0d %0d, expected %0d", where, l, seen.rx_pkt[l], e.rx_pkt[l]));
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (o_blocks_rcvd[v] != e.blocks[v])
        fail($sformatf(
             "%s: blocks VL %0d %0d, expected %0d", where, v, o_blocks_rcvd[v], e.blocks[v]));
    end
  endfunction

  // Monitor
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && !i_port_rst) begin
      if (o_wr_valid) begin
        if (exp_wr.size() == 0) begin
          fail($sformatf("[%0d] unexpected o_wr beat", cycle));
        end else begin
          automatic wr_exp_t e = exp_wr.pop_front();
          if (o_wr_start != e.start || o_wr_last != e.last || int'(o_wr_bytes) != e.bytes
              || o_wr_data != e.data || int'(o_wr_lane) != e.lane) begin
            fail($sformatf(
                 "[%0d] o_wr beat: start %0b last %0b bytes %0d lane %0d, expected %0b %0b %0d %0d%s",
                 cycle,
                 o_wr_start,
                 o_wr_last,
                 o_wr_bytes,
                 o_wr_lane,
                 e.start,
                 e.last,
                 e.bytes,
                 e.lane,
                 (o_wr_data != e.data) ? ", data differs" : ""
                 ));
          end
          if (o_wr_start && (int'(o_wr_credits) != e.credits || !o_hdr_valid
                             || o_hdr != hdr_t'(e.data[63:0]))) begin
            fail($sformatf(
                 "[%0d] start beat credits %0d (expected %0d) or header wrong",
                 cycle,
                 o_wr_credits,
                 e.credits
                 ));
          end
          if (o_wr_start && int'(o_wr_idle) != e.idle) begin
            fail($sformatf(
                 "[%0d] start beat with %0d idle cycles in the link, expected %0d",
                 cycle,
                 o_wr_idle,
                 e.idle
                 ));
          end
          if (o_wr_last) last_cycles.push_back(cycle);
        end
      end
      if (o_hdr_valid != (o_wr_valid && o_wr_start)) begin
        fail($sformatf("[%0d] o_hdr_valid not with o_wr_start", cycle));
      end
      if (o_vrd_valid) begin
        if (exp_vrd.size() == 0 || last_cycles.size() == 0) begin
          fail($sformatf("[%0d] unexpected verdict", cycle));
        end else begin
          automatic verdict_e e = exp_vrd.pop_front();
          automatic int lc = last_cycles.pop_front();
          if (o_vrd != e)
            fail($sformatf("[%0d] verdict %s, expected %s", cycle, o_vrd.name(), e.name()));
          if (cycle - lc != VRD_LAT)
            fail($sformatf("[%0d] verdict %0d cycles after o_wr_last", cycle, cycle - lc));
        end
      end
      if (o_ctl_valid) begin
        if (exp_ctl.size() == 0) begin
          fail($sformatf("[%0d] unexpected o_ctl", cycle));
        end else begin
          automatic ctl_t e = exp_ctl.pop_front();
          if (o_ctl != e) fail($sformatf("[%0d] o_ctl differs", cycle));
        end
      end
      if (o_nak_req) fail($sformatf("[%0d] NAK without retry", cycle));
      seen.crc_err += int'(o_rx_err.crc_err);
      seen.len_err += int'(o_rx_err.len_err);
      seen.runt += int'(o_rx_err.runt);
      seen.giant += int'(o_rx_err.giant);
      seen.framing += int'(o_rx_err.framing);
      seen.stomp_rcvd += int'(o_rx_err.stomp_rcvd);
      seen.ctl_bad += int'(o_rx_err.ctl_bad);
      seen.bad_hdr += int'(o_disc_evt[DISC_BAD_HDR]);
      if (o_rx_pkt) seen.rx_pkt[o_rx_pkt_lane]++;
      if ((o_disc_evt & ~(NUM_DISC'(1) << DISC_BAD_HDR)) != '0)
        fail($sformatf("[%0d] discard reason other than DISC_BAD_HDR", cycle));
    end
  end

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  initial begin
    automatic int seed = 1;
    int total;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_rx_link: seed %0d", seed);

    clear_counts(model);
    clear_counts(seen);
    model_state = LINK_ACTIVE;
    model_open  = 1'b0;

    // Every length from 64 to 4,160 bytes, good, with control beats between
    for (int len = 16; len <= 1040; len++) begin
      send_good(len, (len <= 64 && len % 5 == 0) ? 15 : $urandom_range(0, 7));
      if (len % 7 == 0) send_ctl(0);
      add_idle(($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : 0);
      if (len % 64 == 0) add_check();
    end
    add_check();
    $display("length sweep: %0d operations", ops.size());

    // Restarts one cycle after single-beat packets, with their counts in flight
    for (int i = 0; i < 16; i++) begin
      send_good($urandom_range(16, 32), $urandom_range(0, 7));
      if (i % 2 == 1) send_ctl(0);
      add_state(LINK_INIT, 1'b1, 1);
      add_check();
      add_state(LINK_ACTIVE, 1'b0);
      send_good($urandom_range(16, 1040), $urandom_range(0, 7));
      add_check();
    end
    $display("restart cases: %0d operations", ops.size());

    // Stretches of idle cycles right after the first beat, within and past the limit
    for (int i = 0; i < 60; i++) begin
      send_gapped($urandom_range(33, 1040), $urandom_range(0, 7), $urandom_range(0, 3 * MAX_RX_IDLE
                  ));
      add_idle($urandom_range(0, 2));
    end
    add_check();
    $display("idle stretches: %0d operations", ops.size());

    // A whole beat past LEN within the largest packet is a length error, and past it a giant
    send_past_len(400, 400 - BEAT_BYTES);
    send_past_len(MAX_PKT_BYTES, MAX_PKT_BYTES - BEAT_BYTES);
    send_past_len(256, 256 - BEAT_BYTES);
    send_past_len(MAX_PKT_BYTES + BEAT_BYTES, MAX_PKT_BYTES);
    send_past_len(5000, 400);
    add_check();
    $display("packets past LEN: %0d operations", ops.size());

    // Random mix with errors, drops, state changes and resets
    for (int i = 0; i < RANDOM_PACKETS; i++) begin
      send_random();
      if (i % 40 == 39) add_check();
    end
    if (model_open) add_drop(1);
    add_state(LINK_ACTIVE, 1'b0);
    add_check();
    $display("random mix: %0d operations, %0d checkpoints", ops.size(), exp_checks.size());

    // Reset, then run
    i_link_up = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);
    i_link_up = 1'b1;
    run_ops();
    repeat (CHECK_IDLE) drive_idle();

    if (exp_wr.size() != 0) fail($sformatf("%0d expected o_wr beats never came", exp_wr.size()));
    if (exp_vrd.size() != 0) fail($sformatf("%0d expected verdicts never came", exp_vrd.size()));
    if (exp_ctl.size() != 0)
      fail($sformatf("%0d expected control beats never came", exp_ctl.size()));
    total = 0;
    foreach (seen.rx_pkt[l]) total += seen.rx_pkt[l];
    $display(
        "%0d cycles, %0d packets forwarded, errors: crc %0d len %0d runt %0d giant %0d framing %0d stomp %0d ctl_bad %0d bad_hdr %0d",
        cycle, total, seen.crc_err, seen.len_err, seen.runt, seen.giant, seen.framing,
        seen.stomp_rcvd, seen.ctl_bad, seen.bad_hdr);
    if (errors == 0) begin
      $display("TEST rx_link PASSED");
    end else begin
      $display("TEST rx_link FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
