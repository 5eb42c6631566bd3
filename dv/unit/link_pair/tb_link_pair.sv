// Link pair testbench
module tb_link_pair #(
    parameter bit RETRY_EN = 1'b1
);
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int SIDES = 2;
  localparam int CAP = 136;
  localparam int LAG = 24;
  localparam int NAK_SLACK = 400;
  localparam int LIVE_SLACK = 1500;
  localparam int LSN_MOD = 4096;
  localparam int MAX_TEST_ERRORS = 10;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  typedef enum {
    HS_DOWN,
    HS_INIT,
    HS_CONFIRM,
    HS_ACTIVE
  } hs_e;

  // Staging beat
  typedef struct {
    bit [BEAT_W-1:0] data;
    beat_sb_t        sb;
  } st_beat_t;

  // Committed packet
  typedef struct {
    int vl;
    int len;
    int beats;
    int sent_beats;
    bit stomp;
    int lsn;
    int session;
    int commit_session;
    longint commit_cycle;
    bit damaged;
    bit accepted;
    bit transmitted;
  } pkt_info_t;

  // Packet outstanding at a sender
  typedef struct {
    int id;
    int lsn;
    int beats;
    longint released;
  } win_t;

  // Beat in a channel
  typedef struct {
    bit [BEAT_W-1:0] data;
    int bytes;
    bit start;
    bit last;
    longint due;
  } wbeat_t;

  // Packet written to a receive buffer
  typedef struct {
    bit [BEAT_W-1:0] beat [MAX_PKT_BEATS];
    int              bytes[MAX_PKT_BEATS];
    int              n;
    int              lane;
    int              credits;
    bit              refused;
  } wpkt_t;

  // Commit asked for by a directed test
  typedef struct {
    int vl;
    int len;
    bit stomp;
    int cut;
  } order_t;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic port_rst[SIDES];
  logic link_up[SIDES];

  // Receive link ports
  logic rx_valid[SIDES];
  logic rx_start[SIDES];
  logic rx_end[SIDES];
  logic [BYTES_W-1:0] rx_bytes[SIDES];
  logic [BEAT_W-1:0] rx_data[SIDES];
  logic wr_valid[SIDES];
  logic wr_start[SIDES];
  logic wr_last[SIDES];
  logic [BYTES_W-1:0] wr_bytes[SIDES];
  logic [BEAT_W-1:0] wr_data[SIDES];
  logic [LANE_W-1:0] wr_lane[SIDES];
  logic [PKT_CREDITS_W-1:0] wr_credits[SIDES];
  logic wr_refused[SIDES];
  logic hdr_valid[SIDES];
  hdr_t hdr[SIDES];
  logic vrd_valid[SIDES];
  verdict_e vrd[SIDES];
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_rcvd[SIDES];
  logic ctl_valid[SIDES];
  ctl_t ctl[SIDES];
  logic [LSN_W-1:0] ack_lsn[SIDES];
  logic nak_req[SIDES];
  logic [LSN_W-1:0] nak_lsn[SIDES];
  rx_err_t rx_err[SIDES];
  logic [NUM_DISC-1:0] rx_disc[SIDES];
  logic rx_pkt[SIDES];
  logic [LANE_W-1:0] rx_pkt_lane[SIDES];

  // Transmit link ports
  logic st_valid[SIDES];
  logic [BEAT_W-1:0] st_data[SIDES];
  beat_sb_t st_sb[SIDES];
  logic st_pop[SIDES];
  logic tx_valid[SIDES];
  logic tx_start[SIDES];
  logic tx_end[SIDES];
  logic [BYTES_W-1:0] tx_bytes[SIDES];
  logic [BEAT_W-1:0] tx_data[SIDES];
  logic tx_ready[SIDES];
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit[SIDES];
  charge_t charge[SIDES];
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit[SIDES];
  logic [REPLAY_W:0] replay_room[SIDES];
  logic out_ready[SIDES];
  link_state_e link_state[SIDES];
  logic link_confirm[SIDES];
  logic link_active_nxt[SIDES];
  logic link_restart[SIDES];
  logic mtx_done[SIDES];
  logic [FLUSH_COUNT_W-1:0] tx_flush[SIDES];
  ecc_evt_t tx_ecc[SIDES];
  logic tx_ctl_bad[SIDES];
  logic tx_pkt[SIDES];
  logic [LANE_W-1:0] tx_pkt_lane[SIDES];

  // Two ports, each wired as the port wires its link layers
  for (genvar s = 0; s < SIDES; s++) begin : g_port
    iw_rx_link #(
        .RETRY_EN(RETRY_EN)
    ) u_rx_link (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_port_rst       (port_rst[s]),
        .i_link_up        (link_up[s]),
        .i_port           (PORT_W'(s)),
        .i_rx_valid       (rx_valid[s]),
        .i_rx_start       (rx_start[s]),
        .i_rx_end         (rx_end[s]),
        .i_rx_bytes       (rx_bytes[s]),
        .i_rx_data        (rx_data[s]),
        .i_cfg            (cfg),
        .i_link_state     (link_state[s]),
        .i_link_confirm   (link_confirm[s]),
        .i_link_active_nxt(link_active_nxt[s]),
        .i_link_restart   (link_restart[s]),
        .o_wr_valid       (wr_valid[s]),
        .o_wr_start       (wr_start[s]),
        .o_wr_last        (wr_last[s]),
        .o_wr_bytes       (wr_bytes[s]),
        .o_wr_data        (wr_data[s]),
        .o_wr_lane        (wr_lane[s]),
        .o_wr_credits     (wr_credits[s]),
        .o_wr_idle        (),
        .i_wr_refused     (wr_refused[s]),
        .o_hdr_valid      (hdr_valid[s]),
        .o_hdr            (hdr[s]),
        .o_vrd_valid      (vrd_valid[s]),
        .o_vrd            (vrd[s]),
        .o_vrd_rewind     (),
        .o_blocks_rcvd    (blocks_rcvd[s]),
        .o_ctl_valid      (ctl_valid[s]),
        .o_ctl            (ctl[s]),
        .o_ack_lsn        (ack_lsn[s]),
        .o_nak_req        (nak_req[s]),
        .o_nak_lsn        (nak_lsn[s]),
        .o_rx_err         (rx_err[s]),
        .o_disc_evt       (rx_disc[s]),
        .o_rx_pkt         (rx_pkt[s]),
        .o_rx_pkt_lane    (rx_pkt_lane[s])
    );

    iw_tx_link #(
        .RETRY_EN(RETRY_EN)
    ) u_tx_link (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_port           (PORT_W'(s)),
        .i_port_rst       (port_rst[s]),
        .i_link_up        (link_up[s]),
        .i_cfg            (cfg),
        .i_st_valid       (st_valid[s]),
        .i_st_data        (st_data[s]),
        .i_st_sb          (st_sb[s]),
        .o_st_pop         (st_pop[s]),
        .o_tx_valid       (tx_valid[s]),
        .o_tx_start       (tx_start[s]),
        .o_tx_end         (tx_end[s]),
        .o_tx_bytes       (tx_bytes[s]),
        .o_tx_data        (tx_data[s]),
        .i_tx_ready       (tx_ready[s]),
        .i_ctl_valid      (ctl_valid[s]),
        .i_ctl            (ctl[s]),
        .i_ack_lsn        (ack_lsn[s]),
        .i_nak_req        (nak_req[s]),
        .i_nak_lsn        (nak_lsn[s]),
        .i_limit          (limit[s]),
        .i_charge         (charge[s]),
        .i_refund         ('0),
        .o_credit         (credit[s]),
        .o_replay_room    (replay_room[s]),
        .o_ready          (out_ready[s]),
        .o_link_state     (link_state[s]),
        .o_link_confirm   (link_confirm[s]),
        .o_link_active_nxt(link_active_nxt[s]),
        .o_link_restart   (link_restart[s]),
        .i_mtx_valid      (1'b0),
        .i_mtx_data       ('0),
        .i_mtx_bytes      (9'd64),
        .o_mtx_done       (mtx_done[s]),
        .o_flush_count    (tx_flush[s]),
        .o_ecc            (tx_ecc[s]),
        .o_ctl_bad        (tx_ctl_bad[s]),
        .o_tx_pkt         (tx_pkt[s]),
        .o_tx_pkt_lane    (tx_pkt_lane[s])
    );
  end

  always #5 clk = !clk;

  // Input buffer refusal of a start beat, drawn each cycle
  bit refuse_now[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_refuse
    assign wr_refused[s] = wr_valid[s] && wr_start[s] && refuse_now[s];
  end

  // Run state
  longint cycle = 0;
  int errors = 0;
  int test_errors = 0;
  string test_name = "setup";
  bit abort = 1'b0;
  longint test_deadline = 0;
  int ctl_lag = VRD_LAT + 8;
  int replay_lag = 8;
  string failed_tests[$];
  int tests_run = 0;
  bit trace = 1'b0;

  // Seed of the run and of each random process
  int seed = 1;
  bit drive_seeded = 1'b0;
  bit watch_seeded = 1'b0;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] last_blocks_shown[SIDES];
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] last_credit_shown[SIDES];

  // Traffic knobs per side
  bit traffic[SIDES];
  int budget[SIDES];
  int load_pct[SIDES];
  int ready_pct[SIDES];
  int small_pct[SIDES];
  int max_len[SIDES];
  bit [NUM_DATA_VLS-1:0] vl_mask[SIDES];
  int drain_pct[SIDES];
  int stomp_pct[SIDES];
  int refuse_pm[SIDES];
  order_t orders[SIDES][$];

  // Channel knobs, indexed by the sending side
  int delay[SIDES];
  int drop_pm[SIDES];
  int corrupt_pm[SIDES];
  bit drop_init_only[SIDES];
  bit drop_confirm[SIDES];
  bit drop_active_ctl[SIDES];
  int drop_nak_left[SIDES];
  int corrupt_lsn[SIDES];
  int corrupt_lsn_left[SIDES];
  int corrupt_data_left[SIDES];
  int time_after_bad[SIDES];
  ctl_t inject_q[SIDES][$];

  // Channel state
  wbeat_t chan[SIDES][$];
  longint last_due[SIDES];
  bit wire_open[SIDES];
  bit wire_is_data[SIDES];
  longint wire_key[SIDES];
  bit wire_drop_pkt[SIDES];
  bit wire_corrupt_pkt[SIDES];
  bit timed_pending[SIDES];
  longint bad_last_due[SIDES];

  // Packets by side and identifier
  pkt_info_t pkts[longint];
  int next_id[SIDES];
  st_beat_t stq[SIDES][$];

  // Sender model
  int snd_session[SIDES];
  int snd_next_lsn[SIDES];
  win_t win[SIDES][$];
  int last_new_id[SIDES];
  bit in_pass[SIDES];
  int last_replay_lsn[SIDES];
  bit req_pending[SIDES];
  bit spare_req[SIDES];
  bit unseen_req[SIDES];
  int unseen_lsn[SIDES];
  bit wire_new[SIDES];
  longint last_req[SIDES];
  longint req_cycle[SIDES];
  longint timer_base[SIDES];
  longint last_timeout_pass[SIDES];
  longint last_pass_start[SIDES];
  bit late_reported[SIDES];
  int sent_blocks[SIDES][NUM_DATA_VLS];
  int unacc[SIDES][NUM_DATA_VLS];
  int outstanding_beats[SIDES];
  int outstanding_pkts[SIDES];
  longint restart_cycle[SIDES];

  // Receiver model
  int rcv_e[SIDES];
  longint e_hist_cycle[SIDES][$];
  int e_hist_val[SIDES][$];
  int r_model[SIDES][NUM_DATA_VLS];
  longint r_changed[SIDES];
  int last_acc_id[SIDES];
  int held[SIDES][NUM_DATA_VLS];
  int held_q[SIDES][$];
  int held_n[SIDES][$];
  longint held_t[SIDES][$];
  int prev_blocks[SIDES][NUM_DATA_VLS];
  int pend[SIDES][NUM_DATA_VLS];
  longint absorb_until[SIDES];
  bit nak_on[SIDES];
  longint nak_off_cycle[SIDES];
  // Requests for a NAK not yet answered, by the cycle of their verdict or drop,
  // and the cycles in which each port assembled the control beats still in its
  // transmit pipeline
  longint bad_since_nak[SIDES][$];
  longint naks_owed[SIDES][$];
  longint ctl_issued[SIDES][$];
  longint last_nak_cycle[SIDES];
  longint nak_due_by[SIDES];
  wpkt_t wr_cur[SIDES];
  bit wr_open[SIDES];
  wpkt_t written[SIDES][$];
  ctl_t ctl_q[SIDES][$];
  longint ctl_q_due[SIDES][$];
  longint in_last[longint];

  // Handshake model
  hs_e hs[SIDES];
  longint hs_hist_cycle[SIDES][$];
  hs_e hs_hist_state[SIDES][$];
  longint down_release[SIDES];
  int model_restarts[SIDES];
  int dut_restarts[SIDES];
  int init_only_rcvd[SIDES];

  // Limits given to each transmit link
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] lim_hist[SIDES][$];
  longint lim_hist_cycle[SIDES][$];

  // Control beat flags waiting for the handshake model to catch up
  ctl_flags_t flag_chk[SIDES][$];
  longint flag_chk_cycle[SIDES][$];

  // Wire assembly at each transmit output
  bit need_active_beat[SIDES];
  bit [BEAT_W-1:0] tx_beats[SIDES][$];
  int tx_nbytes[SIDES][$];

  // Persistent mismatch timers
  longint ls_since[SIDES];
  longint room_event[SIDES];
  longint blocks_since[SIDES];
  longint credit_since[SIDES];

  // Counts
  int committed[SIDES];
  int accepted[SIDES];
  int stomps[SIDES];
  int new_sent[SIDES];
  int replays[SIDES];
  int passes[SIDES];
  int timeout_passes[SIDES];
  int naks_taken[SIDES];
  int naks_sent[SIDES];
  int ctl_sent[SIDES];
  int bad_verdicts[SIDES];
  int refused_pkts[SIDES];
  int seq_verdicts[SIDES];
  int disc_seq[SIDES];
  int disc_hdr[SIDES];
  int flushed[SIDES];
  int lost[SIDES];
  int wraps[SIDES];
  int resync_moved[SIDES];
  int beats_dropped[SIDES];
  int beats_corrupted[SIDES];
  int seq_drop_offsets[int];

`include "tb_link_pair_check.svh"

  // ---------------------------------------------------------------------
  // Clear every model and knob
  function automatic void clear_state();
    pkts.delete();
    in_last.delete();
    for (int s = 0; s < SIDES; s++) begin
      traffic[s] = 1'b0;
      budget[s] = 0;
      load_pct[s] = 60;
      ready_pct[s] = 90;
      small_pct[s] = 50;
      max_len[s] = 1040;
      vl_mask[s] = '1;
      drain_pct[s] = 30;
      stomp_pct[s] = 0;
      refuse_pm[s] = 0;
      refuse_now[s] = 1'b0;
      orders[s].delete();
      delay[s] = 6;
      drop_pm[s] = 0;
      corrupt_pm[s] = 0;
      drop_init_only[s] = 1'b0;
      drop_confirm[s] = 1'b0;
      drop_active_ctl[s] = 1'b0;
      drop_nak_left[s] = 0;
      corrupt_lsn[s] = -1;
      corrupt_lsn_left[s] = 0;
      corrupt_data_left[s] = 0;
      time_after_bad[s] = 0;
      inject_q[s].delete();
      chan[s].delete();
      last_due[s] = 0;
      wire_open[s] = 1'b0;
      wire_is_data[s] = 1'b0;
      wire_drop_pkt[s] = 1'b0;
      wire_corrupt_pkt[s] = 1'b0;
      timed_pending[s] = 1'b0;
      next_id[s] = 0;
      stq[s].delete();
      snd_session[s] = 0;
      snd_next_lsn[s] = 0;
      win[s].delete();
      last_new_id[s] = -1;
      in_pass[s] = 1'b0;
      last_replay_lsn[s] = 0;
      req_pending[s] = 1'b0;
      spare_req[s] = 1'b0;
      unseen_req[s] = 1'b0;
      unseen_lsn[s] = 0;
      wire_new[s] = 1'b0;
      last_req[s] = -1_000_000;
      req_cycle[s] = 0;
      timer_base[s] = cycle;
      last_timeout_pass[s] = cycle;
      last_pass_start[s] = cycle;
      late_reported[s] = 1'b0;
      outstanding_beats[s] = 0;
      outstanding_pkts[s] = 0;
      restart_cycle[s] = cycle;
      e_hist_cycle[s].delete();
      e_hist_val[s].delete();
      rcv_e[s] = 0;
      r_changed[s] = cycle;
      last_acc_id[s] = -1;
      held_q[s].delete();
      held_n[s].delete();
      held_t[s].delete();
      absorb_until[s] = 0;
      nak_on[s] = 1'b0;
      nak_off_cycle[s] = cycle;
      bad_since_nak[s].delete();
      naks_owed[s].delete();
      ctl_issued[s].delete();
      last_nak_cycle[s] = -1_000_000;
      nak_due_by[s] = 0;
      wr_open[s] = 1'b0;
      written[s].delete();
      ctl_q[s].delete();
      ctl_q_due[s].delete();
      hs[s] = HS_DOWN;
      hs_hist_cycle[s].delete();
      hs_hist_state[s].delete();
      down_release[s] = cycle;
      model_restarts[s] = 0;
      dut_restarts[s] = 0;
      init_only_rcvd[s] = 0;
      lim_hist[s].delete();
      lim_hist_cycle[s].delete();
      flag_chk[s].delete();
      flag_chk_cycle[s].delete();
      tx_beats[s].delete();
      tx_nbytes[s].delete();
      need_active_beat[s] = 1'b0;
      ls_since[s] = 0;
      room_event[s] = cycle;
      blocks_since[s] = 0;
      credit_since[s] = 0;
      committed[s] = 0;
      accepted[s] = 0;
      stomps[s] = 0;
      new_sent[s] = 0;
      replays[s] = 0;
      passes[s] = 0;
      timeout_passes[s] = 0;
      naks_taken[s] = 0;
      naks_sent[s] = 0;
      ctl_sent[s] = 0;
      bad_verdicts[s] = 0;
      refused_pkts[s] = 0;
      seq_verdicts[s] = 0;
      disc_seq[s] = 0;
      disc_hdr[s] = 0;
      flushed[s] = 0;
      lost[s] = 0;
      wraps[s] = 0;
      resync_moved[s] = 0;
      beats_dropped[s] = 0;
      beats_corrupted[s] = 0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        sent_blocks[s][v] = 0;
        unacc[s][v] = 0;
        r_model[s][v] = 0;
        held[s][v] = 0;
        prev_blocks[s][v] = 0;
        pend[s][v] = 0;
      end
    end
    seq_drop_offsets.delete();
  endfunction

  // ---------------------------------------------------------------------
  // Commit one packet when credit and replay room allow, as the allocator does
  function automatic bit try_commit(int s, order_t o);
    int blocks;
    int beats;
    int nb;
    int id;
    pkt_info_t info;
    blocks = blocks_of(o.len);
    beats = beats_of(o.len);
    nb = (o.cut > 0) ? o.cut : beats;
    if (out_ready[s] !== 1'b1 || int'(credit[s][o.vl]) < blocks) return 1'b0;
    if (RETRY_EN && int'(replay_room[s]) < beats) return 1'b0;
    id = next_id[s]++;
    if (trace) $display("[%0d] port %0d commits packet %0d on VL %0d, %0d blocks, credit %0d", cycle, s, id, o.vl, blocks, credit[s][o.vl]);
    charge[s].valid = 1'b1;
    charge[s].vl = VL_W'(o.vl);
    charge[s].credits = PKT_CREDITS_W'(blocks);
    charge[s].beats = BEATS_W'(beats);
    info.vl = o.vl;
    info.len = o.len;
    info.beats = beats;
    info.sent_beats = nb;
    info.stomp = o.stomp;
    info.lsn = -1;
    info.session = -1;
    info.commit_session = snd_session[s];
    info.commit_cycle = cycle;
    info.damaged = 1'b0;
    info.accepted = 1'b0;
    info.transmitted = 1'b0;
    pkts[key_of(s, id)] = info;
    committed[s]++;

    // Stage its beats, a cut packet ends early with a stomped CRC
    for (int b = 0; b < nb; b++) begin
      st_beat_t sbeat;
      sbeat.data = packet_beat(s, id, b, o.vl, o.len);
      sbeat.sb = '0;
      sbeat.sb.start = (b == 0);
      sbeat.sb.last = (b == nb - 1);
      if (b < nb - 1) sbeat.sb.bytes = BYTES_W'(BEAT_BYTES);
      else if (o.cut > 0) sbeat.sb.bytes = BYTES_W'(64);
      else sbeat.sb.bytes = BYTES_W'(o.len * 4 - BEAT_BYTES * (beats - 1));
      sbeat.sb.vl = VL_W'(o.vl);
      sbeat.sb.stomp = o.stomp && (b == nb - 1);
      sbeat.sb.src = PORT_W'(s);
      stq[s].push_back(sbeat);
    end

    // Replay room and credit in flight
    if (RETRY_EN) begin
      outstanding_beats[s] += beats;
      outstanding_pkts[s]++;
      if (outstanding_pkts[s] >= REPLAY_BEATS) begin
        fail($sformatf("port %0d committed packet %0d with %0d packets outstanding", s, id, outstanding_pkts[s]));
      end
      room_event[s] = cycle;
      if (outstanding_beats[s] > REPLAY_BEATS) begin
        fail($sformatf("port %0d committed packet %0d past its replay room: %0d beats outstanding",
                       s, id, outstanding_beats[s]));
      end
    end
    unacc[s][o.vl] += blocks;
    return 1'b1;
  endfunction

  function automatic int random_len(int s);
    int r;
    r = $urandom_range(99, 0);
    if (r < small_pct[s]) return 16;
    if (r < small_pct[s] + 25) return $urandom_range(64, 16);
    return $urandom_range(max_len[s], 16);
  endfunction

  function automatic int random_vl(int s);
    int v;
    do v = $urandom_range(NUM_DATA_VLS - 1, 0); while (!vl_mask[s][v]);
    return v;
  endfunction

  // ---------------------------------------------------------------------
  // Channel: delay, drop and corrupt single beats, in order
  function automatic bit [BEAT_W-1:0] flip_bit(bit [BEAT_W-1:0] d, int lo, int nbytes);
    int k;
    k = $urandom_range(nbytes - 1, lo);
    d[8*k+$urandom_range(7, 0)] ^= 1'b1;
    return d;
  endfunction

  function automatic void chan_push(int s, bit [BEAT_W-1:0] d, int nbytes, bit start, bit last);
    wbeat_t w;
    bit drop;
    bit corrupt;
    bit ctl_beat;
    drop = 1'b0;
    corrupt = 1'b0;
    ctl_beat = start && last && d[0] == 1'b1;

    // Decide the fate of a packet at its first beat
    if (start) begin
      wire_drop_pkt[s] = 1'b0;
      wire_corrupt_pkt[s] = 1'b0;
      wire_is_data[s] = (d[0] == 1'b0);
      if (ctl_beat) begin
        ctl_t c;
        c = ctl_t'(d[CTL_OFFSET+:$bits(ctl_t)]);
        if (c.flags.init && !c.flags.init_ack && drop_init_only[s]) wire_drop_pkt[s] = 1'b1;
        if (c.flags.init && c.flags.init_ack && drop_confirm[s]) wire_drop_pkt[s] = 1'b1;
        if (!c.flags.init && drop_active_ctl[s]) wire_drop_pkt[s] = 1'b1;
        if (c.flags.nak_vld && drop_nak_left[s] > 0) begin
          drop_nak_left[s]--;
          wire_drop_pkt[s] = 1'b1;
          note($sformatf("channel drops a NAK of port %0d, NAK_LSN %0d", s, c.nak_lsn));
        end
      end else if (wire_is_data[s]) begin
        int lsn;
        lsn = int'(d[31:20]);
        wire_key[s] = key_of(s, int'(d[95:64]));
        if (corrupt_data_left[s] > 0) begin
          corrupt_data_left[s]--;
          wire_corrupt_pkt[s] = 1'b1;
        end
        if (corrupt_lsn_left[s] > 0 && lsn == corrupt_lsn[s]) begin
          corrupt_lsn_left[s]--;
          wire_corrupt_pkt[s] = 1'b1;
          note($sformatf("channel corrupts LSN %0d from port %0d", lsn, s));
        end
      end
    end
    drop = wire_drop_pkt[s] || ($urandom_range(999, 0) < drop_pm[s]);
    corrupt = (wire_corrupt_pkt[s] && last) || ($urandom_range(999, 0) < corrupt_pm[s]);
    if (drop) beats_dropped[s]++;
    if (corrupt && !drop) beats_corrupted[s]++;
    if ((drop || corrupt) && wire_is_data[s] && pkts.exists(wire_key[s])) pkts[wire_key[s]].damaged = 1'b1;
    if (drop) return;

    w.data = d;
    w.bytes = nbytes;
    w.start = start;
    w.last = last;
    if (corrupt) w.data = flip_bit(w.data, (start && !ctl_beat) ? 16 : (ctl_beat ? 8 : 0), nbytes);
    w.due = cycle + delay[s];
    if (timed_pending[s]) begin
      if (w.due < bad_last_due[s] + time_after_bad[s]) w.due = bad_last_due[s] + time_after_bad[s];
      timed_pending[s] = 1'b0;
    end
    if (w.due <= last_due[s]) w.due = last_due[s] + 1;
    last_due[s] = w.due;
    if (corrupt && last && wire_is_data[s] && time_after_bad[s] > 0) begin
      timed_pending[s] = 1'b1;
      bad_last_due[s] = w.due;
    end
    chan[s].push_back(w);
  endfunction

  // ---------------------------------------------------------------------
  // Drive the ports at the falling edge
  always @(negedge clk) begin
    if (!drive_seeded) begin
      process::self().srandom(seed * 16 + 1);
      drive_seeded = 1'b1;
    end
    for (int s = 0; s < SIDES; s++) begin
      automatic int x;
      x = 1 - s;

      // Draw the buffer's refusal for the next start beat
      refuse_now[s] = 1'b0;
      if (RETRY_EN && refuse_pm[s] > 0) refuse_now[s] = ($urandom_range(999, 0) < refuse_pm[s]);

      // Channel from the partner into this receive link
      rx_valid[s] = 1'b0;
      rx_start[s] = 1'b0;
      rx_end[s] = 1'b0;
      if (chan[x].size() > 0 && chan[x][0].due <= cycle + 1) begin
        automatic wbeat_t w;
        w = chan[x].pop_front();
        rx_valid[s] = 1'b1;
        rx_start[s] = w.start;
        rx_end[s] = w.last;
        rx_bytes[s] = BYTES_W'(w.bytes);
        rx_data[s] = w.data;
      end

      // Drain the buffer and advertise the limit
      // Cells of a packet still waiting for its verdict stay held, because the receive link
      // withdraws the blocks of a bad packet and a limit once advertised must not move back.
      if (held_q[s].size() > 0 && $urandom_range(99, 0) < drain_pct[s]) begin
        automatic int v = held_q[s][0];
        automatic int n = held_n[s][0];
        if (cycle - held_t[s][0] >= 2 && held[s][v] - n >= pend[s][v]) begin
          void'(held_q[s].pop_front());
          void'(held_n[s].pop_front());
          void'(held_t[s].pop_front());
          held[s][v] -= n;
        end
      end
      if (rst_n) begin
        logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] l;
        count_held(s);
        for (int v = 0; v < NUM_DATA_VLS; v++)
          l[v] = CREDIT_W'(int'(blocks_rcvd[s][v]) + CAP - held[s][v]);
        if (lim_hist[s].size() == 0 || l != lim_hist[s][$]) begin
          for (int v = 0; v < NUM_DATA_VLS && lim_hist[s].size() != 0 && cycle >= absorb_until[s]; v++) begin
            automatic logic [CREDIT_W-1:0] step;
            step = l[v] - lim_hist[s][$][v];
            if (step[CREDIT_W-1]) begin
              fail($sformatf("port %0d buffer model moved LIMIT[%0d] back from %0d to %0d", s, v,
                             lim_hist[s][$][v], l[v]));
            end
          end
          lim_hist[s].push_back(l);
          lim_hist_cycle[s].push_back(cycle);
          while (lim_hist[s].size() > 64) begin
            void'(lim_hist[s].pop_front());
            void'(lim_hist_cycle[s].pop_front());
          end
        end
        limit[s] = l;
      end

      // Commit from the directed orders first, then at random
      charge[s] = '0;
      if (rst_n && !abort) begin
        if (orders[s].size() > 0) begin
          if (try_commit(s, orders[s][0])) void'(orders[s].pop_front());
        end else if (traffic[s] && budget[s] > 0 && $urandom_range(99, 0) < load_pct[s]) begin
          order_t o;
          o.vl = random_vl(s);
          o.len = random_len(s);
          o.stomp = ($urandom_range(99, 0) < stomp_pct[s]);
          o.cut = 0;
          if (try_commit(s, o)) budget[s]--;
        end
      end

      // Staging head and PCS ready
      st_valid[s] = (stq[s].size() > 0);
      if (stq[s].size() > 0) begin
        st_data[s] = stq[s][0].data;
        st_sb[s] = stq[s][0].sb;
      end else begin
        st_sb[s] = '0;
      end
      tx_ready[s] = ($urandom_range(99, 0) < ready_pct[s]);
    end
  end

  // ---------------------------------------------------------------------
  // Note when each port assembles a control beat
  // DOWN drops every beat in the transmit pipeline, so the record goes with it.
  logic ctl_issue[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_ctl_issue
    assign ctl_issue[s] = g_port[s].u_tx_link.ctl_issue;
  end

  // ---------------------------------------------------------------------
  // Watch the ports at the rising edge
  always @(posedge clk) begin
    if (!watch_seeded) begin
      process::self().srandom(seed * 16 + 2);
      watch_seeded = 1'b1;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (test_deadline > 0 && cycle > test_deadline && !abort) begin
      fail($sformatf("watchdog: the test ran past cycle %0d", test_deadline));
      abort = 1'b1;
    end
    for (int s = 0; s < SIDES; s++) begin
      automatic int x;
      x = 1 - s;
      if (!rst_n) continue;

      if (link_state[s] == LINK_DOWN) ctl_issued[s].delete();
      else if (ctl_issue[s] === 1'b1) ctl_issued[s].push_back(cycle);

      // Restart pulse of the port
      if (link_restart[s] === 1'b1) port_restarted(s);

      // Handshake model: DOWN while the link is down or the port in reset
      if (port_rst[s] || !link_up[s]) begin
        if (hs[s] != HS_DOWN) hs_set(s, HS_DOWN);
        down_release[s] = cycle;
        ctl_q[s].delete();
        ctl_q_due[s].delete();
        written[s].delete();
        wr_open[s] = 1'b0;
        for (int v = 0; v < NUM_DATA_VLS; v++) pend[s][v] = 0;
        if (port_rst[s]) begin
          held_q[s].delete();
          held_n[s].delete();
          held_t[s].delete();
          for (int v = 0; v < NUM_DATA_VLS; v++) begin
            held[s][v] = 0;
            prev_blocks[s][v] = 0;
          end
        end
      end else if (hs[s] == HS_DOWN && link_state[s] == LINK_INIT) begin
        if (cycle - down_release[s] < longint'(cfg.link_quiet))
          fail($sformatf("port %0d entered INIT %0d cycles after DOWN, quiet time %0d", s,
                         cycle - down_release[s], cfg.link_quiet));
        hs_restart(s);
        hs_set(s, HS_INIT);
      end

      // Transmit output: checks on the wire, then into the channel
      if (tx_valid[s] === 1'b1 && tx_ready[s]) begin
        if (!link_up[s] || port_rst[s]) fail($sformatf("port %0d sent a beat with the link down", s));
        if (tx_start[s]) begin
          if (tx_beats[s].size() != 0) fail($sformatf("port %0d started a packet inside a packet", s));
          tx_beats[s].delete();
          tx_nbytes[s].delete();
        end else if (tx_beats[s].size() == 0) begin
          fail($sformatf("port %0d sent a beat outside a packet", s));
        end
        if (!tx_end[s] && tx_bytes[s] != BEAT_BYTES) fail($sformatf("port %0d sent an inner beat of %0d bytes", s, tx_bytes[s]));
        if (tx_bytes[s] < 4 || tx_bytes[s] > BEAT_BYTES || tx_bytes[s] % 4 != 0)
          fail($sformatf("port %0d sent a beat of %0d bytes", s, tx_bytes[s]));
        tx_beats[s].push_back(tx_data[s]);
        tx_nbytes[s].push_back(int'(tx_bytes[s]));
        if (tx_start[s] && tx_data[s][0] == 1'b0) wire_start(s, tx_data[s]);
        chan_push(s, tx_data[s], int'(tx_bytes[s]), tx_start[s], tx_end[s]);
        wire_open[s] = !tx_end[s];
        if (tx_end[s]) begin
          if (tx_beats[s][0][0] == 1'b1) wire_ctl(s, tx_beats[s][0], tx_nbytes[s][0]);
          else wire_data(s, tx_beats[s], tx_nbytes[s]);
          tx_beats[s].delete();
          tx_nbytes[s].delete();
        end
      end else if (!wire_open[s] && inject_q[s].size() > 0) begin
        automatic ctl_t c = inject_q[s].pop_front();
        chan_push(s, make_ctl_beat(c), CTL_BYTES, 1'b1, 1'b1);
        note($sformatf("control beat with flags %08b injected toward port %0d", c.flags, x));
      end
      if (!link_up[s] || port_rst[s]) begin
        tx_beats[s].delete();
        wire_open[s] = 1'b0;
      end

      // Staging pops
      if (st_pop[s] === 1'b1) begin
        if (stq[s].size() == 0) fail($sformatf("port %0d popped an empty staging FIFO", s));
        else void'(stq[s].pop_front());
      end

      // Receive input: control beats with a good CRC, data tails for the lag
      if (rx_valid[s] && link_up[s] && !port_rst[s]) begin
        if (rx_start[s] && rx_end[s] && rx_data[s][0] == 1'b1 && rx_bytes[s] == CTL_BYTES) begin
          bit [BEAT_W-1:0] one[$];
          int nb[$];
          one.delete();
          nb.delete();
          one.push_back(rx_data[s]);
          nb.push_back(CTL_BYTES);
          if (word_at(rx_data[s], CTL_BYTES - 4) == crc_of(one, nb)) begin
            ack_arrived(s, ctl_t'(rx_data[s][CTL_OFFSET+:$bits(ctl_t)]));
            ctl_q[s].push_back(ctl_t'(rx_data[s][CTL_OFFSET+:$bits(ctl_t)]));
            ctl_q_due[s].push_back(cycle + ctl_lag);
          end
        end else if (rx_start[s] && rx_data[s][0] == 1'b0) begin
          in_last[key_of(x, int'(rx_data[s][95:64]))] = cycle;
        end
        if (rx_end[s] && !rx_start[s]) in_last[key_of(x, 0) | (longint'(1) << 40)] = cycle;
      end
      while (ctl_q[s].size() > 0 && ctl_q_due[s][0] <= cycle) begin
        void'(ctl_q_due[s].pop_front());
        if (hs[s] != HS_DOWN) ctl_arrived(s, ctl_q[s].pop_front());
        else void'(ctl_q[s].pop_front());
      end

      // Buffer writes and verdicts
      if (wr_valid[s] === 1'b1) begin
        if (wr_start[s]) begin
          if (wr_open[s]) written[s].push_back(wr_cur[s]);
          wr_cur[s].n = 0;
          wr_cur[s].lane = int'(wr_lane[s]);
          wr_cur[s].credits = int'(wr_credits[s]);
          wr_cur[s].refused = (wr_refused[s] === 1'b1);
          // A refused packet takes no credit, so it is never pending
          if (wr_cur[s].lane < NUM_DATA_VLS && !wr_cur[s].refused) begin
            pend[s][wr_cur[s].lane] += wr_cur[s].credits;
          end
          wr_open[s] = 1'b1;
        end
        if (wr_open[s] && wr_cur[s].n < MAX_PKT_BEATS) begin
          wr_cur[s].beat[wr_cur[s].n] = wr_data[s];
          wr_cur[s].bytes[wr_cur[s].n] = int'(wr_bytes[s]);
          wr_cur[s].n++;
        end
        if (wr_last[s] && wr_open[s]) begin
          written[s].push_back(wr_cur[s]);
          wr_open[s] = 1'b0;
        end
      end
      if (vrd_valid[s] === 1'b1) begin
        if (written[s].size() == 0) begin
          fail($sformatf("port %0d gave a verdict with no packet written", s));
        end else begin
          automatic wpkt_t p;
          p = written[s].pop_front();
          if (p.lane < NUM_DATA_VLS && !p.refused) pend[s][p.lane] -= p.credits;
          verdict(s, p, vrd[s]);
        end
      end

      // Events
      if (!$isunknown(tx_flush[s])) flushed[s] += int'(tx_flush[s]);
      if (rx_disc[s][DISC_SEQ] === 1'b1) begin
        disc_seq[s]++;
        if (RETRY_EN && hs[s] == HS_ACTIVE) begin
          nak_on[s] = 1'b1;
          bad_since_nak[s].push_back(cycle);
        end
      end
      if (rx_disc[s][DISC_BAD_HDR] === 1'b1) disc_hdr[s]++;
      if (tx_ecc[s] != '0) fail($sformatf("port %0d reported a replay ECC event", s));
      if (tx_ctl_bad[s] === 1'b1) fail($sformatf("port %0d took an ACK or NAK outside its window", s));

      cycle_checks(s);
      if (trace && credit[s] !== last_credit_shown[s]) begin
        $display("[%0d] port %0d credit %s", cycle, s, vl_counts(credit[s]));
        last_credit_shown[s] = credit[s];
      end
      if (trace && blocks_rcvd[s] !== last_blocks_shown[s]) begin
        $display("[%0d] port %0d blocks received %s", cycle, s, vl_counts(blocks_rcvd[s]));
        last_blocks_shown[s] = blocks_rcvd[s];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Test steps
  task automatic wait_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      if (abort) return;
    end
  endtask

  task automatic wait_active(int s, int limit_cycles);
    int waited;
    waited = 0;
    while (link_state[s] != LINK_ACTIVE && waited < limit_cycles && !abort) begin
      @(negedge clk);
      waited++;
    end
    if (link_state[s] != LINK_ACTIVE) fail($sformatf("port %0d did not become ACTIVE", s));
  endtask

  task automatic begin_test(string name, int budget_cycles);
    test_name = name;
    test_errors = 0;
    abort = 1'b0;
    tests_run++;
    @(negedge clk);
    rst_n = 1'b0;
    foreach (link_up[s]) begin
      link_up[s] = 1'b0;
      port_rst[s] = 1'b0;
    end
    repeat (4) @(negedge clk);
    clear_state();
    test_deadline = cycle + budget_cycles;
    cfg = '0;
    cfg.ctl_interval = 16'd96;
    cfg.ctl_threshold = CREDIT_W'(8);
    cfg.replay_timeout = 16'd800;
    cfg.link_quiet = 16'd64;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("[%0d] %s: start", cycle, name);
  endtask

  // Raise both links and wait for the handshake
  task automatic bring_up();
    foreach (link_up[s]) link_up[s] = 1'b1;
    wait_active(0, 4000);
    wait_active(1, 4000);
    wait_cycles(4 * LAG);
    if (!abort) note("both ports ACTIVE");
  endtask

  task automatic pulse_port_reset(int s, int n);
    @(negedge clk);
    port_rst[s] = 1'b1;
    repeat (n) @(negedge clk);
    port_rst[s] = 1'b0;
  endtask

  task automatic order(int s, int vl, int len, bit stomp = 1'b0, int cut = 0);
    order_t o;
    o.vl = vl;
    o.len = len;
    o.stomp = stomp;
    o.cut = cut;
    orders[s].push_back(o);
  endtask

  // Wait until every packet committed in a current session is accepted
  function automatic int undelivered(int x);
    int n;
    n = 0;
    for (int k = last_acc_id[1-x] + 1; k < next_id[x]; k++) begin
      if (pkts[key_of(x, k)].commit_cycle >= restart_cycle[x]) n++;
    end
    return n + orders[x].size();
  endfunction

  task automatic settle(int limit_cycles);
    int waited;
    waited = 0;
    while ((undelivered(0) != 0 || undelivered(1) != 0 || (traffic[0] && budget[0] > 0)
            || (traffic[1] && budget[1] > 0)) && waited < limit_cycles && !abort) begin
      wait_cycles(100);
      waited += 100;
    end
  endtask

  // Drain, then account for every packet and report
  task automatic end_test(int limit_cycles = 60000);
    foreach (drop_pm[s]) begin
      drop_pm[s] = 0;
      corrupt_pm[s] = 0;
    end
    settle(limit_cycles);
    foreach (traffic[s]) traffic[s] = 1'b0;
    wait_cycles(8 * LAG);
    if (!abort) begin
      for (int x = 0; x < SIDES; x++) begin
        int r;
        int never;
        r = 1 - x;
        never = 0;
        for (int k = last_acc_id[r] + 1; k < next_id[x]; k++) begin
          if (pkts[key_of(x, k)].commit_cycle < restart_cycle[x]) lost[x]++;
          else if (!RETRY_EN) lost[x]++;
          else never++;
        end
        if (never != 0) fail($sformatf("%0d packets of port %0d were never accepted", never, x));
        if (!RETRY_EN && lost[x] > flushed[x] + disc_hdr[r] + bad_verdicts[r] + beats_dropped[x])
          fail($sformatf("port %0d lost %0d packets, more than its partner dropped and it flushed", x, lost[x]));
        if (RETRY_EN && lost[x] > flushed[x])
          fail($sformatf("port %0d lost %0d packets at restarts and counted %0d as DISC_FLUSH", x,
                         lost[x], flushed[x]));
        if (link_state[x] != LINK_ACTIVE) fail($sformatf("port %0d ends in %s", x, link_state[x].name()));
        if (model_restarts[x] != dut_restarts[x])
          fail($sformatf("port %0d restarted %0d times, the handshake model %0d", x, dut_restarts[x],
                         model_restarts[x]));
      end
    end
    for (int s = 0; s < SIDES; s++) begin
      note($sformatf("port %0d: %0d committed, %0d sent new, %0d replayed in %0d passes (%0d on timeout), %0d accepted by the partner (%0d stomped)",
                     s, committed[s], new_sent[s], replays[s], passes[s], timeout_passes[s],
                     accepted[1-s], stomps[1-s]));
      note($sformatf("port %0d: %0d control beats, %0d NAKs sent, %0d taken, %0d bad verdicts, %0d sequence verdicts, %0d DISC_SEQ, %0d DISC_BAD_HDR, %0d DISC_FLUSH, %0d lost, %0d restarts, %0d LSN wraps",
                     s, ctl_sent[s], naks_sent[s], naks_taken[s], bad_verdicts[s], seq_verdicts[s], disc_seq[s],
                     disc_hdr[s], flushed[s], lost[s], dut_restarts[s], wraps[s]));
    end
    if (test_errors == 0) begin
      $display("[%0d] %s: passed", cycle, test_name);
    end else begin
      $display("[%0d] %s: FAILED with %0d errors", cycle, test_name, test_errors);
      failed_tests.push_back(test_name);
    end
    test_deadline = 0;
  endtask

  // Hold port 1 in CONFIRM while port 0 goes ACTIVE
  task automatic confirm_split();
    drop_confirm[0] = 1'b1;
    drop_active_ctl[0] = 1'b1;
    foreach (link_up[s]) link_up[s] = 1'b1;
    wait_active(0, 4000);
    wait_cycles(2 * LAG);
    if (hs[1] != HS_CONFIRM) fail($sformatf("port 1 is in %s, not CONFIRM", hs[1].name()));
  endtask

  // ---------------------------------------------------------------------
  // Directed tests of the specification's retry table
  task automatic t_init_ignores_active();
    int restarts_before;
    begin_test("init_ignores_active", 60000);
    bring_up();
    restarts_before = dut_restarts[1];
    order(0, 0, 16);
    while (new_sent[0] == 0 && !abort) @(negedge clk);
    pulse_port_reset(0, 3);
    wait_cycles(3 * int'(cfg.ctl_interval));
    wait_active(0, 6000);
    wait_active(1, 6000);
    wait_cycles(4 * LAG);
    if (!abort && dut_restarts[1] - restarts_before != 1)
      fail($sformatf("the partner restarted %0d times for one reset", dut_restarts[1] - restarts_before));
    traffic[0] = 1'b1;
    budget[0] = 100;
    end_test();
  endtask

  task automatic t_init_lost();
    int confirm_beats;
    begin_test("init_lost", 60000);
    drop_init_only[0] = 1'b1;
    drop_confirm[0] = 1'b1;
    foreach (link_up[s]) link_up[s] = 1'b1;
    confirm_beats = ctl_sent[0];
    repeat (6 * int'(cfg.ctl_interval)) begin
      @(negedge clk);
      if (link_state[0] == LINK_ACTIVE || link_state[1] == LINK_ACTIVE)
        fail("a port became ACTIVE while port 0's INIT beats were dropped");
      if (abort) break;
    end
    if (hs[0] != HS_CONFIRM) fail($sformatf("port 0 is in %s while it waits, not CONFIRM", hs[0].name()));
    if (ctl_sent[0] - confirm_beats < 3) fail("port 0 did not keep sending INIT with INIT_ACK");
    drop_init_only[0] = 1'b0;
    drop_confirm[0] = 1'b0;
    wait_active(0, 4000);
    wait_active(1, 4000);
    traffic[0] = 1'b1;
    traffic[1] = 1'b1;
    budget[0] = 100;
    budget[1] = 100;
    end_test();
  endtask

  task automatic t_init_copy();
    int restarts_before;
    ctl_t c;
    begin_test("init_copy", 60000);
    bring_up();
    restarts_before = dut_restarts[0];
    c = '0;
    c.flags.init = 1'b1;
    c.flags.init_ack = 1'b1;
    c.flags.limit_vld = 1'b1;
    c.limit = limit[1];
    repeat (4) inject_q[1].push_back(c);
    wait_cycles(200);
    if (dut_restarts[0] != restarts_before) fail("port 0 restarted on a copy of its partner's CONFIRM");
    if (link_state[0] != LINK_ACTIVE) fail("port 0 left ACTIVE on a copy of its partner's CONFIRM");
    traffic[0] = 1'b1;
    traffic[1] = 1'b1;
    budget[0] = 100;
    budget[1] = 100;
    end_test();
  endtask

  task automatic t_quiet_time();
    int r0, r1;
    begin_test("quiet_time", 60000);
    delay[0] = 20;
    delay[1] = 20;
    cfg.link_quiet = 16'd64;
    drop_confirm[0] = 1'b1;
    order(0, 1, 40);
    foreach (link_up[s]) link_up[s] = 1'b1;
    wait_active(0, 4000);
    while (new_sent[0] == 0 && !abort) @(negedge clk);
    r0 = dut_restarts[0];
    r1 = dut_restarts[1];
    if (hs[1] != HS_CONFIRM) note($sformatf("port 1 is in %s at the reset", hs[1].name()));
    pulse_port_reset(0, 2);
    drop_confirm[0] = 1'b0;
    wait_cycles(6 * int'(cfg.ctl_interval));
    wait_active(0, 6000);
    wait_active(1, 6000);
    wait_cycles(4 * LAG);
    if (!abort && (dut_restarts[0] - r0 != 1 || dut_restarts[1] - r1 != 1))
      fail($sformatf("restarts after the reset: port 0 %0d, port 1 %0d, one each expected",
                     dut_restarts[0] - r0, dut_restarts[1] - r1));
    traffic[0] = 1'b1;
    budget[0] = 100;
    end_test();
  endtask

  task automatic t_flush_in_flight();
    begin_test("flush_in_flight", 200000);
    delay[0] = 30;
    delay[1] = 30;
    bring_up();
    traffic[0] = 1'b1;
    budget[0] = 2000;
    load_pct[0] = 90;
    for (int i = 0; i < 3 && !abort; i++) begin
      wait_cycles($urandom_range(1500, 600));
      note($sformatf("reset of port 0 with %0d packets outstanding", win[0].size()));
      pulse_port_reset(0, $urandom_range(6, 1));
      wait_active(0, 6000);
    end
    end_test(150000);
  endtask

  task automatic t_stomp_truncated();
    begin_test("stomp_truncated", 60000);
    bring_up();
    order(0, 2, 100);
    order(0, 2, 260, 1'b1, 2);
    order(0, 2, 16);
    order(0, 3, 400);
    order(0, 2, 520, 1'b1, 1);
    order(0, 2, 48);
    traffic[0] = 1'b1;
    budget[0] = 50;
    end_test();
    if (stomps[1] < 2) fail($sformatf("%0d stomped packets accepted, 2 sent", stomps[1]));
  endtask

  task automatic t_resync_behind_drop();
    begin_test("resync_behind_drop", 60000);
    drain_pct[1] = 0;
    cfg.replay_timeout = 16'd300;
    confirm_split();
    order(0, 4, 80);
    while (new_sent[0] == 0 && !abort) @(negedge clk);
    wait_cycles(delay[0] + 4);
    drop_confirm[0] = 1'b0;
    drop_active_ctl[0] = 1'b0;
    wait_active(1, 4000);
    wait_cycles(2000);
    drain_pct[1] = 30;
    if (RETRY_EN && resync_moved[1] != 0)
      fail($sformatf("RESYNC changed blocks received %0d times", resync_moved[1]));
    if (disc_hdr[1] == 0) note("cover point missed: the packet did not reach port 1 in CONFIRM");
    traffic[0] = 1'b1;
    budget[0] = 100;
    end_test();
  endtask

  task automatic t_bad_then_good();
    begin_test("bad_then_good", 80000);
    bring_up();
    for (int i = 0; i < 6 && !abort; i++) begin
      corrupt_data_left[0] = 1;
      order(0, i % 8, 64);
      order(0, (i + 1) % 8, 16);
      wait_cycles(1500);
    end
    if (RETRY_EN && disc_seq[1] + seq_verdicts[1] == 0) fail("no packet behind a bad one was dropped out of sequence");
    end_test();
  endtask

  task automatic t_bad_verdict_same_cycle();
    begin_test("bad_verdict_same_cycle", 120000);
    ready_pct[0] = 100;
    bring_up();
    for (int k = 1; k <= 10 && !abort; k++) begin
      int seq_before;
      int acc_before;
      seq_before = disc_seq[1] + seq_verdicts[1];
      acc_before = accepted[1];
      corrupt_data_left[0] = 1;
      time_after_bad[0] = k;
      order(0, k % 8, 64);
      order(0, (k + 3) % 8, 16);
      wait_cycles(2000);
      note($sformatf("next beat %0d cycles after the bad last beat: %0d dropped out of sequence, %0d accepted", k,
                     disc_seq[1] + seq_verdicts[1] - seq_before, accepted[1] - acc_before));
    end
    time_after_bad[0] = 0;
    end_test();
  endtask

  task automatic t_ack_before_verdict();
    begin_test("ack_before_verdict", 120000);
    cfg.ctl_interval = 16'd16;
    bring_up();
    for (int i = 0; i < 30 && !abort; i++) begin
      corrupt_data_left[0] = 1;
      order(0, i % 8, (i % 3 == 0) ? 1040 : $urandom_range(200, 16));
      wait_cycles(600);
    end
    end_test();
  endtask

  task automatic t_resync_after_bad();
    begin_test("resync_after_bad", 160000);
    cfg.ctl_interval = 16'd16;
    for (int d = 1; d <= 8 && !abort; d++) begin
      delay[0] = d;
      delay[1] = d;
      if (d == 1) bring_up();
      corrupt_data_left[0] = 1;
      order(0, d % 8, 64);
      order(0, d % 8, 16);
      wait_cycles(1500);
    end
    if (RETRY_EN && resync_moved[1] != 0)
      fail($sformatf("RESYNC changed blocks received %0d times", resync_moved[1]));
    end_test();
  endtask

  task automatic t_refused_at_admission();
    begin_test("refused_at_admission", 200000);
    bring_up();
    traffic[0] = 1'b1;
    budget[0] = 800;
    load_pct[0] = 70;
    refuse_pm[1] = 40;
    wait_cycles(6000);
    refuse_pm[1] = 0;
    if (RETRY_EN && refused_pkts[1] == 0) fail("the buffer refused no packet");
    end_test(150000);
  endtask

  task automatic t_small_no_ack();
    begin_test("small_no_ack", 200000);
    cfg.replay_timeout = 16'd5000;
    bring_up();
    traffic[0] = 1'b1;
    budget[0] = 700;
    small_pct[0] = 100;
    load_pct[0] = 90;
    drop_active_ctl[1] = 1'b1;
    wait_cycles(3000);
    if (RETRY_EN && replay_room[0] != 0) fail($sformatf("port 0 shows %0d beats of replay room with every ACK dropped", replay_room[0]));
    note($sformatf("%0d packets outstanding with every ACK dropped", outstanding_pkts[0]));
    drop_active_ctl[1] = 1'b0;
    end_test(150000);
  endtask

  task automatic t_replay_mid_packet();
    begin_test("replay_mid_packet", 200000);
    cfg.replay_timeout = 16'd250;
    ready_pct[0] = 50;
    bring_up();
    traffic[0] = 1'b1;
    budget[0] = 600;
    small_pct[0] = 0;
    max_len[0] = 64;
    load_pct[0] = 80;
    for (int i = 0; i < 8 && !abort; i++) begin
      corrupt_data_left[0] = 1;
      wait_cycles(800);
      drop_active_ctl[1] = 1'b1;
      wait_cycles(int'(cfg.replay_timeout) + 300);
      drop_active_ctl[1] = 1'b0;
      wait_cycles(400);
    end
    if (RETRY_EN && timeout_passes[0] == 0) fail("no replay on timeout");
    if (RETRY_EN && passes[0] == timeout_passes[0]) fail("no replay on a NAK");
    end_test(150000);
  endtask

  task automatic t_room_at_commit();
    int filled;
    filled = 0;
    begin_test("room_at_commit", 120000);
    cfg.replay_timeout = 16'd60000;
    drain_pct[1] = 100;
    bring_up();
    drop_active_ctl[1] = 1'b1;
    wait_cycles(2 * LAG);

    // Fill the replay buffer to 3 free beats with unacknowledged packets
    for (int i = 0; i < 15; i++) begin
      order(0, i % 8, 1040);
      filled += 33;
    end
    order(0, 7, 448);
    filled += 14;
    while (orders[0].size() > 0 && !abort) @(negedge clk);
    wait_cycles(4 * LAG);
    note($sformatf("%0d beats outstanding, replay room %0d", outstanding_beats[0], replay_room[0]));
    if (RETRY_EN && int'(replay_room[0]) != REPLAY_BEATS - filled)
      fail($sformatf("replay room %0d with %0d beats outstanding", replay_room[0], filled));

    // Two 2-beat commits in consecutive cycles: the second must wait for an ACK
    order(0, 6, 64);
    order(0, 5, 64);
    wait_cycles(300);
    if (RETRY_EN && orders[0].size() != 1) fail("the second commit did not wait for replay room");
    drop_active_ctl[1] = 1'b0;
    wait_cycles(600);
    if (orders[0].size() != 0) fail("the second commit did not go after the ACK");
    end_test();
  endtask

  task automatic t_nak_lost_wrap();
    begin_test("nak_lost_wrap", 200000);
    cfg.replay_timeout = 16'd500;
    ready_pct[0] = 100;
    drain_pct[1] = 100;
    bring_up();
    traffic[0] = 1'b1;
    budget[0] = 4096 + 40;
    small_pct[0] = 100;
    load_pct[0] = 100;
    corrupt_lsn[0] = 4095;
    corrupt_lsn_left[0] = 1;
    drop_nak_left[1] = 1000;
    while (RETRY_EN && corrupt_lsn_left[0] != 0 && !abort) wait_cycles(50);
    while (RETRY_EN && timeout_passes[0] == 0 && !abort) wait_cycles(50);
    drop_nak_left[1] = 0;
    if (RETRY_EN && naks_sent[1] == 0) fail("no NAK was sent to be lost");
    end_test(100000);
    if (RETRY_EN && wraps[0] == 0) fail("the LSN did not wrap");
  endtask

  task automatic t_nak_on_wire();
    int lsn;
    int passes_before;
    int naks_before;
    ctl_t c;
    begin_test("nak_on_wire", 60000);
    cfg.replay_timeout = 16'd5000;
    ready_pct[0] = 30;
    bring_up();

    // Deliver a few packets and wait for their ACK, so nothing is outstanding
    for (int i = 0; i < 4; i++) order(0, i, 16);
    while (undelivered(0) != 0 && !abort) @(negedge clk);
    wait_cycles(2 * int'(cfg.ctl_interval));
    if (first_unreleased(0) != win[0].size()) fail("port 0 still has packets outstanding");

    // NAK the next packet while its first beats are on the wire
    lsn = snd_next_lsn[0];
    passes_before = passes[0];
    naks_before = naks_taken[0];
    order(0, 3, 1040);
    while (tx_beats[0].size() == 0 && !abort) @(negedge clk);
    c = '0;
    c.flags.init_ack = 1'b1;
    c.flags.ack_vld = 1'b1;
    c.flags.nak_vld = 1'b1;
    c.ack_lsn = LSN_W'(lsn);
    c.nak_lsn = LSN_W'(lsn);
    inject_q[1].push_back(c);
    note($sformatf("NAK_LSN %0d sent toward port 0 while that packet is on the wire", lsn));
    while (tx_beats[0].size() != 0 && !abort) @(negedge clk);
    if (RETRY_EN && naks_taken[0] == naks_before) fail("the NAK did not reach port 0 while its packet was on the wire");

    // The packet goes again in exactly one pass and is accepted once
    wait_cycles(600);
    if (RETRY_EN && passes[0] - passes_before != 1)
      fail($sformatf("port 0 made %0d replay passes for one NAK", passes[0] - passes_before));
    traffic[0] = 1'b1;
    budget[0] = 100;
    end_test();
  endtask

  // Long random run, errors both ways, several LSN wraps
  task automatic t_random(int packets);
    int shown;
    shown = 0;
    begin_test("random", 60 * packets + 100000);
    cfg.ctl_interval = 16'd128;
    cfg.replay_timeout = 16'd1500;
    bring_up();
    for (int s = 0; s < SIDES; s++) begin
      traffic[s] = 1'b1;
      budget[s] = packets;
      small_pct[s] = 70;
      max_len[s] = 1040;
      load_pct[s] = 70;
      ready_pct[s] = 85;
      stomp_pct[s] = 1;
      drop_pm[s] = 2;
      corrupt_pm[s] = 3;
      delay[s] = 4 + 4 * s;
      drain_pct[s] = 60;
    end
    while ((budget[0] > 0 || budget[1] > 0) && !abort) begin
      wait_cycles(1000);
      if (accepted[0] + accepted[1] >= shown + 2000) begin
        shown = accepted[0] + accepted[1];
        note($sformatf("%0d and %0d packets accepted, LSN wraps %0d and %0d, replays %0d and %0d",
                       accepted[1], accepted[0], wraps[0], wraps[1], replays[0], replays[1]));
      end
    end
    end_test(200000);
    if (RETRY_EN && (wraps[0] < 2 || wraps[1] < 2))
      fail($sformatf("LSN wrapped %0d and %0d times, at least 2 wanted", wraps[0], wraps[1]));
  endtask

  // ---------------------------------------------------------------------
  initial begin
    automatic int packets;
    automatic string only;
    packets = 9000;
    only = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("only=%s", only));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_link_pair: seed %0d, retry %0d", seed, RETRY_EN);
    rst_n = 1'b0;
    cfg = '0;
    foreach (link_up[s]) begin
      link_up[s] = 1'b0;
      port_rst[s] = 1'b0;
      charge[s] = '0;
      st_valid[s] = 1'b0;
      st_sb[s] = '0;
      st_data[s] = '0;
      tx_ready[s] = 1'b0;
      limit[s] = '0;
      rx_valid[s] = 1'b0;
      rx_start[s] = 1'b0;
      rx_end[s] = 1'b0;
      rx_bytes[s] = '0;
      rx_data[s] = '0;
    end
    clear_state();

    if (only == "" || only == "init_ignores_active") t_init_ignores_active();
    if (only == "" || only == "init_lost") t_init_lost();
    if (only == "" || only == "init_copy") t_init_copy();
    if (only == "" || only == "quiet_time") t_quiet_time();
    if (only == "" || only == "flush_in_flight") t_flush_in_flight();
    if (only == "" || only == "stomp_truncated") t_stomp_truncated();
    if (only == "" || only == "resync_behind_drop") t_resync_behind_drop();
    if (only == "" || only == "bad_then_good") t_bad_then_good();
    if (only == "" || only == "bad_verdict_same_cycle") t_bad_verdict_same_cycle();
    if (only == "" || only == "ack_before_verdict") t_ack_before_verdict();
    if (only == "" || only == "resync_after_bad") t_resync_after_bad();
    if (only == "" || only == "replay_mid_packet") t_replay_mid_packet();
    if (only == "" || only == "refused_at_admission") t_refused_at_admission();
    if (only == "" || only == "small_no_ack") t_small_no_ack();
    if (only == "" || only == "room_at_commit") t_room_at_commit();
    if (only == "" || only == "nak_lost_wrap") t_nak_lost_wrap();
    if (only == "" || only == "nak_on_wire") t_nak_on_wire();
    if (only == "" || only == "random") t_random(packets);

    $display("tb_link_pair: %0d tests run, %0d failed%s", tests_run, failed_tests.size(),
             failed_tests.size() ? ":" : "");
    foreach (failed_tests[i]) $display("  %s", failed_tests[i]);
    if (tests_run == 0) $error("TEST link_pair FAILED: no test named %s", only);
    else if (errors == 0 && failed_tests.size() == 0) $display("TEST link_pair PASSED");
    else $error("TEST link_pair FAILED with %0d errors", errors);
    $finish;
  end

endmodule
