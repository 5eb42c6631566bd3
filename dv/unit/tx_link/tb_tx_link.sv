// Transmit link layer testbench
module tb_tx_link;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int PARTNER_CAP = 80;
  // Shortest quiet time, which a smaller LINK_QUIET does not shorten
  localparam int QUIET_FLOOR = 48;
  localparam int FWD_DELAY = 10;
  localparam int CTL_SLACK = 56;
  localparam int INIT_WAIT = 64 + 40;
  // Cycles from a late CONFIRM copy to the control beat that answers it
  localparam int ANSWER_CYCLES = 20;

  // Packet expected at the PCS
  typedef struct {
    bit [1023:0] data[$];
    int          bytes[$];
    int          vl;
    int          len;
    bit          stomp;
    bit          mgmt;
    bit          risky;
    int          gen;
    int          sess;
    bit          late;
    bit          started;
  } pkt_t;

  // Staging beat
  typedef struct {
    bit [1023:0] data;
    beat_sb_t    sb;
  } st_beat_t;

  // Control beat in flight from the partner
  typedef struct {
    int   due;
    ctl_t body;
  } chan_t;

  // Packet in flight to the partner
  typedef struct {
    int   due;
    bit   ctl;
    ctl_t body;
    int   vl;
    int   len;
  } fwd_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_port_rst = 1'b0;
  logic i_link_up = 1'b0;
  cfg_t i_cfg;
  logic i_st_valid = 1'b0;
  logic [BEAT_W-1:0] i_st_data = '0;
  beat_sb_t i_st_sb = '0;
  logic o_st_pop;
  logic o_tx_valid;
  logic o_tx_start;
  logic o_tx_end;
  logic [BYTES_W-1:0] o_tx_bytes;
  logic [BEAT_W-1:0] o_tx_data;
  logic i_tx_ready = 1'b0;
  logic i_ctl_valid = 1'b0;
  ctl_t i_ctl = '0;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_limit = '0;
  charge_t i_charge = '0;
  charge_t i_refund = '0;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_credit;
  logic [REPLAY_W:0] o_replay_room;
  logic o_ready;
  link_state_e o_link_state;
  logic o_link_restart;
  logic i_mtx_valid = 1'b0;
  logic [1:0][BEAT_W-1:0] i_mtx_data = '0;
  logic [8:0] i_mtx_bytes = 9'd64;
  logic o_mtx_done;
  logic [FLUSH_COUNT_W-1:0] o_flush_count;
  ecc_evt_t o_ecc;
  logic o_tx_pkt;
  logic [LANE_W-1:0] o_tx_pkt_lane;

  iw_tx_link #(
      .RETRY_EN(1'b0)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port           (PORT_W'(5)),
      .i_port_rst       (i_port_rst),
      .i_link_up        (i_link_up),
      .i_cfg            (i_cfg),
      .i_st_valid       (i_st_valid),
      .i_st_data        (i_st_data),
      .i_st_sb          (i_st_sb),
      .o_st_pop         (o_st_pop),
      .o_tx_valid       (o_tx_valid),
      .o_tx_start       (o_tx_start),
      .o_tx_end         (o_tx_end),
      .o_tx_bytes       (o_tx_bytes),
      .o_tx_data        (o_tx_data),
      .i_tx_ready       (i_tx_ready),
      .i_ctl_valid      (i_ctl_valid),
      .i_ctl            (i_ctl),
      .i_ack_lsn        ('0),
      .i_nak_req        (1'b0),
      .i_nak_lsn        ('0),
      .i_limit          (i_limit),
      .i_charge         (i_charge),
      .i_refund         (i_refund),
      .o_credit         (o_credit),
      .o_replay_room    (o_replay_room),
      .o_ready          (o_ready),
      .o_link_state     (o_link_state),
      .o_link_confirm   (),
      .o_link_active_nxt(),
      .o_link_restart   (o_link_restart),
      .i_mtx_valid      (i_mtx_valid),
      .i_mtx_data       (i_mtx_data),
      .i_mtx_bytes      (i_mtx_bytes),
      .o_mtx_done       (o_mtx_done),
      .o_flush_count    (o_flush_count),
      .o_ecc            (o_ecc),
      .o_ctl_bad        (),
      .o_tx_pkt         (o_tx_pkt),
      .o_tx_pkt_lane    (o_tx_pkt_lane)
  );

  always #5 i_clk = !i_clk;

  // Retry instance for the early-end checks
  // It follows the same link, resets and control beats as the main DUT, takes
  // only the directed packets below, and sees no ACK, so its replay room moves
  // only with their charges and returns.
  logic              rt_st_valid = 1'b0;
  logic [BEAT_W-1:0] rt_st_data = '0;
  beat_sb_t          rt_st_sb = '0;
  logic              rt_st_pop;
  charge_t           rt_charge = '0;
  logic [REPLAY_W:0] rt_room;
  link_state_e       rt_state;
  logic              rt_ready;

  iw_tx_link #(
      .RETRY_EN(1'b1)
  ) dut_retry (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port           (PORT_W'(6)),
      .i_port_rst       (i_port_rst),
      .i_link_up        (i_link_up),
      .i_cfg            (i_cfg),
      .i_st_valid       (rt_st_valid),
      .i_st_data        (rt_st_data),
      .i_st_sb          (rt_st_sb),
      .o_st_pop         (rt_st_pop),
      .o_tx_valid       (),
      .o_tx_start       (),
      .o_tx_end         (),
      .o_tx_bytes       (),
      .o_tx_data        (),
      .i_tx_ready       (1'b1),
      .i_ctl_valid      (i_ctl_valid),
      .i_ctl            (i_ctl),
      .i_ack_lsn        ('0),
      .i_nak_req        (1'b0),
      .i_nak_lsn        ('0),
      .i_limit          (i_limit),
      .i_charge         (rt_charge),
      .i_refund         ('0),
      .o_credit         (),
      .o_replay_room    (rt_room),
      .o_ready          (rt_ready),
      .o_link_state     (rt_state),
      .o_link_confirm   (),
      .o_link_active_nxt(),
      .o_link_restart   (),
      .i_mtx_valid      (1'b0),
      .i_mtx_data       ('0),
      .i_mtx_bytes      (9'd64),
      .o_mtx_done       (),
      .o_flush_count    (),
      .o_ecc            (),
      .o_ctl_bad        (),
      .o_tx_pkt         (),
      .o_tx_pkt_lane    ()
  );

  int cycle = 0;
  int errors = 0;

  // Seed of the run and of each random process
  int seed = 1;
  bit drive_seeded = 1'b0;
  bit deliver_seeded = 1'b0;
  bit expect_seeded = 1'b0;
  bit partner_seeded = 1'b0;

  // Test knobs, changed by phase
  int ready_pct = 70;
  int gap_pct = 15;
  int load_pct = 60;
  int mgmt_pct = 1;
  bit traffic_on = 1'b0;
  bit check_gap_min = 1'b0;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic int blocks_of(int len);
    return (len * 4 + 63) / 64;
  endfunction

  function automatic int lane_of(int vl);
    return (vl == 15) ? MGMT_LANE : vl;
  endfunction

  function automatic bit [1023:0] random_beat();
    bit [1023:0] d;
    for (int w = 0; w < 32; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  // ---------------------------------------------------------------------
  // Reference handshake, used for the model partner and for the expected
  // state of the DUT: DOWN, INIT, CONFIRM (shown as INIT) and ACTIVE
  typedef enum {
    HS_DOWN,
    HS_INIT,
    HS_CONFIRM,
    HS_ACTIVE
  } hs_e;

  typedef struct {hs_e state;} hs_t;

  function automatic link_state_e shown(hs_e h);
    case (h)
      HS_DOWN:   return LINK_DOWN;
      HS_ACTIVE: return LINK_ACTIVE;
      default:   return LINK_INIT;
    endcase
  endfunction

  // Apply one received control beat; returns 1 when its limits are taken
  function automatic bit hs_receive(ref hs_t h, input ctl_t c, output bit restart,
                                    output bit active_fields);
    bit take = 1'b0;
    restart = 1'b0;
    active_fields = 1'b0;
    case (h.state)
      HS_INIT: begin
        if (c.flags.init) begin
          take = 1'b1;
          h.state = c.flags.init_ack ? HS_ACTIVE : HS_CONFIRM;
        end
      end
      HS_CONFIRM: begin
        take = 1'b1;
        if (!c.flags.init) begin
          h.state = HS_ACTIVE;
          active_fields = 1'b1;
        end else if (c.flags.init_ack) begin
          h.state = HS_ACTIVE;
        end
      end
      HS_ACTIVE: begin
        take = 1'b1;
        if (c.flags.init && !c.flags.init_ack) begin
          h.state = HS_CONFIRM;
          restart = 1'b1;
        end else if (!c.flags.init) begin
          active_fields = 1'b1;
        end
      end
      default: ;
    endcase
    return take && c.flags.limit_vld;
  endfunction

  int    trace_from = -1;

  // Model partner at the far end of the link
  hs_t   partner;
  int    partner_blocks        [NUM_DATA_VLS];
  int    partner_used          [NUM_DATA_VLS];
  int    partner_down = 0;
  int    partner_next_ctl = 0;
  chan_t chan                  [           $];
  fwd_t  fwd_chan              [           $];
  int    chan_delay = 8;
  bit    fast_partner = 1'b0;
  int    partner_restarts = 0;
  int    dut_restarts_seen = 0;

  function automatic void partner_reset();
    partner.state = HS_INIT;
    foreach (partner_blocks[v]) partner_blocks[v] = 0;
    partner_next_ctl = cycle;
  endfunction

  function automatic ctl_t partner_ctl();
    ctl_t c = '0;
    c.flags.init = partner.state != HS_ACTIVE;
    c.flags.init_ack = partner.state != HS_INIT;
    c.flags.limit_vld = 1'b1;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      c.limit[v] = CREDIT_W'(partner_blocks[v] + PARTNER_CAP - partner_used[v]);
    end
    // Fields the receiver must ignore without retry
    c.ack_lsn = LSN_W'($urandom());
    c.nak_lsn = LSN_W'($urandom());
    c.epoch   = 8'($urandom());
    return c;
  endfunction

  function automatic int quiet_cycles();
    return (int'(i_cfg.link_quiet) < QUIET_FLOOR) ? QUIET_FLOOR : int'(i_cfg.link_quiet);
  endfunction

  // ---------------------------------------------------------------------
  // Expected DUT state, limits and charges
  hs_t                                       dut_m;
  bit                                        dut_wait_init;
  bit                                        lim_seen_m;
  int                                        lim_m                [NUM_DATA_VLS];
  int                                        chg_m                [NUM_DATA_VLS];
  logic     [NUM_DATA_VLS-1:0][CREDIT_W-1:0] pred_credit = '0;
  hs_e                                       pred_state = HS_DOWN;
  bit                                        restart_due = 1'b0;
  charge_t                                   refund_seen = '0;
  int                                        down_since = 0;

  // ---------------------------------------------------------------------
  // Staging, expectations and counts
  st_beat_t                                  stq                  [           $];
  pkt_t                                      exp_data             [           $];
  pkt_t                                      exp_mgmt             [           $];
  pkt_t                                      pending_mgmt;
  int                                        drop_gen = 0;
  int                                        pkts_in = 0;
  int                                        pkts_ok = 0;
  int                                        pkts_skipped = 0;
  int                                        flush_seen = 0;
  int                                        ctl_seen = 0;
  int                                        mgmt_done = 0;
  bit                                        mtx_taken = 1'b0;
  int                                        tx_pkt_lane_cnt      [   NUM_LANES];
  int                                        rx_pkt_lane_cnt      [   NUM_LANES];
  int                                        charge_idx = 0;
  int                                        refunds = 0;

  // Packets committed and not yet staged
  // A commit belongs to the ACTIVE period it was made in, and its packet may
  // only be sent in that period. A commit seen outside ACTIVE belongs to none.
  typedef struct {
    int vl;
    int len;
    int at;
    int due;
    int gen;
    int sess;
  } commit_t_tb;
  commit_t_tb commit_q            [$];
  int         sess_now = 0;
  int         late_in_active = 0;
  bit         was_active = 1'b0;
  bit [2:0]   ready_seen = '0;

  // Build a staging packet, sometimes cut short or stomped
  function automatic void make_packet(int vl, int len, int gen, int sess);
    pkt_t p;
    int n, cut, last_bytes;
    bit [63:0] h;
    n = (len * 4 + 127) / 128;
    p.vl = vl;
    p.len = len;
    p.mgmt = 1'b0;
    p.stomp = ($urandom_range(0, 9) == 0);
    cut = n;
    last_bytes = len * 4 - 128 * (n - 1);
    if ($urandom_range(0, 19) == 0) begin
      cut = $urandom_range(1, n);
      last_bytes = ($urandom_range(0, 2) == 0) ? 0 : 4 * $urandom_range(1, 32);
      p.stomp = 1'b1;
    end
    for (int i = 0; i < cut; i++) begin
      st_beat_t b;
      b.data = random_beat();
      if (i == 0) begin
        h = b.data[63:0];
        h[0] = 1'b0;
        h[19:9] = 11'(len);
        b.data[63:0] = h;
      end
      b.sb = '0;
      b.sb.start = (i == 0);
      b.sb.last = (i == cut - 1);
      b.sb.bytes = BYTES_W'((i == cut - 1) ? last_bytes : 128);
      b.sb.vl = VL_W'(vl);
      b.sb.stomp = b.sb.last && p.stomp;
      b.sb.src = PORT_W'($urandom_range(0, 31));
      stq.push_back(b);
      p.data.push_back(b.data);
      if (i < cut - 1) begin
        p.bytes.push_back(128);
      end else if (cut == 1) begin
        p.bytes.push_back((last_bytes < 12) ? 12 : last_bytes);
      end else begin
        p.bytes.push_back((last_bytes < 4) ? 4 : last_bytes);
      end
    end
    p.risky = 1'b0;
    p.gen   = gen;
    p.sess  = sess;
    p.late  = 1'b0;
    p.started = 1'b0;
    exp_data.push_back(p);
    pkts_in++;
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        0, 3
    ))
      0: return 16;
      1: return $urandom_range(16, 64);
      2: return $urandom_range(16, 300);
      default: return $urandom_range(16, 1040);
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Allocator, staging and management drivers, at the falling edge
  always @(negedge i_clk) begin
    if (!drive_seeded) begin
      process::self().srandom(seed * 16 + 1);
      drive_seeded = 1'b1;
    end
    i_charge = '0;
    i_refund = '0;
    if (i_rst_n) begin
      // Number the ACTIVE periods
      if (was_active && o_link_state != LINK_ACTIVE) sess_now++;
      was_active = o_link_state == LINK_ACTIVE;

      // Commit a packet when credit and staging room cover it, as the allocator does
      // The allocator sees the ready flag a few cycles late.
      ready_seen = {ready_seen[1:0], o_ready};
      if (traffic_on && ready_seen[2] && ($urandom_range(0, 99) < load_pct)) begin
        automatic int vl = $urandom_range(0, 7);
        automatic int len = random_len();
        automatic int beats = (len * 4 + 127) / 128;
        automatic int booked = stq.size();
        foreach (commit_q[i]) booked += (commit_q[i].len * 4 + 127) / 128;
        if (int'(o_credit[vl]) >= blocks_of(len) && booked + beats <= STAGE_DEPTH) begin
          i_charge.valid = 1'b1;
          i_charge.vl = VL_W'(vl);
          i_charge.credits = PKT_CREDITS_W'(blocks_of(len));
          i_charge.beats = BEATS_W'(beats);
          commit_q.push_back('{vl, len, cycle, cycle + START_LAT + XBAR_LAT + beats, drop_gen,
                               was_active ? sess_now : -1});
        end
      end else if (commit_q.size() > 0 && commit_q[$].at + START_LAT >= cycle &&
                   $urandom_range(0, 9) == 0) begin
        // Cancel a commit before its first beat leaves the input, as an input reset does
        automatic commit_t_tb r = commit_q.pop_back();
        i_refund.valid = 1'b1;
        i_refund.vl = VL_W'(r.vl);
        i_refund.credits = PKT_CREDITS_W'(blocks_of(r.len));
        i_refund.beats = BEATS_W'((r.len * 4 + 127) / 128);
        refunds++;
      end

      // Stage every commit at its booked time, whatever the link does
      if (commit_q.size() > 0 && commit_q[0].due <= cycle) begin
        automatic commit_t_tb c = commit_q.pop_front();
        make_packet(c.vl, c.len, c.gen, c.sess);
      end

      // Offer the staging head, with gaps
      if (stq.size() > 0 && $urandom_range(0, 99) >= gap_pct) begin
        i_st_valid = 1'b1;
        i_st_data  = stq[0].data;
        i_st_sb    = stq[0].sb;
      end else begin
        i_st_valid = 1'b0;
        i_st_sb    = '0;
      end

      // Management transmit requests
      if (mtx_taken) begin
        i_mtx_valid = 1'b0;
        mtx_taken   = 1'b0;
      end
      if (!i_mtx_valid && traffic_on && $urandom_range(0, 999) < mgmt_pct * 10) begin
        automatic int bytes = 4 * $urandom_range(16, 64);
        automatic pkt_t p;
        automatic bit [63:0] h;
        i_mtx_data[0] = random_beat();
        i_mtx_data[1] = random_beat();
        h = i_mtx_data[0][63:0];
        h[19:9] = 11'(bytes / 4);
        i_mtx_data[0][63:0] = h;
        i_mtx_bytes = 9'(bytes);
        i_mtx_valid = 1'b1;
        p.vl = 15;
        p.len = bytes / 4;
        p.mgmt = 1'b1;
        p.stomp = 1'b0;
        p.risky = 1'b0;
        p.data.push_back(i_mtx_data[0]);
        p.bytes.push_back(bytes > 128 ? 128 : bytes);
        if (bytes > 128) begin
          p.data.push_back(i_mtx_data[1]);
          p.bytes.push_back(bytes - 128);
        end
        pending_mgmt = p;
      end

      i_tx_ready = ($urandom_range(0, 99) < ready_pct);
    end
  end

  // Deliver the partner's control beats
  always @(negedge i_clk) begin
    if (!deliver_seeded) begin
      process::self().srandom(seed * 16 + 2);
      deliver_seeded = 1'b1;
    end
    i_ctl_valid = 1'b0;
    if (chan.size() > 0 && chan[0].due <= cycle) begin
      automatic chan_t c = chan.pop_front();
      i_ctl_valid = 1'b1;
      i_ctl = c.body;
    end
  end

  // ---------------------------------------------------------------------
  // PCS monitor, partner and checks, at the rising edge
  bit   [          1023:0]               pcs_beats           [           $];
  int                                    pcs_bytes           [           $];
  bit                                    pcs_open = 1'b0;
  int                                    sent_pcs            [NUM_DATA_VLS];
  int                                    ready_since_ctl = 0;
  int                                    last_ctl_cycle = 0;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit_hist          [           $];
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] last_ctl_limit = '0;
  int                                    moved_for = 0;
  bit                                    held_from_active = 1'b0;
  bit                                    held_before;
  bit                                    cut_by_restart = 1'b0;
  int                                    beats_past_restart = 0;

  function automatic bit [31:0] word_at(bit [1023:0] d, int byte_pos);
    bit [31:0] w;
    for (int k = 0; k < 4; k++) w[8*k+:8] = d[8*(byte_pos+k)+:8];
    return w;
  endfunction

  function automatic bit [31:0] crc_of(bit [1023:0] beats[$], int bytes[$]);
    int unsigned crc = 0;
    int n = beats.size();
    for (int i = 0; i < n; i++) begin
      crc = iw_dpi_crc32(crc, beats[i], (i == n - 1) ? bytes[i] - 4 : 128);
    end
    return crc;
  endfunction

  // Compare a received data or management packet with its expectation
  function automatic bit pkt_matches(pkt_t e, bit [1023:0] beats[$], int bytes[$]);
    int n = beats.size();
    bit [63:0] h, eh;
    if (n != e.data.size()) return 1'b0;
    for (int i = 0; i < n; i++) begin
      bit [1023:0] got = beats[i];
      bit [1023:0] want = e.data[i];
      if (bytes[i] != e.bytes[i]) return 1'b0;
      if (i == 0) begin
        h  = got[63:0];
        eh = want[63:0];
        // VL rewritten from the sideband, LSN zero
        if (h[4:1] != 4'(e.vl) || h[31:20] != 12'd0 || h[0] != 1'b0) return 1'b0;
        got[63:0]  = '0;
        want[63:0] = '0;
        if ({h[63:32], h[19:5]} != {eh[63:32], eh[19:5]}) return 1'b0;
      end
      // Bytes after the last valid byte and the CRC word are not compared
      for (int b = 0; b < 128; b++) begin
        if (b < bytes[i] - ((i == n - 1) ? 4 : 0)) begin
          if (got[8*b+:8] != want[8*b+:8]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void check_ctl_beat(bit [1023:0] d, int bytes);
    ctl_t c = ctl_t'(d[307:64]);
    bit [1023:0] one[$];
    int nb[$];
    bit lim_ok = 1'b0;
    one.push_back(d);
    nb.push_back(bytes);
    ctl_seen++;
    if (bytes != 64) fail($sformatf("control beat of %0d bytes", bytes));
    if (d[63:0] != 64'h0000_0000_0000_2001) fail($sformatf("control header %h", d[63:0]));
    if (d[479:308] != '0) fail("control beat padding not zero");
    if (word_at(d, 60) != crc_of(one, nb)) fail("control beat CRC wrong");
    if (!c.flags.init && !c.flags.init_ack) fail("control beat with neither INIT nor INIT_ACK");
    if (!c.flags.limit_vld) fail("control beat without LIMIT");
    if (c.flags.resync_vld != (c.flags.init_ack && !c.flags.init))
      fail("RESYNC must be sent exactly when ACTIVE");
    if (c.flags.ack_vld || c.flags.nak_vld || c.flags.rsvd != 0)
      fail("ACK, NAK or reserved flag without retry");
    if (c.resync_tag != 0 || c.ack_lsn != 0 || c.nak_lsn != 0)
      fail("sequence fields not zero without retry");
    foreach (limit_hist[i]) if (limit_hist[i] == c.limit) lim_ok = 1'b1;
    if (!lim_ok) fail("control beat LIMIT is not a recent advertised limit");
    last_ctl_limit = c.limit;
    if (c.flags.init) begin
      foreach (sent_pcs[v]) sent_pcs[v] = 0;
    end else begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (c.sent[v] != CREDIT_W'(sent_pcs[v])) begin
          fail($sformatf("SENT[%0d] %0d, expected %0d", v, c.sent[v], sent_pcs[v] % 4096));
        end
      end
    end
    if (check_gap_min && last_ctl_cycle != 0 && !c.flags.init
        && cycle - last_ctl_cycle < int'(i_cfg.ctl_interval) - 8) begin
      fail(
          $sformatf(
          "control beats %0d cycles apart, interval %0d", cycle - last_ctl_cycle, i_cfg.ctl_interval
          ));
    end
    last_ctl_cycle  = cycle;
    ready_since_ctl = 0;
    fwd_chan.push_back('{cycle + FWD_DELAY, 1'b1, c, 0, 0});
  endfunction

  // The partner takes a beat after the wire delay
  function automatic void partner_take(fwd_t f);
    bit restart;
    if (partner_down != 0 || !i_link_up) return;
    if (f.ctl) begin
      bit active_fields;
      hs_e state_before = partner.state;
      void'(hs_receive(partner, f.body, restart, active_fields));
      // A fast partner confirms at once, so the DUT is ACTIVE again soon after a restart
      if (fast_partner && state_before != HS_ACTIVE && partner.state == HS_ACTIVE) partner_next_ctl = cycle;
      if (restart) begin
        partner_restarts++;
        foreach (partner_blocks[v]) partner_blocks[v] = 0;
      end
      if (active_fields && f.body.flags.resync_vld) begin
        if (trace_from >= 0 && cycle >= trace_from - 2000)
          $display("[%0d] partner resync vl2 %0d -> %0d", cycle, partner_blocks[2], f.body.sent[2]);
        foreach (partner_blocks[v]) partner_blocks[v] = int'(f.body.sent[v]);
      end
    end else if (partner.state == HS_ACTIVE) begin
      if (trace_from >= 0 && cycle >= trace_from - 2000 && f.vl == 2)
        $display("[%0d] partner gets vl2 %0d blocks", cycle, blocks_of(f.len));
      partner_blocks[f.vl] += blocks_of(f.len);
      partner_used[f.vl] += blocks_of(f.len);
      if (partner_used[f.vl] > PARTNER_CAP) begin
        fail($sformatf(
             "partner buffer overflow on VL %0d: %0d of %0d blocks",
             f.vl,
             partner_used[f.vl],
             PARTNER_CAP
             ));
      end
    end
  endfunction

  function automatic void receive_packet();
    bit [63:0] h = pcs_beats[0][63:0];
    int n = pcs_beats.size();
    bit [31:0] crc, got;
    if (h[0]) begin
      if (n != 1) fail("control beat longer than one beat");
      check_ctl_beat(pcs_beats[0], pcs_bytes[0]);
      return;
    end
    crc = crc_of(pcs_beats, pcs_bytes);
    got = word_at(pcs_beats[n-1], pcs_bytes[n-1] - 4);
    if (h[4:1] == 4'd15) begin
      if (exp_mgmt.size() == 0) begin
        fail("unexpected management packet");
        return;
      end
      while (exp_mgmt.size() > 0 && !pkt_matches(
          exp_mgmt[0], pcs_beats, pcs_bytes
      )) begin
        if (!exp_mgmt[0].risky && exp_mgmt[0].gen == drop_gen) begin
          fail($sformatf(
               "management packet differs from the one written: %0d beats %0d bytes hdr %h, expected %0d beats %0d bytes hdr %h",
               n,
               pcs_bytes[n-1],
               h,
               exp_mgmt[0].data.size(),
               exp_mgmt[0].bytes[exp_mgmt[0].bytes.size()-1],
               exp_mgmt[0].data[0][63:0]
               ));
        end
        void'(exp_mgmt.pop_front());
        pkts_skipped++;
      end
      if (exp_mgmt.size() == 0) return;
      void'(exp_mgmt.pop_front());
      if (got != crc) fail("management packet CRC wrong");
      rx_pkt_lane_cnt[MGMT_LANE]++;
      return;
    end

    // Data packet: skip only packets that a drop or a non-ACTIVE start explains
    while (exp_data.size() > 0 && !pkt_matches(
        exp_data[0], pcs_beats, pcs_bytes
    )) begin
      if (!exp_data[0].risky && exp_data[0].gen == drop_gen) begin
        fail($sformatf(
             "data packet differs from staging: got %0d beats VL %0d LEN %0d, expected %0d beats VL %0d LEN %0d",
             n,
             h[4:1],
             h[19:9],
             exp_data[0].data.size(),
             exp_data[0].vl,
             exp_data[0].len
             ));
        return;
      end
      void'(exp_data.pop_front());
      pkts_skipped++;
    end
    if (exp_data.size() == 0) begin
      fail("data packet with no expectation");
      return;
    end
    begin
      pkt_t e = exp_data.pop_front();
      if (got != (e.stomp ? crc ^ CRC_STOMP : crc)) begin
        fail($sformatf("data CRC %h, expected %h (stomp %0b)", got, crc, e.stomp));
      end
      if (e.gen != drop_gen) fail("packet from before a link drop sent after it");
      if (e.late) fail("packet committed before the port left ACTIVE sent after it");
      if (o_link_state == LINK_ACTIVE && e.sess != sess_now)
        fail("packet of an ended session sent while ACTIVE");
      pkts_ok++;
      rx_pkt_lane_cnt[e.vl]++;
      sent_pcs[e.vl] += blocks_of(e.len);
      fwd_chan.push_back('{cycle + FWD_DELAY, 1'b0, '0, e.vl, e.len});
    end
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (i_rst_n) begin
      // PCS beats
      if (o_tx_valid && !i_link_up) fail("beat offered with the link down");
      // Outside ACTIVE only control beats leave, and a beat offered while
      // ACTIVE that has waited for the PCS since
      held_before = held_from_active;
      if (o_tx_valid && i_tx_ready && o_link_state != LINK_ACTIVE) begin
        if (held_before) begin
          beats_past_restart++;
        end else if (!(o_tx_start && o_tx_end && o_tx_data[0])) begin
          fail("data beat sent outside ACTIVE");
        end
      end
      held_from_active = o_tx_valid && !i_tx_ready &&
          (o_link_state == LINK_ACTIVE || held_from_active);

      // A restart cuts the packet open at the PCS, or the one the waiting beat
      // opens, without its end beat
      if (o_link_restart) cut_by_restart = 1'b1;
      if (o_tx_valid && i_tx_ready) begin
        if (o_tx_start) begin
          if (pcs_open && !cut_by_restart) fail("start beat inside a packet at the PCS");
          if (!held_before) cut_by_restart = 1'b0;
          pcs_beats.delete();
          pcs_bytes.delete();
          pcs_open = 1'b1;
        end else if (!pcs_open) begin
          fail("beat outside a packet at the PCS");
        end
        if (!o_tx_end && o_tx_bytes != 128) fail("inner beat not full");
        if (o_tx_bytes < 4 || o_tx_bytes > 128 || o_tx_bytes % 4 != 0)
          fail($sformatf("beat of %0d bytes", o_tx_bytes));
        pcs_beats.push_back(o_tx_data);
        pcs_bytes.push_back(int'(o_tx_bytes));
        if (o_tx_end && pcs_open) begin
          pcs_open = 1'b0;
          receive_packet();
        end
      end
      if (!i_link_up || i_port_rst) pcs_open = 1'b0;

      // A restart drops every packet begun at the staging head, except one
      // whose last beat already waits for the PCS
      if (o_link_restart) begin
        foreach (exp_data[i]) if (exp_data[i].started) exp_data[i].risky = 1'b1;
        foreach (exp_mgmt[i]) exp_mgmt[i].risky = 1'b1;
      end

      // Staging pops
      if (o_st_pop) begin
        if (!i_st_valid || stq.size() == 0) begin
          fail("staging popped while empty");
        end else begin
          automatic st_beat_t b = stq.pop_front();
          if (b.sb.start) begin
            // Find the packet in the expectation queue and mark its risk
            foreach (exp_data[i]) begin
              if (exp_data[i].data[0] == b.data) begin
                exp_data[i].started = 1'b1;
                exp_data[i].late  = exp_data[i].sess != sess_now;
                if (exp_data[i].late && o_link_state == LINK_ACTIVE) late_in_active++;
                exp_data[i].risky = (o_link_state != LINK_ACTIVE) || !i_link_up || i_port_rst ||
                    exp_data[i].gen != drop_gen || exp_data[i].late;
              end
            end
          end
        end
      end

      // Management handshake
      if (o_mtx_done) begin
        if (!i_mtx_valid) fail("o_mtx_done without a request");
        pending_mgmt.gen   = drop_gen;
        pending_mgmt.risky = (o_link_state != LINK_ACTIVE) || !i_link_up || i_port_rst;
        exp_mgmt.push_back(pending_mgmt);
        mgmt_done++;
        mtx_taken = 1'b1;
      end

      // Events
      flush_seen += int'(o_flush_count);
      if (o_tx_pkt) tx_pkt_lane_cnt[o_tx_pkt_lane]++;
      if (o_ecc != '0) fail("ECC event without a replay buffer");
      if (o_replay_room != (REPLAY_W + 1)'(REPLAY_BEATS))
        fail("replay room not full without retry");
      if (o_ready != (o_link_state == LINK_ACTIVE)) fail("o_ready differs from ACTIVE");

      // Control beat interval, counted in cycles the PCS takes beats
      if (i_link_up && !i_port_rst && o_link_state != LINK_DOWN && i_tx_ready) begin
        ready_since_ctl++;
      end else if (o_link_state == LINK_DOWN) begin
        ready_since_ctl = 0;
      end
      if (ready_since_ctl > int'(i_cfg.ctl_interval) + CTL_SLACK) begin
        fail($sformatf("no control beat for %0d ready cycles", ready_since_ctl));
        ready_since_ctl = 0;
      end

      // A limit moved past the threshold must be sent soon
      begin
        automatic bit moved = 1'b0;
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (CREDIT_W'(i_limit[v] - last_ctl_limit[v]) > i_cfg.ctl_threshold) moved = 1'b1;
        end
        if (moved && i_link_up && o_link_state != LINK_DOWN && i_tx_ready) moved_for++;
        if (!moved || o_link_state == LINK_DOWN) moved_for = 0;
        if (moved_for > CTL_SLACK) begin
          fail($sformatf(
               "limit moved past the threshold and no control beat for %0d cycles", moved_for));
          moved_for = 0;
        end
      end
    end
  end

  // Expected DUT state and credit
  always @(posedge i_clk) begin
    if (!expect_seeded) begin
      process::self().srandom(seed * 16 + 3);
      expect_seeded = 1'b1;
    end
    if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + 80) begin
      $display(
          "[%0d] up %0b st %s rs %0b ctl %0b i%0b a%0b lim0 %0d | pred %0d got %0d | m %s wait %0b seen %0b chg0 %0d",
          cycle, i_link_up, o_link_state.name(), o_link_restart, i_ctl_valid, i_ctl.flags.init,
          i_ctl.flags.init_ack, i_ctl.limit[0], pred_credit[0], o_credit[0], dut_m.state.name(),
          dut_wait_init, lim_seen_m, chg_m[0]);
      $display(
          "      vl2: used %0d blocks %0d credit %0d lim %0d chg %0d ctl %0b lim2 %0d init %0b ack %0b pstate %s",
          partner_used[2], partner_blocks[2], o_credit[2], lim_m[2], chg_m[2], i_ctl_valid,
          i_ctl.limit[2], i_ctl.flags.init, i_ctl.flags.init_ack, partner.state.name());
    end
    if (i_rst_n) begin
      bit restart, take;
      hs_e cur;
      if (o_link_state != shown(pred_state) && !dut_wait_init) begin
        fail($sformatf("link state %s, expected %s", o_link_state.name(), pred_state.name()));
      end
      // Credit means something only while ACTIVE, and the cycle after a restart
      // from ACTIVE still shows the session that ends
      if (o_link_state == LINK_ACTIVE && o_credit != pred_credit) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (o_credit[v] != pred_credit[v]) begin
            fail($sformatf("o_credit[%0d] %0d, expected %0d", v, o_credit[v], pred_credit[v]));
          end
        end
      end

      // DOWN to INIT once the link is up; the DUT first drains its beats
      if (dut_m.state == HS_DOWN && i_link_up && !i_port_rst) begin
        dut_wait_init = 1'b1;
        if (o_link_state == LINK_INIT) begin
          if (!o_link_restart) fail("INIT without a restart pulse");
          if (cycle - down_since < quiet_cycles())
            fail($sformatf("INIT %0d cycles after the link came up, before the quiet time of %0d",
                           cycle - down_since, quiet_cycles()));
          dut_m.state   = HS_INIT;
          dut_wait_init = 1'b0;
          dut_restarts_seen++;
          restart_due = 1'b1;
          lim_seen_m  = 1'b0;
          foreach (lim_m[v]) lim_m[v] = 0;
          foreach (chg_m[v]) chg_m[v] = 0;
        end else if (cycle - down_since > INIT_WAIT + 40) begin
          fail("DUT did not enter INIT after the link came up");
          down_since = cycle;
        end
      end
      if (o_link_restart != restart_due)
        fail($sformatf("restart pulse %0b, expected %0b", o_link_restart, restart_due));
      restart_due = 1'b0;
      if (o_link_restart && o_link_state != LINK_INIT) fail("restart pulse outside INIT");

      // This cycle's control beat, charge and refund, in the state of this cycle
      cur = dut_m.state;
      restart = 1'b0;
      if (cur == HS_ACTIVE && i_charge.valid && i_charge.vl < 8)
        chg_m[int'(i_charge.vl)] += int'(i_charge.credits);
      // A refund reaches the credit a cycle after the allocator sends it
      if (cur == HS_ACTIVE && refund_seen.valid && refund_seen.vl < 8)
        chg_m[int'(refund_seen.vl)] -= int'(refund_seen.credits);
      refund_seen = i_refund;
      if (i_link_up && !i_port_rst && i_ctl_valid && cur != HS_DOWN) begin
        bit active_fields;
        take = hs_receive(dut_m, i_ctl, restart, active_fields);
        if (restart) begin
          // The restart zeroes the counters and keeps the beat's limits
          dut_restarts_seen++;
          restart_due = 1'b1;
          foreach (chg_m[v]) chg_m[v] = 0;
        end
        if (take) begin
          lim_seen_m = 1'b1;
          foreach (lim_m[v]) lim_m[v] = int'(i_ctl.limit[v]);
        end
      end
      if (i_port_rst) lim_seen_m = 1'b0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        pred_credit[v] = (lim_seen_m && cur == HS_ACTIVE && !i_port_rst) ? CREDIT_W'(lim_m[v] - chg_m[v]) : '0;
      end

      // The link falling or a port reset takes the next state DOWN
      if (!i_link_up || i_port_rst) begin
        dut_m.state = HS_DOWN;
        dut_wait_init = 1'b0;
        restart_due = 1'b0;
        down_since = cycle;
      end
      pred_state = dut_m.state;
    end
  end

  // Partner: drains its buffer and sends control beats through a lossy channel
  always @(posedge i_clk) begin
    if (!partner_seeded) begin
      process::self().srandom(seed * 16 + 4);
      partner_seeded = 1'b1;
    end
    if (i_rst_n) begin
      begin
        automatic int v = $urandom_range(0, 7);
        if (partner_used[v] > 0 && $urandom_range(0, 1) == 0) partner_used[v]--;
      end
      while (fwd_chan.size() > 0 && fwd_chan[0].due <= cycle) partner_take(fwd_chan.pop_front());
      if (partner_down > 0) begin
        partner_down--;
        if (partner_down == 0) partner_reset();
      end else if (i_link_up && cycle >= partner_next_ctl) begin
        automatic ctl_t c = partner_ctl();
        if ($urandom_range(0, 19) != 0)
          chan.push_back('{cycle + chan_delay + $urandom_range(0, 3), c});
        partner_next_ctl = cycle + $urandom_range(20, 90);
      end
      // Keep the channel in order
      for (int i = 1; i < chan.size(); i++) begin
        if (chan[i].due < chan[i-1].due) chan[i].due = chan[i-1].due;
      end
    end
  end

  // Record recent advertised limits
  task automatic set_limit(logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] l);
    i_limit = l;
    limit_hist.push_back(l);
    if (limit_hist.size() > 4) void'(limit_hist.pop_front());
  endtask

  task automatic bump_limits(int steps);
    logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] l;
    repeat (steps) begin
      repeat ($urandom_range(100, 600)) @(negedge i_clk);
      l = i_limit;
      l[$urandom_range(0, 7)] += CREDIT_W'($urandom_range(1, 20));
      set_limit(l);
    end
  endtask

  // Link drop, partner reset and port reset
  task automatic link_drop(int cycles);
    @(negedge i_clk);
    i_link_up = 1'b0;
    drop_gen++;
    chan.delete();
    fwd_chan.delete();
    repeat (cycles) @(negedge i_clk);
    partner_reset();
    i_link_up = 1'b1;
  endtask

  task automatic partner_port_reset(int cycles);
    @(negedge i_clk);
    partner.state = HS_DOWN;
    partner_down  = cycles;
    foreach (partner_used[v]) partner_used[v] = 0;
    chan.delete();
  endtask

  task automatic dut_port_reset(int cycles);
    @(negedge i_clk);
    i_port_rst = 1'b1;
    drop_gen++;
    repeat (cycles) @(negedge i_clk);
    i_port_rst = 1'b0;
  endtask

  task automatic wait_active(int limit);
    int waited = 0;
    while (o_link_state != LINK_ACTIVE && waited < limit) begin
      @(negedge i_clk);
      waited++;
    end
    if (o_link_state != LINK_ACTIVE) fail("link did not become ACTIVE");
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    repeat (3000) begin
      @(negedge i_clk);
      if (stq.size() == 0 && commit_q.size() == 0 && !i_mtx_valid) break;
    end
    repeat (200) @(negedge i_clk);
  endtask

  // ---------------------------------------------------------------------
  // Early-end checks on the retry instance
  // Every way a packet may end early at the staging head is sent once: a short
  // final beat of 4 bytes, the head cell alone (128 bytes) and a packet cut at
  // its LEN. The expected room is counted here from the beats charged and sent.
  int early_held = 0;
  int early_pkts = 0;
  int early_pend = 0;
  bit early_done = 1'b0;

  function automatic int early_room();
    int beats = REPLAY_BEATS - early_held - early_pend;
    int entries = REPLAY_BEATS - 1 - early_pkts - ((early_pend > 0) ? 1 : 0);
    return (beats < entries) ? beats : entries;
  endfunction

  // Send one packet of LEN words, ending after the given beats with the last
  // beat's byte count
  task automatic early_packet(string name, int vl, int len, int sent, int last_bytes, bit stomp);
    int booked = (len * 4 + 127) / 128;
    int unsent = booked - sent;
    int last_pop = 0;
    bit [63:0] h;

    // Charge the packet as the allocator does
    @(negedge i_clk);
    rt_charge.valid = 1'b1;
    rt_charge.vl = VL_W'(vl);
    rt_charge.credits = PKT_CREDITS_W'(blocks_of(len));
    rt_charge.beats = BEATS_W'(booked);
    @(negedge i_clk);
    rt_charge = '0;
    early_pend = booked;
    repeat (2) @(negedge i_clk);
    if (int'(rt_room) != early_room()) begin
      fail($sformatf("%s: replay room %0d after the charge, expected %0d", name, rt_room,
                     early_room()));
    end

    // Offer the beats, one a pop
    for (int i = 0; i < sent; i++) begin
      rt_st_valid = 1'b1;
      rt_st_data = random_beat();
      if (i == 0) begin
        h = rt_st_data[63:0];
        h[0] = 1'b0;
        h[19:9] = 11'(len);
        rt_st_data[63:0] = h;
      end
      rt_st_sb = '0;
      rt_st_sb.start = (i == 0);
      rt_st_sb.last = (i == sent - 1);
      rt_st_sb.bytes = BYTES_W'((i == sent - 1) ? last_bytes : 128);
      rt_st_sb.vl = VL_W'(vl);
      rt_st_sb.stomp = rt_st_sb.last && stomp;
      @(posedge i_clk);
      while (!rt_st_pop) @(posedge i_clk);
      last_pop = cycle;
      @(negedge i_clk);
    end
    rt_st_valid = 1'b0;
    rt_st_sb = '0;
    early_held += sent;
    early_pkts++;
    early_pend = 0;

    // The return is counted in the cycle after the last beat and shown a cycle later
    while (cycle < last_pop + 2) @(negedge i_clk);
    if (int'(rt_room) != early_room()) begin
      fail($sformatf("%s: replay room %0d two cycles after the last beat, expected %0d (%0d unsent beats)",
                     name, rt_room, early_room(), unsent));
    end
    repeat (6) @(negedge i_clk);
    if (int'(rt_room) != early_room()) begin
      fail($sformatf("%s: replay room %0d after settling, expected %0d", name, rt_room,
                     early_room()));
    end
    $display("[%0d] early end, %s: %0d of %0d beats sent, replay room %0d", cycle, name, sent,
             booked, rt_room);
  endtask

  initial begin
    int waited = 0;
    @(posedge i_rst_n);
    while (!(rt_state == LINK_ACTIVE && rt_ready) && waited < 4000) begin
      @(negedge i_clk);
      waited++;
    end
    if (rt_state != LINK_ACTIVE) begin
      fail("retry instance did not become ACTIVE");
    end else begin
      repeat (20) @(negedge i_clk);
      if (int'(rt_room) != early_room())
        fail($sformatf("empty replay room %0d, expected %0d", rt_room, early_room()));
      early_packet("whole packet", 0, 1040, 33, 16, 1'b0);
      early_packet("short final beat after 3 beats", 1, 256, 4, 4, 1'b1);
      early_packet("short final beat after the first", 2, 300, 2, 4, 1'b1);
      early_packet("short final beat as the last booked", 6, 256, 8, 4, 1'b1);
      early_packet("head cell alone", 3, 256, 1, 128, 1'b1);
      early_packet("head cell alone of a one-beat packet", 4, 16, 1, 128, 1'b1);
      early_packet("cut at LEN", 5, 100, 4, 16, 1'b1);
    end
    early_done = 1'b1;
  end

  initial begin
    automatic int sum_tx = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace=%d", trace_from));
    void'($urandom(seed));
    $display("tb_tx_link: seed %0d", seed);

    i_cfg = '0;
    i_cfg.ctl_interval = 16'd200;
    i_cfg.ctl_threshold = CREDIT_W'(8);
    i_cfg.link_quiet = 16'd64;
    partner.state = HS_DOWN;
    dut_m.state = HS_DOWN;
    foreach (partner_used[v]) partner_used[v] = 0;
    foreach (partner_blocks[v]) partner_blocks[v] = 0;
    foreach (sent_pcs[v]) sent_pcs[v] = 0;
    foreach (tx_pkt_lane_cnt[l]) tx_pkt_lane_cnt[l] = 0;
    foreach (rx_pkt_lane_cnt[l]) rx_pkt_lane_cnt[l] = 0;
    set_limit('0);

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);

    // Link up and handshake
    partner_reset();
    i_link_up = 1'b1;
    wait_active(2000);
    $display("[%0d] link ACTIVE after init handshake", cycle);

    // Traffic with back-pressure, staging gaps and limit changes
    traffic_on = 1'b1;
    bump_limits(20);
    $display("[%0d] traffic: %0d packets in, %0d delivered, %0d control beats", cycle, pkts_in,
             pkts_ok, ctl_seen);

    // Link drops in mid-traffic
    for (int i = 0; i < 6; i++) begin
      repeat ($urandom_range(50, 800)) @(negedge i_clk);
      link_drop($urandom_range(1, 30));
      wait_active(3000);
      $display("[%0d] link drop %0d recovered: %0d delivered, %0d flushed", cycle, i + 1, pkts_ok,
               flush_seen);
    end

    // Partner resets alone: the DUT must restart exactly once each
    for (int i = 0; i < 4; i++) begin
      automatic int restarts_before = dut_restarts_seen;
      repeat ($urandom_range(200, 900)) @(negedge i_clk);
      partner_port_reset($urandom_range(5, 40));
      repeat (600) @(negedge i_clk);
      wait_active(3000);
      repeat (300) @(negedge i_clk);
      if (dut_restarts_seen - restarts_before != 1) begin
        fail($sformatf("partner reset caused %0d DUT restarts", dut_restarts_seen - restarts_before
             ));
      end
      $display("[%0d] partner reset %0d: DUT restarted %0d time(s)", cycle, i + 1,
               dut_restarts_seen - restarts_before);
    end

    // Partner resets answered at once, so that packets committed before the
    // DUT's restart still reach its staging head after it is ACTIVE again
    fast_partner = 1'b1;
    chan_delay = 2;
    load_pct = 90;
    for (int i = 0; i < 8; i++) begin
      repeat ($urandom_range(200, 500)) @(negedge i_clk);
      partner_port_reset(1);
      wait_active(3000);
    end
    repeat (300) @(negedge i_clk);
    fast_partner = 1'b0;
    chan_delay = 8;
    load_pct = 60;
    $display("[%0d] fast partner restarts: %0d packets of an ended session reached the staging head while ACTIVE again",
             cycle, late_in_active);
    if (late_in_active == 0) fail("no packet of an ended session reached the staging head while ACTIVE");

    // Port resets of the DUT in mid-traffic
    for (int i = 0; i < 3; i++) begin
      repeat ($urandom_range(100, 700)) @(negedge i_clk);
      dut_port_reset($urandom_range(1, 20));
      wait_active(3000);
      $display("[%0d] port reset %0d recovered", cycle, i + 1);
    end

    // Link bounce with a full staging FIFO
    // The PCS holds ready low until admission has filled the staging FIFO, then
    // the link drops for one cycle with the shortest quiet time. No packet
    // committed before the drop may be sent after it.
    begin
      automatic int waited = 0;
      automatic int fill = 0;
      i_cfg.link_quiet = 16'd48;
      ready_pct = 0;
      traffic_on = 1'b1;
      while (stq.size() < STAGE_DEPTH - 8 && waited < 3000) begin
        @(negedge i_clk);
        waited++;
      end
      fill = stq.size();
      $display("[%0d] link bounce: staging FIFO holds %0d beats with the PCS not ready", cycle, fill);
      if (fill < STAGE_DEPTH / 2) fail($sformatf("link bounce: staging FIFO filled to %0d beats only", fill));
      link_drop(1);
      ready_pct = 70;
      wait_active(3000);
      repeat (300) @(negedge i_clk);
      $display("[%0d] link bounce recovered: %0d delivered, %0d flushed", cycle, pkts_ok, flush_seen);

      // A LINK_QUIET below the floor must still give the full quiet time
      i_cfg.link_quiet = 16'd8;
      link_drop(1);
      wait_active(3000);
      repeat (300) @(negedge i_clk);
      $display("[%0d] link bounce with LINK_QUIET 8 recovered", cycle);
      i_cfg.link_quiet = 16'd64;
    end

    // Partner restart with the PCS stalled
    // The PCS holds ready low until the transmit pipeline and staging are full,
    // then the partner restarts and ready returns 150 cycles later. Only the
    // beat offered before the restart may leave before the first control beat.
    for (int i = 0; i < 4; i++) begin
      automatic int waited = 0;
      automatic int restarts_before = dut_restarts_seen;
      automatic int flushed_before = flush_seen;
      repeat ($urandom_range(100, 400)) @(negedge i_clk);
      ready_pct = 0;
      while (stq.size() < STAGE_DEPTH / 2 && waited < 3000) begin
        @(negedge i_clk);
        waited++;
      end
      partner_port_reset(1);
      while (dut_restarts_seen == restarts_before && waited < 6000) begin
        @(negedge i_clk);
        waited++;
      end
      if (dut_restarts_seen == restarts_before) fail("stalled restart: the DUT did not restart");
      repeat (150) @(negedge i_clk);
      ready_pct = 70;
      wait_active(3000);
      repeat (300) @(negedge i_clk);
      $display("[%0d] stalled restart %0d: %0d packets flushed, %0d offered beats sent after restarts so far",
               cycle, i + 1, flush_seen - flushed_before, beats_past_restart);
    end

    // Threshold beats: long interval, limits moving
    i_cfg.ctl_interval = 16'd3000;
    repeat (30) begin
      logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] l;
      repeat ($urandom_range(50, 300)) @(negedge i_clk);
      l = i_limit;
      l[$urandom_range(0, 7)] += CREDIT_W'($urandom_range(1, 30));
      set_limit(l);
    end
    $display("[%0d] threshold phase: %0d control beats", cycle, ctl_seen);

    // Interval exactness without back-pressure and with still limits
    drain();
    i_cfg.ctl_interval = 16'd150;
    ready_since_ctl = 0;
    ready_pct = 100;
    repeat (400) @(negedge i_clk);
    check_gap_min = 1'b1;
    traffic_on = 1'b1;
    repeat (3000) @(negedge i_clk);
    check_gap_min = 1'b0;
    ready_pct = 70;

    // Late copies of the partner's CONFIRM beat while ACTIVE and idle
    // Each must be answered with a control beat within ANSWER_CYCLES, long
    // before the interval, and must not restart the DUT.
    drain();
    i_cfg.ctl_interval = 16'd3000;
    ready_pct = 100;
    repeat (400) @(negedge i_clk);
    for (int i = 0; i < 5; i++) begin
      automatic int restarts_before = dut_restarts_seen;
      automatic int beats_before;
      automatic int delivered_at = -1;
      automatic ctl_t c;
      repeat ($urandom_range(100, 300)) @(negedge i_clk);
      c = partner_ctl();
      c.flags.init = 1'b1;
      c.flags.init_ack = 1'b1;
      chan.push_back('{cycle + 1, c});
      while (delivered_at < 0) begin
        @(posedge i_clk);
        if (i_ctl_valid && i_ctl.flags.init && i_ctl.flags.init_ack) delivered_at = cycle;
      end
      beats_before = ctl_seen;
      while (ctl_seen == beats_before && cycle < delivered_at + ANSWER_CYCLES) @(posedge i_clk);
      if (ctl_seen == beats_before) begin
        fail($sformatf("INIT with INIT_ACK in ACTIVE not answered within %0d cycles", ANSWER_CYCLES));
      end else begin
        $display("[%0d] late CONFIRM copy %0d answered %0d cycles after it arrived", cycle, i + 1,
                 cycle - delivered_at);
      end
      if (dut_restarts_seen != restarts_before || o_link_state != LINK_ACTIVE)
        fail("INIT with INIT_ACK in ACTIVE restarted the DUT");
    end
    i_cfg.ctl_interval = 16'd200;
    ready_pct = 70;

    // Drain and account for every packet
    drain();
    if (!early_done) fail("early-end checks did not finish");
    pkts_skipped += exp_data.size() + exp_mgmt.size();
    foreach (exp_data[i])
    if (!exp_data[i].risky && exp_data[i].gen == drop_gen) fail("packet never sent");
    foreach (tx_pkt_lane_cnt[l]) sum_tx += tx_pkt_lane_cnt[l];
    for (int l = 0; l < NUM_LANES; l++) begin
      if (tx_pkt_lane_cnt[l] != rx_pkt_lane_cnt[l]) begin
        fail($sformatf(
             "o_tx_pkt lane %0d counted %0d, PCS saw %0d", l, tx_pkt_lane_cnt[l], rx_pkt_lane_cnt[l]
             ));
      end
    end
    $display("%0d packets of an ended session reached the staging head while ACTIVE again",
             late_in_active);
    if (flush_seen != pkts_skipped) begin
      fail($sformatf("DISC_FLUSH counted %0d, packets not delivered %0d", flush_seen, pkts_skipped
           ));
    end
    $display(
        "%0d cycles: %0d data packets in, %0d delivered, %0d management, %0d flushed, %0d refunds, %0d control beats, %0d DUT restarts, %0d partner restarts",
        cycle, pkts_in, pkts_ok, mgmt_done, flush_seen, refunds, ctl_seen,
        dut_restarts_seen, partner_restarts);
    if (errors == 0) begin
      $display("TEST tx_link PASSED");
    end else begin
      $display("TEST tx_link FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
