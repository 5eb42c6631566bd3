// Input buffer
module iw_ibuf
  import iw_pkg::*;
#(
    parameter int PORT = 0,
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    input port_cfg_t              i_port_cfg,
    input logic      [TIME_W-1:0] i_time,

    // Drain state of each output
    input logic [NUM_PORTS-1:0] i_drain,

    // Receive link writes
    input logic                     i_wr_valid,
    input logic                     i_wr_start,
    input logic                     i_wr_last,
    input logic [      BYTES_W-1:0] i_wr_bytes,
    input logic [       BEAT_W-1:0] i_wr_data,
    input logic [       LANE_W-1:0] i_wr_lane,
    input logic [PKT_CREDITS_W-1:0] i_wr_credits,

    // Tail verdicts and blocks received
    input logic                                      i_vrd_valid,
    input verdict_e                                  i_vrd,
    input logic     [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_blocks_rcvd,

    // Lookup results
    input logic i_lkp_valid,
    input lkp_t i_lkp,

    // Credit limits
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_limit,

    // Lane queues to the window
    output logic  [NUM_LANES-1:0] o_q_valid,
    output desc_t [NUM_LANES-1:0] o_q_desc,
    input  logic                  i_q_pop,
    input  logic  [   LANE_W-1:0] i_q_pop_lane,

    // Packets to free
    input logic              i_free_valid,
    input logic [CELL_W-1:0] i_free_head,
    input logic              i_drop_valid,
    input logic [CELL_W-1:0] i_drop_head,

    // Packet start
    input start_t i_start,

    // Crossbar row
    output logic                   o_xb_valid,
    output logic     [ BEAT_W-1:0] o_xb_data,
    output beat_sb_t               o_xb_sb,
    output logic     [ PORT_W-1:0] o_xb_dest,
    input  logic     [NUM_PORTS:0] i_xb_ready,

    // Status and events
    output logic                    o_rd_done,
    output logic                    o_strand_valid,
    output logic     [    CELL_W:0] o_strand_count,
    output logic                    o_busy,
    output logic     [NUM_DISC-1:0] o_disc_evt,
    output ecc_evt_t                o_ecc,
    output logic                    o_init_done
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int BANK_IDX_W = CELL_W - 1;
  localparam int BANK_COUNT_W = BANK_IDX_W + 1;
  localparam int COUNT_W = CELL_W + 1;
  localparam int NUM_FREES = 4;
  localparam int NUM_WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam int DROP_DEPTH = 16;
  localparam int INIT_CYCLES = 4;
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int PENDING_W = COUNT_W + 1;
  localparam int START_DEPTH = 2;
  localparam int SHARED_GROUPS = 8;
  localparam int NUM_GROUPS = NUM_PORTS + SHARED_GROUPS;
  localparam int TAG_W = $clog2(NUM_GROUPS) + 2;

  // Start beat, waiting for the lookup result
  typedef struct packed {
    logic                     valid;
    logic                     stored;
    disc_e                    reason;
    logic [CELL_W-1:0]        head;
    logic [LANE_W-1:0]        lane;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [BEATS_W-1:0]       beats;
    logic [TIME_W-1:0]        arrival;
  } arrival_t;

  // Last beat, waiting for the verdict
  typedef struct packed {
    logic              valid;
    logic              stored;
    logic [CELL_W-1:0] head;
  } tail_t;

  // Run outside reset
  logic clear;
  logic run_rst_n;

  assign clear     = !i_rst_n || i_port_rst;
  assign run_rst_n = !clear;

  // Take the buffer configuration in reset
  logic [NUM_DATA_VLS-1:0][CELL_W-1:0] reserved_r;
  logic [NUM_DATA_VLS-1:0][CELL_W-1:0] shared_max_r;
  logic [      CELL_W-1:0]             mgmt_cells_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      reserved_r   <= i_port_cfg.reserved;
      shared_max_r <= i_port_cfg.shared_max;
      mgmt_cells_r <= i_port_cfg.mgmt_cells;
    end
  end

  // Wait for the pool size after reset
  logic [INIT_W-1:0] init_count_r;
  logic              init_done_r;
  logic              fatal_r;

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
  logic [NUM_FREES-1:0]                   free;
  logic [NUM_FREES-1:0][      CELL_W-1:0] free_cell;
  logic [NUM_FREES-1:0][      LANE_W-1:0] free_lane;
  logic [  COUNT_W-1:0]                   free_vis;

  iw_ibuf_free #(
      .NUM_FREES(NUM_FREES)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_alloc     (alloc),
      .o_cand      (cand),
      .o_cand_valid(cand_valid),
      .o_count_vis (count_vis),
      .i_free      (free),
      .i_free_cell (free_cell)
  );

  assign free_vis = COUNT_W'(count_vis[0]) + COUNT_W'(count_vis[1]);

  // Writer state
  logic                                 wr_open_r;
  logic                                 wr_store_r;
  logic [      CELL_W-1:0]              wr_head_r;
  logic [      CELL_W-1:0]              wr_prev_r;
  logic [     BYTES_W-1:0]              wr_prev_bytes_r;
  logic [     BEATS_W-1:0]              wr_count_r;
  logic [     BEATS_W-1:0]              wr_max_r;
  logic [      LANE_W-1:0]              wr_lane_r;
  logic                                 tail_pend_r;
  logic [      CELL_W-1:0]              tail_cell_r;
  logic [     BYTES_W-1:0]              tail_bytes_r;
  logic [      LANE_W-1:0]              tail_lane_r;

  // Credit
  logic [      LANE_W-1:0]              pkt_lane;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] promised;
  logic [     COUNT_W-1:0]              mgmt_held;
  logic                                 adm_valid;
  logic                                 accept;
  logic [     BEATS_W-1:0]              cells_needed;
  logic                                 ret_valid;
  logic [     BEATS_W-1:0]              ret_cells;

  iw_ibuf_credit #(
      .NUM_FREES(NUM_FREES)
  ) u_credit (
      .i_clk        (i_clk),
      .i_rst_n      (run_rst_n),
      .i_reserved   (reserved_r),
      .i_shared_max (shared_max_r),
      .i_mgmt_cells (mgmt_cells_r),
      .i_grant_en   (init_done_r && !fatal_r),
      .i_adm_valid  (adm_valid),
      .i_adm_store  (accept),
      .i_adm_lane   (i_wr_lane),
      .i_adm_credits(i_wr_credits),
      .i_adm_cells  (cells_needed),
      .i_ret_valid  (ret_valid),
      .i_ret_lane   (pkt_lane),
      .i_ret_cells  (ret_cells),
      .i_free       (free),
      .i_free_lane  (free_lane),
      .i_blocks_rcvd(i_blocks_rcvd),
      .o_limit      (o_limit),
      .o_promised   (promised),
      .o_mgmt_held  (mgmt_held)
  );

  // Admit a packet on its start beat
  // With correct credit upstream the cell check never fails; it guards the buffer
  // against a sender that ignores its limit.
  logic  beat;
  logic  start_beat;
  logic  lane_data;
  logic  lane_mgmt;
  logic  credit_ok;
  logic  cells_ok;
  disc_e drop_reason;

  assign beat         = i_wr_valid && run_rst_n;
  assign start_beat   = beat && i_wr_start;
  assign adm_valid    = start_beat;
  assign cells_needed = BEATS_W'((COUNT_W'(i_wr_credits) + COUNT_W'(1)) >> 1);
  assign lane_data    = i_wr_lane < LANE_W'(NUM_DATA_VLS);
  assign lane_mgmt    = i_wr_lane == LANE_W'(MGMT_LANE);
  assign cells_ok     = free_vis >= COUNT_W'(cells_needed);

  always_comb begin
    credit_ok = 1'b0;
    if (lane_data) begin
      credit_ok = COUNT_W'(i_wr_credits) <= promised[i_wr_lane[2:0]];
    end else if (lane_mgmt) begin
      credit_ok = (mgmt_held + COUNT_W'(cells_needed)) <= COUNT_W'(mgmt_cells_r);
    end
    accept = start_beat && init_done_r && !fatal_r && credit_ok && cells_ok;
    if (!init_done_r) begin
      drop_reason = DISC_RESET;
    end else if (lane_mgmt && !credit_ok) begin
      drop_reason = DISC_MGMT_FULL;
    end else begin
      drop_reason = DISC_NO_CREDIT;
    end
  end

  // Steer the write away from the bank being read
  // When that bank has no free cell the write takes the read's bank and the read
  // waits a cycle, because a write cannot wait.
  logic              rd_req;
  logic [CELL_W-1:0] rd_cell;
  logic              rd_go;
  logic              rd_bank;
  logic              wr_bank;
  logic              store_want;
  logic              store;
  logic [CELL_W-1:0] wr_cell;
  logic              pkt_stored;

  assign pkt_stored = i_wr_start ? accept : wr_store_r;
  assign store_want = beat && (i_wr_start ? accept : (wr_store_r && (wr_count_r < wr_max_r)));
  assign rd_bank    = rd_cell[CELL_W-1];

  always_comb begin
    if (rd_req) begin
      if (cand_valid[!rd_bank]) begin
        wr_bank = !rd_bank;
        rd_go   = 1'b1;
      end else begin
        wr_bank = rd_bank;
        rd_go   = !store_want;
      end
    end else begin
      wr_bank = !(cand_valid[0] && (!cand_valid[1] || (count_vis[0] >= count_vis[1])));
      rd_go   = 1'b0;
    end
    store = store_want && cand_valid[wr_bank];
    wr_cell = cand[wr_bank];
    alloc = '0;
    alloc[wr_bank] = store;
  end

  // Encode and write the beat
  logic [CELL_CODE_W-1:0] wr_code;

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .i_data(i_wr_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(wr_code[w*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  logic [NUM_BANKS-1:0][CELL_CODE_W-1:0] bank_rdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;

    assign bank_wr = store && (wr_bank == 1'(b));
    assign bank_rd = rd_req && rd_go && (rd_bank == 1'(b));

    iw_ram_1rw #(
        .DEPTH(BANK_CELLS),
        .WIDTH(CELL_CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr || bank_rd),
        .i_we   (bank_wr),
        .i_addr (bank_wr ? wr_cell[BANK_IDX_W-1:0] : rd_cell[BANK_IDX_W-1:0]),
        .i_wdata(wr_code),
        .o_rdata(bank_rdata[b])
    );
  end

  // Follow the packet being written
  logic               last_beat;
  logic [BEATS_W-1:0] count_after;

  assign last_beat = beat && i_wr_last && (i_wr_start || wr_open_r);
  assign count_after = (i_wr_start ? '0 : wr_count_r) + BEATS_W'(store);
  assign pkt_lane = i_wr_start ? i_wr_lane : wr_lane_r;
  assign ret_valid   = last_beat && pkt_stored && (count_after < (i_wr_start ? cells_needed
                                                                               : wr_max_r));
  assign ret_cells = (i_wr_start ? cells_needed : wr_max_r) - count_after;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      wr_open_r   <= 1'b0;
      wr_store_r  <= 1'b0;
      tail_pend_r <= 1'b0;
    end else begin
      if (start_beat) begin
        wr_open_r  <= !i_wr_last;
        wr_store_r <= accept && !i_wr_last;
      end else if (last_beat) begin
        wr_open_r  <= 1'b0;
        wr_store_r <= 1'b0;
      end
      tail_pend_r <= last_beat && pkt_stored;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_beat) begin
      wr_head_r <= wr_cell;
      wr_max_r  <= cells_needed;
      wr_lane_r <= i_wr_lane;
    end
    if (beat && (i_wr_start || wr_open_r)) begin
      wr_count_r <= count_after;
    end
    if (store) begin
      wr_prev_r       <= wr_cell;
      wr_prev_bytes_r <= i_wr_bytes;
    end
    if (last_beat && pkt_stored) begin
      tail_cell_r  <= store ? wr_cell : wr_prev_r;
      tail_bytes_r <= store ? i_wr_bytes : wr_prev_bytes_r;
      tail_lane_r  <= pkt_lane;
    end
  end

  // Link each cell to the next, and the tail one cycle after its beat
  logic               link_we;
  logic [ CELL_W-1:0] link_addr;
  logic [ CELL_W-1:0] link_next;
  logic               link_last;
  logic [BYTES_W-1:0] link_bytes;
  logic [ LANE_W-1:0] link_lane;
  logic               open_valid;

  always_comb begin
    link_we    = 1'b0;
    link_addr  = tail_cell_r;
    link_next  = '0;
    link_last  = 1'b1;
    link_bytes = tail_bytes_r;
    link_lane  = tail_lane_r;
    if (store && !i_wr_start) begin
      link_we    = 1'b1;
      link_addr  = wr_prev_r;
      link_next  = wr_cell;
      link_last  = 1'b0;
      link_bytes = wr_prev_bytes_r;
      link_lane  = wr_lane_r;
    end else if (tail_pend_r) begin
      link_we = 1'b1;
    end
  end

  assign open_valid = (wr_open_r && wr_store_r) || tail_pend_r;

  // Pair start beats with lookup results, and last beats with verdicts
  arrival_t [LKP_LAT-1:0] arrival_r;
  arrival_t               arrival_in;
  arrival_t               arrival_out;
  tail_t    [VRD_LAT-1:0] tail_r;
  tail_t                  tail_in;
  tail_t                  tail_out;

  always_comb begin
    arrival_in.valid   = start_beat;
    arrival_in.stored  = accept;
    arrival_in.reason  = drop_reason;
    arrival_in.head    = wr_cell;
    arrival_in.lane    = i_wr_lane;
    arrival_in.credits = i_wr_credits;
    arrival_in.beats   = cells_needed;
    arrival_in.arrival = i_time;
    tail_in.valid      = last_beat;
    tail_in.stored     = pkt_stored;
    tail_in.head       = i_wr_start ? wr_cell : wr_head_r;
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      arrival_r <= '0;
      tail_r    <= '0;
    end else begin
      arrival_r[0] <= arrival_in;
      for (int s = 1; s < LKP_LAT; s++) begin
        arrival_r[s] <= arrival_r[s-1];
      end
      tail_r[0] <= tail_in;
      for (int s = 1; s < VRD_LAT; s++) begin
        tail_r[s] <= tail_r[s-1];
      end
    end
  end

  assign arrival_out = arrival_r[LKP_LAT-1];
  assign tail_out    = tail_r[VRD_LAT-1];

  // Verdict still to come: the packet is open or its tail is in the verdict pipe
  function automatic logic pending(input logic [CELL_W-1:0] head);
    logic hit;
    hit = open_valid && (wr_head_r == head);
    for (int s = 0; s < VRD_LAT; s++) begin
      hit = hit || (tail_r[s].valid && tail_r[s].stored && (tail_r[s].head == head));
    end
    return hit;
  endfunction

  // Record known-bad packets by head
  logic [NUM_CELLS-1:0] bad_r;
  logic                 vrd_bad;

  assign vrd_bad = tail_out.valid && tail_out.stored && (i_vrd != VRD_GOOD);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      bad_r <= '0;
    end else begin
      if (tail_out.valid && tail_out.stored) begin
        bad_r[tail_out.head] <= vrd_bad;
      end
      if (accept) begin
        bad_r[wr_cell] <= 1'b0;
      end
    end
  end

  // Act on the lookup result
  logic  lkp_drop_count;
  logic  lkp_discard;
  logic  lkp_queue;
  desc_t push_desc;

  assign lkp_drop_count = arrival_out.valid && !arrival_out.stored && (i_lkp.disc == DISC_NONE);
  assign lkp_discard    = arrival_out.valid && arrival_out.stored && (i_lkp.disc != DISC_NONE);
  assign lkp_queue      = arrival_out.valid && arrival_out.stored && (i_lkp.disc == DISC_NONE);

  always_comb begin
    push_desc = '0;
    push_desc.cand = i_lkp.cand;
    push_desc.adaptive = i_lkp.adaptive;
    push_desc.block = i_lkp.block;
    push_desc.lane = arrival_out.lane;
    push_desc.head = arrival_out.head;
    push_desc.beats = arrival_out.beats;
    push_desc.credits = arrival_out.credits;
    push_desc.arrival = arrival_out.arrival;
    push_desc.bad = bad_r[arrival_out.head] || (vrd_bad && (tail_out.head == arrival_out.head));
  end

  // Group packets by their candidate outputs, to retire them when all drain
  logic                  q_pop;
  logic [     TAG_W-1:0] push_tag;
  logic [     TAG_W-1:0] pop_tag;
  logic [NUM_GROUPS-1:0] epoch;
  logic                  dead_valid;
  logic [    CELL_W-1:0] dead_head;
  logic [     TAG_W-1:0] dead_tag;
  logic                  dead_take;
  logic                  retire_valid;
  logic [   COUNT_W-1:0] retire_count;

  assign q_pop = i_q_pop && run_rst_n;

  iw_ibuf_strand #(
      .NUM_PORTS    (NUM_PORTS),
      .SHARED_GROUPS(SHARED_GROUPS)
  ) u_strand (
      .i_clk         (i_clk),
      .i_rst_n       (run_rst_n),
      .i_push        (lkp_queue),
      .i_push_cand   (i_lkp.cand),
      .o_push_tag    (push_tag),
      .i_pop         (q_pop),
      .i_pop_tag     (pop_tag),
      .i_dead        (dead_take),
      .i_dead_tag    (dead_tag),
      .o_epoch       (epoch),
      .i_drain       (i_drain),
      .o_retire_valid(retire_valid),
      .o_retire_count(retire_count)
  );

  // Lane queues
  logic q_ecc_single;
  logic q_ecc_double;

  iw_ibuf_laneq #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_laneq (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_push      (lkp_queue),
      .i_push_desc (push_desc),
      .i_push_tag  (push_tag),
      .i_epoch     (epoch),
      .i_vrd_bad   (vrd_bad),
      .i_vrd_head  (tail_out.head),
      .i_bad       (bad_r),
      .o_q_valid   (o_q_valid),
      .o_q_desc    (o_q_desc),
      .i_q_pop     (q_pop),
      .i_q_pop_lane(i_q_pop_lane),
      .o_pop_tag   (pop_tag),
      .o_dead_valid(dead_valid),
      .o_dead_head (dead_head),
      .o_dead_tag  (dead_tag),
      .i_dead_take (dead_take),
      .o_ecc_single(q_ecc_single),
      .o_ecc_double(q_ecc_double)
  );

  // Queue window frees and lookup discards first, allocator drops through a skid
  // Drops come only in bursts of the allocator's committed packets, so the skid
  // drains in any cycle with fewer than two other frees.
  logic                                        window_free;
  logic                                        drop_in;
  logic                                        drop_valid;
  logic [              CELL_W-1:0]             drop_head;
  logic                                        drop_take;
  logic                                        drop_empty;
  logic                                        drop_full;
  logic [$clog2(DROP_DEPTH+1)-1:0]             drop_count;
  logic [                     1:0]             cmd_push;
  logic [                     1:0][CELL_W-1:0] cmd_head;

  assign window_free = i_free_valid && run_rst_n;
  assign drop_in     = i_drop_valid && run_rst_n;
  assign drop_valid  = !drop_empty;

  iw_fifo #(
      .DEPTH(DROP_DEPTH),
      .WIDTH(CELL_W)
  ) u_drops (
      .i_clk  (i_clk),
      .i_rst_n(run_rst_n),
      .i_push (drop_in),
      .i_wdata(i_drop_head),
      .i_pop  (drop_take),
      .o_rdata(drop_head),
      .o_empty(drop_empty),
      .o_full (drop_full),
      .o_count(drop_count)
  );

  always_comb begin
    cmd_push    = '0;
    cmd_head[0] = i_free_head;
    cmd_head[1] = arrival_out.head;
    drop_take   = 1'b0;
    cmd_push[0] = window_free;
    cmd_push[1] = lkp_discard;
    if (!window_free) begin
      cmd_push[0] = drop_valid;
      cmd_head[0] = drop_head;
      drop_take   = drop_valid;
    end else if (!lkp_discard) begin
      cmd_push[1] = drop_valid;
      cmd_head[1] = drop_head;
      drop_take   = drop_valid;
    end

    // Retired heads take a command slot left over
    dead_take = 1'b0;
    if (!cmd_push[0]) begin
      cmd_push[0] = dead_valid;
      cmd_head[0] = dead_head;
      dead_take   = dead_valid;
    end else if (!cmd_push[1]) begin
      cmd_push[1] = dead_valid;
      cmd_head[1] = dead_head;
      dead_take   = dead_valid;
    end
  end

  logic              cmd_valid;
  logic [CELL_W-1:0] cmd_head_out;
  logic              cmd_pop;
  logic              cmd_ecc_single;
  logic              cmd_ecc_double;

  iw_ibuf_cmdq u_cmdq (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_push      (cmd_push),
      .i_push_head (cmd_head),
      .o_valid     (cmd_valid),
      .o_head      (cmd_head_out),
      .i_pop       (cmd_pop),
      .o_ecc_single(cmd_ecc_single),
      .o_ecc_double(cmd_ecc_double)
  );

  // Walkers
  start_t               start;
  logic                 walk_idle;
  logic                 item_valid;
  logic   [ CELL_W-1:0] item_cell;
  logic                 item_first;
  logic                 item_last;
  logic   [BYTES_W-1:0] item_bytes;
  logic   [ LANE_W-1:0] item_lane;
  logic   [ CELL_W-1:0] item_head;
  logic   [   VL_W-1:0] item_vl;
  logic   [ PORT_W-1:0] item_dest;
  logic                 item_pop;
  logic   [ CELL_W-1:0] freer_head;
  logic                 freer_idle;
  logic                 walk_ecc_single;
  logic                 walk_ecc_double;

  always_comb begin
    start       = i_start;
    start.valid = i_start.valid && run_rst_n && init_done_r;
  end

  // Hold started packets until the walker is free, in start order
  // A start goes straight to an idle walker, so the queue adds no cycle.
  start_t walk_start;
  start_t start_head;
  logic start_held;
  logic start_empty;
  logic start_full;
  logic start_take;
  logic [$clog2(START_DEPTH+1)-1:0] start_count;

  assign start_take = !start_empty && walk_idle;
  assign start_held = start.valid && !(start_empty && walk_idle);

  always_comb begin
    walk_start       = start_empty ? start : start_head;
    walk_start.valid = (start.valid || !start_empty) && walk_idle;
  end

  iw_fifo #(
      .DEPTH(START_DEPTH),
      .WIDTH($bits(start_t))
  ) u_starts (
      .i_clk  (i_clk),
      .i_rst_n(run_rst_n),
      .i_push (start_held),
      .i_wdata(start),
      .i_pop  (start_take),
      .o_rdata(start_head),
      .o_empty(start_empty),
      .o_full (start_full),
      .o_count(start_count)
  );

  iw_ibuf_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (run_rst_n),
      .i_link_we   (link_we),
      .i_link_addr (link_addr),
      .i_link_next (link_next),
      .i_link_last (link_last),
      .i_link_bytes(link_bytes),
      .i_link_lane (link_lane),
      .i_open_valid(open_valid),
      .i_open_head (wr_head_r),
      .i_open_count(wr_count_r),
      .i_start     (walk_start),
      .o_idle      (walk_idle),
      .o_item_valid(item_valid),
      .o_item_cell (item_cell),
      .o_item_first(item_first),
      .o_item_last (item_last),
      .o_item_bytes(item_bytes),
      .o_item_lane (item_lane),
      .o_item_head (item_head),
      .o_item_vl   (item_vl),
      .o_item_dest (item_dest),
      .i_item_pop  (item_pop),
      .i_cmd_valid (cmd_valid),
      .i_cmd_head  (cmd_head_out),
      .o_cmd_pop   (cmd_pop),
      .o_free_head (freer_head),
      .i_free_pend (pending(freer_head)),
      .o_free      (free[3:2]),
      .o_free_cell (free_cell[3:2]),
      .o_free_lane (free_lane[3:2]),
      .o_free_idle (freer_idle),
      .o_ecc_single(walk_ecc_single),
      .o_ecc_double(walk_ecc_double)
  );

  // Data read and crossbar row
  logic rd_ecc_single;
  logic rd_ecc_double;

  iw_ibuf_rd #(
      .PORT     (PORT),
      .NUM_PORTS(NUM_PORTS)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_port_rst),
      .i_item_valid (item_valid),
      .i_item_cell  (item_cell),
      .i_item_first (item_first),
      .i_item_last  (item_last),
      .i_item_bytes (item_bytes),
      .i_item_lane  (item_lane),
      .i_item_head  (item_head),
      .i_item_vl    (item_vl),
      .i_item_dest  (item_dest),
      .o_item_pop   (item_pop),
      .i_pend       (pending(item_head)),
      .i_head_bad   (bad_r[item_head]),
      .o_rd_req     (rd_req),
      .o_rd_cell    (rd_cell),
      .i_rd_go      (rd_go),
      .i_rdata      (bank_rdata),
      .o_free       (free[1:0]),
      .o_free_cell  (free_cell[1:0]),
      .o_free_lane  (free_lane[1:0]),
      .i_start_valid(start.valid),
      .o_xb_valid   (o_xb_valid),
      .o_xb_data    (o_xb_data),
      .o_xb_sb      (o_xb_sb),
      .o_xb_dest    (o_xb_dest),
      .i_xb_ready   (i_xb_ready),
      .o_rd_done    (o_rd_done),
      .o_busy       (o_busy),
      .o_ecc_single (rd_ecc_single),
      .o_ecc_double (rd_ecc_double)
  );

  // Stop taking packets after an uncorrectable pointer or descriptor
  logic meta_double;

  assign meta_double = q_ecc_double || cmd_ecc_double || walk_ecc_double;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      fatal_r <= 1'b0;
    end else if (meta_double) begin
      fatal_r <= 1'b1;
    end
  end

  // Count packets held, to discard them on a port reset
  // Each packet is counted once: at its lookup if dropped on arrival, or when a
  // port reset finds it queued.
  logic [  COUNT_W-1:0] live_r;
  logic [  COUNT_W-1:0] live_nxt;
  logic [PENDING_W-1:0] reset_pend_r;
  logic [PENDING_W-1:0] reset_add;
  logic                 port_rst_r;
  logic                 reset_entry;

  always_comb begin
    live_nxt = live_r + COUNT_W'(accept) - COUNT_W'(lkp_discard) - COUNT_W'(window_free)
        - COUNT_W'(drop_in) - COUNT_W'(start.valid) - (retire_valid ? retire_count : '0);
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  assign reset_entry = i_rst_n && i_port_rst && !port_rst_r;
  assign reset_add   = (reset_entry ? PENDING_W'(live_r) : '0)
      + PENDING_W'(lkp_drop_count && (arrival_out.reason == DISC_RESET));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rst_r   <= 1'b0;
      reset_pend_r <= '0;
    end else begin
      port_rst_r   <= i_port_rst;
      reset_pend_r <= reset_pend_r - PENDING_W'(reset_pend_r != '0) + reset_add;
    end
  end

  // Events
  logic     [NUM_DISC-1:0] disc_r;
  ecc_evt_t                ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_r <= '0;
      ecc_r  <= '0;
    end else begin
      disc_r <= '0;
      disc_r[DISC_NO_CREDIT] <= lkp_drop_count && (arrival_out.reason == DISC_NO_CREDIT);
      disc_r[DISC_MGMT_FULL] <= lkp_drop_count && (arrival_out.reason == DISC_MGMT_FULL);
      disc_r[DISC_RESET] <= reset_pend_r != '0;
      ecc_r <= '0;
      ecc_r.buf_single       <= run_rst_n
          && (rd_ecc_single || walk_ecc_single || q_ecc_single || cmd_ecc_single);
      ecc_r.buf_double <= run_rst_n && (rd_ecc_double || meta_double);
      ecc_r.fatal <= run_rst_n && meta_double;
    end
  end

  // Report a retired group with its count
  // The report survives a port reset that starts in the next cycle, because the
  // packets it counts no longer count as held.
  logic            strand_valid_r;
  logic [CELL_W:0] strand_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strand_valid_r <= 1'b0;
      strand_count_r <= '0;
    end else begin
      strand_valid_r <= retire_valid && run_rst_n;
      strand_count_r <= retire_valid ? retire_count : '0;
    end
  end

  assign o_strand_valid = strand_valid_r;
  assign o_strand_count = strand_count_r;
  assign o_disc_evt     = disc_r;
  assign o_ecc          = ecc_r;
  assign o_init_done    = init_done_r;

  // Port configuration fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_port_cfg.sl2vl, i_port_cfg.vl_enable, i_port_cfg.arb_high,
                           i_port_cfg.arb_low, i_port_cfg.high_limit, i_lkp.corrected,
                           drop_count, start_count, drop_full, freer_idle, walk_idle,
                           i_lkp_valid, i_vrd_valid};

  // Assertions
