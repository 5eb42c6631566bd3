// Link-level retry testbench, two link layers back to back
module tb_link_retry;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int CAP = 96;
  localparam int DRAIN_LIMIT = 60_000;
  localparam int ALLOC_LAG = 3;

  // Packet handed to the sender, with its place in commit order
  typedef struct {
    int          id;
    int          due;
    int          vl;
    int          len;
    bit          stomp;
    bit          mgmt;
    bit [1023:0] data[$];
    int          bytes[$];
  } pkt_t;

  // Staging beat
  typedef struct {
    bit [1023:0] data;
    beat_sb_t    sb;
  } st_beat_t;

  // Beat on a wire
  typedef struct {
    int          due;
    bit          start;
    bit          last;
    int          bytes;
    bit [1023:0] data;
  } wire_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  cfg_t cfg;

  always #5 i_clk = !i_clk;

  int cycle = 0;
  int errors = 0;

  // Room of an empty replay buffer: the start table's free entries, one fewer than its beats
  localparam int EMPTY_ROOM = REPLAY_BEATS - 1;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------
  // Port A sends data, port B sends control beats only
  logic a_port_rst = 1'b0;
  logic b_port_rst = 1'b0;
  logic a_link_up = 1'b0;
  logic b_link_up = 1'b0;

  // Port A transmit
  logic a_st_valid = 1'b0;
  logic [BEAT_W-1:0] a_st_data = '0;
  beat_sb_t a_st_sb = '0;
  logic a_st_pop;
  logic a_tx_valid, a_tx_start, a_tx_end;
  logic [BYTES_W-1:0] a_tx_bytes;
  logic [BEAT_W-1:0] a_tx_data;
  logic a_tx_ready = 1'b1;
  charge_t a_charge = '0;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] a_credit;
  logic [REPLAY_W:0] a_room;
  logic a_ready;
  link_state_e a_state;
  logic a_confirm;
  logic a_active_nxt;
  logic a_restart;
  logic a_mtx_valid = 1'b0;
  logic [1:0][BEAT_W-1:0] a_mtx_data = '0;
  logic [8:0] a_mtx_bytes = 9'd64;
  logic a_mtx_done;
  logic [FLUSH_COUNT_W-1:0] a_tx_flush;
  ecc_evt_t a_ecc;
  logic a_ctl_bad;
  logic a_tx_pkt;
  logic [LANE_W-1:0] a_tx_pkt_lane;

  // Port A receive
  logic a_rx_valid = 1'b0;
  logic a_rx_start = 1'b0;
  logic a_rx_end = 1'b0;
  logic [BYTES_W-1:0] a_rx_bytes = '0;
  logic [BEAT_W-1:0] a_rx_data = '0;
  logic a_ctl_valid;
  ctl_t a_ctl;
  logic [LSN_W-1:0] a_ack_lsn, a_nak_lsn;
  logic a_nak_req;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] a_blocks;
  rx_err_t a_rx_err;
  logic [NUM_DISC-1:0] a_rx_disc;

  // Port B transmit
  logic b_tx_valid, b_tx_start, b_tx_end;
  logic [BYTES_W-1:0] b_tx_bytes;
  logic [BEAT_W-1:0] b_tx_data;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] b_credit;
  logic [REPLAY_W:0] b_room;
  logic b_ready;
  link_state_e b_state;
  logic b_confirm;
  logic b_active_nxt;
  logic b_restart;
  logic [FLUSH_COUNT_W-1:0] b_tx_flush;
  ecc_evt_t b_ecc;
  logic b_ctl_bad;

  // Port B receive
  logic b_rx_valid = 1'b0;
  logic b_rx_start = 1'b0;
  logic b_rx_end = 1'b0;
  logic [BYTES_W-1:0] b_rx_bytes = '0;
  logic [BEAT_W-1:0] b_rx_data = '0;
  logic b_wr_valid, b_wr_start, b_wr_last;
  logic [BYTES_W-1:0] b_wr_bytes;
  logic [BEAT_W-1:0] b_wr_data;
  logic [LANE_W-1:0] b_wr_lane;
  logic b_vrd_valid;
  verdict_e b_vrd;
  logic b_ctl_valid;
  ctl_t b_ctl;
  logic [LSN_W-1:0] b_ack_lsn, b_nak_lsn;
  logic b_nak_req;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] b_blocks;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] b_limit;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] a_limit;
  rx_err_t b_rx_err;
  logic [NUM_DISC-1:0] b_rx_disc;
  logic b_rx_pkt;
  logic [LANE_W-1:0] b_rx_pkt_lane;

  // ---------------------------------------------------------------------
  // Port A
  iw_tx_link #(
      .RETRY_EN(1'b1)
  ) u_a_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port           (PORT_W'(0)),
      .i_port_rst       (a_port_rst),
      .i_link_up        (a_link_up),
      .i_cfg            (cfg),
      .i_st_valid       (a_st_valid),
      .i_st_data        (a_st_data),
      .i_st_sb          (a_st_sb),
      .o_st_pop         (a_st_pop),
      .o_tx_valid       (a_tx_valid),
      .o_tx_start       (a_tx_start),
      .o_tx_end         (a_tx_end),
      .o_tx_bytes       (a_tx_bytes),
      .o_tx_data        (a_tx_data),
      .i_tx_ready       (a_tx_ready),
      .i_ctl_valid      (a_ctl_valid),
      .i_ctl            (a_ctl),
      .i_ack_lsn        (a_ack_lsn),
      .i_nak_req        (a_nak_req),
      .i_nak_lsn        (a_nak_lsn),
      .i_limit          (a_limit),
      .i_charge         (a_charge),
      .i_refund         ('0),
      .o_credit         (a_credit),
      .o_replay_room    (a_room),
      .o_ready          (a_ready),
      .o_link_state     (a_state),
      .o_link_confirm   (a_confirm),
      .o_link_active_nxt(a_active_nxt),
      .o_link_restart   (a_restart),
      .i_mtx_valid      (a_mtx_valid),
      .i_mtx_data       (a_mtx_data),
      .i_mtx_bytes      (a_mtx_bytes),
      .o_mtx_done       (a_mtx_done),
      .o_flush_count    (a_tx_flush),
      .o_ecc            (a_ecc),
      .o_ctl_bad        (a_ctl_bad),
      .o_tx_pkt         (a_tx_pkt),
      .o_tx_pkt_lane    (a_tx_pkt_lane)
  );

  iw_rx_link #(
      .RETRY_EN(1'b1)
  ) u_a_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (a_port_rst),
      .i_link_up        (a_link_up),
      .i_port           (PORT_W'(0)),
      .i_rx_valid       (a_rx_valid),
      .i_rx_start       (a_rx_start),
      .i_rx_end         (a_rx_end),
      .i_rx_bytes       (a_rx_bytes),
      .i_rx_data        (a_rx_data),
      .i_cfg            (cfg),
      .i_link_state     (a_state),
      .i_link_confirm   (a_confirm),
      .i_link_active_nxt(a_active_nxt),
      .i_link_restart   (a_restart),
      .o_wr_valid       (),
      .o_wr_start       (),
      .o_wr_last        (),
      .o_wr_bytes       (),
      .o_wr_data        (),
      .o_wr_lane        (),
      .o_wr_credits     (),
      .o_wr_idle        (),
      .i_wr_refused     (1'b0),
      .o_hdr_valid      (),
      .o_hdr            (),
      .o_vrd_valid      (),
      .o_vrd            (),
      .o_vrd_rewind     (),
      .o_blocks_rcvd    (a_blocks),
      .o_ctl_valid      (a_ctl_valid),
      .o_ctl            (a_ctl),
      .o_ack_lsn        (a_ack_lsn),
      .o_nak_req        (a_nak_req),
      .o_nak_lsn        (a_nak_lsn),
      .o_rx_err         (a_rx_err),
      .o_disc_evt       (a_rx_disc),
      .o_rx_pkt         (),
      .o_rx_pkt_lane    ()
  );

  // Port B
  iw_tx_link #(
      .RETRY_EN(1'b1)
  ) u_b_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port           (PORT_W'(1)),
      .i_port_rst       (b_port_rst),
      .i_link_up        (b_link_up),
      .i_cfg            (cfg),
      .i_st_valid       (1'b0),
      .i_st_data        ('0),
      .i_st_sb          ('0),
      .o_st_pop         (),
      .o_tx_valid       (b_tx_valid),
      .o_tx_start       (b_tx_start),
      .o_tx_end         (b_tx_end),
      .o_tx_bytes       (b_tx_bytes),
      .o_tx_data        (b_tx_data),
      .i_tx_ready       (1'b1),
      .i_ctl_valid      (b_ctl_valid),
      .i_ctl            (b_ctl),
      .i_ack_lsn        (b_ack_lsn),
      .i_nak_req        (b_nak_req),
      .i_nak_lsn        (b_nak_lsn),
      .i_limit          (b_limit),
      .i_charge         ('0),
      .i_refund         ('0),
      .o_credit         (b_credit),
      .o_replay_room    (b_room),
      .o_ready          (b_ready),
      .o_link_state     (b_state),
      .o_link_confirm   (b_confirm),
      .o_link_active_nxt(b_active_nxt),
      .o_link_restart   (b_restart),
      .i_mtx_valid      (1'b0),
      .i_mtx_data       ('0),
      .i_mtx_bytes      (9'd64),
      .o_mtx_done       (),
      .o_flush_count    (b_tx_flush),
      .o_ecc            (b_ecc),
      .o_ctl_bad        (b_ctl_bad),
      .o_tx_pkt         (),
      .o_tx_pkt_lane    ()
  );

  iw_rx_link #(
      .RETRY_EN(1'b1)
  ) u_b_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (b_port_rst),
      .i_link_up        (b_link_up),
      .i_port           (PORT_W'(1)),
      .i_rx_valid       (b_rx_valid),
      .i_rx_start       (b_rx_start),
      .i_rx_end         (b_rx_end),
      .i_rx_bytes       (b_rx_bytes),
      .i_rx_data        (b_rx_data),
      .i_cfg            (cfg),
      .i_link_state     (b_state),
      .i_link_confirm   (b_confirm),
      .i_link_active_nxt(b_active_nxt),
      .i_link_restart   (b_restart),
      .o_wr_valid       (b_wr_valid),
      .o_wr_start       (b_wr_start),
      .o_wr_last        (b_wr_last),
      .o_wr_bytes       (b_wr_bytes),
      .o_wr_data        (b_wr_data),
      .o_wr_lane        (b_wr_lane),
      .o_wr_credits     (),
      .o_wr_idle        (),
      .i_wr_refused     (1'b0),
      .o_hdr_valid      (),
      .o_hdr            (),
      .o_vrd_valid      (b_vrd_valid),
      .o_vrd            (b_vrd),
      .o_vrd_rewind     (),
      .o_blocks_rcvd    (b_blocks),
      .o_ctl_valid      (b_ctl_valid),
      .o_ctl            (b_ctl),
      .o_ack_lsn        (b_ack_lsn),
      .o_nak_req        (b_nak_req),
      .o_nak_lsn        (b_nak_lsn),
      .o_rx_err         (b_rx_err),
      .o_disc_evt       (b_rx_disc),
      .o_rx_pkt         (b_rx_pkt),
      .o_rx_pkt_lane    (b_rx_pkt_lane)
  );

  // ---------------------------------------------------------------------
  // Knobs, changed by phase
  int load_pct = 50;
  int gap_pct = 10;
  int ready_pct = 90;
  int mgmt_per_mille = 4;
  int corrupt_per_mille = 0;
  int drop_per_mille = 0;
  int ctl_drop_per_mille = 0;
  int short_pct = 30;
  int delay_ab = 12;
  int delay_ba = 12;
  bit traffic_on = 1'b0;
  bit acks_lost = 1'b0;
  bit ecc_single_on = 1'b0;
  bit ecc_double_on = 1'b0;
  bit ecc_header_on = 1'b0;
  int header_hits = 0;

  // Counts
  int next_id = 0;
  int next_mgmt_id = 0;
  int delivered = 0;
  int mgmt_delivered = 0;
  int a_flush = 0;
  int b_seq_disc = 0;
  int b_vrd_seq = 0;
  int b_bad = 0;
  int corrupted = 0;
  int dropped = 0;
  int ctl_dropped = 0;
  int replays = 0;
  int naks_sent = 0;
  int ctl_bad_a = 0;
  int ecc_single_seen = 0;
  int ecc_double_seen = 0;
  int stomp_unplanned = 0;
  int restarts_a = 0;
  int resets_done = 0;
  int faults_a = 0;
  int restarts_b = 0;
  int last_lsn_b = -1;
  int max_held = 0;
  int lsn_wraps = 0;
  int unacked_sent = 0;

  // One random stream for every process, so the seed steers the whole run
  bit [63:0] rng_r = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rand32();
    rng_r ^= rng_r << 13;
    rng_r ^= rng_r >> 7;
    rng_r ^= rng_r << 17;
    return rng_r[63:32];
  endfunction

  function automatic int rand_range(int lo, int hi);
    int unsigned span;
    if (hi < lo) begin
      int t = lo;
      lo = hi;
      hi = t;
    end
    span = int'(hi - lo) + 1;
    return lo + int'(rand32() % span);
  endfunction

  function automatic int blocks_of(int len);
    return (len * 4 + 63) / 64;
  endfunction

  function automatic int beats_of(int len);
    return (len * 4 + 127) / 128;
  endfunction

  function automatic bit [1023:0] random_beat();
    bit [1023:0] d;
    for (int w = 0; w < 32; w++) d[w*32+:32] = rand32();
    return d;
  endfunction

  function automatic bit [31:0] word_at(bit [1023:0] d, int byte_pos);
    bit [31:0] w;
    for (int k = 0; k < 4; k++) w[8*k+:8] = d[8*(byte_pos+k)+:8];
    return w;
  endfunction

  // ---------------------------------------------------------------------
  // Allocator and staging model of port A
  pkt_t     started             [$];
  pkt_t     commit_q            [$];
  pkt_t     mgmt_exp            [$];
  pkt_t     mgmt_pend;
  st_beat_t stq                 [$];
  int       started_n = 0;

  function automatic pkt_t make_packet(int vl, int len);
    pkt_t p;
    int n, cut, last_bytes;
    bit [63:0] h;
    n = beats_of(len);
    p.id = next_id++;
    p.vl = vl;
    p.len = len;
    p.mgmt = 1'b0;
    p.stomp = (rand_range(0, 49) == 0);
    cut = n;
    last_bytes = len * 4 - 128 * (n - 1);
    // Cut a packet short now and then, as an input reset does
    if (rand_range(0, 99) == 0) begin
      cut = rand_range(1, n);
      last_bytes = 4 * rand_range(3, 32);
      p.stomp = 1'b1;
    end
    for (int i = 0; i < cut; i++) begin
      bit [1023:0] d = random_beat();
      if (i == 0) begin
        h = d[63:0];
        h[0] = 1'b0;
        h[19:9] = 11'(len);
        d[63:0] = h;
      end
      p.data.push_back(d);
      p.bytes.push_back((i == cut - 1) ? last_bytes : 128);
    end
    return p;
  endfunction

  function automatic void stage_packet(pkt_t p);
    int n = p.data.size();
    for (int i = 0; i < n; i++) begin
      st_beat_t b;
      b.data = p.data[i];
      b.sb = '0;
      b.sb.start = (i == 0);
      b.sb.last = (i == n - 1);
      b.sb.bytes = BYTES_W'(p.bytes[i]);
      b.sb.vl = VL_W'(p.vl);
      b.sb.stomp = b.sb.last && p.stomp;
      b.sb.src = PORT_W'(rand_range(0, 31));
      stq.push_back(b);
    end
    started.push_back(p);
    started_n++;
  endfunction

  function automatic int random_len();
    if (rand_range(0, 99) < short_pct) return 16;
    case (rand_range(
        0, 2
    ))
      0: return rand_range(16, 64);
      1: return rand_range(16, 300);
      default: return rand_range(16, 1040);
    endcase
  endfunction

  // Beats committed and not yet staged, for the staging admission
  function automatic int beats_booked();
    int n = stq.size();
    foreach (commit_q[i]) n += beats_of(commit_q[i].len);
    return n;
  endfunction

  // The allocator sees the ready flag a few cycles late
  logic [ALLOC_LAG-1:0] a_ready_seen = '0;

  always @(negedge i_clk) begin
    a_charge = '0;
    if (i_rst_n) begin
      a_ready_seen = {a_ready_seen[ALLOC_LAG-2:0], a_ready};

      // Commit within credit, replay room and staging room, as the allocator does
      if (traffic_on && a_ready_seen[ALLOC_LAG-1] && (rand_range(0, 99) < load_pct)) begin
        automatic int vl = rand_range(0, 7);
        automatic int len = random_len();
        if (int'(a_credit[vl]) >= blocks_of(len) && int'(a_room) >= beats_of(len) &&
            beats_booked() + beats_of(len) <= STAGE_DEPTH) begin
          automatic pkt_t p = make_packet(vl, len);
          a_charge.valid = 1'b1;
          a_charge.vl = VL_W'(vl);
          a_charge.credits = PKT_CREDITS_W'(blocks_of(len));
          a_charge.beats = BEATS_W'(beats_of(len));
          p.due = cycle + START_LAT + XBAR_LAT + beats_of(len);
          commit_q.push_back(p);
        end
      end

      // Stage every committed packet at its booked time, link up or not
      if (commit_q.size() > 0 && commit_q[0].due <= cycle) begin
        stage_packet(commit_q.pop_front());
      end

      // Offer the staging head, with gaps
      if (stq.size() > 0 && rand_range(0, 99) >= gap_pct) begin
        a_st_valid = 1'b1;
        a_st_data  = stq[0].data;
        a_st_sb    = stq[0].sb;
      end else begin
        a_st_valid = 1'b0;
        a_st_sb    = '0;
      end

      // Management transmit requests
      if (!a_mtx_valid && traffic_on && rand_range(0, 999) < mgmt_per_mille) begin
        automatic int bytes = 4 * rand_range(16, 64);
        automatic pkt_t p;
        automatic bit [63:0] h;
        a_mtx_data[0] = random_beat();
        a_mtx_data[1] = random_beat();
        h = a_mtx_data[0][63:0];
        h[0] = 1'b0;
        h[19:9] = 11'(bytes / 4);
        a_mtx_data[0][63:0] = h;
        a_mtx_bytes = 9'(bytes);
        a_mtx_valid = 1'b1;
        p.id = next_mgmt_id++;
        p.vl = 15;
        p.len = bytes / 4;
        p.mgmt = 1'b1;
        p.stomp = 1'b0;
        p.data.push_back(a_mtx_data[0]);
        p.bytes.push_back(bytes > 128 ? 128 : bytes);
        if (bytes > 128) begin
          p.data.push_back(a_mtx_data[1]);
          p.bytes.push_back(bytes - 128);
        end
        mgmt_pend = p;
      end

      a_tx_ready = (rand_range(0, 99) < ready_pct);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (a_st_pop) begin
        if (!a_st_valid || stq.size() == 0) fail("staging popped while empty");
        else void'(stq.pop_front());
      end
      if (a_mtx_done) begin
        mgmt_exp.push_back(mgmt_pend);
        a_mtx_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Channels: delay, corrupt and drop
  wire_t ab_q[$];
  wire_t ba_q[$];
  bit    ab_drop_pkt = 1'b0;
  bit    corrupt_next = 1'b0;

  // Check the CRC of every packet on the wire from A against zlib
  bit [1023:0] a_wire_beats[$];
  int a_wire_bytes[$];

  function automatic void check_wire_packet();
    int unsigned crc = 0;
    int n = a_wire_beats.size();
    bit [31:0] got;
    for (int i = 0; i < n; i++) begin
      crc = iw_dpi_crc32(crc, a_wire_beats[i], (i == n - 1) ? a_wire_bytes[i] - 4 : 128);
    end
    got = word_at(a_wire_beats[n-1], a_wire_bytes[n-1] - 4);
    if (got != crc && got != (crc ^ 32'hFFFF_FFFF)) begin
      fail($sformatf("CRC on the wire %h, zlib gives %h", got, crc));
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (a_tx_valid && a_tx_ready) begin
        automatic wire_t w;
        w.due   = cycle + delay_ab;
        w.start = a_tx_start;
        w.last  = a_tx_end;
        w.bytes = a_tx_bytes;
        w.data  = a_tx_data;
        if (a_tx_start) begin
          a_wire_beats.delete();
          a_wire_bytes.delete();
        end
        a_wire_beats.push_back(a_tx_data);
        a_wire_bytes.push_back(int'(a_tx_bytes));
        if (a_tx_end) check_wire_packet();
        if (a_tx_start && !a_tx_data[0] && acks_lost) unacked_sent++;
        // Drop whole data packets, or corrupt one bit of a beat
        if (a_tx_start) begin
          ab_drop_pkt = !a_tx_data[0] && (rand_range(0, 999) < drop_per_mille);
          if (ab_drop_pkt) dropped++;
        end
        if (a_tx_start && a_tx_data[0] && rand_range(0, 999) < ctl_drop_per_mille) begin
          ctl_dropped++;
        end else if (!ab_drop_pkt) begin
          // Break the next data packet once when asked, so that the partner NAKs it
          if (corrupt_next && a_tx_start && !a_tx_data[0]) begin
            w.data[200] = !w.data[200];
            corrupt_next = 1'b0;
            corrupted++;
          end else if (rand_range(0, 999) < corrupt_per_mille) begin
            automatic int bit_pos = rand_range(0, 8 * int'(a_tx_bytes) - 1);
            w.data[bit_pos] = !w.data[bit_pos];
            corrupted++;
          end
          ab_q.push_back(w);
        end
      end
      if (b_tx_valid) begin
        automatic wire_t w;
        w.due   = cycle + delay_ba;
        w.start = b_tx_start;
        w.last  = b_tx_end;
        w.bytes = b_tx_bytes;
        w.data  = b_tx_data;
        if (acks_lost || rand_range(0, 999) < ctl_drop_per_mille) begin
          ctl_dropped++;
        end else begin
          if (rand_range(0, 999) < corrupt_per_mille) begin
            automatic int bit_pos = rand_range(0, 8 * int'(b_tx_bytes) - 1);
            w.data[bit_pos] = !w.data[bit_pos];
            corrupted++;
          end
          ba_q.push_back(w);
        end
      end
    end
  end

  // Deliver the wires, one beat a cycle
  always @(negedge i_clk) begin
    b_rx_valid = 1'b0;
    if (ab_q.size() > 0 && ab_q[0].due <= cycle) begin
      automatic wire_t w = ab_q.pop_front();
      b_rx_valid = 1'b1;
      b_rx_start = w.start;
      b_rx_end   = w.last;
      b_rx_bytes = BYTES_W'(w.bytes);
      b_rx_data  = w.data;
    end
  end

  always @(negedge i_clk) begin
    a_rx_valid = 1'b0;
    if (ba_q.size() > 0 && ba_q[0].due <= cycle) begin
      automatic wire_t w = ba_q.pop_front();
      a_rx_valid = 1'b1;
      a_rx_start = w.start;
      a_rx_end   = w.last;
      a_rx_bytes = BYTES_W'(w.bytes);
      a_rx_data  = w.data;
    end
  end

  // ---------------------------------------------------------------------
  // Receiver buffer model of port B, advertised as its limits
  int occ[NUM_DATA_VLS];

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      b_limit[v] = b_blocks[v] + CREDIT_W'(CAP - occ[v]);
      a_limit[v] = a_blocks[v] + CREDIT_W'(CAP);
    end
  end

  // The buffer takes a packet's cells as it is written, and a packet dropped at
  // its verdict returns them at once
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      automatic int v = rand_range(0, 7);
      if (occ[v] > 0 && rand_range(0, 2) != 0) occ[v] = occ[v] - 1;
      if (u_b_rx.u_verdict.last_item.inc) begin
        occ[u_b_rx.u_verdict.last_item.inc_vl] += int'(u_b_rx.u_verdict.last_item.inc_credits);
      end
      // A packet with a corrupted LEN may look larger until its verdict drops it
      if (u_b_rx.u_verdict.judged && !u_b_rx.u_verdict.accept) begin
        occ[u_b_rx.u_verdict.judged_vl] -= int'(u_b_rx.u_verdict.last_item.credits);
      end
      if (u_b_rx.u_verdict.judged && u_b_rx.u_verdict.accept && occ[u_b_rx.u_verdict.judged_vl] > CAP) begin
        fail($sformatf("packet found no credit on VL %0d", u_b_rx.u_verdict.judged_vl));
      end
    end
  end

  // ---------------------------------------------------------------------
  // Scoreboard at B: packets written, then kept or dropped at their verdict
  bit [1023:0] b_beats   [$];
  int          b_bytes   [$];
  int          b_lane;
  bit [1023:0] done_beats[$] [$];
  int          done_bytes[$] [$];
  int          done_lane [$];

  function automatic bit same_packet(pkt_t e, bit [1023:0] beats[$], int bytes[$], bit check_data);
    int n = beats.size();
    bit [63:0] h, eh;
    if (n != e.data.size()) return 1'b0;
    h  = beats[0][63:0];
    eh = e.data[0][63:0];
    if (h[4:1] != 4'(e.vl)) return 1'b0;
    if ({h[63:32], h[19:5], h[0]} != {eh[63:32], eh[19:5], eh[0]}) return 1'b0;
    if (!check_data) return 1'b1;
    for (int i = 0; i < n; i++) begin
      int cmp = (i == n - 1) ? e.bytes[i] - 4 : 128;
      if (e.bytes[i] != bytes[i] && !(i == n - 1 && e.stomp)) return 1'b0;
      for (int b = (i == 0) ? 8 : 0; b < cmp; b++) begin
        if (beats[i][8*b+:8] != e.data[i][8*b+:8]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void deliver(bit [1023:0] beats[$], int bytes[$], int lane, verdict_e v);
    bit [63:0] h = beats[0][63:0];
    int lsn = int'(h[31:20]);
    bit planned;
    if (last_lsn_b >= 0 && lsn != (last_lsn_b + 1) % 4096) begin
      fail($sformatf("accepted LSN %0d after %0d", lsn, last_lsn_b));
    end
    if (lsn == 0 && last_lsn_b == 4095) lsn_wraps++;
    last_lsn_b = lsn;
    if (lane == MGMT_LANE) begin
      while (resets_done > 0 && mgmt_exp.size() > 0 && !same_packet(
          mgmt_exp[0], beats, bytes, 1'b0
      )) begin
        void'(mgmt_exp.pop_front());
      end
      if (mgmt_exp.size() == 0) begin
        fail("management packet accepted that was never sent");
        return;
      end
      if (!same_packet(mgmt_exp[0], beats, bytes, v != VRD_STOMP)) begin
        fail($sformatf("management packet %0d differs", mgmt_exp[0].id));
      end
      if (v == VRD_STOMP) stomp_unplanned++;
      void'(mgmt_exp.pop_front());
      mgmt_delivered++;
      return;
    end
    // Packets may be missing only across a restart of A, where they are counted
    while (started.size() > 0 && !same_packet(
        started[0], beats, bytes, 1'b0
    )) begin
      if (resets_done == 0) begin
        fail($sformatf("packet %0d lost or out of order", started[0].id));
      end
      void'(started.pop_front());
    end
    if (started.size() == 0) begin
      fail("packet accepted that was never started, or a duplicate");
      return;
    end
    planned = started[0].stomp;
    if (planned && v != VRD_STOMP)
      fail($sformatf("stomped packet %0d accepted as good", started[0].id));
    if (!planned && v == VRD_STOMP) stomp_unplanned++;
    if (v == VRD_GOOD && !same_packet(started[0], beats, bytes, 1'b1)) begin
      fail($sformatf("packet %0d data differs", started[0].id));
    end
    void'(started.pop_front());
    delivered++;
  endfunction

  // Pair written packets with verdicts, in order
  // A reset of B drops the packets waiting for their verdicts.
  always @(posedge i_clk) begin
    if (b_port_rst) begin
      done_beats.delete();
      done_bytes.delete();
      done_lane.delete();
    end else if (i_rst_n) begin
      if (b_vrd_valid) begin
        if (done_beats.size() == 0) begin
          fail("verdict without a written packet");
        end else begin
          automatic bit [1023:0] beats[$] = done_beats.pop_front();
          automatic int bytes[$] = done_bytes.pop_front();
          automatic int lane = done_lane.pop_front();
          case (b_vrd)
            VRD_GOOD, VRD_STOMP: deliver(beats, bytes, lane, b_vrd);
            VRD_SEQ: b_vrd_seq++;
            default: b_bad++;
          endcase
        end
      end
      if (b_wr_valid) begin
        if (b_wr_start) begin
          b_beats.delete();
          b_bytes.delete();
          b_lane = int'(b_wr_lane);
        end
        b_beats.push_back(b_wr_data);
        b_bytes.push_back(int'(b_wr_bytes));
        if (b_wr_last) begin
          done_beats.push_back(b_beats);
          done_bytes.push_back(b_bytes);
          done_lane.push_back(b_lane);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Events and invariants
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (i_rst_n) begin
      a_flush += int'(a_tx_flush);
      if (b_rx_disc[DISC_SEQ]) b_seq_disc++;
      if (b_nak_req) naks_sent++;
      if (a_ctl_bad) ctl_bad_a++;
      if (b_ctl_bad) fail("port B counted an ACK outside its empty window");
      if (a_ecc.replay_single) ecc_single_seen++;
      if (a_ecc.replay_double) ecc_double_seen++;
      if (a_restart) restarts_a++;
      if (u_a_tx.rp_fault) faults_a++;
      if (b_restart) begin
        restarts_b++;
        last_lsn_b = -1;
      end
      if (u_a_tx.g_replay.u_replay.rp_take && u_a_tx.g_replay.u_replay.outstanding) replays++;
      if (int'(REPLAY_BEATS) - int'(a_room) > max_held)
        max_held = int'(REPLAY_BEATS) - int'(a_room);
      if (b_tx_flush != '0) fail("port B discarded at its sender");
      if (b_tx_valid && !b_tx_data[0]) fail("port B sent a data packet");
      if (a_room > (REPLAY_W + 1)'(EMPTY_ROOM)) begin
        fail($sformatf(
             "replay room %0d above the free start table entries: pend %0d cum %0d tail %0d next %0d old %0d",
             a_room,
             u_a_tx.g_replay.u_replay.pend_r,
             u_a_tx.g_replay.u_replay.cum_r,
             u_a_tx.g_replay.u_replay.cum_tail_r,
             u_a_tx.g_replay.u_replay.next_lsn_r,
             u_a_tx.g_replay.u_replay.old_lsn_r
             ));
      end
    end
  end

  // Flip bits of words held in A's replay buffer
  localparam int RAM_WORDS = 16;
  localparam int WORD_CODE = 72;

  always @(negedge i_clk) begin
    if (i_rst_n && (ecc_single_on || ecc_double_on) && rand_range(0, 199) == 0) begin
      automatic int addr = rand_range(0, REPLAY_BEATS - 1);
      automatic int word = rand_range(1, RAM_WORDS - 1);
      automatic int b0 = rand_range(0, WORD_CODE - 1);
      automatic int b1 = (b0 + rand_range(1, WORD_CODE - 1)) % WORD_CODE;
      if (ecc_double_on && rand_range(0, 3) == 0) begin
        u_a_tx.g_replay.u_replay.u_store.u_ram.flip_bit(addr, word * WORD_CODE + b0);
        u_a_tx.g_replay.u_replay.u_store.u_ram.flip_bit(addr, word * WORD_CODE + b1);
      end else if (ecc_single_on) begin
        u_a_tx.g_replay.u_replay.u_store.u_ram.flip_bit(addr, word * WORD_CODE + b0);
      end
    end
  end

  // Break the header word of an outstanding first beat, which must restart the link
  // The start bit of each stored beat is taken from the RAM's write port, because the
  // array sits in memory macro models.
  localparam int SIDE_START = RAM_WORDS * WORD_CODE + 7;
  bit stored_start[REPLAY_BEATS];

  always @(posedge i_clk) begin
    if (u_a_tx.g_replay.u_replay.u_store.u_ram.i_en && u_a_tx.g_replay.u_replay.u_store.u_ram.i_we) begin
      stored_start[int'(u_a_tx.g_replay.u_replay.u_store.u_ram.i_addr)] =
          u_a_tx.g_replay.u_replay.u_store.u_ram.i_wdata[SIDE_START];
    end
  end

  always @(negedge i_clk) begin
    if (i_rst_n && ecc_header_on && rand_range(0, 99) == 0) begin
      automatic int tail = int'(u_a_tx.g_replay.u_replay.tail_r);
      automatic int held = int'(u_a_tx.g_replay.u_replay.head_r - u_a_tx.g_replay.u_replay.tail_r);
      if (held > 0) begin
        automatic int addr = (tail + rand_range(0, held - 1)) % REPLAY_BEATS;
        if (stored_start[addr]) begin
          u_a_tx.g_replay.u_replay.u_store.u_ram.flip_bit(addr, 3);
          u_a_tx.g_replay.u_replay.u_store.u_ram.flip_bit(addr, 40);
          header_hits++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  task automatic wait_active(int limit);
    int waited = 0;
    while ((a_state != LINK_ACTIVE || b_state != LINK_ACTIVE) && waited < limit) begin
      @(negedge i_clk);
      waited++;
    end
    if (a_state != LINK_ACTIVE || b_state != LINK_ACTIVE) fail("link did not become ACTIVE");
  endtask

  // Stop traffic and wait until every packet is acknowledged
  task automatic drain(string phase);
    int waited = 0;
    traffic_on = 1'b0;
    while ((stq.size() > 0 || commit_q.size() > 0 || a_mtx_valid ||
            a_room != (REPLAY_W + 1)'(EMPTY_ROOM)) && waited < DRAIN_LIMIT) begin
      @(negedge i_clk);
      waited++;
    end
    repeat (200) @(negedge i_clk);
    if (a_room != (REPLAY_W + 1)'(EMPTY_ROOM)) begin
      fail($sformatf(
           "%s: replay room %0d after draining: pend %0d cum %0d tail %0d next %0d old %0d",
           phase,
           a_room,
           u_a_tx.g_replay.u_replay.pend_r,
           u_a_tx.g_replay.u_replay.cum_r,
           u_a_tx.g_replay.u_replay.cum_tail_r,
           u_a_tx.g_replay.u_replay.next_lsn_r,
           u_a_tx.g_replay.u_replay.old_lsn_r
           ));
    end
    if (resets_done == 0 && (started.size() > 0 || mgmt_exp.size() > 0)) begin
      fail($sformatf(
           "%s: %0d data and %0d management packets never accepted",
           phase,
           started.size(),
           mgmt_exp.size()
           ));
    end
    $display(
        "[%0d] %s drained: %0d data and %0d management packets accepted, %0d replays, %0d NAKs, %0d SEQ drops, %0d bad, %0d corrupted, %0d dropped, %0d control beats lost",
        cycle, phase, delivered, mgmt_delivered, replays, naks_sent, b_seq_disc + b_vrd_seq, b_bad,
        corrupted, dropped, ctl_dropped);
  endtask

  task automatic run_phase(string phase, int cycles);
    traffic_on = 1'b1;
    $display("[%0d] %s: %0d cycles", cycle, phase, cycles);
    repeat (cycles) @(negedge i_clk);
    drain(phase);
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_r = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    $display("tb_link_retry: seed %0d", seed);

    cfg = '0;
    cfg.ctl_interval = 16'd120;
    cfg.ctl_threshold = CREDIT_W'(8);
    cfg.link_quiet = 16'd128;
    cfg.replay_timeout = 16'd600;
    foreach (occ[v]) occ[v] = 0;

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);
    a_link_up = 1'b1;
    b_link_up = 1'b1;
    wait_active(3000);
    $display("[%0d] both ports ACTIVE", cycle);

    // Clean link
    run_phase("clean", 6000);

    // Corrupted and dropped beats, lost control beats
    corrupt_per_mille = 8;
    drop_per_mille = 5;
    ctl_drop_per_mille = 30;
    run_phase("lossy", 20000);

    // Single-beat packets past the LSN wrap, with losses
    short_pct = 100;
    load_pct  = 90;
    gap_pct   = 0;
    ready_pct = 100;
    run_phase("wrap", 16000);
    if (lsn_wraps == 0) fail("LSN never wrapped");

    // A long link that fills the replay buffer, then NAKs
    short_pct = 30;
    load_pct = 70;
    delay_ab = 300;
    delay_ba = 300;
    cfg.replay_timeout = 16'd2000;
    cfg.link_quiet = 16'd1400;
    run_phase("long link", 20000);
    if (max_held < REPLAY_BEATS - 40)
      fail($sformatf("replay buffer filled to %0d beats only", max_held));
    delay_ab = 12;
    delay_ba = 12;

    // Errors in the replay buffer
    corrupt_per_mille = 15;
    ecc_single_on = 1'b1;
    ecc_double_on = 1'b1;
    run_phase("replay ECC", 20000);
    ecc_single_on = 1'b0;
    ecc_double_on = 1'b0;
    if (ecc_single_seen == 0) fail("no single-bit error read from the replay buffer");
    if (stomp_unplanned > ecc_double_seen) begin
      fail($sformatf(
           "%0d packets stomped unplanned, %0d double-bit errors read",
           stomp_unplanned,
           ecc_double_seen
           ));
    end

    // Double-bit errors in header words: A restarts and counts its flushed packets
    begin
      automatic int restarts_before = restarts_a;
      automatic int faults_before = faults_a;
      resets_done++;
      ecc_header_on = 1'b1;
      run_phase("replay header ECC", 20000);
      ecc_header_on = 1'b0;
      // A fault read late in the phase restarts the link only after the quiet time
      wait_active(5000);
      if (faults_a == faults_before) fail("no header double-bit error was replayed");
      // Faults read while the port is already going down share its restart
      if (restarts_a == restarts_before || restarts_a - restarts_before > faults_a - faults_before) begin
        fail($sformatf(
             "%0d header faults but %0d restarts of A",
             faults_a - faults_before,
             restarts_a - restarts_before
             ));
      end
      $display("[%0d] %0d header words broken, %0d replayed and restarted the link", cycle,
               header_hits, faults_a - faults_before);
      restarts_b = restarts_b - (restarts_a - restarts_before);
      restarts_a = restarts_before;
    end

    // Resets of A in mid-traffic: flushed packets are counted
    corrupt_per_mille = 4;
    traffic_on = 1'b1;
    for (int i = 0; i < 3; i++) begin
      repeat (rand_range(2000, 5000)) @(negedge i_clk);
      a_port_rst = 1'b1;
      repeat (rand_range(1, 20)) @(negedge i_clk);
      a_port_rst = 1'b0;
      resets_done++;
      wait_active(5000);
      $display("[%0d] port A reset %0d: %0d packets flushed so far", cycle, i + 1, a_flush);
    end
    drain("resets");
    if (restarts_a != 4 || restarts_b != 4) begin
      fail($sformatf(
           "3 resets of A restarted A %0d and B %0d times, 4 each expected", restarts_a, restarts_b
           ));
    end

    // Resets of B: A restarts once for each, in mid-replay too
    traffic_on = 1'b1;
    for (int i = 0; i < 3; i++) begin
      repeat (rand_range(2000, 5000)) @(negedge i_clk);
      b_port_rst = 1'b1;
      repeat (rand_range(1, 20)) @(negedge i_clk);
      b_port_rst = 1'b0;
      resets_done++;
      wait_active(5000);
      $display("[%0d] port B reset %0d: %0d packets flushed so far", cycle, i + 1, a_flush);
    end
    drain("partner resets");
    if (restarts_a != 7 || restarts_b != 7) begin
      fail($sformatf(
           "3 resets of B brought A to %0d and B to %0d restarts, 7 each expected",
           restarts_a,
           restarts_b
           ));
    end
    // Link drop while a NAK holds a replay, with the link down for long
    // Every packet lost must be counted within HOQ_LIMIT ticks plus 64 cycles
    // of the fall (HOQ_LIMIT is 0 here), and the restart must count none again.
    begin
      automatic int flush_before;
      automatic int lost;
      automatic int waited = 0;
      automatic int at_drop;
      automatic int at_return;
      automatic int missing_before = (started_n - delivered) + (next_mgmt_id - mgmt_delivered);
      corrupt_per_mille = 0;
      drop_per_mille = 0;
      ctl_drop_per_mille = 0;
      load_pct = 60;
      traffic_on = 1'b1;
      repeat (2000) @(negedge i_clk);
      corrupt_next = 1'b1;
      while (!u_a_tx.g_replay.u_replay.o_block && waited < 2000) begin
        @(negedge i_clk);
        waited++;
      end
      if (!u_a_tx.g_replay.u_replay.o_block) fail("drop after NAK: no replay was requested");
      flush_before = a_flush;
      a_link_up = 1'b0;
      b_link_up = 1'b0;
      traffic_on = 1'b0;
      resets_done++;
      $display("[%0d] drop after NAK: link down with a replay requested", cycle);
      repeat (64) @(negedge i_clk);
      at_drop = a_flush - flush_before;
      lost = (started_n - delivered) + (next_mgmt_id - mgmt_delivered - (a_mtx_valid ? 1 : 0)) -
          missing_before;
      $display("[%0d] drop after NAK: %0d packets lost, %0d counted within 64 cycles", cycle, lost,
               at_drop);
      if (at_drop < lost) begin
        fail($sformatf("drop after NAK: %0d packets lost but %0d counted within 64 cycles", lost,
                       at_drop));
      end
      repeat (1000) @(negedge i_clk);
      if (a_flush - flush_before != at_drop) fail("drop after NAK: packets counted while DOWN");
      at_return = a_flush;
      ba_q.delete();
      ab_q.delete();
      a_link_up = 1'b1;
      b_link_up = 1'b1;
      wait_active(5000);
      drain("drop after NAK");
      if (a_flush != at_return) begin
        fail($sformatf("drop after NAK: the restart counted %0d packets again", a_flush - at_return
             ));
      end
    end

    // Link drop with a full replay buffer, every ACK lost
    // One-beat packets fill the window up to 511 outstanding, and every one of
    // them must be counted within 64 cycles of the fall (HOQ_LIMIT is 0). Each
    // packet seen on the wire holds an LSN, and at most the beats in the
    // transmit pipeline hold one without having reached the wire.
    begin
      automatic int flush_before;
      automatic int waited = 0;
      automatic int at_drop;
      automatic logic [15:0] timeout_before = cfg.replay_timeout;
      short_pct = 100;
      load_pct = 100;
      gap_pct = 0;
      ready_pct = 100;
      mgmt_per_mille = 0;
      cfg.replay_timeout = 16'd0;
      unacked_sent = 0;
      acks_lost = 1'b1;
      traffic_on = 1'b1;
      while (unacked_sent < REPLAY_BEATS - 1 && waited < 5000) begin
        @(negedge i_clk);
        waited++;
      end
      repeat (20) @(negedge i_clk);
      flush_before = a_flush;
      a_link_up = 1'b0;
      b_link_up = 1'b0;
      traffic_on = 1'b0;
      resets_done++;
      repeat (64) @(negedge i_clk);
      at_drop = a_flush - flush_before;
      $display("[%0d] full window drop: %0d packets sent without an ACK, %0d counted within 64 cycles",
               cycle, unacked_sent, at_drop);
      if (unacked_sent < REPLAY_BEATS - 1) begin
        fail($sformatf("full window drop: only %0d packets sent without an ACK", unacked_sent));
      end
      if (at_drop < unacked_sent || at_drop > unacked_sent + iw_tx_pkg::TX_DEPTH + 2) begin
        fail($sformatf("full window drop: %0d packets sent without an ACK, %0d counted within 64 cycles",
                       unacked_sent, at_drop));
      end
      repeat (1000) @(negedge i_clk);
      acks_lost = 1'b0;
      ba_q.delete();
      ab_q.delete();
      a_link_up = 1'b1;
      b_link_up = 1'b1;
      wait_active(5000);
      cfg.replay_timeout = timeout_before;
      mgmt_per_mille = 4;
      drain("full window drop");
    end

    begin
      automatic int missing = started_n - delivered;
      if (missing > a_flush) begin
        fail($sformatf("%0d packets lost, only %0d counted as DISC_FLUSH", missing, a_flush));
      end
    end

    $display(
        "%0d cycles: %0d data and %0d management packets accepted of %0d started, %0d replays, %0d NAKs, %0d SEQ drops (%0d in the buffer), %0d bad, %0d ACKs outside the window, ECC %0d single %0d double, %0d flushed, LSN wrapped %0d times, replay buffer up to %0d beats",
        cycle, delivered, mgmt_delivered, started_n, replays, naks_sent, b_seq_disc + b_vrd_seq,
        b_vrd_seq, b_bad, ctl_bad_a, ecc_single_seen, ecc_double_seen, a_flush, lsn_wraps,
        max_held);
    if (replays == 0 || naks_sent == 0) fail("no replay or no NAK seen");
    if (ctl_bad_a != 0) fail("ACK or NAK outside the window from a correct partner");
    if (errors == 0) begin
      $display("TEST link_retry PASSED");
    end else begin
      $display("TEST link_retry FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
