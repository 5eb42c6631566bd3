// Link protocol reference model and checks

// Helpers from the wire format
function automatic int blocks_of(int len);
  return (len * 4 + BLOCK_BYTES - 1) / BLOCK_BYTES;
endfunction

function automatic int beats_of(int len);
  return (len * 4 + BEAT_BYTES - 1) / BEAT_BYTES;
endfunction

function automatic int lsn_add(int lsn, int n);
  return (lsn + n) % LSN_MOD;
endfunction

function automatic int lsn_dist(int from, int to);
  return (to - from + LSN_MOD) % LSN_MOD;
endfunction

function automatic longint key_of(int side, int id);
  return (longint'(side) << 32) | longint'(id);
endfunction

function automatic bit [31:0] mix(bit [31:0] a, bit [31:0] b);
  bit [31:0] x;
  x = a ^ (b * 32'h9E37_79B1);
  x = x ^ (x >> 15);
  x = x * 32'h85EB_CA77;
  x = x ^ (x >> 13);
  x = x * 32'hC2B2_AE3D;
  return x ^ (x >> 16);
endfunction

function automatic bit [63:0] make_hdr(int kind, int vl, int sl, int len, int lsn, int dlid, int slid);
  bit [63:0] h;
  h[0]     = 1'(kind);
  h[4:1]   = 4'(vl);
  h[8:5]   = 4'(sl);
  h[19:9]  = 11'(len);
  h[31:20] = 12'(lsn);
  h[47:32] = 16'(dlid);
  h[63:48] = 16'(slid);
  return h;
endfunction

// Staging beat b of packet id from side s, header with VL and LSN as committed
function automatic bit [BEAT_W-1:0] packet_beat(int s, int id, int b, int vl, int len);
  bit [BEAT_W-1:0] d;
  for (int w = 0; w < BEAT_W / 32; w++) d[32*w+:32] = mix({8'(s), 24'(id)}, 32'(b * 64 + w));
  if (b == 0) begin
    d[63:0]   = make_hdr(0, vl, id % 16, len, 0, id % 65536, 16'(mix(id, 7)));
    d[95:64]  = 32'(id);
    d[103:96] = 8'(s);
  end
  return d;
endfunction

function automatic bit [31:0] word_at(bit [BEAT_W-1:0] d, int byte_pos);
  bit [31:0] w;
  for (int k = 0; k < 4; k++) w[8*k+:8] = d[8*(byte_pos+k)+:8];
  return w;
endfunction

function automatic bit [31:0] crc_of(bit [BEAT_W-1:0] beats[$], int bytes[$]);
  int unsigned crc = 0;
  int n = beats.size();
  for (int i = 0; i < n; i++) begin
    int count;
    count = (i == n - 1) ? bytes[i] - 4 : bytes[i];
    if (count < 0) count = 0;
    crc = iw_dpi_crc32(crc, beats[i], count);
  end
  return crc;
endfunction

function automatic bit [BEAT_W-1:0] make_ctl_beat(ctl_t c);
  bit [BEAT_W-1:0] d = '0;
  bit [BEAT_W-1:0] one[$];
  int nb[$];
  d[63:0] = make_hdr(1, 0, 0, CTL_BYTES / 4, 0, 0, 0);
  d[CTL_OFFSET+:$bits(ctl_t)] = c;
  one.push_back(d);
  nb.push_back(CTL_BYTES);
  d[8*(CTL_BYTES-4)+:32] = crc_of(one, nb);
  return d;
endfunction

function automatic link_state_e shown(hs_e h);
  case (h)
    HS_DOWN:   return LINK_DOWN;
    HS_ACTIVE: return LINK_ACTIVE;
    default:   return LINK_INIT;
  endcase
endfunction

function automatic void fail(string msg);
  errors++;
  test_errors++;
  $display("[%0d] ERROR %s: %s", cycle, test_name, msg);
  if (test_errors == MAX_TEST_ERRORS) begin
    $display("[%0d] %s: stopping after %0d errors", cycle, test_name, test_errors);
    abort = 1'b1;
  end
endfunction

function automatic void note(string msg);
  $display("[%0d] %s: %s", cycle, test_name, msg);
endfunction

// Handshake model of one port
function automatic void hs_set(int r, hs_e next);
  if (hs[r] == next) return;
  hs[r] = next;
  hs_hist_cycle[r].push_back(cycle);
  hs_hist_state[r].push_back(next);
  while (hs_hist_cycle[r].size() > 8) begin
    void'(hs_hist_cycle[r].pop_front());
    void'(hs_hist_state[r].pop_front());
  end
endfunction

// A state the port held at some time in the last window cycles
function automatic bit hs_held(int r, hs_e st, int window);
  if (hs[r] == st) return 1'b1;
  for (int i = hs_hist_cycle[r].size() - 1; i >= 0; i--) begin
    if (i > 0 && hs_hist_state[r][i-1] == st && hs_hist_cycle[r][i] >= cycle - window) return 1'b1;
    if (hs_hist_cycle[r][i] < cycle - window) break;
  end
  return 1'b0;
endfunction

function automatic void hs_restart(int r);
  model_restarts[r]++;
endfunction

// Receiver model: E, blocks received and the NAK state
function automatic void e_set(int r, int value);
  rcv_e[r] = value;
  e_hist_cycle[r].push_back(cycle);
  e_hist_val[r].push_back(value);
  while (e_hist_cycle[r].size() > 2 && e_hist_cycle[r][1] < cycle - 4 * LAG) begin
    void'(e_hist_cycle[r].pop_front());
    void'(e_hist_val[r].pop_front());
  end
endfunction

function automatic bit e_held(int r, int value, int window);
  if (rcv_e[r] == value) return 1'b1;
  for (int i = e_hist_cycle[r].size() - 1; i > 0; i--) begin
    if (e_hist_val[r][i-1] == value && e_hist_cycle[r][i] >= cycle - window) return 1'b1;
    if (e_hist_cycle[r][i] < cycle - window) break;
  end
  return 1'b0;
endfunction

// Replay room: free beats, but no more than the free start-table entries
function automatic int room_expected(int s);
  int entries = REPLAY_BEATS - 1 - outstanding_pkts[s];
  int beats = REPLAY_BEATS - outstanding_beats[s];
  if (entries <= 0) return 0;
  return (beats < entries) ? beats : entries;
endfunction

// A control beat already received and not yet applied by the model makes the port ACTIVE
function automatic bit active_queued(int r);
  hs_e st = hs[r];
  foreach (ctl_q[r][i]) begin
    if (st == HS_INIT && ctl_q[r][i].flags.init) st = ctl_q[r][i].flags.init_ack ? HS_ACTIVE : HS_CONFIRM;
    else if (st == HS_CONFIRM && ctl_q[r][i].flags.init_ack) st = HS_ACTIVE;
    if (st == HS_ACTIVE) return 1'b1;
  end
  return 1'b0;
endfunction

// Restart of a port seen at its restart pulse
function automatic void port_restarted(int s);
  if (trace) $display("[%0d] port %0d restart pulse", cycle, s);
  dut_restarts[s]++;
  snd_session[s]++;
  snd_next_lsn[s] = 0;
  win[s].delete();
  in_pass[s] = 1'b0;
  req_pending[s] = 1'b0;
  spare_req[s] = 1'b0;
  late_reported[s] = 1'b0;
  unseen_req[s] = 1'b0;
  for (int v = 0; v < NUM_DATA_VLS; v++) begin
    sent_blocks[s][v] = 0;
    unacc[s][v] = 0;
    r_model[s][v] = 0;
  end
  outstanding_beats[s] = 0;
  outstanding_pkts[s] = 0;
  room_event[s] = cycle;
  restart_cycle[s] = cycle;
  absorb_until[s] = cycle + 4;
  timer_base[s] = cycle;
  last_timeout_pass[s] = cycle;
  e_set(s, 0);
  r_changed[s] = cycle;
  nak_on[s] = 1'b0;
  nak_off_cycle[s] = cycle;
  nak_due_by[s] = 0;
  naks_owed[s].delete();
endfunction

// Sender window
function automatic int first_unreleased(int s);
  for (int i = 0; i < win[s].size(); i++) if (win[s][i].released == 0) return i;
  return win[s].size();
endfunction

function automatic int win_find(int s, int id);
  for (int i = 0; i < win[s].size(); i++) if (win[s][i].id == id) return i;
  return -1;
endfunction

// ACK or NAK taken by sender s at its receive side
function automatic void take_ack(int s, int lsn, bit nak);
  int u = first_unreleased(s);
  int n = win[s].size() - u;
  int span;

  // Allow one pass from the packet that next takes a NAK's LSN
  // That packet can already hold the LSN in the transmit pipeline when the port takes the NAK.
  if (RETRY_EN && nak && lsn == snd_next_lsn[s]) begin
    unseen_req[s] = 1'b1;
    unseen_lsn[s] = lsn;
  end
  if (n == 0) begin
    if (lsn != snd_next_lsn[s]) begin
      fail($sformatf("port %0d took %s_LSN %0d with nothing outstanding, next LSN %0d", s,
                     nak ? "NAK" : "ACK", lsn, snd_next_lsn[s]));
    end
    return;
  end
  span = lsn_dist(win[s][u].lsn, lsn);
  if (span > n) begin
    fail($sformatf("port %0d took %s_LSN %0d outside its window of %0d packets from LSN %0d", s,
                   nak ? "NAK" : "ACK", lsn, n, win[s][u].lsn));
    return;
  end
  for (int i = u; i < u + span; i++) begin
    win[s][i].released = cycle;
    outstanding_beats[s] -= win[s][i].beats;
    outstanding_pkts[s]--;
  end
  if (span > 0) begin
    room_event[s] = cycle;
    timer_base[s] = cycle;
    late_reported[s] = 1'b0;
  end
  if (nak && span < n) begin
    last_req[s] = cycle;
    if (!req_pending[s]) req_cycle[s] = cycle;
    req_pending[s] = 1'b1;
    naks_taken[s]++;
  end
endfunction

// ACK and NAK at their arrival, so the model never frees replay room after the port
function automatic void ack_arrived(int r, ctl_t c);
  if (!RETRY_EN || c.flags.init || !c.flags.init_ack) return;
  if (hs[r] != HS_ACTIVE && hs[r] != HS_CONFIRM) return;
  if (c.flags.ack_vld) take_ack(r, int'(c.ack_lsn), 1'b0);
  if (c.flags.nak_vld) take_ack(r, int'(c.nak_lsn), 1'b1);
endfunction

// Per-VL counts for the trace
function automatic string vl_counts(logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] v);
  string text = "";
  for (int i = 0; i < NUM_DATA_VLS; i++) text = {text, $sformatf("%s%0d", i ? " " : "", v[i])};
  return text;
endfunction

// Control beat with a good CRC taken by port r, in order with its data
function automatic void ctl_arrived(int r, ctl_t c);
  bit apply = 1'b0;
  if (trace) begin
    $display("[%0d] port %0d takes flags %08b in %s, limit %s, sent %s, tag %0d", cycle, r, c.flags, hs[r].name(),
             vl_counts(c.limit), vl_counts(c.sent), c.resync_tag);
  end
  if (c.flags.init && !c.flags.init_ack) init_only_rcvd[r]++;
  case (hs[r])
    HS_INIT: begin
      if (c.flags.init) hs_set(r, c.flags.init_ack ? HS_ACTIVE : HS_CONFIRM);
    end
    HS_CONFIRM: begin
      if (!c.flags.init && c.flags.init_ack) begin
        hs_set(r, HS_ACTIVE);
        apply = 1'b1;
      end else if (c.flags.init && c.flags.init_ack) begin
        hs_set(r, HS_ACTIVE);
      end
    end
    HS_ACTIVE: begin
      if (!c.flags.init && c.flags.init_ack) begin
        apply = 1'b1;
      end else if (c.flags.init && !c.flags.init_ack) begin
        hs_restart(r);
        hs_set(r, HS_CONFIRM);
      end
    end
    default: ;
  endcase
  if (!apply) return;

  // RESYNC of an active partner, in order with the data verdicts
  if (RETRY_EN && c.flags.resync_vld && rcv_e[r] == int'(c.resync_tag)) begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (r_model[r][v] != int'(c.sent[v])) begin
        resync_moved[r]++;
        r_model[r][v] = int'(c.sent[v]);
      end
    end
    r_changed[r] = cycle;
  end
endfunction

// First beat of a data packet on the wire from side s
// The window takes a new packet here, because the port holds it outstanding from its first
// beat and an ACK or NAK can arrive while its other beats are still on the wire.
function automatic void wire_start(int s, bit [BEAT_W-1:0] d);
  bit [63:0] h = d[63:0];
  int id = int'(d[95:64]);
  longint key = key_of(s, id);
  longint first = cycle;
  pkt_info_t info;
  int idx;
  wire_new[s] = 1'b0;

  // Unknown packets are reported at their last beat
  if (d[103:96] != 8'(s) || !pkts.exists(key)) return;
  info = pkts[key];

  // First transmission: next LSN, in commit order
  if (!info.transmitted || info.session != snd_session[s]) begin
    if (RETRY_EN && int'(h[31:20]) != snd_next_lsn[s]) begin
      fail($sformatf("port %0d gave new packet %0d LSN %0d, expected %0d", s, id, h[31:20],
                     snd_next_lsn[s]));
    end
    if (id <= last_new_id[s]) fail($sformatf("port %0d sent packet %0d after packet %0d", s, id, last_new_id[s]));
    for (int k = last_new_id[s] + 1; k < id; k++) begin
      if (pkts[key_of(s, k)].commit_cycle >= restart_cycle[s])
        fail($sformatf("port %0d skipped committed packet %0d without a restart", s, k));
    end
    last_new_id[s] = id;
    wire_new[s] = 1'b1;
    if (RETRY_EN) begin
      int u;
      u = first_unreleased(s);
      if (in_pass[s]) begin
        for (int i = u; i < win[s].size(); i++) begin
          if (lsn_dist(win[s][i].lsn, last_replay_lsn[s]) >= LSN_MOD / 2) begin
            fail($sformatf("port %0d sent new packet %0d before replaying LSN %0d of its pass", s,
                           id, win[s][i].lsn));
            break;
          end
        end
      end
      if (req_pending[s] && u < win[s].size() && first - req_cycle[s] > LAG + replay_lag) begin
        fail($sformatf("port %0d sent new packet %0d %0d cycles after a replay request", s, id,
                       first - req_cycle[s]));
        req_pending[s] = 1'b0;
      end
      if (u == win[s].size()) timer_base[s] = cycle;
      if (unseen_req[s] && int'(h[31:20]) != unseen_lsn[s]) unseen_req[s] = 1'b0;
    end
    in_pass[s] = 1'b0;
    spare_req[s] = 1'b0;
    info.transmitted = 1'b1;
    info.lsn = int'(h[31:20]);
    info.session = snd_session[s];
    pkts[key] = info;
    if (RETRY_EN) begin
      win_t w;
      w.id = id;
      w.lsn = info.lsn;
      w.beats = info.sent_beats;
      w.released = 0;
      win[s].push_back(w);
      snd_next_lsn[s] = lsn_add(snd_next_lsn[s], 1);
      if (snd_next_lsn[s] == 0) wraps[s]++;
    end
    sent_blocks[s][info.vl] = (sent_blocks[s][info.vl] + blocks_of(info.len)) % LSN_MOD;
    return;
  end

  // Replay: go-back-N from the oldest outstanding packet
  replays[s]++;
  if (!RETRY_EN) begin
    fail($sformatf("port %0d sent packet %0d twice without retry", s, id));
    return;
  end
  if (int'(h[31:20]) != info.lsn) begin
    fail($sformatf("port %0d replayed packet %0d with LSN %0d, first sent as %0d", s, id, h[31:20],
                   info.lsn));
  end
  idx = win_find(s, id);
  if (idx < 0) begin
    fail($sformatf("port %0d replayed packet %0d, LSN %0d, which is not outstanding", s, id, info.lsn));
    return;
  end
  begin
    bit start_ok;
    bit cont;
    bit timeout_ok;
    bit unseen;
    longint base;
    start_ok = 1'b1;
    cont = in_pass[s] && info.lsn == lsn_add(last_replay_lsn[s], 1);
    base = (timer_base[s] > last_timeout_pass[s]) ? timer_base[s] : last_timeout_pass[s];
    timeout_ok = (first - base) >= longint'(cfg.replay_timeout) - LAG;
    unseen = unseen_req[s] && info.lsn == unseen_lsn[s];
    for (int i = 0; i < idx; i++) if (win[s][i].released == 0) start_ok = 1'b0;
    if (win[s][idx].released != 0 && first - win[s][idx].released > 2 * LAG + MAX_PKT_BEATS) start_ok = 1'b0;
    // A continuation that is also the oldest outstanding packet may be the
    // restart that a pending request asked for, or not, so one spare restart
    // is allowed until the next new packet.
    if (cont && start_ok && req_pending[s]) begin
      spare_req[s] = 1'b1;
      req_pending[s] = 1'b0;
    end else if (start_ok && !cont && (req_pending[s] || spare_req[s] || unseen || timeout_ok
                                        || first - last_req[s] <= 2 * LAG + MAX_PKT_BEATS)) begin
      passes[s]++;
      if (!req_pending[s] && !spare_req[s] && !unseen) begin
        timeout_passes[s]++;
        last_timeout_pass[s] = first;
      end
      spare_req[s] = 1'b0;
      req_pending[s] = 1'b0;
      last_pass_start[s] = first;
      late_reported[s] = 1'b0;
    end else if (cont) begin
      if (req_pending[s] && first - req_cycle[s] > LAG + replay_lag && start_ok == 1'b0) begin
        fail($sformatf("port %0d continued its pass %0d cycles after a replay request", s,
                       first - req_cycle[s]));
      end
    end else begin
      fail($sformatf("port %0d replayed LSN %0d out of go-back-N order (pass %0b after LSN %0d, request %0b, oldest outstanding LSN %0d)",
                     s, info.lsn, in_pass[s], last_replay_lsn[s], req_pending[s],
                     win[s][first_unreleased(s) < win[s].size() ? first_unreleased(s) : 0].lsn));
    end
  end
  unseen_req[s] = 1'b0;
  in_pass[s] = 1'b1;
  last_replay_lsn[s] = info.lsn;
endfunction

// Whole data packet seen on the wire from side s, before the channel
function automatic void wire_data(int s, bit [BEAT_W-1:0] beats[$], int bytes[$]);
  bit [63:0] h = beats[0][63:0];
  int id = int'(beats[0][95:64]);
  int n = beats.size();
  longint key = key_of(s, id);
  pkt_info_t info;
  bit [31:0] crc, got;
  if (beats[0][103:96] != 8'(s) || !pkts.exists(key)) begin
    fail($sformatf("port %0d sent an unknown data packet, header %h", s, h));
    return;
  end
  info = pkts[key];

  // Data of a new session follows the first control beat of ACTIVE
  if (need_active_beat[s]) fail($sformatf("port %0d sent packet %0d after INIT beats and before an ACTIVE beat", s, id));

  // Count a first transmission once it is whole on the wire
  // A packet cut short gives back the room of its unsent beats then.
  if (wire_new[s]) begin
    new_sent[s]++;
    if (RETRY_EN && info.sent_beats < info.beats) begin
      outstanding_beats[s] -= info.beats - info.sent_beats;
      room_event[s] = cycle;
    end
  end

  // Header, length and payload as staged
  if (h[0] != 1'b0 || int'(h[4:1]) != info.vl || int'(h[19:9]) != info.len || int'(h[8:5]) != id % 16
      || h[63:32] != beats[0][63:32] || h[47:32] != 16'(id % 65536)) begin
    fail($sformatf("port %0d sent packet %0d with header %h, VL %0d LEN %0d staged", s, id, h,
                   info.vl, info.len));
  end
  if (!RETRY_EN && h[31:20] != 0) fail($sformatf("packet %0d sent with LSN %0d without retry", id, h[31:20]));
  if (n != info.sent_beats) begin
    fail($sformatf("port %0d sent packet %0d in %0d beats, staged %0d", s, id, n, info.sent_beats));
    return;
  end
  for (int b = 0; b < n; b++) begin
    bit [BEAT_W-1:0] want;
    int upto;
    want = packet_beat(s, id, b, info.vl, info.len);
    upto = (b == n - 1) ? bytes[b] - 4 : bytes[b];
    for (int k = (b == 0) ? 8 : 0; k < upto; k++) begin
      if (beats[b][8*k+:8] != want[8*k+:8]) begin
        fail($sformatf("port %0d sent packet %0d with byte %0d of beat %0d changed", s, id, k, b));
        return;
      end
    end
  end
  crc = crc_of(beats, bytes);
  got = word_at(beats[n-1], bytes[n-1] - 4);
  if (got != (info.stomp ? crc ^ CRC_STOMP : crc)) begin
    fail($sformatf("port %0d sent packet %0d with CRC %h, expected %h (stomp %0b)", s, id, got,
                   info.stomp ? crc ^ CRC_STOMP : crc, info.stomp));
  end
endfunction

// Control beat seen on the wire from side s
function automatic void wire_ctl(int s, bit [BEAT_W-1:0] d, int nbytes);
  ctl_t c = ctl_t'(d[CTL_OFFSET+:$bits(ctl_t)]);
  bit [BEAT_W-1:0] one[$];
  int nb[$];
  bit lim_ok = 1'b0;
  int window = LAG + ctl_lag;
  longint issued = cycle;
  ctl_sent[s]++;
  if (ctl_issued[s].size() == 0) fail($sformatf("port %0d sent a control beat it never assembled", s));
  else issued = ctl_issued[s].pop_front();
  need_active_beat[s] = c.flags.init;
  one.push_back(d);
  nb.push_back(nbytes);
  if (nbytes != CTL_BYTES) fail($sformatf("port %0d sent a control beat of %0d bytes", s, nbytes));
  if (d[63:0] != make_hdr(1, 0, 0, CTL_BYTES / 4, 0, 0, 0)) fail($sformatf("port %0d control header %h", s, d[63:0]));
  if (d[8*(CTL_BYTES-4)-1:CTL_OFFSET+$bits(ctl_t)] != '0 || c.flags.rsvd != 0 || c.epoch != 0)
    fail($sformatf("port %0d control beat with reserved bits set", s));
  if (word_at(d, CTL_BYTES - 4) != crc_of(one, nb)) fail($sformatf("port %0d control beat CRC wrong", s));

  // Flags are checked once the handshake model has caught up
  flag_chk[s].push_back(c.flags);
  flag_chk_cycle[s].push_back(cycle);
  if (c.flags.nak_vld && (!c.flags.ack_vld || c.nak_lsn != c.ack_lsn))
    fail($sformatf("port %0d sent a NAK without a matching ACK", s));

  // Limits advertised within the lag
  for (int i = lim_hist[s].size() - 1; i >= 0; i--) begin
    if (lim_hist[s][i] == c.limit) lim_ok = 1'b1;
    if (lim_hist_cycle[s][i] < cycle - window) break;
  end
  if (!lim_ok) fail($sformatf("port %0d sent LIMIT[0] %0d, not a limit it was given", s, c.limit[0]));

  // RESYNC: SENT and the tag follow the wire exactly
  if (c.flags.resync_vld) begin
    if (int'(c.resync_tag) != (RETRY_EN ? snd_next_lsn[s] : 0))
      fail($sformatf("port %0d sent RESYNC_TAG %0d, next new LSN %0d", s, c.resync_tag, snd_next_lsn[s]));
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (int'(c.sent[v]) != sent_blocks[s][v]) begin
        fail($sformatf("port %0d sent SENT[%0d] %0d, first transmissions carried %0d", s, v,
                       c.sent[v], sent_blocks[s][v]));
      end
    end
  end

  // ACK_LSN is the committed expected LSN, never ahead of it
  if (c.flags.ack_vld && !e_held(s, int'(c.ack_lsn), window)) begin
    fail($sformatf("port %0d sent ACK_LSN %0d, its expected LSN is %0d", s, c.ack_lsn, rcv_e[s]));
  end

  // NAK only in the NAK state, repeats at most once per interval
  if (c.flags.nak_vld) begin
    if (trace) $display("[%0d] port %0d sends NAK %0d", cycle, s, c.nak_lsn);
    naks_sent[s]++;
    nak_due_by[s] = 0;
    if (!nak_on[s] && cycle - nak_off_cycle[s] > window)
      fail($sformatf("port %0d sent a NAK outside the NAK state", s));

    // Each bad or refused packet is owed a NAK of its own, unless its request met the
    // previous one in the cycle a beat was assembled. A beat answers only the
    // requests made before it was assembled, because the request lags its verdict.
    begin
      bit owed = naks_owed[s].size() > 0 && naks_owed[s][0] < issued;
      bit seq = bad_since_nak[s].size() > 0 && bad_since_nak[s][0] < issued;
      if (!owed && !seq && cycle - last_nak_cycle[s] < longint'(cfg.ctl_interval) - window)
        fail($sformatf("port %0d repeated a NAK after %0d cycles", s, cycle - last_nak_cycle[s]));
      if (owed) void'(naks_owed[s].pop_front());
      while (bad_since_nak[s].size() > 0 && bad_since_nak[s][0] < issued) void'(bad_since_nak[s].pop_front());
    end
    last_nak_cycle[s] = cycle;
  end
endfunction

// Verdict of a packet written to the buffer of side r
function automatic void verdict(int r, wpkt_t p, verdict_e v);
  int x = 1 - r;
  int id;
  longint key;
  pkt_info_t info;
  bit [63:0] h;
  if (trace) begin
    $display("[%0d] port %0d verdict %s, %0d beats, header %h, packet %0d", cycle, r, v.name(), p.n, p.beat[0][63:0],
             p.beat[0][95:64]);
  end
  // A packet the buffer refused is never acknowledged, and it starts the NAK state
  if (p.refused && v != VRD_BAD) begin
    refused_pkts[r]++;
    if (v != VRD_SEQ) fail($sformatf("port %0d took a packet that its buffer refused, verdict %s", r, v.name()));
    if (RETRY_EN && hs[r] == HS_ACTIVE) begin
      nak_on[r] = 1'b1;
      naks_owed[r].push_back(cycle);
    end
    return;
  end
  if (v == VRD_SEQ) begin
    seq_verdicts[r]++;
    return;
  end
  if (v == VRD_BAD) begin
    bad_verdicts[r]++;
    if (RETRY_EN && hs[r] == HS_ACTIVE) begin
      nak_on[r] = 1'b1;
      naks_owed[r].push_back(cycle);
      if (nak_due_by[r] == 0 && cycle - last_nak_cycle[r] > LAG) nak_due_by[r] = cycle + NAK_SLACK;
    end
    return;
  end
  if (p.n == 0) begin
    fail($sformatf("port %0d accepted a packet with no beats", r));
    return;
  end
  h = p.beat[0][63:0];
  id = int'(p.beat[0][95:64]);
  key = key_of(x, id);
  if (p.beat[0][103:96] != 8'(x) || !pkts.exists(key)) begin
    fail($sformatf("port %0d accepted an unknown packet, header %h", r, h));
    return;
  end
  info = pkts[key];
  if (!hs_held(r, HS_ACTIVE, LAG + ctl_lag) && !active_queued(r))
    fail($sformatf("port %0d accepted packet %0d while not ACTIVE", r, id));

  // Verdict and content against the staged packet
  if (v == VRD_STOMP && !info.stomp) fail($sformatf("port %0d took packet %0d as stomped", r, id));
  if (v == VRD_GOOD && info.stomp) fail($sformatf("port %0d took stomped packet %0d as good", r, id));
  if (RETRY_EN && int'(h[31:20]) != info.lsn) fail($sformatf("port %0d accepted packet %0d with LSN %0d, sent as %0d", r, id, h[31:20], info.lsn));
  if (int'(h[4:1]) != info.vl || int'(h[19:9]) != info.len)
    fail($sformatf("port %0d accepted packet %0d with header %h", r, id, h));
  if (p.n != info.sent_beats) begin
    fail($sformatf("port %0d accepted packet %0d of %0d beats, %0d sent", r, id, p.n, info.sent_beats));
  end else begin
    for (int b = 0; b < p.n; b++) begin
      bit [BEAT_W-1:0] want;
      int upto;
      bit differs;
      want = packet_beat(x, id, b, info.vl, info.len);
      upto = (b == p.n - 1) ? p.bytes[b] - 4 : p.bytes[b];
      differs = 1'b0;
      for (int k = (b == 0) ? 8 : 0; k < upto; k++) if (p.beat[b][8*k+:8] != want[8*k+:8]) differs = 1'b1;
      if (differs) begin
        fail($sformatf("port %0d accepted packet %0d with beat %0d changed", r, id, b));
        break;
      end
    end
  end

  // Order per sender session: no duplicate, no reordering, gaps only at a restart
  if (info.accepted) begin
    fail($sformatf("port %0d accepted packet %0d twice", r, id));
    return;
  end
  if (id < last_acc_id[r]) fail($sformatf("port %0d accepted packet %0d after packet %0d", r, id, last_acc_id[r]));
  for (int k = last_acc_id[r] + 1; k < id; k++) begin
    pkt_info_t gap;
    gap = pkts[key_of(x, k)];
    if (gap.commit_cycle < restart_cycle[x] || !RETRY_EN) begin
      lost[x]++;
    end else begin
      fail($sformatf("port %0d accepted packet %0d, LSN %0d, and lost packet %0d, LSN %0d, with no restart of port %0d",
                     r, id, info.lsn, k, gap.lsn, x));
    end
  end
  if (id > last_acc_id[r]) last_acc_id[r] = id;
  info.accepted = 1'b1;
  pkts[key] = info;
  accepted[r]++;
  if (v == VRD_STOMP) stomps[r]++;
  if (RETRY_EN) e_set(r, lsn_add(info.lsn, 1));
  if (nak_on[r]) begin
    nak_on[r] = 1'b0;
    nak_off_cycle[r] = cycle;
  end
  nak_due_by[r] = 0;
  naks_owed[r].delete();

  // Blocks received
  r_model[r][info.vl] = (r_model[r][info.vl] + blocks_of(info.len)) % LSN_MOD;
  r_changed[r] = cycle;
  if (info.commit_session == snd_session[x]) unacc[x][info.vl] -= blocks_of(info.len);
endfunction

// Flags of a state the port held from the lag before the beat until now
function automatic void check_flags(int s);
  int window = LAG + ctl_lag;
  while (flag_chk[s].size() > 0 && flag_chk_cycle[s][0] <= cycle - window) begin
    ctl_flags_t f;
    longint sent;
    bit ok;
    f = flag_chk[s].pop_front();
    sent = flag_chk_cycle[s].pop_front();
    ok = 1'b0;
    for (int st = HS_INIT; st <= HS_ACTIVE; st++) begin
      bit act;
      act = (st == HS_ACTIVE);
      if (hs_held(s, hs_e'(st), int'(cycle - sent) + window) && f.init == !act
          && f.init_ack == (st != HS_INIT) && f.limit_vld && f.resync_vld == act
          && f.ack_vld == (act && RETRY_EN))
        ok = 1'b1;
    end
    if (!ok) fail($sformatf("port %0d sent flags %08b at cycle %0d, state now %s", s, f, sent, hs[s].name()));
  end
endfunction

// Buffer cells: every block counted as received is held until it drains
function automatic void count_held(int s);
  if (link_restart[s] === 1'b1) absorb_until[s] = cycle + 4;
  for (int v = 0; v < NUM_DATA_VLS; v++) begin
    int step;
    step = (int'(blocks_rcvd[s][v]) - prev_blocks[s][v] + LSN_MOD) % LSN_MOD;
    if (step >= LSN_MOD / 2) step -= LSN_MOD;
    prev_blocks[s][v] = int'(blocks_rcvd[s][v]);
    if (step == 0 || cycle < absorb_until[s]) continue;
    held[s][v] += step;

    // Free withdrawn blocks at once and take them out of the drain queue, newest first, so
    // that their credit is never returned and then taken back
    if (step < 0) begin
      int left = -step;
      for (int i = held_q[s].size() - 1; i >= 0 && left > 0; i--) begin
        int take;
        if (held_q[s][i] != v || held_n[s][i] <= 0) continue;
        take = (held_n[s][i] < left) ? held_n[s][i] : left;
        held_n[s][i] -= take;
        left -= take;
      end
      continue;
    end
    held_q[s].push_back(v);
    held_n[s].push_back(step);
    held_t[s].push_back(cycle);
    if (RETRY_EN && held[s][v] > CAP) begin
      fail($sformatf("port %0d: a packet found no free cell on VL %0d (%0d of %0d blocks held)", s,
                     v, held[s][v], CAP));
    end
  end

endfunction

// Cells held by accepted packets
function automatic int cells_used(int s, int v);
  return (held[s][v] > pend[s][v]) ? held[s][v] - pend[s][v] : 0;
endfunction

// Checks made every cycle
function automatic void cycle_checks(int s);
  int x = 1 - s;
  check_flags(s);

  // Link state against the handshake model
  if (link_state[s] != shown(hs[s])) begin
    if (ls_since[s] == 0) ls_since[s] = cycle;
    if (cycle - ls_since[s] > LAG + ctl_lag) begin
      fail($sformatf("port %0d shows %s, the handshake model %s", s, link_state[s].name(), hs[s].name()));
      ls_since[s] = cycle;
    end
  end else begin
    ls_since[s] = 0;
  end
  if (!RETRY_EN || hs[s] == HS_DOWN) return;

  // Replay room against the packets committed and not acknowledged, once quiet
  if (cycle - room_event[s] > LAG + ctl_lag && int'(replay_room[s]) != room_expected(s)) begin
    fail($sformatf("port %0d shows %0d beats of replay room, %0d expected", s, replay_room[s],
                   room_expected(s)));
    room_event[s] = cycle;
  end

  // Blocks received and those of written packets awaiting their verdict,
  // which the port counts as used from the write
  begin
    bit differs;
    differs = 1'b0;
    for (int v = 0; v < NUM_DATA_VLS; v++) if (int'(blocks_rcvd[s][v]) != (r_model[s][v] + pend[s][v]) % LSN_MOD) differs = 1'b1;
    if (!differs) begin
      blocks_since[s] = 0;
    end else if (blocks_since[s] == 0) begin
      blocks_since[s] = cycle;
    end else if (cycle - blocks_since[s] > LAG + ctl_lag && cycle - r_changed[s] > LAG + ctl_lag) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (int'(blocks_rcvd[s][v]) != (r_model[s][v] + pend[s][v]) % LSN_MOD) begin
          fail($sformatf("port %0d counts %0d blocks on VL %0d, %0d received and %0d pending expected", s,
                         blocks_rcvd[s][v], v, r_model[s][v], pend[s][v]));
          break;
        end
      end
      blocks_since[s] = 0;
      r_changed[s] = cycle;
    end
  end

  // Credit toward the partner never exceeds its free cells
  // A packet waiting for its verdict is counted in flight until it is accepted, and the
  // receive link already counts its blocks, so its cells are left out of those used.
  if (hs[s] == HS_ACTIVE && hs[x] == HS_ACTIVE) begin
    bit over;
    over = 1'b0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (int'(credit[s][v]) + unacc[s][v] + cells_used(x, v) > CAP) over = 1'b1;
    end
    if (over) begin
      if (credit_since[s] == 0) credit_since[s] = cycle;
      if (cycle - credit_since[s] > 4 * LAG + ctl_lag) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (int'(credit[s][v]) + unacc[s][v] + cells_used(x, v) > CAP) begin
            fail($sformatf("port %0d holds %0d credits on VL %0d with %0d blocks in flight and %0d of %0d cells used",
                           s, credit[s][v], v, unacc[s][v], cells_used(x, v), CAP));
            break;
          end
        end
        credit_since[s] = cycle;
      end
    end else begin
      credit_since[s] = 0;
    end
  end else begin
    credit_since[s] = 0;
  end

  // A NAK follows a bad verdict at once
  if (nak_due_by[s] != 0 && cycle > nak_due_by[s]) begin
    fail($sformatf("port %0d sent no NAK within %0d cycles of a bad verdict", s, NAK_SLACK));
    nak_due_by[s] = 0;
  end

  // A requested or timed-out replay starts
  if (hs[s] == HS_ACTIVE && first_unreleased(s) < win[s].size() && !late_reported[s]) begin
    longint base;
    base = (timer_base[s] > last_pass_start[s]) ? timer_base[s] : last_pass_start[s];
    if (req_pending[s] && cycle - req_cycle[s] > LIVE_SLACK) begin
      fail($sformatf("port %0d started no replay %0d cycles after a NAK", s, cycle - req_cycle[s]));
      late_reported[s] = 1'b1;
    end else if (cycle - base > longint'(cfg.replay_timeout) + LIVE_SLACK) begin
      fail($sformatf("port %0d started no replay %0d cycles after its last release", s, cycle - base));
      late_reported[s] = 1'b1;
    end
  end

  // Drop released entries that no pass can still reach
  while (win[s].size() > 0 && win[s][0].released != 0 && cycle - win[s][0].released > 2 * LAG + MAX_PKT_BEATS
         && (!in_pass[s] || lsn_dist(win[s][0].lsn, last_replay_lsn[s]) < LSN_MOD / 2)) begin
    void'(win[s].pop_front());
  end
endfunction