`ifndef SYNTHESIS
  a_lookup_in_step :
  assert property (@(posedge i_clk) disable iff (clear) i_lkp_valid == arrival_out.valid)
  else $error("port %0d: lookup result out of step with start beats", PORT);

  a_verdict_in_step :
  assert property (@(posedge i_clk) disable iff (clear) i_vrd_valid == tail_out.valid)
  else $error("port %0d: verdict out of step with last beats", PORT);

  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (clear) !(store && !i_wr_start && tail_pend_r))
  else $error("port %0d: beat link and tail link in one cycle", PORT);

  a_write_finds_cell :
  assert property (@(posedge i_clk) disable iff (clear) store_want |-> cand_valid[wr_bank])
  else $error("port %0d: admitted beat finds no free cell", PORT);

  a_beats_in_packet :
  assert property (@(posedge i_clk) disable iff (clear)
    beat && !i_wr_start |-> wr_open_r && !tail_pend_r)
  else $error("port %0d: beat outside a packet", PORT);

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (clear) start_beat |-> !wr_open_r)
  else $error("port %0d: start beat inside a packet", PORT);

  a_beats_in_len :
  assert property (@(posedge i_clk) disable iff (clear)
    beat && !i_wr_start && wr_store_r |-> wr_count_r < wr_max_r)
  else $error("port %0d: more beats than LEN allows", PORT);

  a_lane_valid :
  assert property (@(posedge i_clk) disable iff (clear) start_beat |-> lane_data || lane_mgmt)
  else $error("port %0d: start beat on lane %0d", PORT, i_wr_lane);

  a_one_bank_access :
  assert property (@(posedge i_clk) disable iff (clear)
    store && rd_req && rd_go |-> wr_bank != rd_bank)
  else $error("port %0d: read and write in one bank", PORT);

  logic new_head_pending;

  assign new_head_pending = pending(wr_cell);

  a_head_verdict_once :
  assert property (@(posedge i_clk) disable iff (clear) accept |-> !new_head_pending)
  else $error("port %0d: head %0d reused before its verdict", PORT, wr_cell);

  // Cells seen free cover the cells still to write, every promise and the
  // management region. The buffer configuration must leave a pool of 0 or more.
  logic [COUNT_W+3:0] promised_all;
  logic [COUNT_W+3:0] needed_all;
  logic [COUNT_W+3:0] config_all;

  always_comb begin
    promised_all = '0;
    config_all   = (COUNT_W + 4)'(mgmt_cells_r);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      promised_all = promised_all + (COUNT_W + 4)'(promised[v]);
      config_all   = config_all + (COUNT_W + 4)'(reserved_r[v]);
    end
    needed_all = promised_all + (COUNT_W + 4)'(mgmt_cells_r) - (COUNT_W + 4)'(mgmt_held)
        + ((wr_open_r && wr_store_r) ? (COUNT_W + 4)'(wr_max_r - wr_count_r) : '0);
  end

  a_promise_backed :
  assert property (@(posedge i_clk) disable iff (clear)
    init_done_r && (config_all <= (COUNT_W + 4)'(NUM_CELLS)) && (mgmt_held <= COUNT_W'(mgmt_cells_r))
    |-> (COUNT_W + 4)'(free_vis) >= needed_all)
  else $error("port %0d: %0d cells free, %0d promised or set aside", PORT, free_vis, needed_all);

  // Every head freed, dropped or started names a packet held once
  logic [NUM_CELLS-1:0] live_head_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      live_head_r <= '0;
    end else begin
      if (accept) begin
        live_head_r[wr_cell] <= 1'b1;
      end
      if (lkp_discard) begin
        live_head_r[arrival_out.head] <= 1'b0;
      end
      if (window_free) begin
        live_head_r[i_free_head] <= 1'b0;
      end
      if (dead_take) begin
        live_head_r[dead_head] <= 1'b0;
      end
      if (drop_in) begin
        live_head_r[i_drop_head] <= 1'b0;
      end
      if (start.valid) begin
        live_head_r[start.head] <= 1'b0;
      end
    end
  end

  a_free_live :
  assert property (@(posedge i_clk) disable iff (clear) window_free |-> live_head_r[i_free_head])
  else $error("port %0d: window frees head %0d, which holds no packet", PORT, i_free_head);

  a_drop_live :
  assert property (@(posedge i_clk) disable iff (clear) drop_in |-> live_head_r[i_drop_head])
  else $error("port %0d: allocator drops head %0d, which holds no packet", PORT, i_drop_head);

  a_start_live :
  assert property (@(posedge i_clk) disable iff (clear) start.valid |-> live_head_r[start.head])
  else $error("port %0d: start of head %0d, which holds no packet", PORT, start.head);

  a_start_room :
  assert property (@(posedge i_clk) disable iff (clear) start_held |-> !start_full)
  else $error("port %0d: more starts waiting than the walker queue holds", PORT);

  a_drop_skid_room :
  assert property (@(posedge i_clk) disable iff (clear) drop_in |-> !drop_full || drop_take)
  else $error("port %0d: allocator drops overflow the skid", PORT);

  // Retired packets hold their heads until freed but no longer count as held
  logic [COUNT_W-1:0] retired_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      retired_r <= '0;
    end else begin
      retired_r <= retired_r + (retire_valid ? retire_count : '0) - COUNT_W'(dead_take);
    end
  end

  a_live_count :
  assert property (@(posedge i_clk) disable iff (clear) live_r + retired_r == COUNT_W'($countones(
      live_head_r
  )))
  else
    $error(
        "port %0d: live count %0d and %0d retired do not match the held heads",
        PORT,
        live_r,
        retired_r
    );

  a_dead_live :
  assert property (@(posedge i_clk) disable iff (clear) dead_take |-> live_head_r[dead_head])
  else $error("port %0d: retired head %0d holds no packet", PORT, dead_head);
`endif

endmodule
