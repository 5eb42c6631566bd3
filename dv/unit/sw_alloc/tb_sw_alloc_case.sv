// Switch allocator checks at one size and build
module tb_sw_alloc_case
  import iw_pkg::*;
#(
    parameter int NUM_PORTS     = 8,
    parameter bit ADAPTIVE_EN   = 1,
    parameter bit RETRY_EN      = 1,
    parameter int CASE_ID       = 0,
    parameter int MODE          = 0,
    parameter int RANDOM_CYCLES = 6_000,
    parameter bit RUN_DIRECTED  = 1,
    parameter bit RUN_RESETS    = 1,
    parameter int FLOW_BEATS    = 1,
    parameter int RATE_WARMUP   = 1_000,
    parameter int RATE_CYCLES   = 10_000
) (
    input  logic        i_clk,
    input  logic        i_start,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int P = NUM_PORTS;
  localparam int NO = NUM_PORTS + 1;
  localparam int NC = ADAPTIVE_EN ? NUM_CAND : 1;
  localparam int POOL = 262_144;
  localparam int RING = 128;
  localparam int MODE_UNIT = 0;
  localparam int MODE_FLOW = 1;
  localparam int MODE_RATE = 2;
  localparam int LINK_STOP = 4;
  localparam int REFUND_LIMIT = 32;
  localparam int DRAIN_LIMIT = 4_000;
  localparam int BLOCKS_PER_OUT = 4;
  // Credit starvation: cycles a tracked packet waits before it reserves, the cycles from a
  // packet's entry to its tracking and to the end of other commits on the reserved VL, and the
  // congested partner of the starvation phase
  localparam int STARVE_CYCLES = 256;
  localparam int TRACK_LEAD = 16;
  localparam int RESERVE_LEAD = TRACK_LEAD + STARVE_CYCLES + 2 + 2;
  localparam int PARTNER_WINDOW = 80;
  localparam int PARTNER_FREE = 8;
  localparam int PARTNER_PERIOD = 16;
  localparam int PARTNER_STEP = 16;
  localparam int NARROW_WINDOW = 60;
  localparam int RESERVE_CYCLES = 512;
  localparam longint NEVER = -(64'sd1 <<< 40);
  // Offered load of a 400 Gb/s host on the 460.8 Gb/s beat rate
  localparam real LINE_LOAD = 400.0 / 460.8;
  // Requirement for the least loaded output, and the start path model's range for reference
  localparam real RATE_BAR = 0.78;
  localparam real MODEL_LOW = 0.829;
  localparam real MODEL_HIGH = 0.835;

  // DUT ports
  logic                                                         rst_n;
  req_t      [P-1:0][   NUM_LANES-1:0]                          req;
  logic      [P-1:0][   NUM_LANES-1:0][   SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic      [P-1:0][   NUM_LANES-1:0][   SLOTS-1:0]            slot_live;
  logic      [P-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0]            credit;
  logic      [P-1:0][      REPLAY_W:0]                          replay_room;
  logic      [P-1:0]                                            out_ready;
  logic      [P-1:0]                                            link_up;
  logic      [P-1:0]                                            port_rst;
  logic      [  P:0][     STAGE_W-1:0]                          stage_occ;
  port_cfg_t [P-1:0]                                            port_cfg;
  commit_t   [P-1:0]                                            commit;
  logic      [  P:0]                                            out_avail;
  charge_t   [P-1:0]                                            charge;
  charge_t   [P-1:0]                                            refund;
  start_t    [P-1:0]                                            start;

  iw_sw_alloc #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_slot_gen   (slot_gen),
      .i_slot_live  (slot_live),
      .i_credit     (credit),
      .i_replay_room(replay_room),
      .i_out_ready  (out_ready),
      .i_link_up    (link_up),
      .i_port_rst   (port_rst),
      .i_stage_occ  (stage_occ),
      .i_port_cfg   (port_cfg),
      .o_commit     (commit),
      .o_out_avail  (out_avail),
      .o_charge     (charge),
      .o_refund     (refund),
      .o_start      (start)
  );

  // Packets, kept in a pool indexed by id modulo POOL
  int          pk_src          [POOL];
  int          pk_lane         [POOL];
  int          pk_block        [POOL];
  bit          pk_adapt        [POOL];
  int          pk_ncand        [POOL];
  int          pk_out          [POOL] [    NUM_CAND];
  int          pk_vl           [POOL] [    NUM_CAND];
  int          pk_beats        [POOL];
  int          pk_credits      [POOL];
  int          pk_head         [POOL];
  longint      pk_enter        [POOL];
  longint      pk_shown        [POOL];
  longint      pk_commit       [POOL];
  int          pk_cand         [POOL];
  int          pk_slot         [POOL];
  bit          pk_live         [POOL];
  bit          pk_cancel       [POOL];
  longint      pk_ret_at       [POOL];
  int          next_pid;

  // Windows
  int          backlog         [   P] [   NUM_LANES] [           $];
  int          win             [   P] [   NUM_LANES] [           $];
  int          slot_pid        [   P] [   NUM_LANES] [       SLOTS];
  int          slot_gen_r      [   P] [   NUM_LANES] [       SLOTS];
  int          pres_pid        [   4] [           P] [   NUM_LANES];
  int          pres_pred       [   4] [           P] [   NUM_LANES];
  int          pres_gen        [   4] [           P] [   NUM_LANES];
  int          pres_slot       [   4] [           P] [   NUM_LANES];
  int          last_block_pid  [   P] [   NUM_LANES] [int];

  // Bookings and recent commits of each input
  longint      in_busy         [   P];
  longint      out_busy        [  NO];
  int          recent          [   P] [           $];

  // Transmit side: credit, replay room and staging
  int          cred            [   P] [NUM_DATA_VLS];
  int          room            [   P];
  int          ret_cred        [RING] [           P] [NUM_DATA_VLS];
  int          ret_room        [RING] [           P];
  int          held_cred       [   P] [NUM_DATA_VLS];
  int          held_room       [   P];
  int          land            [RING] [          NO];
  int          due             [RING] [          NO];
  int          occ             [  NO];
  int          booked          [  NO];
  bit          pop             [  NO];
  int          cancelled       [   $];
  longint      cancel_reset    [   $];
  int          refund_due_cred [   P] [NUM_DATA_VLS];
  int          refund_due_beats[   P] [NUM_DATA_VLS];
  longint      refund_deadline [   P];

  // Values driven in the cycle before, for the commit checks
  int          cred_p          [   P] [NUM_DATA_VLS];
  int          room_p          [   P];
  int          cred_driven     [   P] [NUM_DATA_VLS];
  int          room_driven     [   P];
  int          q_p             [  NO];
  bit          rst_p           [   P];
  bit          link_p          [   P];
  bit          ready_p         [   P];
  longint      link_fell       [   P];
  longint      ready_fell      [   P];
  longint      link_fell_p     [   P];
  longint      ready_fell_p    [   P];
  charge_t     chg_p           [   P];

  // Events set by the phases
  longint      rst_from        [   P];
  longint      rst_to          [   P];
  longint      down_from       [   P];
  longint      down_to         [   P];
  longint      busy_from       [   P];
  longint      busy_to         [   P];
  bit          pop_hold        [  NO];
  bit          credit_hold     [   P];
  int          pop_pct;
  int          ret_min;
  int          ret_max;

  // Traffic settings
  bit          gen_on;
  int          load_pm;
  int          mgmt_pm;
  int          adapt_pct;
  int          big_pct;
  int          max_beats;
  int          mean_beats_x10;
  int          fix_beats;
  bit          gen_in          [   P];
  real         tokens          [   P];
  real         token_step;

  // Results
  longint      cyc;
  int unsigned errors;
  string       phase_name;
  longint      n_commits;
  longint      n_dep_req;
  longint      n_dep_commit;
  longint      n_requests;
  longint      n_refunds;
  longint      n_cancelled;
  longint      n_mgmt;
  longint      n_adapt;
  int          max_occ         [  NO];
  longint      carried         [  NO];
  bit          measuring;
  longint      flow_commits;
  bit          halted;
  longint      trace_until;
  int          trace_input;
  int          trace_output;

  // Report a failure
  function automatic void fail(input string msg);
    if (halted) begin
      return;
    end
    errors++;
    if (errors <= 30) begin
      $error("case %0d %s cycle %0d: %s", CASE_ID, phase_name, cyc, msg);
    end else if (errors == 31) begin
      $error("case %0d %s cycle %0d: further errors are counted but not printed", CASE_ID, phase_name,
             cyc);
    end
  endfunction

  function automatic int range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance_pm(input int pm);
    return int'($urandom_range(999)) < pm;
  endfunction

  function automatic int pidx(input int pid);
    return pid % POOL;
  endfunction

  function automatic int rix(input longint c);
    return int'(c % RING);
  endfunction

  // Add a packet to an input's lane queue
  // An output below zero asks for an adaptive packet with random candidates.
  function automatic int add_packet(input int src, input int lane, input int out, input int beats,
                                    input int block);
    int id;
    int x;
    id = next_pid;
    x  = pidx(id);
    if (pk_live[x]) begin
      fail($sformatf("packet pool wrapped onto live packet %0d", id - POOL));
    end
    next_pid++;
    pk_src[x] = src;
    pk_lane[x] = lane;
    pk_beats[x] = beats;
    pk_credits[x] = (beats * 2 > 1 && chance_pm(300)) ? beats * 2 - 1 : beats * 2;
    pk_head[x] = range(0, NUM_CELLS - 1);
    pk_enter[x] = NEVER;
    pk_shown[x] = NEVER;
    pk_commit[x] = -1;
    pk_cand[x] = -1;
    pk_slot[x] = -1;
    pk_live[x] = 1'b1;
    pk_cancel[x] = 1'b0;
    pk_ret_at[x] = NEVER;
    pk_adapt[x] = 1'b0;
    for (int k = 0; k < NUM_CAND; k++) begin
      pk_out[x][k] = 0;
      pk_vl[x][k]  = 0;
    end
    if (lane == MGMT_LANE) begin
      pk_ncand[x]  = 1;
      pk_out[x][0] = P;
      pk_vl[x][0]  = int'(MGMT_VL);
      pk_block[x]  = -1;
    end else if (out < 0) begin
      pk_adapt[x] = 1'b1;
      pk_ncand[x] = range(2, NC);
      for (int k = 0; k < pk_ncand[x]; k++) begin
        bit again;
        do begin
          pk_out[x][k] = range(0, P - 1);
          again = pk_out[x][k] == src;
          for (int j = 0; j < k; j++) begin
            again |= pk_out[x][j] == pk_out[x][k];
          end
        end while (again);
        pk_vl[x][k] = range(0, NUM_DATA_VLS - 1);
      end
      pk_block[x] = P * BLOCKS_PER_OUT + range(0, 3);
    end else begin
      pk_ncand[x]  = 1;
      pk_out[x][0] = out;
      pk_vl[x][0]  = lane;
      pk_block[x]  = block;
    end
    backlog[src][lane].push_back(id);
    return id;
  endfunction

  // Add a deterministic packet to a random block of an output
  function automatic void add_to(input int src, input int lane, input int out, input int beats);
    void'(add_packet(src, lane, out, beats, out * BLOCKS_PER_OUT + range(0, BLOCKS_PER_OUT - 1)));
  endfunction

  // Move queued packets into free slots in arrival order
  function automatic void refill(input int i, input int lane);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_pid[i][lane][s] < 0 && backlog[i][lane].size() > 0) begin
        int id;
        id = backlog[i][lane].pop_front();
        slot_pid[i][lane][s] = id;
        slot_gen_r[i][lane][s] = (slot_gen_r[i][lane][s] + 1) % (1 << GEN_W);
        pk_slot[pidx(id)] = s;
        pk_enter[pidx(id)] = cyc;
        win[i][lane].push_back(id);
      end
    end
  endfunction

  // Choose each lane's request for round r, as the window registers it in r - 1
  // A packet is pending while the outcome of its latest presentation is unknown, that is
  // from its presentation in t to the end of t + RESOLVE_LAT.
  function automatic void choose_requests(input longint r);
    int b;
    b = int'(r % 4);
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        int older  [int];
        int choice;
        int pred;
        choice = -1;
        pred = -1;
        req[i][l] = '0;
        pres_pid[b][i][l] = -1;
        pres_pred[b][i][l] = -1;
        older.delete();
        if (rst_p[i]) begin
          continue;
        end
        for (int n = 0; n < win[i][l].size(); n++) begin
          int id;
          int x;
          int blk;
          int prior;
          id = win[i][l][n];
          x = pidx(id);
          blk = pk_block[x];
          prior = older.exists(blk) ? older[blk] : -1;
          if (pk_shown[x] > r - 1 - RESOLVE_LAT) begin
            // Pending: chain end, unless something older blocks the chain
            if (pk_adapt[x]) begin
              older[blk] = (prior == -1) ? id : -2;
            end else begin
              older[blk] = (prior != -2) ? id : -2;
            end
            continue;
          end
          older[blk] = -2;
          if (pk_enter[x] > r - 2) begin
            continue;
          end
          if (pk_adapt[x]) begin
            choice = id;
            break;
          end
          if (prior == -2) begin
            continue;
          end
          if (prior >= 0 && r < pk_shown[pidx(prior)] + pk_beats[pidx(prior)]) begin
            continue;
          end
          choice = id;
          pred   = prior;
          break;
        end
        if (choice >= 0) begin
          int x;
          x = pidx(choice);
          pk_shown[x] = r;
          pres_pid[b][i][l] = choice;
          pres_pred[b][i][l] = pred;
          pres_slot[b][i][l] = pk_slot[x];
          pres_gen[b][i][l] = slot_gen_r[i][l][pk_slot[x]];
          req[i][l].valid = 1'b1;
          req[i][l].dep = pred >= 0;
          req[i][l].pred_slot = SLOT_W'(pred >= 0 ? pk_slot[pidx(pred)] : 0);
          req[i][l].slot = SLOT_W'(pk_slot[x]);
          req[i][l].gen = GEN_W'(pres_gen[b][i][l]);
          for (int k = 0; k < NUM_CAND; k++) begin
            req[i][l].cand[k].valid = k < pk_ncand[x];
            req[i][l].cand[k].port = k < pk_ncand[x] ? PORT_W'(pk_out[x][k]) : '0;
            req[i][l].cand[k].vl = k < pk_ncand[x] ? VL_W'(pk_vl[x][k]) : '0;
          end
          req[i][l].adaptive = pk_adapt[x];
          req[i][l].head = CELL_W'(pk_head[x]);
          req[i][l].beats = BEATS_W'(pk_beats[x]);
          req[i][l].credits = PKT_CREDITS_W'(pk_credits[x]);
          n_requests++;
          if (pred >= 0) begin
            n_dep_req++;
          end
        end
      end
    end
  endfunction

  // Drive the inputs of the cycle that has just begun
  function automatic void drive_inputs();
    for (int o = 0; o < P; o++) begin
      cred_p[o] = cred_driven[o];
      room_p[o] = room_driven[o];
      rst_p[o] = port_rst[o];
      link_p[o] = link_up[o];
      ready_p[o] = out_ready[o];
      link_fell_p[o] = link_fell[o];
      ready_fell_p[o] = ready_fell[o];
    end

    // Ports, links and readiness
    for (int o = 0; o < P; o++) begin
      bit down;
      bit busy;
      down = cyc >= down_from[o] && cyc < down_to[o];
      busy = cyc >= busy_from[o] && cyc < busy_to[o];
      port_rst[o] = cyc >= rst_from[o] && cyc < rst_to[o];
      if (link_up[o] && down) begin
        link_fell[o] = cyc;
      end
      link_up[o] = !down;
      if (out_ready[o] && (down || busy || port_rst[o])) begin
        ready_fell[o] = cyc;
      end
      out_ready[o] = !(down || busy || port_rst[o]);
    end

    // Requests, slots, credit, room and staging
    choose_requests(cyc);
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_live[i][l][s] = slot_pid[i][l][s] >= 0;
          slot_gen[i][l][s]  = GEN_W'(slot_gen_r[i][l][s]);
        end
      end
    end
    for (int o = 0; o < P; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        credit[o][v] = CREDIT_W'(cred[o][v]);
      end
      replay_room[o] = (REPLAY_W + 1)'(room[o]);
      cred_driven[o] = cred[o];
      room_driven[o] = room[o];
    end
    for (int o = 0; o < NO; o++) begin
      occ[o] = occ[o] - int'(pop[o]) + land[rix(cyc)][o];
      land[rix(cyc)][o] = 0;
      booked[o] -= due[rix(cyc)][o];
      due[rix(cyc)][o] = 0;
      if (occ[o] > STAGE_DEPTH) begin
        fail($sformatf("staging FIFO %0d holds %0d beats", o, occ[o]));
      end
      if (occ[o] > max_occ[o]) begin
        max_occ[o] = occ[o];
      end
      stage_occ[o] = STAGE_W'(occ[o]);
    end
  endfunction

  // Check a commit and book it
  function automatic int take_commit(input int i);
    int lane;
    int slot;
    int cnd;
    int id;
    int x;
    int pred;
    int b;
    int out;
    int vl;
    int beats;
    int q;
    lane = int'(commit[i].lane);
    slot = int'(commit[i].slot);
    cnd = int'(commit[i].cand);
    b = int'((cyc - RESOLVE_LAT) % 4);
    if (lane >= NUM_LANES) begin
      fail($sformatf("input %0d commits lane %0d", i, lane));
      return -1;
    end
    id = pres_pid[b][i][lane];
    if (id < 0 || pres_slot[b][i][lane] != slot) begin
      fail($sformatf(
           "input %0d commits lane %0d slot %0d, which was not presented in cycle %0d",
           i,
           lane,
           slot,
           cyc - RESOLVE_LAT
           ));
      return -1;
    end
    x = pidx(id);
    pred = pres_pred[b][i][lane];

    // Slot, generation and double commits
    if (slot_pid[i][lane][slot] != id || slot_gen_r[i][lane][slot] != pres_gen[b][i][lane]) begin
      fail($sformatf(
           "input %0d lane %0d slot %0d committed after its packet left the slot", i, lane, slot));
    end
    if (pk_commit[x] >= 0) begin
      fail($sformatf(
           "input %0d lane %0d packet %0d committed again (first in cycle %0d)",
           i,
           lane,
           id,
           pk_commit[x]
           ));
      return -1;
    end
    if (pred >= 0 && !(pk_commit[pidx(pred)] >= 0 && pk_commit[pidx(pred)] < cyc)) begin
      fail($sformatf(
           "input %0d lane %0d dependent commit before its predecessor (slot %0d)",
           i,
           lane,
           pk_slot[pidx(
               pred
           )]
           ));
    end
    if (cnd >= pk_ncand[x]) begin
      fail($sformatf("input %0d lane %0d commits candidate %0d of %0d", i, lane, cnd, pk_ncand[x]));
      return -1;
    end
    out = pk_out[x][cnd];
    vl = pk_vl[x][cnd];
    beats = pk_beats[x];

    // Resets, links and readiness
    if (rst_p[i]) begin
      fail($sformatf("commit from input %0d in reset", i));
    end
    if (out < P) begin
      if (rst_p[out]) begin
        fail($sformatf("commit from input %0d to output %0d in reset", i, out));
      end
      if (!link_p[out] && cyc - link_fell_p[out] > LINK_STOP) begin
        fail($sformatf(
             "commit from input %0d to output %0d, %0d cycles after its link fell",
             i,
             out,
             cyc - link_fell_p[out]
             ));
      end
      if (!ready_p[out] && cyc - ready_fell_p[out] > LINK_STOP) begin
        fail($sformatf(
             "commit from input %0d to output %0d, %0d cycles after it stopped being ready",
             i,
             out,
             cyc - ready_fell_p[out]
             ));
      end
    end

    // Bookings
    if (in_busy[i] > cyc) begin
      fail($sformatf("input %0d committed in cycle %0d while booked until %0d", i, cyc, in_busy[i]
           ));
    end
    if (out_busy[out] > cyc) begin
      fail($sformatf(
           "output %0d committed from input %0d while booked until %0d", out, i, out_busy[out]));
    end

    // Credit, replay room and staging admission
    if (out < P) begin
      int left;
      left = cred_p[out][vl];
      if (chg_p[out].valid && int'(chg_p[out].vl) == vl) begin
        left -= int'(chg_p[out].credits);
      end
      if (pk_credits[x] > left) begin
        fail($sformatf(
             "output %0d VL %0d committed %0d credits with %0d left", out, vl, pk_credits[x], left
             ));
      end
      if (RETRY_EN) begin
        left = room_p[out];
        if (chg_p[out].valid) begin
          left -= int'(chg_p[out].beats);
        end
        if (beats > left) begin
          fail($sformatf("output %0d committed %0d beats with replay room %0d", out, beats, left));
        end
      end
    end
    q = q_p[out];
    if (q + beats > STAGE_DEPTH) begin
      fail($sformatf("output %0d admitted %0d beats with %0d held or booked", out, beats, q));
    end

    // Start
    if (!start[i].valid || int'(start[i].head) != pk_head[x] || int'(start[i].beats) != beats
        || int'(start[i].port) != out || (out < P && int'(start[i].vl) != vl)) begin
      fail($sformatf(
           "input %0d start %p does not match its commit (head %0d, %0d beats, output %0d, VL %0d)",
           i,
           start[i],
           pk_head[x],
           beats,
           out,
           vl
           ));
    end

    // Charge
    if (out < P) begin
      if (!charge[out].valid || int'(charge[out].vl) != vl
          || int'(charge[out].credits) != pk_credits[x] || int'(charge[out].beats) != beats) begin
        fail($sformatf(
             "output %0d charge %p does not match the commit of %0d credits, %0d beats on VL %0d",
             out,
             charge[out],
             pk_credits[x],
             beats,
             vl
             ));
      end
    end

    // Lane order of deterministic packets
    if (!pk_adapt[x]) begin
      if (last_block_pid[i][lane].exists(
              pk_block[x]
          ) && last_block_pid[i][lane][pk_block[x]] > id) begin
        fail($sformatf(
             "input %0d lane %0d block %0d commits packet %0d after younger %0d",
             i,
             lane,
             pk_block[x],
             id,
             last_block_pid[i][lane][pk_block[x]]
             ));
      end
      last_block_pid[i][lane][pk_block[x]] = id;
    end

    // Book it
    pk_commit[x] = cyc;
    pk_cand[x] = cnd;
    in_busy[i] = cyc + beats;
    out_busy[out] = cyc + beats;
    booked[out] += beats;
    for (int k = 0; k < beats; k++) begin
      due[rix(cyc+START_LAT+XBAR_LAT+k)][out]++;
      land[rix(cyc+START_LAT+XBAR_LAT+k)][out]++;
    end
    if (out < P) begin
      longint at;
      at = cyc + START_LAT + XBAR_LAT + beats + range(ret_min, ret_max);
      pk_ret_at[x] = at;
      ret_cred[rix(at)][out][vl] += pk_credits[x];
      ret_room[rix(at)][out] += beats;
    end
    recent[i].push_back(id);
    while (recent[i].size() > 0 && pk_commit[pidx(
        recent[i][0]
    )] + START_LAT + MAX_PKT_BEATS + 2 < cyc) begin
      void'(recent[i].pop_front());
    end
    n_commits++;
    if (pred >= 0) begin
      n_dep_commit++;
    end
    if (out == P) begin
      n_mgmt++;
    end
    if (pk_adapt[x]) begin
      n_adapt++;
    end
    if (measuring && i == 0) begin
      flow_commits++;
    end
    return out;
  endfunction

  // Free a committed packet's slot, as the window does in the cycle its commit arrives
  function automatic void free_slot(input int i, input int id);
    int x;
    int lane;
    x = pidx(id);
    lane = pk_lane[x];
    slot_pid[i][lane][pk_slot[x]] = -1;
    for (int n = 0; n < win[i][lane].size(); n++) begin
      if (win[i][lane][n] == id) begin
        win[i][lane].delete(n);
        break;
      end
    end
    pk_live[x] = 1'b0;
  endfunction

  // Cancel the starts of an input whose reset began in this cycle
  function automatic void input_reset(input int i);
    for (int n = 0; n < recent[i].size(); n++) begin
      int id;
      int x;
      longint s;
      int out;
      id  = recent[i][n];
      x   = pidx(id);
      s   = pk_commit[x];
      out = pk_out[x][pk_cand[x]];
      for (int k = 0; k < pk_beats[x]; k++) begin
        longint row;
        row = s + START_LAT + k;
        if (row >= cyc && !(s + START_LAT < cyc && row == cyc)) begin
          land[rix(row+XBAR_LAT)][out]--;
        end
      end
      if (s + START_LAT >= cyc) begin
        n_cancelled++;
        pk_cancel[x] = 1'b1;
        cancelled.push_back(id);
        cancel_reset.push_back(cyc);
        if (cancelled.size() > 64) begin
          void'(cancelled.pop_front());
          void'(cancel_reset.pop_front());
        end
        if (out < P) begin
          int vl;
          vl = pk_vl[x][pk_cand[x]];
          refund_due_cred[out][vl] += pk_credits[x];
          refund_due_beats[out][vl] += pk_beats[x];
          refund_deadline[out] = cyc + REFUND_LIMIT;
          ret_cred[rix(pk_ret_at[x])][out][vl] -= pk_credits[x];
          ret_room[rix(pk_ret_at[x])][out] -= pk_beats[x];
        end
      end
    end
    recent[i].delete();

    // Drop the window and the lane queues
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int n = 0; n < win[i][l].size(); n++) begin
        pk_live[pidx(win[i][l][n])] = 1'b0;
      end
      for (int n = 0; n < backlog[i][l].size(); n++) begin
        pk_live[pidx(backlog[i][l][n])] = 1'b0;
      end
      win[i][l].delete();
      backlog[i][l].delete();
      for (int s = 0; s < SLOTS; s++) begin
        slot_pid[i][l][s] = -1;
      end
    end
  endfunction

  // Check the outputs of this cycle and move the models on
  function automatic void check_and_update();
    bit out_seen[NO];

    // Commits, starts and charges
    for (int o = 0; o < NO; o++) begin
      out_seen[o] = 1'b0;
    end
    for (int i = 0; i < P; i++) begin
      if (commit[i].valid) begin
        int out;
        out = take_commit(i);
        if (out >= 0) begin
          if (out_seen[out]) begin
            fail($sformatf("two commits to output %0d in one cycle", out));
          end
          out_seen[out] = 1'b1;
        end
      end else if (start[i].valid) begin
        fail($sformatf("input %0d start without a commit", i));
      end
    end
    for (int o = 0; o < P; o++) begin
      if (charge[o].valid) begin
        if (!out_seen[o]) begin
          fail($sformatf("output %0d charged without a commit", o));
        end
      end
      chg_p[o] = charge[o];
    end

    // Refunds
    for (int o = 0; o < P; o++) begin
      if (refund[o].valid) begin
        int vl;
        vl = int'(refund[o].vl);
        n_refunds++;
        if (vl >= NUM_DATA_VLS || refund_due_cred[o][vl] < int'(refund[o].credits)
            || refund_due_beats[o][vl] < int'(refund[o].beats)) begin
          for (int n = 0; n < cancelled.size(); n++) begin
            int x;
            x = pidx(cancelled[n]);
            if (pk_out[x][pk_cand[x]] == o && pk_vl[x][pk_cand[x]] == vl) begin
              $display(
                  "case %0d cycle %0d: output %0d VL %0d had a start from input %0d in cycle %0d (%0d beats, %0d credits), cancelled by the reset of cycle %0d",
                  CASE_ID, cyc, o, vl, pk_src[x], pk_commit[x], pk_beats[x], pk_credits[x],
                  cancel_reset[n]);
            end
          end
          fail($sformatf(
               "output %0d refund %p beyond the cancelled starts (%0d credits, %0d beats due)",
               o,
               refund[o],
               vl < NUM_DATA_VLS ? refund_due_cred[o][vl] : 0,
               vl < NUM_DATA_VLS ? refund_due_beats[o][vl] : 0
               ));
        end else begin
          refund_due_cred[o][vl] -= int'(refund[o].credits);
          refund_due_beats[o][vl] -= int'(refund[o].beats);
          cred[o][vl] += int'(refund[o].credits);
          room[o] += int'(refund[o].beats);
        end
      end
      if (cyc == refund_deadline[o]) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (refund_due_cred[o][v] != 0 || refund_due_beats[o][v] != 0) begin
            fail($sformatf(
                 "output %0d VL %0d still owes a refund of %0d credits, %0d beats",
                 o,
                 v,
                 refund_due_cred[o][v],
                 refund_due_beats[o][v]
                 ));
            refund_due_cred[o][v]  = 0;
            refund_due_beats[o][v] = 0;
          end
        end
      end
    end

    // Charges, returns and staging pops
    for (int o = 0; o < P; o++) begin
      if (charge[o].valid && int'(charge[o].vl) < NUM_DATA_VLS) begin
        cred[o][charge[o].vl] -= int'(charge[o].credits);
        room[o] -= int'(charge[o].beats);
      end
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        held_cred[o][v] += ret_cred[rix(cyc)][o][v];
        ret_cred[rix(cyc)][o][v] = 0;
        if (!credit_hold[o]) begin
          cred[o][v] += held_cred[o][v];
          held_cred[o][v] = 0;
        end
        if (cred[o][v] < 0 || cred[o][v] >= (1 << CREDIT_W)) begin
          fail($sformatf("output %0d VL %0d credit model at %0d", o, v, cred[o][v]));
          cred[o][v] = 0;
        end
      end
      held_room[o] += ret_room[rix(cyc)][o];
      ret_room[rix(cyc)][o] = 0;
      if (!credit_hold[o]) begin
        room[o] += held_room[o];
        held_room[o] = 0;
      end
      if (room[o] < 0) begin
        fail($sformatf("output %0d replay room model at %0d", o, room[o]));
        room[o] = 0;
      end
    end
    for (int o = 0; o < NO; o++) begin
      bit flush;
      flush  = o < P && (port_rst[o] || !link_up[o]);
      pop[o] = occ[o] > 0 && (flush || !pop_hold[o] && range(0, 99) < pop_pct);
      if (pop[o] && measuring) begin
        carried[o]++;
      end
      q_p[o] = occ[o] + booked[o];
    end

    // Slots of commits, then resets
    for (int i = 0; i < P; i++) begin
      if (commit[i].valid && int'(commit[i].lane) < NUM_LANES) begin
        int id;
        id = slot_pid[i][commit[i].lane][commit[i].slot];
        if (id >= 0 && pk_commit[pidx(id)] == cyc) begin
          free_slot(i, id);
        end
      end
    end
    for (int i = 0; i < P; i++) begin
      if (port_rst[i] && !rst_p[i]) begin
        input_reset(i);
      end
    end
  endfunction

  // Offer new packets and refill the windows
  function automatic void offer();
    for (int i = 0; i < P; i++) begin
      if (port_rst[i]) begin
        continue;
      end
      if (MODE == MODE_RATE && gen_on) begin
        tokens[i] += token_step;
        while (tokens[i] >= 1.0) begin
          int out;
          int lane;
          tokens[i] -= 1.0;
          out  = range(0, P - 2);
          out  = out >= i ? out + 1 : out;
          lane = range(0, NUM_DATA_VLS - 1);
          void'(add_packet(i, lane, out, fix_beats, out));
        end
      end else if (MODE == MODE_FLOW && gen_on && i == 0) begin
        while (backlog[0][0].size() < 8) begin
          void'(add_packet(0, 0, 1, fix_beats, 1));
        end
      end else if (gen_on && gen_in[i] && range(
              0, 999_999
          ) < load_pm * 1000 / mean_beats_x10 * 10) begin
        int lane;
        int beats;
        if (chance_pm(mgmt_pm)) begin
          void'(add_packet(i, MGMT_LANE, P, range(1, 2), -1));
        end else begin
          int out;
          lane  = range(0, NUM_DATA_VLS - 1);
          beats = range(0, 99) < big_pct ? range(2, max_beats) : range(1, 2);
          if (ADAPTIVE_EN && range(0, 99) < adapt_pct) begin
            void'(add_packet(i, lane, -1, beats, 0));
          end else begin
            out = range(0, P - 2);
            out = out >= i ? out + 1 : out;
            add_to(i, lane, out, beats);
          end
        end
      end
    end
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        refill(i, l);
      end
    end
  endfunction

  // Record the outputs of every cycle on request
  // With +record=PATH each case writes PATH.caseN, so that two versions of the allocator can be
  // compared cycle by cycle on the same seed.
  int record_fd = 0;

  initial begin
    string path;
    if ($value$plusargs("record=%s", path)) begin
      record_fd = $fopen($sformatf("%s.case%0d", path, CASE_ID), "w");
      if (record_fd == 0) begin
        $fatal(1, "case %0d: can not open %s.case%0d", CASE_ID, path, CASE_ID);
      end
    end
  end

  always @(posedge i_clk) begin
    if (record_fd != 0) begin
      $fwrite(record_fd, "%0d %b %h %h %h %h %h\n", cyc, rst_n, commit, start, charge, refund,
              out_avail);
    end
  end

  // Print the requests and commits of one input, for a case report
  function automatic void trace(input int i);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (req[i][l].valid) begin
        $display(
            "trace case %0d cycle %0d: input %0d lane %0d presents slot %0d gen %0d%s, %0d beats to output %0d",
            CASE_ID, cyc, i, l, req[i][l].slot, req[i][l].gen, req[i][l].dep ? $sformatf
            (" dependent on slot %0d", req[i][l].pred_slot) : "", req[i][l].beats,
            req[i][l].cand[0].port);
      end
    end
    if (commit[i].valid) begin
      $display("trace case %0d cycle %0d: input %0d commit lane %0d slot %0d candidate %0d",
               CASE_ID, cyc, i, commit[i].lane, commit[i].slot, commit[i].cand);
    end
    if (trace_output < P) begin
      $display(
          "trace case %0d cycle %0d: output %0d credit %h, replay room %0d, staging %0d, ready %0d, link %0d, reset %0d, available %0d",
          CASE_ID, cyc, trace_output, credit[trace_output], replay_room[trace_output],
          stage_occ[trace_output], out_ready[trace_output], link_up[trace_output],
          port_rst[trace_output], out_avail[trace_output]);
    end
  endfunction

  // Run one cycle
  task automatic step();
    if (halted) begin
      return;
    end
    @(negedge i_clk);
    cyc++;
    drive_inputs();
    if (trace_until > cyc) begin
      trace(trace_input);
    end
    check_and_update();
    offer();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Count the packets still waiting in windows and lane queues
  function automatic int waiting();
    int n;
    n = 0;
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        n += win[i][l].size() + backlog[i][l].size();
      end
    end
    return n;
  endfunction

  // Stop offering, clear every obstacle, and require every packet to commit
  task automatic drain(input string label);
    longint from;
    if (halted) begin
      return;
    end
    gen_on = 1'b0;
    for (int o = 0; o < P; o++) begin
      down_to[o] = 0;
      busy_to[o] = 0;
      credit_hold[o] = 1'b0;
    end
    for (int o = 0; o < NO; o++) begin
      pop_hold[o] = 1'b0;
    end
    from = cyc;
    while (waiting() > 0 && cyc - from < DRAIN_LIMIT) begin
      step();
    end
    if (waiting() > 0) begin
      for (int i = 0; i < P; i++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (win[i][l].size() > 0) begin
            int x;
            x = pidx(win[i][l][0]);
            fail($sformatf(
                 "%s: input %0d lane %0d packet %0d to output %0d (%0d beats, %0d credits) waits %0d cycles",
                 label,
                 i,
                 l,
                 win[i][l][0],
                 pk_out[x][0],
                 pk_beats[x],
                 pk_credits[x],
                 cyc - pk_enter[x]
                 ));
          end
        end
      end
      fail($sformatf(
           "%s: %0d packets not committed within %0d cycles", label, waiting(), DRAIN_LIMIT));

      // Stop the case, because every later phase would start from the same stuck packets
      $display(
          "case %0d: stops after the drain of phase %s failed, and its later phases are not run",
          CASE_ID, phase_name);
      halted = 1'b1;
      return;
    end
    run(START_LAT + XBAR_LAT + MAX_PKT_BEATS + REFUND_LIMIT);
  endtask

  // Settings for the next phase
  task automatic quiet_settings();
    gen_on = 1'b0;
    load_pm = 0;
    mgmt_pm = 0;
    adapt_pct = 0;
    big_pct = 0;
    max_beats = 2;
    mean_beats_x10 = 15;
    pop_pct = 100;
    ret_min = 10;
    ret_max = 40;
    for (int i = 0; i < P; i++) begin
      gen_in[i] = 1'b0;
    end
  endtask

  // Begin a phase
  task automatic phase(input string name);
    phase_name = name;
    if (halted) begin
      $display("case %0d: phase %s not run", CASE_ID, name);
    end else begin
      $display("case %0d: %0d ports, phase %s from cycle %0d", CASE_ID, P, name, cyc);
    end
  endtask

  // End a phase with its figures
  task automatic phase_done(input longint commits0, input longint dep0, input longint refunds0);
    if (halted) begin
      return;
    end
    $display(
        "case %0d: phase %s done at cycle %0d: %0d commits, %0d dependent, %0d refunds, %0d errors",
        CASE_ID, phase_name, cyc, n_commits - commits0, n_dep_commit - dep0, n_refunds - refunds0,
        errors);
  endtask

  // Give a packet an exact number of credits
  function automatic int add_exact(input int src, input int lane, input int out, input int beats,
                                   input int credits);
    int id;
    id = add_packet(src, lane, out, beats, out * BLOCKS_PER_OUT);
    pk_credits[pidx(id)] = credits;
    return id;
  endfunction

  // Require a packet to be committed, or not yet
  function automatic void expect_commit(input int id, input bit want, input string what);
    bit done;
    done = pk_commit[pidx(id)] >= 0;
    if (done != want) begin
      fail($sformatf("%s: packet %0d %s", what, id, want ? "not committed" : "committed"));
    end
  endfunction

  // Keep a stream of packets queued at some inputs towards one output
  function automatic void feed(input int out, input int beats, input int first, input int count);
    for (int i = first; i < first + count; i++) begin
      if (i != out && backlog[i][i%NUM_DATA_VLS].size() < 4) begin
        add_to(i, i % NUM_DATA_VLS, out, beats);
      end
    end
  endfunction

  // Let earlier returns settle, then set an output's credit and room
  task automatic settle(input int out, input int credits, input int beats);
    run(START_LAT + XBAR_LAT + MAX_PKT_BEATS + ret_max + 2);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      cred[out][v] = credits;
    end
    room[out] = beats;
    run(2);
  endtask

  // Give an output plenty of credit and replay room again
  task automatic restore(input int out);
    settle(out, 400, REPLAY_BEATS);
  endtask

  // Return credit as a congested partner of output 1 on VL 0 would
  // The partner frees PARTNER_FREE blocks every PARTNER_PERIOD cycles and returns them once
  // more than PARTNER_STEP are free. Replay room comes back as usual.
  function automatic void partner_step(input int window, inout int freed);
    int used;
    room[1] += held_room[1];
    held_room[1] = 0;
    used = window - cred[1][0] - freed;
    if (cyc % PARTNER_PERIOD == 0) begin
      freed += (used < PARTNER_FREE) ? used : PARTNER_FREE;
    end
    if (freed >= PARTNER_STEP) begin
      cred[1][0] += freed;
      freed = 0;
    end
  endfunction

  // Small packets from inputs 2 and 3 take every credit returned at output 1, and large
  // packets from inputs 0 and 4 must still commit within their bounds, in turn
  task automatic starvation();
    longint c0;
    longint d0;
    longint r0;
    longint entered;
    longint reserved_by;
    longint first_done;
    int     large_ids       [2];
    int     small_ids       [$];
    int     freed;
    int     late;
    int     after;
    phase("starvation");
    c0 = n_commits;
    d0 = n_dep_commit;
    r0 = n_refunds;
    credit_hold[1] = 1'b1;
    settle(1, PARTNER_WINDOW, REPLAY_BEATS);
    freed = 0;
    large_ids = '{-1, -1};
    entered = NEVER;
    for (int t = 0; t < 1_600; t++) begin
      for (int i = 2; i < 4; i++) begin
        if (backlog[i][0].size() < 4) begin
          small_ids.push_back(add_exact(i, 0, 1, 1, 1));
        end
      end
      if (t == 200) begin
        large_ids[0] = add_exact(0, 0, 1, 33, 65);
        large_ids[1] = add_exact(4, 0, 1, 33, 65);
        entered = cyc;
      end
      partner_step(PARTNER_WINDOW, freed);
      step();
    end

    // Check the first large packet's bound, the pause of the small flows, and the second's turn
    reserved_by = entered + RESERVE_LEAD;
    first_done = -1;
    foreach (large_ids[k]) begin
      longint done;
      done = pk_commit[pidx(large_ids[k])];
      $display("case %0d: large packet %0d of input %0d entered at %0d, committed at %0d", CASE_ID,
               large_ids[k], pk_src[pidx(large_ids[k])], entered, done);
      if (done < 0) begin
        fail($sformatf("large packet %0d of input %0d starved for %0d cycles", large_ids[k],
                       pk_src[pidx(large_ids[k])], cyc - entered));
      end else if (first_done < 0 || done < first_done) begin
        first_done = done;
      end
    end
    if (first_done >= 0 && first_done > reserved_by + 2 * PARTNER_WINDOW + 2 * PARTNER_PERIOD + 8) begin
      fail($sformatf("first large packet committed %0d cycles after entry, over the bound %0d",
                     first_done - entered,
                     RESERVE_LEAD + 2 * PARTNER_WINDOW + 2 * PARTNER_PERIOD + 8));
    end
    foreach (large_ids[k]) begin
      longint done;
      done = pk_commit[pidx(large_ids[k])];
      if (first_done >= 0 && done > first_done + 2 * PARTNER_WINDOW + 2 * PARTNER_PERIOD + 12) begin
        fail($sformatf("second large packet committed %0d cycles after the first", done - first_done));
      end
    end
    late  = 0;
    after = 0;
    foreach (small_ids[k]) begin
      longint done;
      done = pk_commit[pidx(small_ids[k])];
      if (done >= reserved_by && (first_done < 0 || done < first_done)) begin
        late++;
      end
      if (first_done >= 0 && done > first_done) begin
        after++;
      end
    end
    $display("case %0d: %0d small packets committed after the reservation bound, %0d after the first large packet",
             CASE_ID, late, after);
    if (late > 0) begin
      fail($sformatf("%0d small packets committed on the reserved VL", late));
    end
    if (first_done >= 0 && after < 20) begin
      fail($sformatf("only %0d small packets committed after the large one", after));
    end
    credit_hold[1] = 1'b0;
    cred[1][0] += 200;
    drain("starvation");
    restore(1);
    phase_done(c0, d0, r0);

    // A large packet that a 60-block window never covers closes its VL only for a reservation
    phase("starvation limit");
    c0 = n_commits;
    d0 = n_dep_commit;
    r0 = n_refunds;
    credit_hold[1] = 1'b1;
    settle(1, NARROW_WINDOW, REPLAY_BEATS);
    freed = 0;
    small_ids.delete();
    entered = NEVER;
    for (int t = 0; t < 1_400; t++) begin
      for (int i = 2; i < 4; i++) begin
        if (backlog[i][0].size() < 4) begin
          small_ids.push_back(add_exact(i, 0, 1, 1, 1));
        end
      end
      if (t == 200) begin
        large_ids[0] = add_exact(0, 0, 1, 33, 65);
        entered = cyc;
      end
      partner_step(NARROW_WINDOW, freed);
      step();
    end
    expect_commit(large_ids[0], 1'b0, "large packet over a 60-block window");
    after = 0;
    foreach (small_ids[k]) begin
      longint done;
      done = pk_commit[pidx(small_ids[k])];
      if (done > entered + TRACK_LEAD + STARVE_CYCLES + 2 + RESERVE_CYCLES + 2 &&
          done <= entered + TRACK_LEAD + STARVE_CYCLES + 2 + RESERVE_CYCLES + 2 + 256) begin
        after++;
      end
    end
    $display("case %0d: %0d small packets committed in the 256 cycles after the reservation's limit",
             CASE_ID, after);
    if (after == 0) begin
      fail("no small packet committed after the reservation's limit");
    end
    credit_hold[1] = 1'b0;
    cred[1][0] += 200;
    drain("starvation limit");
    restore(1);
    phase_done(c0, d0, r0);
  endtask

  task automatic run_directed();
    longint c0;
    longint d0;
    longint r0;
    int a;
    int b;
    int l;

    // Credit short by one block, then enough
    phase("credit");
    c0 = n_commits;
    d0 = n_dep_commit;
    r0 = n_refunds;
    credit_hold[1] = 1'b1;
    settle(1, 7, REPLAY_BEATS);
    a = add_exact(0, 0, 1, 4, 8);
    run(40);
    expect_commit(a, 1'b0, "8 credits against 7");
    cred[1][0] += 1;
    run(12);
    expect_commit(a, 1'b1, "8 credits against 8");

    // Present two single-beat packets to one output in consecutive rounds
    settle(1, 3, REPLAY_BEATS);
    a = add_exact(0, 0, 1, 1, 2);
    step();
    b = add_exact(2, 0, 1, 1, 2);
    run(40);
    if ((pk_commit[pidx(a)] >= 0) == (pk_commit[pidx(b)] >= 0)) begin
      fail("two packets of 2 credits against 3: expected exactly one commit");
    end
    credit_hold[1] = 1'b0;
    cred[1][0] += 100;
    drain("credit");
    restore(1);
    phase_done(c0, d0, r0);

    // Replay room short by one beat, then enough
    if (RETRY_EN) begin
      phase("replay room");
      c0 = n_commits;
      settle(1, 400, 3);
      a = add_exact(0, 2, 1, 4, 8);
      run(40);
      expect_commit(a, 1'b0, "4 beats against replay room 3");
      room[1] += 1;
      run(12);
      expect_commit(a, 1'b1, "4 beats against replay room 4");
      credit_hold[1] = 1'b1;
      settle(1, 400, 1);
      a = add_exact(0, 0, 1, 1, 2);
      step();
      b = add_exact(2, 0, 1, 1, 2);
      run(40);
      if ((pk_commit[pidx(a)] >= 0) == (pk_commit[pidx(b)] >= 0)) begin
        fail("two single-beat packets against replay room 1: expected exactly one commit");
      end
      credit_hold[1] = 1'b0;
      room[1] += 1;
      drain("replay room");
      restore(1);
      phase_done(c0, d0, r0);
    end

    // Staging admission with a blocked output, a data column and the management column
    phase("blocked output");
    c0 = n_commits;
    pop_hold[1] = 1'b1;
    pop_hold[P] = 1'b1;
    max_occ[1] = 0;
    max_occ[P] = 0;
    for (int t = 0; t < 300; t++) begin
      feed(1, 8, 0, 4);
      for (int i = 2; i < 4; i++) begin
        if (backlog[i][MGMT_LANE].size() < 4) begin
          void'(add_packet(i, MGMT_LANE, P, 2, -1));
        end
      end
      step();
    end
    $display("case %0d: blocked output 1 filled to %0d beats, management column to %0d", CASE_ID,
             max_occ[1], max_occ[P]);
    if (max_occ[1] < STAGE_DEPTH - 8 + 1 || max_occ[P] < STAGE_DEPTH - 2 + 1) begin
      fail("a blocked output's staging FIFO was not filled to its last packet");
    end
    drain("blocked output");
    phase_done(c0, d0, r0);

    // A long packet without credit between two short ones of its block
    phase("order");
    c0 = n_commits;
    credit_hold[1] = 1'b1;
    settle(1, 10, REPLAY_BEATS);
    a = add_exact(0, 0, 1, 1, 2);
    l = add_exact(0, 0, 1, 33, 66);
    b = add_exact(0, 0, 1, 1, 2);
    run(60);
    expect_commit(a, 1'b1, "first short packet");
    expect_commit(l, 1'b0, "long packet without credit");
    expect_commit(b, 1'b0, "short packet behind the long one");
    credit_hold[1] = 1'b0;
    cred[1][0] += 200;
    drain("order");
    restore(1);
    phase_done(c0, d0, r0);

    // Large packets behind two flows of single-credit packets at a congested output
    starvation();

    // Single flows of 1, 2 and 3 beats, and alternating outputs
    for (int beats = 1; beats <= 3; beats++) begin
      phase($sformatf("flow of %0d-beat packets", beats));
      c0 = n_commits;
      d0 = n_dep_commit;
      for (int t = 0; t < 300; t++) begin
        while (backlog[0][0].size() < 8) begin
          void'(add_packet(0, 0, 1, beats, 1));
        end
        while (backlog[2][3].size() < 8) begin
          void'(add_packet(2, 3, (t % 2) ? 1 : 3, beats, 5));
        end
        step();
      end
      drain("flow");
      phase_done(c0, d0, r0);
    end

    // A link drop and a replay at an output with streams towards it
    phase("link drop");
    c0 = n_commits;
    for (int n = 0; n < 4; n++) begin
      for (int t = 0; t < 40 + n; t++) begin
        feed(1, range(1, 4), 0, 4);
        step();
      end
      down_from[1] = cyc + 1;
      down_to[1]   = cyc + 1 + range(1, 60);
      for (int t = 0; t < 80; t++) begin
        feed(1, range(1, 4), 0, 4);
        step();
      end
      busy_from[1] = cyc + 1;
      busy_to[1]   = cyc + 1 + range(1, 30);
      for (int t = 0; t < 50; t++) begin
        feed(1, range(1, 4), 0, 4);
        step();
      end
    end
    drain("link drop");
    phase_done(c0, d0, r0);

    // Input resets with starts towards three outputs at every offset
    phase("input reset");
    c0 = n_commits;
    r0 = n_refunds;
    for (int n = 0; n < 12; n++) begin
      for (int t = 0; t < 30 + n; t++) begin
        if (backlog[0][0].size() < 4) begin
          add_to(0, 0, 1 + t % 3, range(1, 3));
        end
        if (t % 8 == 0 && backlog[0][MGMT_LANE].size() < 2) begin
          void'(add_packet(0, MGMT_LANE, P, 1, -1));
        end
        feed(2, 2, 1, 3);
        step();
      end
      rst_from[0] = cyc + 1;
      rst_to[0]   = cyc + 1 + range(1, 8);
      run(12);
    end
    drain("input reset");
    if (n_refunds == r0) begin
      fail("no refund in the input reset phase");
    end
    phase_done(c0, d0, r0);
  endtask

  // Random traffic with random obstacles
  task automatic random_phase(input string name, input int cycles, input int reset_pm);
    longint c0;
    longint d0;
    longint r0;
    c0 = n_commits;
    d0 = n_dep_commit;
    r0 = n_refunds;
    phase(name);
    if (halted) begin
      return;
    end
    quiet_settings();
    gen_on = 1'b1;
    for (int i = 0; i < P; i++) begin
      gen_in[i] = 1'b1;
    end
    mgmt_pm = 40;
    adapt_pct = 30;
    big_pct = 25;
    max_beats = 33;
    mean_beats_x10 = (big_pct * (20 + max_beats * 10) / 2 + (100 - big_pct) * 15) / 100;
    for (int t = 0; t < cycles; t++) begin
      if (t % 500 == 0) begin
        load_pm = range(300, 1100);
        pop_pct = range(60, 100);
      end
      for (int o = 0; o < P; o++) begin
        if (cyc >= down_to[o] && chance_pm(2)) begin
          down_from[o] = cyc + 1;
          down_to[o]   = cyc + 1 + range(1, 60);
        end
        if (cyc >= busy_to[o] && chance_pm(3)) begin
          busy_from[o] = cyc + 1;
          busy_to[o]   = cyc + 1 + range(1, 40);
        end
        if (cyc >= rst_to[o] && chance_pm(reset_pm)) begin
          rst_from[o] = cyc + 1;
          rst_to[o]   = cyc + 1 + range(1, 20);
        end
        if (chance_pm(credit_hold[o] ? 30 : 2)) begin
          credit_hold[o] = !credit_hold[o];
        end
      end
      for (int o = 0; o < NO; o++) begin
        if (chance_pm(pop_hold[o] ? 20 : 2)) begin
          pop_hold[o] = !pop_hold[o];
        end
      end
      step();
      if (t % 1_000 == 999) begin
        $display("case %0d: %s, %0d of %0d cycles, %0d commits, %0d errors", CASE_ID, name, t + 1,
                 cycles, n_commits, errors);
      end
    end
    drain(name);
    phase_done(c0, d0, r0);
  endtask

  task automatic run_random();
    random_phase("random", RANDOM_CYCLES, 0);
  endtask

  task automatic run_resets();
    longint r0;
    longint k0;
    r0 = n_refunds;
    k0 = n_cancelled;
    random_phase("random with port resets", RANDOM_CYCLES / 2, 6);
    if (n_refunds == r0 || n_cancelled == k0) begin
      fail("no start was cancelled and refunded in the reset phase");
    end
  endtask

  // One flow from input 0 to output 1 with every obstacle away
  task automatic run_flow();
    localparam int FLOW_WARMUP = 200;
    localparam int FLOW_CYCLES = 2_000;
    int expected;
    phase($sformatf("one flow of %0d-beat packets", FLOW_BEATS));
    fix_beats = FLOW_BEATS;
    gen_on = 1'b1;
    run(FLOW_WARMUP);
    measuring = 1'b1;
    run(FLOW_CYCLES);
    measuring = 1'b0;
    expected  = FLOW_CYCLES / FLOW_BEATS;
    $display(
        "case %0d: one flow of %0d-beat packets: %0d commits in %0d cycles, %0.4f beat a cycle, %0d commits required (one every %0d cycles)",
        CASE_ID, FLOW_BEATS, flow_commits, FLOW_CYCLES,
        real'(flow_commits * FLOW_BEATS) / real'(FLOW_CYCLES), expected, FLOW_BEATS);
    if (flow_commits < expected - 1) begin
      fail($sformatf(
           "one flow of %0d-beat packets committed %0d times in %0d cycles, %0d required",
           FLOW_BEATS,
           flow_commits,
           FLOW_CYCLES,
           expected
           ));
    end
    drain("flow");
  endtask

  // Uniform 256-byte traffic at 400 Gb/s from every input
  task automatic run_rate();
    real least;
    real mean;
    int  least_out;
    phase("throughput");
    fix_beats = 2;
    token_step = LINE_LOAD / 2.0;
    ret_min = 10;
    ret_max = 20;
    for (int o = 0; o < P; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        cred[o][v] = 2000;
      end
    end
    gen_on = 1'b1;
    run(RATE_WARMUP);
    measuring = 1'b1;
    for (int t = 0; t < RATE_CYCLES; t += 1_000) begin
      run(1_000);
      $display("case %0d: throughput, %0d of %0d cycles measured, %0d commits, %0d errors",
               CASE_ID, t + 1_000, RATE_CYCLES, n_commits, errors);
    end
    measuring = 1'b0;
    least = 2.0;
    mean = 0.0;
    least_out = 0;
    for (int o = 0; o < P; o++) begin
      real rate;
      rate = real'(carried[o]) / real'(RATE_CYCLES);
      mean += rate / real'(P);
      if (rate < least) begin
        least = rate;
        least_out = o;
      end
      $display("case %0d: output %2d carried %0d beats, %0.3f beat a cycle", CASE_ID, o,
               carried[o], rate);
    end
    $display(
        "case %0d: %0d ports, 2-beat packets to uniform outputs on 8 VLs, offered %0.3f beat a cycle, %0d cycles after %0d",
        CASE_ID, P, LINE_LOAD, RATE_CYCLES, RATE_WARMUP);
    $display(
        "case %0d: least output %0d carries %0.3f beat a cycle, mean %0.3f; requirement at least %0.2f (start path model %0.3f to %0.3f)",
        CASE_ID, least_out, least, mean, RATE_BAR, MODEL_LOW, MODEL_HIGH);
    if (least < RATE_BAR) begin
      fail($sformatf("least output carries %0.3f beat a cycle, below %0.2f", least, RATE_BAR));
    end
    gen_on = 1'b0;
  endtask

  // Initial state
  task automatic init_state();
    next_pid = 0;
    cyc = 0;
    errors = 0;
    phase_name = "reset";
    n_commits = 0;
    n_dep_req = 0;
    n_dep_commit = 0;
    n_requests = 0;
    n_refunds = 0;
    n_cancelled = 0;
    n_mgmt = 0;
    n_adapt = 0;
    flow_commits = 0;
    halted = 1'b0;
    if (!$value$plusargs("trace_until=%d", trace_until)) begin
      trace_until = 0;
    end
    if (!$value$plusargs("trace_input=%d", trace_input)) begin
      trace_input = 0;
    end
    if (!$value$plusargs("trace_output=%d", trace_output)) begin
      trace_output = P;
    end
    measuring  = 1'b0;
    token_step = 0.0;
    fix_beats  = 2;
    for (int x = 0; x < POOL; x++) begin
      pk_live[x] = 1'b0;
    end
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_pid[i][l][s]   = -1;
          slot_gen_r[i][l][s] = range(0, (1 << GEN_W) - 1);
        end
      end
      in_busy[i] = 0;
      rst_from[i] = 0;
      rst_to[i] = 0;
      down_from[i] = 0;
      down_to[i] = 0;
      busy_from[i] = 0;
      busy_to[i] = 0;
      link_fell[i] = 0;
      ready_fell[i] = 0;
      credit_hold[i] = 1'b0;
      tokens[i] = real'($urandom_range(999)) / 1000.0;
      room[i] = REPLAY_BEATS;
      held_room[i] = 0;
      refund_deadline[i] = -1;
      chg_p[i] = '0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        cred[i][v] = range(200, 600);
        held_cred[i][v] = 0;
        refund_due_cred[i][v] = 0;
        refund_due_beats[i][v] = 0;
      end
    end
    for (int o = 0; o < NO; o++) begin
      out_busy[o] = 0;
      occ[o] = 0;
      booked[o] = 0;
      pop[o] = 1'b0;
      pop_hold[o] = 1'b0;
      q_p[o] = 0;
      max_occ[o] = 0;
      carried[o] = 0;
    end
    for (int r = 0; r < RING; r++) begin
      for (int o = 0; o < NO; o++) begin
        land[r][o] = 0;
        due[r][o]  = 0;
      end
      for (int o = 0; o < P; o++) begin
        ret_room[r][o] = 0;
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          ret_cred[r][o][v] = 0;
        end
      end
    end
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < P; i++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          pres_pid[b][i][l]  = -1;
          pres_pred[b][i][l] = -1;
        end
      end
    end

    // Reset values of the tables: eight low entries of weight 4
    for (int o = 0; o < P; o++) begin
      port_cfg[o] = '0;
      port_cfg[o].vl_enable = '1;
      for (int e = 0; e < 8; e++) begin
        port_cfg[o].arb_low[e].vl = VL_W'(e);
        port_cfg[o].arb_low[e].weight = 8'd4;
      end
    end
    req = '0;
    slot_gen = '0;
    slot_live = '0;
    credit = '0;
    replay_room = '0;
    out_ready = '1;
    link_up = '1;
    port_rst = '0;
    stage_occ = '0;
    for (int o = 0; o < P; o++) begin
      rst_p[o] = 1'b0;
      link_p[o] = 1'b1;
      ready_p[o] = 1'b1;
      link_fell_p[o] = 0;
      ready_fell_p[o] = 0;
      cred_p[o] = cred[o];
      room_p[o] = room[o];
      cred_driven[o] = cred[o];
      room_driven[o] = room[o];
    end
    quiet_settings();
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    wait (i_start === 1'b1);
    void'($urandom(i_seed * 16 + CASE_ID));
    init_state();

    // Reset the allocator with every input quiet
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    repeat (2) @(negedge i_clk);

    if (MODE == MODE_FLOW) begin
      run_flow();
    end else if (MODE == MODE_RATE) begin
      run_rate();
    end else begin
      if (RUN_DIRECTED) begin
        run_directed();
      end
      run_random();
      if (RUN_RESETS) begin
        run_resets();
      end
    end
    $display(
        "case %0d: %0d ports done at cycle %0d: %0d requests (%0d dependent), %0d commits (%0d dependent, %0d management, %0d adaptive), %0d cancelled, %0d refunds, %0d errors",
        CASE_ID, P, cyc, n_requests, n_dep_req, n_commits, n_dep_commit, n_mgmt, n_adapt,
        n_cancelled, n_refunds, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
