// Input buffer
module iw_ibuf
  import iw_pkg::*;
#(
    parameter int NUM_PORTS       = 32,
    parameter bit RETRY_EN        = 1,
    parameter bit CHECK_READ_LEAD = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_port_rst,
    input logic [PORT_W-1:0] i_port,

    input port_cfg_t              i_port_cfg,
    input logic      [TIME_W-1:0] i_time,

    // Drain state of each output
    input logic [NUM_PORTS-1:0] i_drain,

    // Receive link writes
    input logic                     i_wr_valid,
    input logic                     i_wr_start,
    input logic                     i_wr_last,
    input logic [      BYTES_W-1:0] i_wr_bytes,
    input logic [  CELL_CODE_W-1:0] i_wr_code,
    input logic [       LANE_W-1:0] i_wr_lane,
    input logic [PKT_CREDITS_W-1:0] i_wr_credits,
    input logic [    RX_IDLE_W-1:0] i_wr_idle,

    // Start beat not stored
    output logic o_wr_refused,

    // Tail verdicts and blocks received, which a link restart clears
    input logic                                      i_link_restart,
    input logic                                      i_vrd_valid,
    input verdict_e                                  i_vrd,
    input logic                                      i_vrd_rewind,
    input logic     [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_blocks_rcvd,

    // Lookup results
    input logic i_lkp_valid,
    input lkp_t i_lkp,

    // Credit limits
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_limit,

    // Lane queues to the window
    output logic  [NUM_LANES-1:0] o_q_valid,
    output desc_t [NUM_LANES-1:0] o_q_desc,
    input  logic  [NUM_LANES-1:0] i_q_pop,

    // Bad verdict, a cycle late, for the window's slots
    output logic              o_bad_valid,
    output logic              o_bad_seq,
    output logic [CELL_W-1:0] o_bad_head,

    // Packets to free
    input logic              i_free_valid,
    input logic [CELL_W-1:0] i_free_head,

    // Packet start
    input start_t i_start,

    // Crossbar row
    output logic                   o_xb_valid,
    output logic     [ BEAT_W-1:0] o_xb_data,
    output beat_sb_t               o_xb_sb,
    output logic     [NUM_PORTS:0] o_xb_sel,

    // Packet past the idle limit, until its verdict
    output logic              o_slow_valid,
    output logic [CELL_W-1:0] o_slow_head,

    // Status and events
    output logic                    o_underrun,
    output logic                    o_strand_valid,
    output logic     [    CELL_W:0] o_strand_count,
    output logic     [NUM_DISC-1:0] o_disc_evt,
    output ecc_evt_t                o_ecc,
    output logic                    o_init_done
);


  localparam int BANK_COUNT_W = CELL_W - BANK_W + 1;
  localparam int COUNT_W = CELL_W + 1;
  localparam int NUM_FREES = 4;
  localparam int INIT_CYCLES = NUM_DATA_VLS + 4;
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int SHARED_GROUPS = 8;
  localparam int NUM_GROUPS = NUM_PORTS + SHARED_GROUPS;
  localparam int TAG_W = $clog2(NUM_GROUPS) + 2;
  localparam int KEPT_CELLS = RETRY_EN ? VERDICT_CELLS : 0;

  // A judged packet must still be the latest push of its lane when it is removed
  if (LKP_LAT < VRD_LAT + 1) begin : g_latency_check
    $error("LKP_LAT %0d must be at least VRD_LAT + 1 (%0d)", LKP_LAT, VRD_LAT + 1);
  end

  // Run outside reset
  logic clear;
  logic run_rst_n;

  assign clear     = !i_rst_n || i_port_rst;
  assign run_rst_n = !clear;

  // Gate events by the registered port reset alone
  // The global reset comes late in the cycle, so it only clears registers and
  // gates no event. An event in a cycle of the global reset reaches only
  // registers that the same reset clears, here and in the port's other units,
  // and RAM words that are written again before they are read.
  logic run;

  assign run = !i_port_rst;

  // Take the buffer configuration in reset
  logic [NUM_DATA_VLS-1:0][CELL_W-1:0] reserved_r;
  logic [NUM_DATA_VLS-1:0][CELL_W-1:0] shared_max_r;
  logic [      CELL_W-1:0]             mgmt_cells_r;

  // Fit the reservations into the pool after reset
  // MGMT_CELLS is taken first and then RESERVED from VL 0 up, one a cycle,
  // each cut to what is left of POOL_CELLS after the verdict reserve. A
  // configuration within the specification's limit passes unchanged.
  logic [      INIT_W-1:0]             init_count_r;
  logic                                init_done_r;
  logic                                halt_r;
  logic [     COUNT_W-1:0]             pool_left_r;
  logic [     COUNT_W-1:0]             fit_want;
  logic [     COUNT_W-1:0]             fit_take;

  always_comb begin
    fit_want = COUNT_W'(mgmt_cells_r);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (init_count_r == INIT_W'(v + 1)) begin
        fit_want = COUNT_W'(reserved_r[v]);
      end
    end
    fit_take = (fit_want < pool_left_r) ? fit_want : pool_left_r;
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      reserved_r   <= i_port_cfg.reserved;
      shared_max_r <= i_port_cfg.shared_max;
      mgmt_cells_r <= i_port_cfg.mgmt_cells;
      pool_left_r  <= COUNT_W'(POOL_CELLS - KEPT_CELLS);
    end else if (init_count_r <= INIT_W'(NUM_DATA_VLS)) begin
      pool_left_r <= pool_left_r - fit_take;
      if (init_count_r == '0) begin
        mgmt_cells_r <= CELL_W'(fit_take);
      end
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (init_count_r == INIT_W'(v + 1)) begin
          reserved_r[v] <= CELL_W'(fit_take);
        end
      end
    end
  end

  // Wait for the pool size after reset
  always_ff @(posedge i_clk) begin
    if (clear) begin
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else if (!init_done_r) begin
      init_count_r <= init_count_r + INIT_W'(1);
      init_done_r  <= init_count_r == INIT_W'(INIT_CYCLES - 1);
    end
  end

  // Free cells
  logic [NUM_BANKS-1:0]                   alloc;
  logic [NUM_BANKS-1:0][      CELL_W-1:0] cand;
  logic [NUM_BANKS-1:0]                   cand_valid;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] count_vis;
  logic [      COUNT_W-1:0]               free_vis;
  logic [NUM_FREES-1:0]                   free;
  logic [NUM_FREES-1:0][      CELL_W-1:0] free_cell;
  logic [NUM_FREES-1:0][      LANE_W-1:0] free_lane;
  logic [NUM_FREES-1:0]                   free_early;

  iw_ibuf_free #(
      .NUM_FREES(NUM_FREES)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_alloc     (alloc),
      .o_cand      (cand),
      .o_cand_valid(cand_valid),
      .o_count_vis (count_vis),
      .o_free_vis  (free_vis),
      .i_free      (free),
      .i_free_cell (free_cell)
  );

  // Credit
  logic [ NUM_DATA_VLS-1:0][      COUNT_W-1:0] promised;
  logic [      COUNT_W-1:0]                    mgmt_held;
  logic [      COUNT_W+3:0]                    pool_used;
  logic                                        adm_valid;
  logic                                        accept;
  logic [       CELL_W-1:0]                    accept_head;
  logic [      BEATS_W-1:0]                    adm_cells;
  logic                                        ret_valid;
  logic [       LANE_W-1:0]                    ret_lane;
  logic [      BEATS_W-1:0]                    ret_cells;
  logic                                        tail_valid;
  logic                                        tail_stored;
  logic                                        tail_drop;
  logic [       LANE_W-1:0]                    tail_lane;
  logic [PKT_CREDITS_W-1:0]                    tail_credits;
  logic [      BEATS_W-1:0]                    tail_cells;
  logic                                        tail_dropped;
  logic                                        ret_dropped;
  logic [      VRD_LAT-1:0]                    member_valid;
  logic [      VRD_LAT-1:0][       LANE_W-1:0] member_lane;
  logic [      VRD_LAT-1:0][PKT_CREDITS_W-1:0] member_credits;
  logic [      VRD_LAT-1:0][      BEATS_W-1:0] member_cells;
  logic                                        members_drop;

  iw_ibuf_credit #(
      .NUM_FREES(NUM_FREES),
      .RETRY_EN (RETRY_EN)
  ) u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (run_rst_n),
      .i_reserved      (reserved_r),
      .i_shared_max    (shared_max_r),
      .i_mgmt_cells    (mgmt_cells_r),
      .i_grant_en      (init_done_r && !halt_r),
      .i_link_restart  (i_link_restart),
      .i_rewind        (i_vrd_rewind),
      .i_adm_valid     (adm_valid),
      .i_adm_store     (accept),
      .i_adm_lane      (i_wr_lane),
      .i_adm_credits   (i_wr_credits),
      .i_adm_cells     (adm_cells),
      .i_tail_valid    (tail_valid),
      .i_tail_stored   (tail_stored),
      .i_tail_drop     (tail_drop),
      .i_tail_lane     (tail_lane),
      .i_tail_credits  (tail_credits),
      .i_tail_cells    (tail_cells),
      .i_tail_dropped  (tail_dropped),
      .i_member_valid  (member_valid),
      .i_member_lane   (member_lane),
      .i_member_credits(member_credits),
      .i_member_cells  (member_cells),
      .o_members_drop  (members_drop),
      .i_ret_valid     (ret_valid),
      .i_ret_lane      (ret_lane),
      .i_ret_cells     (ret_cells),
      .i_ret_dropped   (ret_dropped),
      .i_free          (free),
      .i_free_lane     (free_lane),
      .i_free_early    (free_early),
      .i_blocks_rcvd   (i_blocks_rcvd),
      .o_limit         (o_limit),
      .o_promised      (promised),
      .o_mgmt_held     (mgmt_held),
      .o_pool_used     (pool_used)
  );

  // Writer
  logic                                       rd_en;
  logic  [       CELL_W-1:0]                  rd_cell;
  logic  [    NUM_BANKS-1:0][CELL_CODE_W-1:0] bank_rdata;
  logic                                       link_we;
  logic  [       CELL_W-1:0]                  link_addr;
  logic  [       CELL_W-1:0]                  link_next;
  logic                                       link_last;
  logic  [      BYTES_W-1:0]                  link_bytes;
  logic  [       LANE_W-1:0]                  link_lane;
  logic                                       open_valid;
  logic  [       CELL_W-1:0]                  open_head;
  logic  [      BEATS_W-1:0]                  open_count;
  logic  [      BEATS_W-1:0]                  open_need;
  logic                                       arr_valid;
  logic                                       arr_stored;
  disc_e                                      arr_reason;
  logic  [       CELL_W-1:0]                  arr_head;
  logic  [       LANE_W-1:0]                  arr_lane;
  logic  [PKT_CREDITS_W-1:0]                  arr_credits;
  logic  [      BEATS_W-1:0]                  arr_beats;
  logic  [       TIME_W-1:0]                  arr_time;
  logic                                       arr_bad;
  logic                                       arr_seq;
  logic                                       arr_dropped;
  logic                                       arr_pend;
  logic                                       unqueued;
  logic                                       vrd_unqueued;
  logic                                       window_pend;
  logic                                       dead_pend;
  logic  [       CELL_W-1:0]                  dead_head;
  logic                                       vrd_valid;
  logic                                       vrd_bad;
  logic                                       vrd_seq;
  logic  [       CELL_W-1:0]                  vrd_head;
  logic  [    NUM_CELLS-1:0]                  bad;
  logic  [    NUM_CELLS-1:0]                  seq;
  logic  [              1:0][     CELL_W-1:0] query_head;
  logic  [              1:0]                  query_pend;
  logic  [              1:0]                  query_early;
  logic  [              1:0]                  query_cut;

  iw_ibuf_wr u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_port_rst      (i_port_rst),
      .i_port          (i_port),
      .i_init_done     (init_done_r),
      .i_halt          (halt_r),
      .i_mgmt_cells    (mgmt_cells_r),
      .i_promised      (promised),
      .i_mgmt_held     (mgmt_held),
      .i_time          (i_time),
      .i_wr_valid      (i_wr_valid),
      .i_wr_start      (i_wr_start),
      .i_wr_last       (i_wr_last),
      .i_wr_bytes      (i_wr_bytes),
      .i_wr_code       (i_wr_code),
      .i_wr_lane       (i_wr_lane),
      .i_wr_credits    (i_wr_credits),
      .i_wr_idle       (i_wr_idle),
      .i_link_restart  (i_link_restart),
      .i_vrd_valid     (i_vrd_valid),
      .i_vrd           (i_vrd),
      .i_lkp_valid     (i_lkp_valid),
      .i_cand_valid    (cand_valid),
      .i_cand          (cand),
      .i_count_vis     (count_vis),
      .i_free_vis      (free_vis),
      .o_alloc         (alloc),
      .o_adm_valid     (adm_valid),
      .o_accept        (accept),
      .o_accept_head   (accept_head),
      .o_adm_cells     (adm_cells),
      .o_ret_valid     (ret_valid),
      .o_ret_lane      (ret_lane),
      .o_ret_cells     (ret_cells),
      .o_tail_valid    (tail_valid),
      .o_tail_stored   (tail_stored),
      .o_tail_drop     (tail_drop),
      .o_tail_lane     (tail_lane),
      .o_tail_credits  (tail_credits),
      .o_tail_cells    (tail_cells),
      .o_tail_dropped  (tail_dropped),
      .o_member_valid  (member_valid),
      .o_member_lane   (member_lane),
      .o_member_credits(member_credits),
      .o_member_cells  (member_cells),
      .i_members_drop  (members_drop),
      .o_ret_dropped   (ret_dropped),
      .i_rd_en         (rd_en),
      .i_rd_cell       (rd_cell),
      .o_rdata         (bank_rdata),
      .o_slow_valid    (o_slow_valid),
      .o_slow_head     (o_slow_head),
      .o_link_we       (link_we),
      .o_link_addr     (link_addr),
      .o_link_next     (link_next),
      .o_link_last     (link_last),
      .o_link_bytes    (link_bytes),
      .o_link_lane     (link_lane),
      .o_open_valid    (open_valid),
      .o_open_head     (open_head),
      .o_open_count    (open_count),
      .o_open_need     (open_need),
      .o_arr_valid     (arr_valid),
      .o_arr_stored    (arr_stored),
      .o_arr_reason    (arr_reason),
      .o_arr_head      (arr_head),
      .o_arr_lane      (arr_lane),
      .o_arr_credits   (arr_credits),
      .o_arr_beats     (arr_beats),
      .o_arr_time      (arr_time),
      .o_arr_bad       (arr_bad),
      .o_arr_seq       (arr_seq),
      .o_arr_dropped   (arr_dropped),
      .o_arr_pend      (arr_pend),
      .i_unqueued      (unqueued),
      .o_vrd_valid     (vrd_valid),
      .o_vrd_bad       (vrd_bad),
      .o_vrd_seq       (vrd_seq),
      .o_vrd_head      (vrd_head),
      .o_bad           (bad),
      .o_seq           (seq),
      .o_vrd_unqueued  (vrd_unqueued),
      .i_window_head   (i_free_head),
      .o_window_pend   (window_pend),
      .i_dead_head     (dead_head),
      .o_dead_pend     (dead_pend),
      .i_query_head    (query_head),
      .o_query_pend    (query_pend),
      .o_query_early   (query_early),
      .o_query_cut     (query_cut)
  );

  // Register the bad verdict towards the window
  logic              bad_valid_r;
  logic              bad_seq_r;
  logic [CELL_W-1:0] bad_head_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      bad_valid_r <= 1'b0;
    end else begin
      bad_valid_r <= vrd_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    bad_seq_r  <= vrd_seq;
    bad_head_r <= vrd_head;
  end

  assign o_bad_valid = bad_valid_r;
  assign o_bad_seq = bad_seq_r;
  assign o_bad_head = bad_head_r;

  // Tell the receive link of a start beat that was not stored
  assign o_wr_refused = adm_valid && !accept;

  // Act on the lookup result
  // A packet known to be dropped at its lookup result, by its verdict or by a
  // rewind, is never queued and goes to the freer as a lookup discard does. It
  // is counted now if its verdict has come, and otherwise at its verdict.
  logic  lkp_drop_count;
  logic  lkp_discard;
  logic  lkp_dropped;
  logic  lkp_queue;
  logic  drop_now;
  logic  drop_now_seq;
  logic  drop_vrd;
  logic  drop_vrd_seq;
  desc_t push_desc;

  assign lkp_drop_count = arr_valid && !arr_stored && (i_lkp.disc == DISC_NONE);
  assign lkp_discard = arr_valid && arr_stored && (i_lkp.disc != DISC_NONE);
  assign lkp_dropped    = arr_valid && arr_stored && (i_lkp.disc == DISC_NONE) && (arr_bad || arr_dropped);
  assign lkp_queue      = arr_valid && arr_stored && (i_lkp.disc == DISC_NONE) && !(arr_bad || arr_dropped);
  assign unqueued = lkp_dropped && arr_pend && run;
  assign drop_now = lkp_dropped && !arr_pend && run;
  assign drop_vrd = vrd_unqueued && run;

  // Count a drop by the packet's own verdict: DISC_BAD_PKT if it is bad, and
  // DISC_SEQ for a good or stomped packet out of sequence or a packet dropped
  // at a rewind whose verdict is good
  assign drop_now_seq = arr_seq || !arr_bad;
  assign drop_vrd_seq = vrd_seq || !vrd_bad;

  always_comb begin
    push_desc          = '0;
    push_desc.cand     = i_lkp.cand;
    push_desc.adaptive = i_lkp.adaptive;
    push_desc.block    = i_lkp.block;
    push_desc.lane     = arr_lane;
    push_desc.head     = arr_head;
    push_desc.beats    = arr_beats;
    push_desc.credits  = arr_credits;
    push_desc.arrival  = arr_time;
    push_desc.bad      = arr_bad;
    push_desc.seq      = arr_seq;
  end

  // Hold the descriptor a cycle ahead of the queues
  // The start of a packet then comes at least 12 cycles after its first write,
  // so the first read trails it by MAX_RX_IDLE plus VRD_LAT plus one. A verdict
  // given while the descriptor waits here is added to its bad flag.
  logic  queue_push_r;
  desc_t queue_desc_r;
  desc_t queue_desc;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      queue_push_r <= 1'b0;
    end else begin
      queue_push_r <= lkp_queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lkp_queue) begin
      queue_desc_r <= push_desc;
    end
  end

  always_comb begin
    queue_desc     = queue_desc_r;
    queue_desc.bad = queue_desc_r.bad || (vrd_bad && (vrd_head == queue_desc_r.head));
    queue_desc.seq = queue_desc_r.seq || (vrd_seq && (vrd_head == queue_desc_r.head));
  end

  // Register the drain state ahead of the groups
  // A group then retires a cycle later, well inside the time allowed after the
  // drain begins, and the drain input reaches no counter of the buffer.
  logic [NUM_PORTS-1:0] drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else begin
      drain_r <= i_drain;
    end
  end

  // Group packets by their candidate outputs, to retire them when all drain
  logic [ NUM_LANES-1:0] q_pop;
  logic [     TAG_W-1:0] push_tag;
  logic [NUM_GROUPS-1:0] pop_group;
  logic [NUM_GROUPS-1:0] epoch;
  logic                  dead_valid;
  logic [     TAG_W-1:0] dead_tag;
  logic                  dead_take;
  logic                  retire_valid;
  logic [   COUNT_W-1:0] retire_count;
  logic                  lane_remove;
  logic [    CELL_W-1:0] lane_remove_head;
  logic                  lane_remove_seq;
  logic [     TAG_W-1:0] remove_tag;
  logic                  remove_retired;
  logic                  remove_now;

  assign q_pop = i_q_pop & {NUM_LANES{run}};

  iw_ibuf_strand #(
      .NUM_PORTS    (NUM_PORTS),
      .SHARED_GROUPS(SHARED_GROUPS)
  ) u_strand (
      .i_clk         (i_clk),
      .i_rst_n       (run_rst_n),
      .i_push        (queue_push_r),
      .i_push_cand   (queue_desc.cand),
      .o_push_tag    (push_tag),
      .i_pop_group   (pop_group),
      .i_dead        (dead_take),
      .i_dead_tag    (dead_tag),
      .i_remove      (remove_now),
      .i_remove_tag  (remove_tag),
      .o_epoch       (epoch),
      .i_drain       (drain_r),
      .o_retire_valid(retire_valid),
      .o_retire_count(retire_count)
  );

  // Lane queues
  logic q_ecc_single;
  logic q_ecc_double;

  iw_ibuf_laneq #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_laneq (
      .i_clk           (i_clk),
      .i_rst_n         (run_rst_n),
      .i_halt          (halt_r),
      .i_push          (queue_push_r),
      .i_push_desc     (queue_desc),
      .i_push_tag      (push_tag),
      .i_epoch         (epoch),
      .i_vrd_bad       (vrd_bad),
      .i_vrd_seq       (vrd_seq),
      .i_vrd_head      (vrd_head),
      .i_bad           (bad),
      .i_seq           (seq),
      .o_q_valid       (o_q_valid),
      .o_q_desc        (o_q_desc),
      .i_q_pop         (q_pop),
      .o_pop_group     (pop_group),
      .o_dead_valid    (dead_valid),
      .o_dead_head     (dead_head),
      .o_dead_tag      (dead_tag),
      .i_dead_take     (dead_take),
      .o_remove_valid  (lane_remove),
      .o_remove_head   (lane_remove_head),
      .o_remove_seq    (lane_remove_seq),
      .o_remove_tag    (remove_tag),
      .o_remove_retired(remove_retired),
      .o_ecc_single    (q_ecc_single),
      .o_ecc_double    (q_ecc_double)
  );

  // Release commands
  logic              window_free;
  logic              cmd_valid;
  logic [CELL_W-1:0] cmd_head;
  logic              cmd_pop;
  logic              cmd_ecc_single;
  logic              cmd_ecc_double;

  assign window_free = i_free_valid && run;

  // Hold a descriptor removed from its lane until the urgent queue takes it
  // Removals are at least five cycles apart, because a removed packet was queued
  // before its verdict and so has at least five beats.
  logic              remove_wait_r;
  logic [CELL_W-1:0] remove_wait_head_r;
  logic              remove_valid;
  logic [CELL_W-1:0] remove_head;
  logic              remove_take;

  assign remove_now   = lane_remove && run;
  assign remove_valid = remove_wait_r || remove_now;
  assign remove_head  = remove_wait_r ? remove_wait_head_r : lane_remove_head;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      remove_wait_r <= 1'b0;
    end else begin
      remove_wait_r <= remove_valid && !remove_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (remove_now) begin
      remove_wait_head_r <= lane_remove_head;
    end
  end

  // Send the window's frees of bad packets, and of packets still to be judged, urgently
  logic window_urgent;

  assign window_urgent = bad[i_free_head] || (vrd_bad && (vrd_head == i_free_head)) || window_pend;

  iw_ibuf_release u_release (
      .i_clk          (i_clk),
      .i_rst_n        (run_rst_n),
      .i_port         (i_port),
      .i_window_free  (window_free),
      .i_window_head  (i_free_head),
      .i_window_urgent(window_urgent),
      .i_discard      (lkp_discard || lkp_dropped),
      .i_discard_head (arr_head),
      .i_remove_valid (remove_valid),
      .i_remove_head  (remove_head),
      .o_remove_take  (remove_take),
      .i_dead_valid   (dead_valid),
      .i_dead_head    (dead_head),
      .i_dead_urgent  (dead_pend),
      .o_dead_take    (dead_take),
      .o_valid        (cmd_valid),
      .o_head         (cmd_head),
      .i_pop          (cmd_pop),
      .o_ecc_single   (cmd_ecc_single),
      .o_ecc_double   (cmd_ecc_double)
  );

  // Links and freer
  logic               link_en;
  logic [ CELL_W-1:0] link_cell;
  logic [ CELL_W-1:0] link_head_q;
  logic [BEATS_W-1:0] link_index;
  logic               link_ready;
  logic [ CELL_W-1:0] link_rd_next;
  logic               link_rd_last;
  logic [BYTES_W-1:0] link_rd_bytes;
  logic [ LANE_W-1:0] link_rd_lane;
  logic               link_rd_single;
  logic               link_rd_double;
  logic               rest_valid;
  logic [ CELL_W-1:0] rest_cell;
  logic [ CELL_W-1:0] rest_head;
  logic [BEATS_W-1:0] rest_index;
  logic [ CELL_W-1:0] freer_head;
  logic               freer_idle;
  logic               walk_ecc_single;
  logic               walk_ecc_double;

  iw_ibuf_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_halt      (halt_r),
      .i_link_we   (link_we),
      .i_link_addr (link_addr),
      .i_link_next (link_next),
      .i_link_last (link_last),
      .i_link_bytes(link_bytes),
      .i_link_lane (link_lane),
      .i_open_valid(open_valid),
      .i_open_head (open_head),
      .i_open_count(open_count),
      .i_rd_en     (link_en),
      .i_rd_cell   (link_cell),
      .i_rd_head   (link_head_q),
      .i_rd_index  (link_index),
      .o_rd_ready  (link_ready),
      .o_rd_next   (link_rd_next),
      .o_rd_last   (link_rd_last),
      .o_rd_bytes  (link_rd_bytes),
      .o_rd_lane   (link_rd_lane),
      .o_rd_single (link_rd_single),
      .o_rd_double (link_rd_double),
      .i_cmd_valid (cmd_valid),
      .i_cmd_head  (cmd_head),
      .o_cmd_pop   (cmd_pop),
      .i_rest_valid(rest_valid),
      .i_rest_cell (rest_cell),
      .i_rest_head (rest_head),
      .i_rest_index(rest_index),
      .o_free_head (freer_head),
      .i_free_pend (query_pend[0]),
      .o_free      (free[3:2]),
      .o_free_cell (free_cell[3:2]),
      .o_free_lane (free_lane[3:2]),
      .o_free_idle (freer_idle),
      .o_ecc_single(walk_ecc_single),
      .o_ecc_double(walk_ecc_double)
  );

  assign query_head[0] = freer_head;

  // Mark cells returned while their packet still waits for its verdict
  // Only the read engine's and the freer's body cells can be early, because
  // both free a head cell only after its packet's verdict.
  assign free_early[0] = RETRY_EN && query_early[1];
  assign free_early[1] = 1'b0;
  assign free_early[2] = RETRY_EN && query_early[0];
  assign free_early[3] = 1'b0;

  // Read engine
  // A start while halted is sent as its head cell alone.
  start_t start;
  logic rd_underrun;
  logic [CELL_W-1:0] rd_underrun_head;
  logic rd_ecc_single;
  logic rd_ecc_double;
  logic [2:0] cancel_count;

  always_comb begin
    start       = i_start;
    start.valid = i_start.valid && run && init_done_r;
  end

  iw_ibuf_rd #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_port_rst     (i_port_rst),
      .i_port         (i_port),
      .i_halt         (halt_r),
      .i_start        (start),
      .o_link_en      (link_en),
      .o_link_cell    (link_cell),
      .o_link_head    (link_head_q),
      .o_link_index   (link_index),
      .i_link_ready   (link_ready),
      .i_link_next    (link_rd_next),
      .i_link_last    (link_rd_last),
      .i_link_bytes   (link_rd_bytes),
      .i_link_lane    (link_rd_lane),
      .i_link_double  (link_rd_double),
      .o_query_head   (query_head[1]),
      .i_pend         (query_pend[1]),
      .i_head_bad     (bad[query_head[1]]),
      .i_cut          (query_cut[1]),
      .o_rd_en        (rd_en),
      .o_rd_cell      (rd_cell),
      .i_rdata        (bank_rdata),
      .o_free         (free[1:0]),
      .o_free_cell    (free_cell[1:0]),
      .o_free_lane    (free_lane[1:0]),
      .o_rest_valid   (rest_valid),
      .o_rest_cell    (rest_cell),
      .o_rest_head    (rest_head),
      .o_rest_index   (rest_index),
      .o_xb_valid     (o_xb_valid),
      .o_xb_data      (o_xb_data),
      .o_xb_sb        (o_xb_sb),
      .o_xb_sel       (o_xb_sel),
      .o_underrun     (rd_underrun),
      .o_underrun_head(rd_underrun_head),
      .o_cancel_count (cancel_count),
      .o_ecc_single   (rd_ecc_single),
      .o_ecc_double   (rd_ecc_double)
  );


  // Count an underrun at its packet's good verdict
  // A packet truncated on its link underruns before its bad verdict comes, and
  // it is counted as a receive error alone, so the underrun is held per head
  // and dropped at a verdict that is bad or cut at LEN.
  logic [NUM_CELLS-1:0] underran_r;
  logic                 underrun_evt_r;
  logic                 underran_now;

  assign underran_now = underran_r[vrd_head] || (rd_underrun && (rd_underrun_head == vrd_head));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      underran_r     <= '0;
      underrun_evt_r <= 1'b0;
    end else begin
      if (rd_underrun) begin
        underran_r[rd_underrun_head] <= 1'b1;
      end
      if (vrd_valid) begin
        underran_r[vrd_head] <= 1'b0;
      end
      underrun_evt_r <= vrd_valid && !vrd_bad && underran_now;
    end
  end

  assign o_underrun = underrun_evt_r;

  // Halt after an uncorrectable pointer or descriptor
  // Admission, the lane queues and both walkers stop, and the read engine closes
  // its packets. Only a reset of the port clears it.
  logic meta_double;

  assign meta_double = q_ecc_double || cmd_ecc_double || walk_ecc_double || link_rd_double;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      halt_r <= 1'b0;
    end else if (meta_double) begin
      halt_r <= 1'b1;
    end
  end

  // Held packets and discard events
  iw_ibuf_held u_held (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_port_rst      (i_port_rst),
      .i_port          (i_port),
      .i_accept        (accept),
      .i_accept_head   (accept_head),
      .i_discard       (lkp_discard || lkp_dropped),
      .i_discard_head  (arr_head),
      .i_drop_count    (lkp_drop_count),
      .i_drop_reason   (arr_reason),
      .i_drop_now      (drop_now),
      .i_drop_now_seq  (drop_now_seq),
      .i_drop_later    (unqueued),
      .i_drop_vrd      (drop_vrd),
      .i_drop_vrd_seq  (drop_vrd_seq),
      .i_remove        (remove_now),
      .i_remove_head   (lane_remove_head),
      .i_remove_retired(remove_retired),
      .i_remove_seq    (lane_remove_seq),
      .i_window_count  (i_free_valid),
      .i_window_free   (window_free),
      .i_window_head   (i_free_head),
      .i_start_valid   (start.valid),
      .i_start_head    (start.head),
      .i_dead_take     (dead_take),
      .i_dead_head     (dead_head),
      .i_retire_valid  (retire_valid),
      .i_retire_count  (retire_count),
      .i_cancel_count  (cancel_count),
      .o_strand_valid  (o_strand_valid),
      .o_strand_count  (o_strand_count),
      .o_disc_evt      (o_disc_evt)
  );

  // Check bit events
  // A double-bit error in a pointer or descriptor is reported as fatal alone, so
  // the monitor counts it once.
  ecc_evt_t ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r <= '0;
      ecc_r.buf_single <= run_rst_n && rd_ecc_single;
      ecc_r.ptr_single <= run_rst_n && (walk_ecc_single || link_rd_single || q_ecc_single
                                        || cmd_ecc_single);
      ecc_r.buf_double <= run_rst_n && rd_ecc_double;
      ecc_r.fatal <= run_rst_n && meta_double;
    end
  end

  assign o_ecc       = ecc_r;
  assign o_init_done = init_done_r;

  // Port configuration fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_port_cfg.sl2vl, i_port_cfg.vl_enable, i_port_cfg.arb_high,
                           i_port_cfg.arb_low, i_port_cfg.high_limit, i_lkp.corrected,
                           freer_idle, open_need, promised, query_cut[0]};

  // Assertions
