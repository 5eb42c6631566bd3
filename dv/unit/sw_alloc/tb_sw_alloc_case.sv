// Switch allocator checks at one size and build
module tb_sw_alloc_case
  import iw_pkg::*;
#(
    parameter int NUM_PORTS      = 8,
    parameter bit ADAPTIVE_EN    = 1,
    parameter bit RETRY_EN       = 1,
    parameter int CASE_ID        = 0,
    parameter int RANDOM_CYCLES  = 20_000,
    parameter bit RUN_RANDOM     = 1,
    parameter bit RUN_DIRECTED   = 1,
    parameter bit RUN_WEIGHTS    = 1,
    parameter bit RUN_FLOW       = 1,
    parameter bit RUN_EDGES      = 0,
    parameter int FLOW_BYTES     = 256,
    parameter bit RUN_THROUGHPUT = 1,
    parameter int THRU_WARMUP    = 3_000,
    parameter int THRU_CYCLES    = 20_000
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
  localparam int LOG = 16;
  localparam int DRAIN_LIMIT = 40_000;
  localparam int INIT_DELAY = 20;
  localparam int STOP_CYCLES = 4;
  localparam int WAIT_BOUND = 6_000;
  localparam int STARVE_BOUND = 2_500;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  // Line rate: 400 Gb/s of 460.8 Gb/s beat slots
  localparam real LINE_RATE = 400.0 / 460.8;
  // The switch's target of 360 Gb/s an output, which the throughput phase prints only
  localparam real SWITCH_TARGET = 0.9 * LINE_RATE;
  // Least output of the start path queue model on this phase's traffic, the lowest of eight
  // seeds (model/start/queues.py --in-depth 2 --round-lat 7 --start-lat 5 --cycles 23000
  // --warmup 3000 --seeds 1 2 3 4 5 6 7 8). Its mean is 0.500 beat a cycle for every seed,
  // because an input with two packets committed or in a round commits at most two in eight
  // cycles.
  localparam real THRU_BAR = 0.477;

  // Commit record kept in the model queues
  typedef struct packed {
    logic [31:0] id;
    logic [7:0]  src;
    logic [7:0]  out;
    logic [15:0] head;
    logic [7:0]  beats;
    logic [7:0]  credits;
    logic [3:0]  vl;
    logic        cancelled;
    logic        started;
    logic [63:0] flush_cycle;
    logic [63:0] commit_cycle;
    logic [31:0] epoch;
  } rec_t;

  // Credit or room return at a transmit link
  typedef struct packed {
    logic [63:0] due;
    logic [31:0] epoch;
    logic [3:0]  vl;
    logic [7:0]  credits;
    logic [7:0]  beats;
  } ret_t;

  // Started packet in a read engine
  typedef struct packed {
    rec_t        r;
    logic [7:0]  left;
    logic [63:0] ready;
    logic        fed;
    logic [31:0] epoch;
  } eng_t;

  // Packet waiting for a window slot
  typedef struct packed {
    logic [7:0] out;
    logic [7:0] credits;
    logic [7:0] beats;
  } backlog_t;

  typedef enum int {
    PH_RANDOM,
    PH_STARVE,
    PH_FLOW,
    PH_WEIGHTS,
    PH_EDGES,
    PH_THRU
  } phase_e;

  // DUT ports
  logic                                                         rst_n;
  req_t      [P-1:0][   NUM_LANES-1:0]                          req;
  req_t      [P-1:0]                                            exp_req;
  logic      [P-1:0][      LANE_W-1:0]                          exp_lane;
  logic      [P-1:0][   NUM_LANES-1:0][   SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic      [P-1:0][   NUM_LANES-1:0][   SLOTS-1:0]            slot_live;
  logic      [P-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0]            credit;
  logic      [P-1:0][      REPLAY_W:0]                          replay_room;
  logic      [P-1:0]                                            out_ready;
  logic      [P-1:0]                                            link_up;
  logic      [P-1:0]                                            port_rst;
  logic      [P-1:0]                                            rd_done;
  port_cfg_t [P-1:0]                                            port_cfg;
  commit_t   [P-1:0]                                            commit;
  logic      [  P:0]                                            out_avail;
  charge_t   [P-1:0]                                            charge;
  charge_t   [P-1:0]                                            refund;
  start_t    [P-1:0]                                            start;
  logic      [P-1:0]                                            drop_valid;
  logic      [P-1:0][      CELL_W-1:0]                          drop_head;
  logic      [P-1:0]                                            disc_flush;
  logic      [P-1:0]                                            row_valid;
  logic      [P-1:0][      PORT_W-1:0]                          row_dest;
  logic      [P-1:0][           P:0]                            col_turn;
  logic      [  P:0]                                            col_flush;

  // Head packet of each read engine, driven through non-blocking updates
  logic      [P-1:0]                                            eng_has_q;
  int                                                           eng_out_q   [P];
  int                                                           eng_left_q  [P];
  logic      [P-1:0]                                            eng_ready_q;
  logic      [P-1:0]                                            eng_fed_q;
  logic      [P-1:0]                                            stall_q;

  iw_sw_alloc #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_exp        (exp_req),
      .i_exp_lane   (exp_lane),
      .i_slot_gen   (slot_gen),
      .i_slot_live  (slot_live),
      .i_credit     (credit),
      .i_replay_room(replay_room),
      .i_out_ready  (out_ready),
      .i_link_up    (link_up),
      .i_port_rst   (port_rst),
      .i_rd_done    (rd_done),
      .i_row_valid  (row_valid),
      .i_row_dest   (row_dest),
      .i_col_discard('0),
      .i_port_cfg   (port_cfg),
      .o_commit     (commit),
      .o_out_avail  (out_avail),
      .o_charge     (charge),
      .o_refund     (refund),
      .o_start      (start),
      .o_drop_valid (drop_valid),
      .o_drop_head  (drop_head),
      .o_disc_flush (disc_flush),
      .o_col_turn   (col_turn),
      .o_col_flush  (col_flush)
  );

  // Read engines: the head packet issues a beat once its data is in and its input owns
  // the column. In reset a packet that fed its column closes with one beat, and any
  // other reports done without a beat.
  always_comb begin
    for (int i = 0; i < P; i++) begin
      logic turn;
      turn = 1'b0;
      for (int o = 0; o <= P; o++) begin
        if (eng_out_q[i] == o) begin
          turn = col_turn[i][o];
        end
      end
      row_dest[i] = PORT_W'(eng_out_q[i]);
      if (port_rst[i]) begin
        row_valid[i] = eng_has_q[i] && eng_fed_q[i] && turn;
        rd_done[i]   = eng_has_q[i] && (!eng_fed_q[i] || turn);
      end else begin
        row_valid[i] = eng_has_q[i] && eng_ready_q[i] && !stall_q[i] && turn;
        rd_done[i]   = row_valid[i] && (eng_left_q[i] == 1);
      end
    end
  end

  // Model state
  longint      cyc;
  int unsigned errors;
  phase_e      phase;
  string       phase_name;

  // Windows
  bit          w_live             [           P] [   NUM_LANES] [    SLOTS];
  int          w_gen              [           P] [   NUM_LANES] [    SLOTS];
  int          w_id               [           P] [   NUM_LANES] [    SLOTS];
  longint      w_seq              [           P] [   NUM_LANES] [    SLOTS];
  int          w_ncand            [           P] [   NUM_LANES] [    SLOTS];
  int          w_port             [           P] [   NUM_LANES] [    SLOTS] [NUM_CAND];
  int          w_vl               [           P] [   NUM_LANES] [    SLOTS] [NUM_CAND];
  bit          w_adapt            [           P] [   NUM_LANES] [    SLOTS];
  int          w_block            [           P] [   NUM_LANES] [    SLOTS];
  int          w_credits          [           P] [   NUM_LANES] [    SLOTS];
  int          w_beats            [           P] [   NUM_LANES] [    SLOTS];
  int          w_head             [           P] [   NUM_LANES] [    SLOTS];
  longint      w_born             [           P] [   NUM_LANES] [    SLOTS];
  longint      w_flight           [           P] [   NUM_LANES] [    SLOTS];
  bit          w_had_down         [           P] [   NUM_LANES] [    SLOTS];
  bit          w_watch            [           P] [   NUM_LANES] [    SLOTS];
  backlog_t    backlog            [           P] [   NUM_LANES] [        $];
  longint      next_seq;
  int          next_id;
  int          head_ctr           [           P];
  bit          head_used          [           P] [        1024];

  // Offers and express requests, by cycle
  bit          off_valid          [         LOG] [           P] [NUM_LANES];
  int          off_slot           [         LOG] [           P] [NUM_LANES];
  int          off_gen            [         LOG] [           P] [NUM_LANES];
  bit          off_mask           [         LOG] [           P] [NUM_LANES] [NUM_CAND];
  bit          exp_valid          [         LOG] [           P];
  int          exp_lane_m         [         LOG] [           P];
  int          exp_slot           [         LOG] [           P];
  int          exp_gen            [         LOG] [           P];
  int          exp_cand           [         LOG] [           P];

  // Last commit of each input
  bit          last_valid         [           P];
  int          last_lane          [           P];
  int          last_out           [           P];

  // Ports
  bit          in_rst             [           P];
  bit          rst_live           [           P] [   NUM_LANES] [    SLOTS];
  longint      rst_since          [           P];
  longint      rst_until          [           P];
  bit          up                 [           P];
  longint      down_since         [           P];
  longint      up_until           [           P];
  longint      down_until         [           P];
  int          epoch              [           P];
  longint      init_until         [           P];

  // Transmit links
  int          lim                [           P] [NUM_DATA_VLS];
  int          chg                [           P] [NUM_DATA_VLS];
  int          init_lim           [           P] [NUM_DATA_VLS];
  int          room_used          [           P];
  ret_t        rets               [           P] [           $];
  charge_t     exp_charge         [           P];
  longint      charge_commit_cycle[           P];

  // Commit queues and read engines
  rec_t        mq_in              [           P] [           $];
  rec_t        mq_out             [          NO] [           $];
  eng_t        eng_q              [           P] [           $];
  bit          stall              [           P];

  // Phase settings
  int          load_pct;
  int          adapt_pct;
  int          mgmt_pct;
  int          local_pct;
  int          big_pct;
  int          stall_pct;
  int          ready_pct;
  int          discard_pm;
  int          edge_pct;
  bit          spare_exp_lane;
  int          link_pm;
  int          reset_pm;
  int          ret_min;
  int          ret_max;
  int          credit_min;
  int          credit_max;
  bit          spread_blocks;
  bit          generating;
  bit          gen_lane           [           P] [   NUM_LANES];
  int          gen_out            [           P] [   NUM_LANES];
  int          gen_bytes          [           P] [   NUM_LANES];
  real         arrival_p;

  // Results
  longint      beats_out          [          NO];
  longint      meas_from;
  longint      meas_to;
  longint      committed;
  longint      started;
  longint      dropped;
  longint      refunded;
  longint      cancelled;
  longint      discarded;
  longint      expressed;
  longint      rst_commits;
  longint      edge_discards;
  longint      max_wait;
  longint      max_watch_wait;
  longint      watch_commits;
  longint      vl_started         [NUM_DATA_VLS];
  bit          vl_high            [NUM_DATA_VLS];
  longint      high_run;
  longint      high_run_max;
  longint      low_turns;
  longint      low_extra;
  bit          last_low;

  // Report a failure
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $error("case %0d %s cycle %0d: %s", CASE_ID, phase_name, cyc, msg);
    end
  endtask

  // Random integer in a range
  function automatic int range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance_pct(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic bit chance_pm(input int pm);
    return int'($urandom_range(999)) < pm;
  endfunction

  // Credits and beats of a packet of some bytes
  function automatic int bytes_credits(input int bytes);
    return (bytes + 63) / 64;
  endfunction

  function automatic int bytes_beats(input int bytes);
    return (bytes + 127) / 128;
  endfunction

  // Default arbitration tables: eight low entries of weight 4
  task automatic default_tables();
    for (int o = 0; o < P; o++) begin
      port_cfg[o] = '0;
      for (int e = 0; e < 16; e++) begin
        port_cfg[o].arb_low[e].vl     = VL_W'(e % 8);
        port_cfg[o].arb_low[e].weight = (e < 8) ? 8'd4 : 8'd0;
      end
      port_cfg[o].high_limit = 8'd0;
    end
  endtask

  // Random tables
  task automatic random_tables();
    for (int o = 0; o < P; o++) begin
      port_cfg[o] = '0;
      for (int e = 0; e < 16; e++) begin
        port_cfg[o].arb_low[e].vl      = VL_W'($urandom_range(7));
        port_cfg[o].arb_low[e].weight  = chance_pct(70) ? 8'($urandom_range(1, 64)) : 8'd0;
        port_cfg[o].arb_high[e].vl     = VL_W'($urandom_range(7));
        port_cfg[o].arb_high[e].weight = chance_pct(20) ? 8'($urandom_range(1, 32)) : 8'd0;
      end
      port_cfg[o].high_limit = chance_pct(50) ? 8'($urandom_range(3)) : 8'hFF;
    end
  endtask

  // Credit available on a link
  function automatic int credit_of(input int o, input int v);
    return lim[o][v] - chg[o][v];
  endfunction

  // Reset every model structure
  task automatic model_reset();
    next_seq = 0;
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          w_live[i][l][s] = 1'b0;
          w_gen[i][l][s]  = 0;
        end
        backlog[i][l].delete();
        gen_lane[i][l] = 1'b0;
      end
      last_valid[i] = 1'b0;
      head_ctr[i]   = 0;
      for (int h = 0; h < 1024; h++) begin
        head_used[i][h] = 1'b0;
      end
      in_rst[i] = 1'b0;
      rst_until[i] = 0;
      up[i] = 1'b1;
      down_since[i] = NEVER;
      down_until[i] = 0;
      up_until[i] = 0;
      epoch[i] = 0;
      init_until[i] = 0;
      room_used[i] = 0;
      rets[i].delete();
      exp_charge[i] = '0;
      mq_in[i].delete();
      eng_q[i].delete();
      stall[i] = 1'b0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        init_lim[i][v] = range(credit_min, credit_max);
        lim[i][v] = init_lim[i][v];
        chg[i][v] = 0;
      end
    end
    for (int o = 0; o < NO; o++) begin
      mq_out[o].delete();
      beats_out[o] = 0;
    end
    for (int c = 0; c < LOG; c++) begin
      for (int i = 0; i < P; i++) begin
        exp_valid[c][i] = 1'b0;
        for (int l = 0; l < NUM_LANES; l++) begin
          off_valid[c][i][l] = 1'b0;
        end
      end
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      vl_started[v] = 0;
      vl_high[v] = 1'b0;
    end
    high_run = 0;
    high_run_max = 0;
    low_turns = 0;
    low_extra = 0;
    last_low = 1'b0;
    committed = 0;
    started = 0;
    dropped = 0;
    refunded = 0;
    cancelled = 0;
    discarded = 0;
    expressed = 0;
    rst_commits = 0;
    edge_discards = 0;
    max_wait = 0;
    max_watch_wait = 0;
    watch_commits = 0;
    meas_from = NEVER;
    meas_to = NEVER;
  endtask

  // Drive the DUT inputs from the model, through non-blocking updates
  task automatic drive();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_live[i][l][s] <= w_live[i][l][s];
          slot_gen[i][l][s]  <= GEN_W'(w_gen[i][l][s]);
        end
      end
      link_up[i]   <= up[i];
      port_rst[i]  <= in_rst[i];
      out_ready[i] <= up[i] && !in_rst[i] && (cyc >= init_until[i]) && chance_pct(ready_pct);
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        int c;
        c = credit_of(i, v);
        credit[i][v] <= CREDIT_W'((c < 0) ? 0 : (c > 4095) ? 4095 : c);
      end
      replay_room[i] <= (REPLAY_W + 1)'(REPLAY_BEATS - room_used[i]);
      eng_has_q[i] <= eng_q[i].size() > 0;
      if (eng_q[i].size() > 0) begin
        eng_out_q[i]   <= int'(eng_q[i][0].r.out);
        eng_left_q[i]  <= int'(eng_q[i][0].left);
        eng_ready_q[i] <= cyc >= longint'(eng_q[i][0].ready);
        eng_fed_q[i]   <= eng_q[i][0].fed;
      end else begin
        eng_out_q[i]   <= 0;
        eng_left_q[i]  <= 0;
        eng_ready_q[i] <= 1'b0;
        eng_fed_q[i]   <= 1'b0;
      end
      stall_q[i] <= stall[i];
    end
  endtask

  // Build one request for a window slot
  function automatic req_t make_req(input int i, input int l, input int s, input bit only_k,
                                    input int k_only, input logic [P:0] avail);
    req_t r;
    r          = '0;
    r.valid    = 1'b1;
    r.slot     = SLOT_W'(s);
    r.gen      = GEN_W'(w_gen[i][l][s]);
    r.adaptive = w_adapt[i][l][s];
    r.head     = CELL_W'(w_head[i][l][s]);
    r.beats    = BEATS_W'(w_beats[i][l][s]);
    r.credits  = PKT_CREDITS_W'(w_credits[i][l][s]);
    for (int k = 0; k < w_ncand[i][l][s]; k++) begin
      r.cand[k].port  = PORT_W'(w_port[i][l][s][k]);
      r.cand[k].vl    = VL_W'(w_vl[i][l][s][k]);
      r.cand[k].valid = only_k ? (k == k_only) : avail[w_port[i][l][s][k]];
    end
    return r;
  endfunction

  // True if a slot may bid: no older live packet of the lane has its block, unless adaptive
  function automatic bit eligible(input int i, input int l, input int s);
    if (w_adapt[i][l][s]) begin
      return 1'b1;
    end
    for (int j = 0; j < SLOTS; j++) begin
      if (j != s && w_live[i][l][j] && (w_seq[i][l][j] < w_seq[i][l][s]) &&
          (w_block[i][l][j] == w_block[i][l][s])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Oldest live slot of a lane, or -1
  function automatic int lane_head(input int i, input int l);
    int best;
    best = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (w_live[i][l][s] && (best < 0 || w_seq[i][l][s] < w_seq[i][l][best])) begin
        best = s;
      end
    end
    return best;
  endfunction

  // Fill a window slot with a new packet
  task automatic fill_slot(input int i, input int l, input int s, input backlog_t b,
                           input bit adaptive, input int ncand);
    w_live[i][l][s]    = 1'b1;
    w_gen[i][l][s]     = (w_gen[i][l][s] + 1) % 16;
    w_id[i][l][s]      = next_id++;
    w_seq[i][l][s]     = next_seq++;
    w_adapt[i][l][s]   = adaptive;
    w_credits[i][l][s] = b.credits;
    w_beats[i][l][s]   = b.beats;
    while (head_used[i][head_ctr[i]]) begin
      head_ctr[i] = (head_ctr[i] + 1) % 1024;
    end
    head_used[i][head_ctr[i]] = 1'b1;
    w_head[i][l][s] = head_ctr[i];
    w_born[i][l][s] = cyc;
    w_flight[i][l][s] = -1;
    w_had_down[i][l][s] = 1'b0;
    w_watch[i][l][s] = (phase == PH_STARVE) && (b.credits == 65);
    w_ncand[i][l][s] = ncand;
    w_block[i][l][s] = b.out;
    for (int k = 0; k < NUM_CAND; k++) begin
      w_port[i][l][s][k] = b.out;
      w_vl[i][l][s][k]   = (l == MGMT_LANE) ? 15 : l;
    end
    if (adaptive) begin
      w_block[i][l][s] = 1000 + int'($urandom_range(7));
      for (int k = 1; k < ncand; k++) begin
        w_port[i][l][s][k] = int'($urandom_range(P - 1));
        w_vl[i][l][s][k]   = chance_pct(80) ? l : int'($urandom_range(7));
      end
    end else if (spread_blocks && l != MGMT_LANE) begin
      // Many destinations behind one output, so a lane offers several packets at once
      w_block[i][l][s] = 2000 + int'($urandom_range(999));
    end else if (l != MGMT_LANE && chance_pct(5) && phase == PH_RANDOM) begin
      w_vl[i][l][s][0] = int'($urandom_range(7));
    end
  endtask

  // New packets: from the per-lane settings or random traffic
  task automatic generate_packets();
    for (int i = 0; i < P; i++) begin
      if (in_rst[i]) begin
        continue;
      end
      if (phase == PH_THRU && generating) begin
        // Bernoulli arrivals at line rate, uniform destination and VL
        if ($urandom_range(999_999) < int'(arrival_p * 1_000_000.0)) begin
          backlog_t b;
          int l;
          l = int'($urandom_range(7));
          b.out = 8'($urandom_range(P - 1));
          b.credits = 8'(4);
          b.beats = 8'(2);
          backlog[i][l].push_back(b);
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        int free_slot;
        free_slot = -1;
        for (int s = SLOTS - 1; s >= 0; s--) begin
          if (!w_live[i][l][s]) begin
            free_slot = s;
          end
        end
        if (free_slot < 0) begin
          continue;
        end
        if (phase == PH_THRU) begin
          if (backlog[i][l].size() > 0) begin
            fill_slot(i, l, free_slot, backlog[i][l].pop_front(), 1'b0, 1);
          end
        end else if (generating && gen_lane[i][l] && chance_pct(load_pct)) begin
          backlog_t b;
          bit adaptive;
          int ncand;
          int bytes;
          adaptive = 1'b0;
          ncand = 1;
          if (gen_out[i][l] >= 0) begin
            b.out = 8'(gen_out[i][l]);
            bytes = gen_bytes[i][l];
          end else if (l == MGMT_LANE) begin
            b.out = chance_pct(local_pct) ? 8'(P) : 8'($urandom_range(P - 1));
            bytes = 64 * range(1, 4);
          end else begin
            b.out = 8'($urandom_range(P - 1));
            bytes = chance_pct(big_pct) ? 4160 : 64 * range(1, 16);
            if (ADAPTIVE_EN && chance_pct(adapt_pct)) begin
              adaptive = 1'b1;
              ncand = range(2, NUM_CAND);
            end
          end
          b.credits = 8'(bytes_credits(bytes));
          b.beats   = 8'(bytes_beats(bytes));
          fill_slot(i, l, free_slot, b, adaptive, ncand);
        end
      end
    end
  endtask

  // Offer requests and express requests for the next cycle
  task automatic build_requests();
    int c;
    c = int'(cyc % LOG);
    for (int i = 0; i < P; i++) begin
      int ex_slot;
      int ex_lane;
      exp_valid[c][i] = 1'b0;
      ex_slot = -1;
      ex_lane = -1;
      exp_req[i]  <= '0;
      exp_lane[i] <= '0;

      // Express request for the head of the lane just committed
      if (!in_rst[i] && last_valid[i]) begin
        int h;
        h = lane_head(i, last_lane[i]);
        if (h >= 0) begin
          for (int k = w_ncand[i][last_lane[i]][h] - 1; k >= 0; k--) begin
            if (k < NC && w_port[i][last_lane[i]][h][k] == last_out[i]) begin
              ex_slot = h;
              ex_lane = last_lane[i];
              exp_cand[c][i] = k;
            end
          end
        end
      end
      if (ex_slot >= 0) begin
        exp_valid[c][i] = 1'b1;
        exp_lane_m[c][i] = ex_lane;
        exp_slot[c][i] = ex_slot;
        exp_gen[c][i] = w_gen[i][ex_lane][ex_slot];
        exp_req[i]  <= make_req(i, ex_lane, ex_slot, 1'b1, exp_cand[c][i], out_avail);
        exp_lane[i] <= LANE_W'(ex_lane);
        // Hold the slot as the window does, until its commit can have come back
        if (w_flight[i][ex_lane][ex_slot] < cyc + 2) begin
          w_flight[i][ex_lane][ex_slot] = cyc + 2;
        end
      end

      // Round requests: the oldest eligible packet of each lane with an available candidate
      for (int l = 0; l < NUM_LANES; l++) begin
        int best;
        off_valid[c][i][l] = 1'b0;
        req[i][l] <= '0;
        best = -1;
        if (in_rst[i]) begin
          continue;
        end
        for (int s = 0; s < SLOTS; s++) begin
          bit any_avail;
          any_avail = 1'b0;
          if (!w_live[i][l][s] || (w_flight[i][l][s] >= cyc) || !eligible(
                  i, l, s
              ) || (l == ex_lane && s == ex_slot)) begin
            continue;
          end
          for (int k = 0; k < w_ncand[i][l][s]; k++) begin
            any_avail = any_avail || out_avail[w_port[i][l][s][k]];
          end
          if (any_avail && (best < 0 || w_seq[i][l][s] < w_seq[i][l][best])) begin
            best = s;
          end
        end
        if (best >= 0) begin
          req_t r;
          r = make_req(i, l, best, 1'b0, 0, out_avail);
          req[i][l] <= r;
          off_valid[c][i][l] = 1'b1;
          off_slot[c][i][l]  = best;
          off_gen[c][i][l]   = w_gen[i][l][best];
          for (int k = 0; k < NUM_CAND; k++) begin
            off_mask[c][i][l][k] = r.cand[k].valid;
          end
          w_flight[i][l][best] = cyc + ROUND_LAT;
        end
      end
    end
  endtask

  // Check and apply the commits of the last cycle
  task automatic take_commits();
    int per_out[NO];
    longint t;
    t = cyc - 1;
    for (int o = 0; o < NO; o++) begin
      per_out[o] = 0;
    end
    for (int i = 0; i < P; i++) begin
      last_valid[i] = 1'b0;
    end
    for (int i = 0; i < P; i++) begin
      int   l;
      int   s;
      int   k;
      int   o;
      int   c;
      rec_t r;
      if (!commit[i].valid) begin
        continue;
      end
      l = int'(commit[i].lane);
      s = int'(commit[i].slot);
      k = int'(commit[i].cand);
      if (l >= NUM_LANES) begin
        fail($sformatf("input %0d commit names lane %0d", i, l));
        continue;
      end
      // A commit decided before a port reset reaches the window in the reset's first cycle,
      // where the window ignores it and the queues cancel it
      if ((in_rst[i] || !w_live[i][l][s]) &&
          !(in_rst[i] && (t == rst_since[i]) && rst_live[i][l][s])) begin
        fail($sformatf("input %0d commit of empty slot %0d lane %0d", i, s, l));
        continue;
      end
      if (in_rst[i]) begin
        rst_commits++;
      end
      if (commit[i].express) begin
        c = int'((t - 1) % LOG);
        if (!exp_valid[c][i] || exp_lane_m[c][i] != l || exp_slot[c][i] != s ||
            exp_gen[c][i] != w_gen[i][l][s] || exp_cand[c][i] != k) begin
          fail($sformatf(
               "input %0d express commit of lane %0d slot %0d gen %0d cand %0d not presented (presented %0b lane %0d slot %0d gen %0d cand %0d)",
               i,
               l,
               s,
               w_gen[i][l][s],
               k,
               exp_valid[c][i],
               exp_lane_m[c][i],
               exp_slot[c][i],
               exp_gen[c][i],
               exp_cand[c][i]
               ));
        end
        expressed++;
      end else begin
        c = int'((t - ROUND_LAT) % LOG);
        if (t < ROUND_LAT || !off_valid[c][i][l] || off_slot[c][i][l] != s ||
            off_gen[c][i][l] != w_gen[i][l][s]) begin
          fail($sformatf(
               "input %0d commit of lane %0d slot %0d gen %0d not offered %0d cycles before",
               i,
               l,
               s,
               w_gen[i][l][s],
               ROUND_LAT
               ));
        end else if (!off_mask[c][i][l][k]) begin
          fail($sformatf("input %0d commit names candidate %0d that was not offered", i, k));
        end
      end
      if (k >= w_ncand[i][l][s] || k >= NC) begin
        fail($sformatf("input %0d commit names candidate %0d of %0d", i, k, w_ncand[i][l][s]));
        k = 0;
      end
      o = w_port[i][l][s][k];
      per_out[o]++;
      if (per_out[o] > 1) begin
        fail($sformatf("output %0d booked twice in one commit cycle", o));
      end
      if (o < P && (!up[o] || in_rst[o]) && (t >= down_since[o] + STOP_CYCLES)) begin
        fail($sformatf("commit to output %0d %0d cycles after it went down", o, t - down_since[o]));
      end

      // Record the commit
      r = '0;
      r.id = 32'(w_id[i][l][s]);
      r.src = 8'(i);
      r.out = 8'(o);
      r.head = 16'(w_head[i][l][s]);
      r.beats = 8'(w_beats[i][l][s]);
      r.credits = 8'(w_credits[i][l][s]);
      r.vl = 4'(w_vl[i][l][s][k]);
      r.flush_cycle = (o < P && (!up[o] || in_rst[o])) ? 64'(t + 1) : 64'(NEVER);
      r.commit_cycle = 64'(t);
      r.epoch = 32'((o < P) ? epoch[o] : 0);
      mq_in[i].push_back(r);
      mq_out[o].push_back(r);
      if (o < P) begin
        if (exp_charge[o].valid) begin
          fail($sformatf("output %0d charged twice", o));
        end
        exp_charge[o] = '{
            valid: 1'b1,
            vl: r.vl,
            credits: (l == MGMT_LANE) ? '0 : PKT_CREDITS_W'(r.credits),
            beats: BEATS_W'(r.beats)
        };
        charge_commit_cycle[o] = t;
      end

      // Waits
      if (!w_had_down[i][l][s] && (t - w_born[i][l][s] > max_wait)) begin
        max_wait = t - w_born[i][l][s];
      end
      if (w_watch[i][l][s]) begin
        watch_commits++;
        if (t - w_born[i][l][s] > max_watch_wait) begin
          max_watch_wait = t - w_born[i][l][s];
        end
      end
      w_live[i][l][s] = 1'b0;
      last_valid[i] = 1'b1;
      last_lane[i] = l;
      last_out[i] = o;
      committed++;
    end
  endtask

  // Check the charges of the last cycle against the commits before it
  task automatic take_charges();
    for (int o = 0; o < P; o++) begin
      if (charge[o].valid !== exp_charge[o].valid) begin
        fail($sformatf(
             "output %0d charge valid %0b, expected %0b", o, charge[o].valid, exp_charge[o].valid));
      end else if (charge[o].valid) begin
        if (charge[o] !== exp_charge[o]) begin
          fail($sformatf("output %0d charge %p, expected %p", o, charge[o], exp_charge[o]));
        end
        if (charge[o].vl != MGMT_VL) begin
          chg[o][charge[o].vl] += int'(charge[o].credits);
        end
        room_used[o] += int'(charge[o].beats);
        if (up[o] && !in_rst[o] && charge_commit_cycle[o] < down_since[o]) begin
          if (charge[o].vl != MGMT_VL && credit_of(o, int'(charge[o].vl)) < 0) begin
            fail($sformatf(
                 "output %0d VL %0d committed beyond credit by %0d",
                 o,
                 charge[o].vl,
                 -credit_of(
                     o, int'(charge[o].vl)
                 )
                 ));
          end
          if (RETRY_EN && room_used[o] > REPLAY_BEATS) begin
            fail($sformatf(
                 "output %0d committed beyond replay room by %0d", o, room_used[o] - REPLAY_BEATS));
          end
        end
      end
      exp_charge[o] = '0;
    end
  endtask

  // Count a packet started at output 0, and the runs of high-table credits between
  // low-table packets
  task automatic count_start(input int vl, input int credits);
    vl_started[vl] += credits;
    if (vl_high[vl]) begin
      high_run += credits;
      last_low = 1'b0;
    end else begin
      if (high_run > high_run_max) begin
        high_run_max = high_run;
      end
      if (last_low) begin
        low_extra++;
      end else begin
        low_turns++;
      end
      high_run = 0;
      last_low = 1'b1;
    end
  endtask

  // Find a queued packet of an input by its head cell, or -1
  function automatic int find_in(input int i, input int head);
    for (int n = 0; n < mq_in[i].size(); n++) begin
      if (int'(mq_in[i][n].head) == head) begin
        return n;
      end
    end
    return -1;
  endfunction

  // Find a packet in an output queue by its id, or -1
  function automatic int find_out(input int o, input int id);
    for (int n = 0; n < mq_out[o].size(); n++) begin
      if (int'(mq_out[o][n].id) == id) begin
        return n;
      end
    end
    return -1;
  endfunction

  // True if an older packet of the input, whose output was not being flushed, waits
  function automatic bit input_older(input int i, input int n, input longint t);
    for (int m = 0; m < n; m++) begin
      int k;
      k = find_out(int'(mq_in[i][m].out), int'(mq_in[i][m].id));
      if (k >= 0 && t - 1 < longint'(mq_out[mq_in[i][m].out][k].flush_cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest packet of an output that is started or not cancelled, or -1
  function automatic int column_head(input int o);
    for (int n = 0; n < mq_out[o].size(); n++) begin
      if (mq_out[o][n].started || !mq_out[o][n].cancelled) begin
        return n;
      end
    end
    return -1;
  endfunction

  // End the packet of a read engine; the receiver returns its credit and the ACK its room
  // A packet cut short by an input reset ends with a stomped beat and counts the same way.
  task automatic end_packet(input eng_t e, input longint t);
    int o;
    o = int'(e.r.out);
    if (o < P) begin
      ret_t ret;
      ret.due = 64'(t + range(ret_min, ret_max));
      ret.epoch = e.epoch;
      ret.vl = e.r.vl;
      ret.credits = (e.r.vl == 15) ? 8'd0 : e.r.credits;
      ret.beats = e.r.beats;
      rets[o].push_back(ret);
    end
  endtask

  // Check refunds, starts and drops of the last cycle, and run the read engines
  task automatic take_queue_events();
    longint t;
    t = cyc - 1;

    // Refunds: a cancelled packet of the output whose output has not gone down since
    for (int o = 0; o < P; o++) begin
      int hit;
      if (!refund[o].valid) begin
        continue;
      end
      hit = -1;
      for (int n = mq_out[o].size() - 1; n >= 0; n--) begin
        if (mq_out[o][n].cancelled && (t - 1 < longint'(mq_out[o][n].flush_cycle)) &&
            refund[o].vl == mq_out[o][n].vl && refund[o].beats == BEATS_W'(mq_out[o][n].beats) &&
            refund[o].credits == ((mq_out[o][n].vl == MGMT_VL) ? '0 :
                                  PKT_CREDITS_W'(mq_out[o][n].credits))) begin
          hit = n;
        end
      end
      if (hit < 0) begin
        fail($sformatf("output %0d refund %p matches no cancelled packet", o, refund[o]));
        continue;
      end
      if (refund[o].vl != MGMT_VL) begin
        chg[o][refund[o].vl] -= int'(refund[o].credits);
      end
      room_used[o] -= int'(refund[o].beats);
      mq_out[o].delete(hit);
      refunded++;
    end

    // Starts, which the buffer ignores in the first cycle of a reset
    for (int i = 0; i < P; i++) begin
      rec_t r;
      eng_t e;
      int   n;
      int   m;
      int   o;
      if (!start[i].valid) begin
        continue;
      end
      if (in_rst[i] && t >= rst_since[i] + 1) begin
        fail($sformatf("input %0d started a packet while in reset", i));
        continue;
      end
      if (in_rst[i]) begin
        continue;
      end
      n = find_in(i, int'(start[i].head));
      if (n < 0) begin
        fail($sformatf("input %0d start of head %0d that is not committed", i, start[i].head));
        continue;
      end
      r = mq_in[i][n];
      o = int'(r.out);
      if (start[i].beats != BEATS_W'(r.beats) || start[i].port != PORT_W'(o) ||
          start[i].vl != r.vl) begin
        fail($sformatf("input %0d start %p does not match packet %0d", i, start[i], r.id));
      end
      m = find_out(o, int'(r.id));
      if (m < 0) begin
        fail($sformatf("input %0d start of packet %0d missing at output %0d", i, r.id, o));
        mq_in[i].delete(n);
        continue;
      end
      if (mq_out[o][m].cancelled) begin
        fail($sformatf("input %0d started cancelled packet %0d", i, r.id));
      end
      if (t - 1 >= longint'(mq_out[o][m].flush_cycle)) begin
        fail($sformatf("input %0d started packet %0d to output %0d after it went down", i, r.id, o
             ));
      end
      if (input_older(i, n, t)) begin
        fail($sformatf("input %0d started packet %0d ahead of an older one", i, r.id));
      end
      if (eng_q[i].size() >= RD_STARTS) begin
        fail($sformatf("input %0d started packet %0d with %0d started", i, r.id, eng_q[i].size()));
      end
      if (o == 0 && r.vl != 4'hF && t >= meas_from && t < meas_to) begin
        count_start(int'(r.vl), int'(r.credits));
      end
      mq_in[i].delete(n);
      mq_out[o][m].started = 1'b1;
      head_used[i][r.head] = 1'b0;
      started++;
      e.r     = r;
      e.left  = r.beats;
      e.ready = 64'(t + 4);
      e.fed   = 1'b0;
      // Credit comes back in the link session it was charged in
      e.epoch = r.epoch;
      eng_q[i].push_back(e);
    end

    // Drops
    for (int i = 0; i < P; i++) begin
      rec_t r;
      int   n;
      int   m;
      if (disc_flush[i] !== drop_valid[i]) begin
        fail($sformatf(
             "input %0d flush count %0b and drop %0b differ", i, disc_flush[i], drop_valid[i]));
      end
      if (!drop_valid[i]) begin
        continue;
      end
      n = find_in(i, int'(drop_head[i]));
      if (n < 0) begin
        fail($sformatf("input %0d drop of head %0d that is not committed", i, drop_head[i]));
        continue;
      end
      r = mq_in[i][n];
      mq_in[i].delete(n);
      head_used[i][r.head] = 1'b0;
      m = find_out(int'(r.out), int'(r.id));
      if (m < 0) begin
        fail($sformatf("input %0d drop of packet %0d missing at output %0d", i, r.id, r.out));
        continue;
      end
      if (t - 1 < longint'(mq_out[r.out][m].flush_cycle)) begin
        fail($sformatf(
             "input %0d dropped packet %0d whose output %0d did not go down", i, r.id, r.out));
      end
      mq_out[r.out].delete(m);
      dropped++;
    end

    // Forget cancelled packets of outputs that went down: they leave without a refund
    for (int o = 0; o < NO; o++) begin
      for (int n = mq_out[o].size() - 1; n >= 0; n--) begin
        if (mq_out[o][n].cancelled && (o == P || t - 1 >= longint'(mq_out[o][n].flush_cycle))) begin
          mq_out[o].delete(n);
        end
      end
    end

    // Beats and dones of the last cycle, checked against commit order at each column
    // They come after the drops, which the queues made a cycle before reporting them.
    for (int i = 0; i < P; i++) begin
      eng_t e;
      int   o;
      int   m;
      if (!row_valid[i] && !rd_done[i]) begin
        continue;
      end
      if (eng_q[i].size() == 0) begin
        fail($sformatf("input %0d beat or done with no started packet", i));
        continue;
      end
      e = eng_q[i][0];
      o = int'(e.r.out);
      m = find_out(o, int'(e.r.id));
      if (m < 0) begin
        fail($sformatf("input %0d packet %0d not queued at output %0d", i, e.r.id, o));
        void'(eng_q[i].pop_front());
        continue;
      end
      if (row_valid[i]) begin
        if (column_head(o) != m) begin
          fail($sformatf("input %0d fed output %0d with packet %0d out of commit order", i, o,
                         e.r.id));
        end
        e.left = e.left - 8'd1;
        e.fed  = 1'b1;
        if (t >= meas_from && t < meas_to) begin
          beats_out[o]++;
        end
      end
      if (rd_done[i]) begin
        void'(eng_q[i].pop_front());
        if (row_valid[i]) begin
          if (!in_rst[i] && e.left != 0) begin
            fail($sformatf("input %0d done with %0d beats of packet %0d left", i, e.left, e.r.id));
          end
          mq_out[o].delete(m);
          end_packet(e, t);
        end else begin
          mq_out[o][m].started   = 1'b0;
          mq_out[o][m].cancelled = 1'b1;
        end
      end else begin
        eng_q[i][0] = e;
      end
    end
  endtask

  // Cancel the queued commits of an input in reset
  task automatic cancel_input(input int i);
    while (mq_in[i].size() > 0) begin
      rec_t r;
      r = mq_in[i].pop_front();
      head_used[i][r.head] = 1'b0;
      for (int n = 0; n < mq_out[r.out].size(); n++) begin
        if (mq_out[r.out][n].id == r.id) begin
          mq_out[r.out][n].cancelled = 1'b1;
        end
      end
      cancelled++;
    end
  endtask

  // Take a link or a port down and back up
  task automatic port_events();
    for (int p = 0; p < P; p++) begin
      // Link
      if (up[p] && !in_rst[p] && chance_pm(link_pm)) begin
        up[p] = 1'b0;
        down_since[p] = cyc;
        down_until[p] = cyc + range(5, 200);
        epoch[p]++;
        for (int n = 0; n < mq_out[p].size(); n++) begin
          if (mq_out[p][n].flush_cycle == 64'(NEVER)) begin
            mq_out[p][n].flush_cycle = 64'(cyc + 1);
          end
        end
      end else if (!up[p] && !in_rst[p] && cyc >= down_until[p]) begin
        link_restart(p);
      end

      // Port reset
      if (!in_rst[p] && up[p] && chance_pm(reset_pm)) begin
        in_rst[p] = 1'b1;
        rst_since[p] = cyc;
        rst_until[p] = cyc + range(RD_STARTS + 2, 100);
        down_since[p] = cyc;
        epoch[p]++;
        for (int n = 0; n < mq_out[p].size(); n++) begin
          if (mq_out[p][n].flush_cycle == 64'(NEVER)) begin
            mq_out[p][n].flush_cycle = 64'(cyc + 1);
          end
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          backlog[p][l].delete();
          for (int s = 0; s < SLOTS; s++) begin
            rst_live[p][l][s] = w_live[p][l][s];
            if (w_live[p][l][s]) begin
              discarded++;
              head_used[p][w_head[p][l][s]] = 1'b0;
            end
            w_live[p][l][s] = 1'b0;
          end
        end
        last_valid[p] = 1'b0;
      end else if (in_rst[p] && cyc == rst_since[p] + 1) begin
        cancel_input(p);
      end else if (in_rst[p] && cyc >= rst_until[p]) begin
        in_rst[p] = 1'b0;
        link_restart(p);
      end
    end
  endtask

  // Restart a link with fresh credit after init
  task automatic link_restart(input int p);
    up[p] = 1'b1;
    down_since[p] = NEVER;
    init_until[p] = cyc + INIT_DELAY;
    room_used[p] = 0;
    rets[p].delete();
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      lim[p][v] = init_lim[p][v];
      chg[p][v] = 0;
    end
  endtask

  // Return credit and replay room that are due
  task automatic link_returns();
    for (int o = 0; o < P; o++) begin
      for (int n = rets[o].size() - 1; n >= 0; n--) begin
        if (longint'(rets[o][n].due) <= cyc) begin
          if (int'(rets[o][n].epoch) == epoch[o]) begin
            if (rets[o][n].vl != 4'hF) begin
              lim[o][rets[o][n].vl] += int'(rets[o][n].credits);
            end
            room_used[o] -= int'(rets[o][n].beats);
          end
          rets[o].delete(n);
        end
      end
    end
  endtask

  // Discard a few packets that are not in flight, as a window would for HOQ
  // With edge_pct set, a slot is also discarded in the first cycle its hold allows.
  task automatic window_discards();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          bit at_edge;
          if (!w_live[i][l][s] || w_flight[i][l][s] >= cyc ||
              (spare_exp_lane && last_valid[i] && last_lane[i] == l)) begin
            continue;
          end
          at_edge = (w_flight[i][l][s] == cyc - 1) && chance_pct(edge_pct);
          if (at_edge || chance_pm(discard_pm)) begin
            w_live[i][l][s] = 1'b0;
            head_used[i][w_head[i][l][s]] = 1'b0;
            discarded++;
            if (at_edge) begin
              edge_discards++;
            end
          end
        end
      end
    end
  endtask

  // Mark packets whose candidates saw a downed port
  task automatic mark_down();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (w_live[i][l][s]) begin
            for (int k = 0; k < w_ncand[i][l][s]; k++) begin
              if (w_port[i][l][s][k] < P && (!up[w_port[i][l][s][k]] || in_rst[w_port[i][l][s][k]]))
              begin
                w_had_down[i][l][s] = 1'b1;
              end
            end
          end
        end
      end
    end
  endtask

  // One cycle of the model
  task automatic step();
    cyc++;
    take_charges();
    take_queue_events();
    take_commits();
    link_returns();
    port_events();
    mark_down();
    window_discards();
    generate_packets();
    for (int i = 0; i < P; i++) begin
      stall[i] = chance_pct(stall_pct);
    end
    build_requests();
    drive();
  endtask

  // True when every packet has left
  function automatic bit drained();
    for (int i = 0; i < P; i++) begin
      if (mq_in[i].size() > 0 || eng_q[i].size() > 0 || in_rst[i] || !up[i]) begin
        return 1'b0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (backlog[i][l].size() > 0) begin
          return 1'b0;
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (w_live[i][l][s]) begin
            return 1'b0;
          end
        end
      end
    end
    for (int o = 0; o < NO; o++) begin
      if (mq_out[o].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Reset the DUT and the model for a phase
  task automatic begin_phase(input phase_e ph, input string name);
    phase = ph;
    phase_name = name;
    rst_n <= 1'b0;
    model_reset();
    drive();
    for (int i = 0; i < P; i++) begin
      req[i] <= '0;
      exp_req[i] <= '0;
      exp_lane[i] <= '0;
    end
    repeat (3) @(posedge i_clk);
    rst_n <= 1'b1;
    @(posedge i_clk);
    $display("case %0d (%0d ports, adaptive %0d, retry %0d): phase %s", CASE_ID, P, ADAPTIVE_EN,
             RETRY_EN, name);
  endtask

  // Run traffic for some cycles, then stop it and wait for every packet to leave
  task automatic run_and_drain(input int cycles);
    longint stop_at;
    generating = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      @(posedge i_clk);
      step();
      if (n % 5000 == 4999) begin
        $display("case %0d %s: %0d cycles, %0d commits (%0d express), %0d starts, %0d drops",
                 CASE_ID, phase_name, n + 1, committed, expressed, started, dropped);
      end
    end
    generating = 1'b0;
    link_pm = 0;
    reset_pm = 0;
    discard_pm = 0;
    edge_pct = 0;
    ready_pct = 100;
    stop_at = cyc + DRAIN_LIMIT;
    while (!drained() && cyc < stop_at) begin
      @(posedge i_clk);
      step();
    end
    repeat (ROUND_LAT + 4) begin
      @(posedge i_clk);
      step();
    end
    if (!drained()) begin
      fail($sformatf(
           "packets left after %0d cycles of drain: %0d committed, %0d started",
           DRAIN_LIMIT,
           committed,
           started
           ));
    end

    // Let the returns come back, then check that credit and room are whole again
    repeat (300) begin
      @(posedge i_clk);
      step();
    end
    for (int o = 0; o < P; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (credit_of(o, v) != init_lim[o][v]) begin
          fail($sformatf(
               "output %0d VL %0d ends with credit %0d, started with %0d",
               o,
               v,
               credit_of(
                   o, v
               ),
               init_lim[o][v]
               ));
        end
      end
      if (room_used[o] != 0) begin
        fail($sformatf("output %0d ends with %0d replay beats in use", o, room_used[o]));
      end
    end
    $display(
        "case %0d %s: %0d commits (%0d express), %0d starts, %0d drops, %0d cancelled, %0d refunds, %0d discarded, longest wait %0d cycles",
        CASE_ID, phase_name, committed, expressed, started, dropped, cancelled, refunded,
        discarded, max_wait);
  endtask

  // Quiet settings: every link up, full credit, no events
  task automatic calm_settings();
    load_pct = 100;
    adapt_pct = 0;
    mgmt_pct = 0;
    local_pct = 0;
    big_pct = 0;
    stall_pct = 0;
    ready_pct = 100;
    discard_pm = 0;
    edge_pct = 0;
    spare_exp_lane = 1'b1;
    link_pm = 0;
    reset_pm = 0;
    ret_min = 10;
    ret_max = 40;
    credit_min = 1000;
    credit_max = 2000;
    spread_blocks = 1'b0;
  endtask

  // Phase: random traffic with events
  task automatic phase_random();
    calm_settings();
    load_pct = 60;
    adapt_pct = 40;
    local_pct = 30;
    big_pct = 3;
    stall_pct = 10;
    ready_pct = 95;
    discard_pm = 1;
    link_pm = 1;
    reset_pm = 1;
    ret_min = 5;
    ret_max = 80;
    credit_min = 70;
    credit_max = 600;
    begin_phase(PH_RANDOM, "random");
    random_tables();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_lane[i][l] = chance_pct(70);
        gen_out[i][l]  = -1;
      end
    end
    run_and_drain(RANDOM_CYCLES);
    if (max_wait > WAIT_BOUND) begin
      fail($sformatf("a packet waited %0d cycles, more than %0d", max_wait, WAIT_BOUND));
    end
  endtask

  // Phase: 4,160-byte packets against a steady supply of 64-byte packets on one VL
  task automatic phase_starve();
    int target;
    // The short packets keep about 35 credits in flight, so without a reservation the
    // credit on the VL stays below the 65 that a long packet needs
    calm_settings();
    ret_min = 30;
    ret_max = 40;
    credit_min = 80;
    credit_max = 80;
    begin_phase(PH_STARVE, "starve");
    default_tables();
    target = 1;
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_out[i][l] = -1;
      end
    end
    gen_lane[0][0]  = 1'b1;
    gen_out[0][0]   = target;
    gen_bytes[0][0] = 4160;
    for (int i = 2; i < P && i < 5; i++) begin
      gen_lane[i][0]  = 1'b1;
      gen_out[i][0]   = target;
      gen_bytes[i][0] = 64;
    end
    run_and_drain(12_000);
    $display("case %0d starve: %0d long packets committed, longest wait %0d cycles (bound %0d)",
             CASE_ID, watch_commits, max_watch_wait, STARVE_BOUND);
    if (watch_commits < 3) begin
      fail($sformatf("only %0d long packets committed", watch_commits));
    end
    if (max_watch_wait > STARVE_BOUND) begin
      fail($sformatf("a long packet waited %0d cycles", max_watch_wait));
    end
  endtask

  // Phase: port resets against full traffic, so that round commits meet the reset's edge
  // A commit decided in the cycle before a reset reaches the queues in its first cycle,
  // and must be cancelled and refunded like every other entry of the input.
  task automatic phase_reset_edges();
    calm_settings();
    load_pct = 100;
    local_pct = 10;
    reset_pm = 30;
    ret_min = 5;
    ret_max = 40;
    credit_min = 200;
    credit_max = 600;
    begin_phase(PH_EDGES, "reset edges");
    default_tables();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_lane[i][l] = 1'b1;
        gen_out[i][l]  = -1;
      end
    end
    run_and_drain(6000);
    $display("case %0d reset edges: %0d commits pushed in the first cycle of a reset", CASE_ID,
             rst_commits);
    if (rst_commits < 20) begin
      fail($sformatf("only %0d commits met the first cycle of a reset", rst_commits));
    end
  endtask

  // Phase: window discards in the first cycle a slot's hold allows, with express flows
  // A slot the window may discard must not reach the queues through a commit decided from
  // the registered slot state of the cycle before.
  task automatic phase_discard_edges();
    calm_settings();
    load_pct = 100;
    edge_pct = 50;
    discard_pm = 5;
    spare_exp_lane = 1'b0;
    credit_min = 60;
    credit_max = 300;
    begin_phase(PH_EDGES, "discard edges");
    default_tables();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_lane[i][l]  = 1'b1;
        gen_out[i][l]   = (l < 4) ? (i + 1 + l) % P : -1;
        gen_bytes[i][l] = 64 * (1 + (l % 3));
      end
    end
    run_and_drain(6000);
    $display("case %0d discard edges: %0d slots discarded as their hold ended, %0d express commits",
             CASE_ID, edge_discards, expressed);
    if (edge_discards < 100 || expressed < 100) begin
      fail($sformatf("only %0d edge discards and %0d express commits", edge_discards, expressed));
    end
  endtask

  // Phase: one flow of packets of one size
  task automatic phase_flow();
    real rate;
    calm_settings();
    begin_phase(PH_FLOW, "flow");
    default_tables();
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_out[i][l] = -1;
      end
    end
    gen_lane[0][3] = 1'b1;
    gen_out[0][3] = 1;
    gen_bytes[0][3] = FLOW_BYTES;
    meas_from = cyc + 500;
    meas_to = cyc + 4500;
    run_and_drain(5000);
    rate = real'(beats_out[1]) / real'(meas_to - meas_from);
    $display(
        "case %0d flow: output 1 carried %0.3f of beat slots with %0d-byte packets (line rate %0.3f), %0d express commits",
        CASE_ID, rate, FLOW_BYTES, LINE_RATE, expressed);
    if (rate < LINE_RATE) begin
      fail($sformatf(
           "single flow of %0d-byte packets reached %0.3f of beat slots, below line rate %0.3f",
           FLOW_BYTES,
           rate,
           LINE_RATE
           ));
    end
  endtask

  // Load every input but 0 on the given lanes towards output 0, with one packet size
  task automatic load_output0(input bit [NUM_DATA_VLS-1:0] lanes, input int bytes);
    for (int i = 0; i < P; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        gen_out[i][l]  = -1;
        gen_lane[i][l] = 1'b0;
        if (l < NUM_DATA_VLS && lanes[l] && i > 0) begin
          gen_lane[i][l]  = 1'b1;
          gen_out[i][l]   = 0;
          gen_bytes[i][l] = bytes;
        end
      end
    end
  endtask

  // Check the credits each VL started at output 0 against one table's weights
  // Over n passes of the table, a VL may be off its weights by one packet a pass, and by its
  // own weight carried over at each end of the measurement.
  task automatic check_weights(input string what, input int weight[NUM_DATA_VLS],
                               input int pkt_credits);
    longint total;
    int     pass;
    real    passes;
    pass  = 0;
    total = 0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (weight[v] > 0) begin
        pass += weight[v];
        total += vl_started[v];
      end
    end
    passes = real'(total) / real'(pass);
    $display("case %0d %s: %0d credits started over %0.1f passes of %0d credits", CASE_ID, what,
             total, passes, pass);
    if (total < 20 * pass) begin
      fail($sformatf("%s: only %0d credits started, too few to judge the weights", what, total));
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      real expected;
      real bound;
      if (weight[v] == 0) begin
        continue;
      end
      expected = real'(total) * real'(weight[v]) / real'(pass);
      bound = passes * real'(pkt_credits) + 2.0 * real'(weight[v]);
      $display("case %0d %s: VL %0d started %0d credits, weights give %0.1f, bound %0.1f", CASE_ID,
               what, v, vl_started[v], expected, bound);
      if (real'(vl_started[v]) < expected - bound || real'(vl_started[v]) > expected + bound) begin
        fail($sformatf(
             "%s: VL %0d started %0d credits, weights give %0.1f within %0.1f",
             what,
             v,
             vl_started[v],
             expected,
             bound
             ));
      end
    end
  endtask

  // Phase: weighted VL arbitration at one output, 256-byte packets on three VLs
  task automatic phase_weights();
    int weight[NUM_DATA_VLS];
    calm_settings();
    begin_phase(PH_WEIGHTS, "weights");
    spread_blocks = 1'b1;
    default_tables();
    for (int e = 0; e < 16; e++) begin
      port_cfg[0].arb_low[e] = '0;
    end
    port_cfg[0].arb_low[0] = '{vl: 4'd0, weight: 8'd16};
    port_cfg[0].arb_low[1] = '{vl: 4'd1, weight: 8'd8};
    port_cfg[0].arb_low[2] = '{vl: 4'd2, weight: 8'd8};
    weight = '{16, 8, 8, 0, 0, 0, 0, 0};
    load_output0(8'b0000_0111, 256);
    meas_from = cyc + 300;
    meas_to   = cyc + 6000;
    run_and_drain(6000);
    check_weights("weights", weight, 4);
  endtask

  // Phase: single-beat packets on all eight VLs of one output, unequal low-table weights
  // Two entries name VL 5, so a VL's weight is the sum of its entries.
  task automatic phase_weights_beat();
    int weight[NUM_DATA_VLS];
    calm_settings();
    begin_phase(PH_WEIGHTS, "single-beat weights");
    spread_blocks = 1'b1;
    default_tables();
    for (int e = 0; e < 16; e++) begin
      port_cfg[0].arb_low[e] = '0;
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      port_cfg[0].arb_low[v] = '{vl: VL_W'(v), weight: 8'(v + 1)};
    end
    port_cfg[0].arb_low[9] = '{vl: 4'd5, weight: 8'd3};
    weight = '{1, 2, 3, 4, 5, 9, 7, 8};
    load_output0(8'hFF, 64);
    meas_from = cyc + 300;
    meas_to   = cyc + 8000;
    run_and_drain(8000);
    check_weights("single-beat weights", weight, 1);
  endtask

  // Phase: high and low tables with the high-priority limit, single-beat packets
  task automatic phase_high_limit();
    int     weight     [NUM_DATA_VLS];
    longint high_total;
    longint low_total;
    longint slack;
    calm_settings();
    begin_phase(PH_WEIGHTS, "high limit");
    spread_blocks = 1'b1;
    default_tables();
    for (int e = 0; e < 16; e++) begin
      port_cfg[0].arb_low[e]  = '0;
      port_cfg[0].arb_high[e] = '0;
    end
    port_cfg[0].arb_high[0] = '{vl: 4'd0, weight: 8'd8};
    port_cfg[0].arb_high[3] = '{vl: 4'd1, weight: 8'd4};
    port_cfg[0].arb_low[0] = '{vl: 4'd2, weight: 8'd8};
    port_cfg[0].arb_low[1] = '{vl: 4'd3, weight: 8'd8};
    port_cfg[0].high_limit = 8'd1;
    vl_high[0] = 1'b1;
    vl_high[1] = 1'b1;
    weight = '{8, 4, 0, 0, 0, 0, 0, 0};
    load_output0(8'b0000_1111, 64);
    meas_from = cyc + 300;
    meas_to   = cyc + 8000;
    run_and_drain(8000);
    check_weights("high limit", weight, 1);
    high_total = vl_started[0] + vl_started[1];
    low_total = vl_started[2] + vl_started[3];
    // The rounds in flight when the limit is reached still carry high-table packets
    slack = ROUND_LAT + 2;
    $display(
        "case %0d high limit: %0d high and %0d low credits, %0d low turns, %0d extra low packets, longest high run %0d credits (limit 64)",
        CASE_ID, high_total, low_total, low_turns, low_extra, high_run_max);
    if (low_turns < high_total / (64 + slack)) begin
      fail($sformatf("high limit: %0d low turns for %0d high credits", low_turns, high_total));
    end
    if (high_run_max > 64 + slack) begin
      fail($sformatf("high limit: %0d high credits in a row, limit 64", high_run_max));
    end
    if (low_extra != 0) begin
      fail($sformatf(
           "high limit: %0d low packets beyond one a turn while the high table waited", low_extra));
    end
  endtask

  // Phase: uniform random 256-byte traffic at line rate on eight VLs
  task automatic phase_thru();
    real rate;
    real min_rate;
    real sum_rate;
    int  thru_weight;
    calm_settings();
    begin_phase(PH_THRU, "throughput");
    default_tables();
    if ($value$plusargs("thru_weight=%d", thru_weight)) begin
      for (int o = 0; o < P; o++) begin
        for (int e = 0; e < 8; e++) begin
          port_cfg[o].arb_low[e].weight = 8'(thru_weight);
        end
      end
    end
    arrival_p = LINE_RATE / 2.0;
    meas_from = cyc + THRU_WARMUP;
    meas_to   = meas_from + THRU_CYCLES;
    run_and_drain(THRU_WARMUP + THRU_CYCLES);
    min_rate = 1.0;
    sum_rate = 0.0;
    for (int o = 0; o < P; o++) begin
      rate = real'(beats_out[o]) / real'(THRU_CYCLES);
      sum_rate += rate;
      if (rate < min_rate) begin
        min_rate = rate;
      end
    end
    $display(
        "case %0d throughput: %0d ports, 256-byte packets at %0.3f offered, outputs carry %0.4f of beat slots on average, %0.4f at the least (model %0.3f, switch target %0.4f)",
        CASE_ID, P, LINE_RATE, sum_rate / real'(P), min_rate, THRU_BAR, SWITCH_TARGET);
    if (min_rate < THRU_BAR) begin
      fail($sformatf(
           "an output carried %0.4f of beat slots, below the start path model's %0.3f",
           min_rate,
           THRU_BAR
           ));
    end
  endtask

  // Run the phases
  initial begin
    o_done = 1'b0;
    o_errors = 0;
    errors = 0;
    cyc = 0;
    next_id = 1;
    rst_n = 1'b0;
    calm_settings();
    phase_name = "reset";
    model_reset();
    default_tables();
    wait (i_start === 1'b1);
    process::self().srandom(i_seed * 16 + CASE_ID);
    drive();
    if (RUN_RANDOM) begin
      phase_random();
    end
    if (RUN_DIRECTED) begin
      phase_starve();
      phase_weights();
    end
    if (RUN_WEIGHTS) begin
      phase_weights_beat();
      phase_high_limit();
    end
    if (RUN_EDGES) begin
      phase_reset_edges();
      phase_discard_edges();
    end
    if (RUN_FLOW) begin
      phase_flow();
    end
    if (RUN_THROUGHPUT) begin
      phase_thru();
    end
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