`ifndef SYNTHESIS
  a_pool_rule :
  assert property (@(posedge i_clk) disable iff (clear)
    init_done_r |-> pool_used <= (COUNT_W + 4)'(POOL_CELLS))
  else
    $error(
        "port %0d: %0d cells held and credit promised, past the pool of %0d",
        i_port,
        pool_used,
        POOL_CELLS
    );

  // Every read trails its packet's first write by MAX_RX_IDLE plus VRD_LAT plus one
  localparam int READ_LEAD = MAX_RX_IDLE + VRD_LAT + 1;

  longint unsigned cycle_r;
  longint unsigned first_write_r[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
    end else begin
      cycle_r <= cycle_r + 64'd1;
    end
    if (accept) begin
      first_write_r[accept_head] <= cycle_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (CHECK_READ_LEAD && i_rst_n && start.valid) begin
      a_read_lead :
      assert (cycle_r + 64'd1 >= first_write_r[start.head] + 64'(READ_LEAD))
      else
        $error(
            "port %0d: head %0d read %0d cycles after its first write, %0d needed",
            i_port,
            start.head,
            cycle_r + 64'd1 - first_write_r[start.head],
            READ_LEAD
        );
    end
  end

  if (RETRY_EN) begin : g_rewind_check
    a_rewind_no_start :
    assert property (@(posedge i_clk) disable iff (clear) i_vrd_rewind |-> !(i_wr_valid && i_wr_start))
    else $error("port %0d: first beat written in the cycle of a rewind", i_port);
  end

  a_remove_waits :
  assert property (@(posedge i_clk) disable iff (clear) remove_now |-> !remove_wait_r)
  else
    $error(
        "port %0d: head %0d removed while head %0d waits for the urgent queue",
        i_port,
        lane_remove_head,
        remove_wait_head_r
    );

  a_dropped_apart :
  assert property (@(posedge i_clk) disable iff (clear) remove_now |-> !arr_valid)
  else $error("port %0d: lane tail removed in the cycle of a lookup result", i_port);

  a_halt_quiet :
  assert property (@(posedge i_clk) disable iff (clear)
    halt_r |-> free == '0 && !cmd_pop && o_q_valid == '0 && !accept)
  else $error("port %0d: halted buffer still moves packets", i_port);
`endif

endmodule
