// Input buffer writer
module iw_ibuf_wr
  import iw_pkg::*;
#(
    localparam int COUNT_W    = CELL_W + 1,
    localparam int BANK_CNT_W = CELL_W - BANK_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    // Port position, for messages
    input logic [PORT_W-1:0] i_port,

    // Admission state
    input logic                                 i_init_done,
    input logic                                 i_halt,
    input logic [      CELL_W-1:0]              i_mgmt_cells,
    input logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] i_promised,
    input logic [     COUNT_W-1:0]              i_mgmt_held,
    input logic [      TIME_W-1:0]              i_time,

    // Receive link writes
    input logic                     i_wr_valid,
    input logic                     i_wr_start,
    input logic                     i_wr_last,
    input logic [      BYTES_W-1:0] i_wr_bytes,
    input logic [  CELL_CODE_W-1:0] i_wr_code,
    input logic [       LANE_W-1:0] i_wr_lane,
    input logic [PKT_CREDITS_W-1:0] i_wr_credits,
    input logic [    RX_IDLE_W-1:0] i_wr_idle,

    // Link restart, which clears blocks received
    input logic i_link_restart,

    // Tail verdicts and lookup results, in step with the last and start beats
    input logic     i_vrd_valid,
    input verdict_e i_vrd,
    input logic     i_lkp_valid,

    // Free cells
    input  logic [NUM_BANKS-1:0]                 i_cand_valid,
    input  logic [NUM_BANKS-1:0][    CELL_W-1:0] i_cand,
    input  logic [NUM_BANKS-1:0][BANK_CNT_W-1:0] i_count_vis,
    input  logic [  COUNT_W-1:0]                 i_free_vis,
    output logic [NUM_BANKS-1:0]                 o_alloc,

    // Admission, and cells set aside for a packet and never written
    output logic               o_adm_valid,
    output logic               o_accept,
    output logic [ CELL_W-1:0] o_accept_head,
    output logic [BEATS_W-1:0] o_adm_cells,
    output logic               o_ret_valid,
    output logic [ LANE_W-1:0] o_ret_lane,
    output logic [BEATS_W-1:0] o_ret_cells,

    // Verdict of a data packet, and whether it leaves blocks received
    output logic                     o_tail_valid,
    output logic                     o_tail_stored,
    output logic                     o_tail_drop,
    output logic [       LANE_W-1:0] o_tail_lane,
    output logic [PKT_CREDITS_W-1:0] o_tail_credits,
    output logic [      BEATS_W-1:0] o_tail_cells,
    output logic                     o_tail_dropped,

    // Packets waiting for their verdicts that a rewind would drop: the tail
    // stages ahead of the verdict, then the packet still arriving
    output logic [VRD_LAT-1:0]                    o_member_valid,
    output logic [VRD_LAT-1:0][       LANE_W-1:0] o_member_lane,
    output logic [VRD_LAT-1:0][PKT_CREDITS_W-1:0] o_member_credits,
    output logic [VRD_LAT-1:0][      BEATS_W-1:0] o_member_cells,
    input  logic                                  i_members_drop,

    // Never-written cells of a packet that an earlier rewind dropped
    output logic o_ret_dropped,

    // Data read, never refused
    input  logic                                  i_rd_en,
    input  logic [   CELL_W-1:0]                  i_rd_cell,
    output logic [NUM_BANKS-1:0][CELL_CODE_W-1:0] o_rdata,

    // Packet past the idle limit, until its verdict
    output logic              o_slow_valid,
    output logic [CELL_W-1:0] o_slow_head,

    // Link writes
    output logic               o_link_we,
    output logic [ CELL_W-1:0] o_link_addr,
    output logic [ CELL_W-1:0] o_link_next,
    output logic               o_link_last,
    output logic [BYTES_W-1:0] o_link_bytes,
    output logic [ LANE_W-1:0] o_link_lane,

    // Packet whose links are still being written, and its cells still to come
    output logic               o_open_valid,
    output logic [ CELL_W-1:0] o_open_head,
    output logic [BEATS_W-1:0] o_open_count,
    output logic [BEATS_W-1:0] o_open_need,

    // Start beat at its lookup result
    output logic                      o_arr_valid,
    output logic                      o_arr_stored,
    output disc_e                     o_arr_reason,
    output logic  [       CELL_W-1:0] o_arr_head,
    output logic  [       LANE_W-1:0] o_arr_lane,
    output logic  [PKT_CREDITS_W-1:0] o_arr_credits,
    output logic  [      BEATS_W-1:0] o_arr_beats,
    output logic  [       TIME_W-1:0] o_arr_time,
    output logic                      o_arr_bad,
    output logic                      o_arr_seq,

    // Start beat at its lookup result: dropped at a rewind, and verdict still
    // to come after this cycle
    output logic o_arr_dropped,
    output logic o_arr_pend,

    // Start beat at its lookup result never queued, though its verdict is to come
    input logic i_unqueued,

    // Verdict of a stored packet this cycle, known bad, and every verdict
    // known bad before
    output logic                 o_vrd_valid,
    output logic                 o_vrd_bad,
    output logic                 o_vrd_seq,
    output logic [   CELL_W-1:0] o_vrd_head,
    output logic [NUM_CELLS-1:0] o_bad,
    output logic [NUM_CELLS-1:0] o_seq,

    // Verdict of a packet never queued
    output logic o_vrd_unqueued,

    // Verdict still to come for a packet the window frees, and for a retired head
    input  logic [CELL_W-1:0] i_window_head,
    output logic              o_window_pend,
    input  logic [CELL_W-1:0] i_dead_head,
    output logic              o_dead_pend,

    // Verdict still to come for the packets at these heads, the same after
    // this cycle's verdict for a packet not dropped, and a packet past its LEN
    // waiting for its verdict
    input  logic [1:0][CELL_W-1:0] i_query_head,
    output logic [1:0]             o_query_pend,
    output logic [1:0]             o_query_early,
    output logic [1:0]             o_query_cut
);

  localparam int BANK_IDX_W = CELL_W - BANK_W;
  localparam int IDLE_W = $clog2(MAX_RX_IDLE + 2);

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
    logic                     valid;
    logic                     stored;
    logic [CELL_W-1:0]        head;
    logic [LANE_W-1:0]        lane;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [BEATS_W-1:0]       cells;
    logic                     counted;
    logic                     dropped;
    logic                     cut;
    logic                     unqueued;
  } tail_t;

  // Verdict still to come: the packet is open or its tail is in the verdict pipe
  function automatic logic pending(input logic [CELL_W-1:0] head, input logic open_valid,
                                   input logic [CELL_W-1:0] open_head,
                                   input tail_t [VRD_LAT-1:0] tails);
    logic hit;
    hit = open_valid && (open_head == head);
    for (int s = 0; s < VRD_LAT; s++) begin
      hit = hit || (tails[s].valid && tails[s].stored && (tails[s].head == head));
    end
    return hit;
  endfunction

  // Verdict still to come after this cycle, and the packet not yet dropped
  function automatic logic undecided(input logic [CELL_W-1:0] head, input logic open_live,
                                     input logic [CELL_W-1:0] open_head,
                                     input tail_t [VRD_LAT-1:0] tails);
    logic hit;
    hit = open_live && (open_head == head);
    for (int s = 0; s < VRD_LAT - 1; s++) begin
      hit = hit || (tails[s].valid && tails[s].stored && !tails[s].dropped
                    && (tails[s].head == head));
    end
    return hit;
  endfunction

  logic clear;

  assign clear = !i_rst_n || i_port_rst;

  // Writer state
  logic                      wr_open_r;
  logic                      wr_store_r;
  logic  [       CELL_W-1:0] wr_head_r;
  logic  [       CELL_W-1:0] wr_prev_r;
  logic  [      BYTES_W-1:0] wr_prev_bytes_r;
  logic  [      BEATS_W-1:0] wr_count_r;
  logic  [      BEATS_W-1:0] wr_max_r;
  logic  [       LANE_W-1:0] wr_lane_r;
  logic  [PKT_CREDITS_W-1:0] wr_credits_r;
  logic                      wr_counted_r;
  logic                      wr_dropped_r;
  logic                      wr_unqueued_r;
  logic                      open_unqueued;
  logic  [      VRD_LAT-1:0] member_valid;
  logic                      open_member;
  logic                      open_member_drop;
  logic                      wr_cut_r;
  logic                      tail_pend_r;
  logic  [       CELL_W-1:0] tail_cell_r;
  logic  [      BYTES_W-1:0] tail_bytes_r;
  logic  [       LANE_W-1:0] tail_lane_r;

  // Admit a packet on its start beat
  // With correct credit upstream the cell check never fails; it guards the buffer
  // against a sender that ignores its limit.
  logic                      beat;
  logic                      start_beat;
  logic                      lane_data;
  logic                      lane_mgmt;
  logic                      credit_ok;
  logic                      cells_ok;
  logic                      accept;
  logic  [      BEATS_W-1:0] cells_needed;
  disc_e                     drop_reason;

  assign beat         = i_wr_valid && !i_port_rst;
  assign start_beat   = beat && i_wr_start;
  assign cells_needed = BEATS_W'((COUNT_W'(i_wr_credits) + COUNT_W'(1)) >> 1);
  assign lane_data    = i_wr_lane < LANE_W'(NUM_DATA_VLS);
  assign lane_mgmt    = i_wr_lane == LANE_W'(MGMT_LANE);
  assign cells_ok     = i_free_vis >= COUNT_W'(cells_needed);

  always_comb begin
    credit_ok = 1'b0;
    if (lane_data) begin
      credit_ok = COUNT_W'(i_wr_credits) <= i_promised[i_wr_lane[2:0]];
    end else if (lane_mgmt) begin
      credit_ok = (i_mgmt_held + COUNT_W'(cells_needed)) <= COUNT_W'(i_mgmt_cells);
    end
    accept = start_beat && i_init_done && !i_halt && credit_ok && cells_ok;
    if (!i_init_done) begin
      drop_reason = DISC_RESET;
    end else if (lane_mgmt && !credit_ok && !i_halt) begin
      drop_reason = DISC_MGMT_FULL;
    end else begin
      drop_reason = DISC_NO_CREDIT;
    end
  end

  // Rank the banks for every bank that may be read, and for no read
  // The ranking uses last cycle's counts, so it can name a bank that has just
  // run out. The write then takes the lowest other bank with a free cell.
  // Each pair of banks is compared once. A bank wins when it beats every
  // other bank left in, and of two equal counts the lower bank beats.
  logic [NUM_BANKS:0][BANK_W-1:0]    best_r;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] beats;

  always_comb begin
    beats = '1;
    for (int a = 0; a < NUM_BANKS; a++) begin
      for (int b = a + 1; b < NUM_BANKS; b++) begin
        beats[a][b] = i_count_vis[a] >= i_count_vis[b];
        beats[b][a] = !beats[a][b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r <= NUM_BANKS; r++) begin
      logic [BANK_W-1:0] pick;
      pick = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic wins;
        wins = b != r;
        for (int c = 0; c < NUM_BANKS; c++) begin
          if ((c != b) && (c != r)) begin
            wins = wins && beats[b][c];
          end
        end
        if (wins) begin
          pick = pick | BANK_W'(b);
        end
      end
      best_r[r] <= pick;
    end
  end

  // Steer the write away from the bank being read
  logic [   BANK_W-1:0] rd_bank;
  logic [   BANK_W-1:0] wr_bank;
  logic [   BANK_W-1:0] preferred;
  logic [NUM_BANKS-1:0] open_banks;
  logic                 store_want;
  logic                 store;
  logic [   CELL_W-1:0] wr_cell;
  logic                 pkt_stored;

  assign pkt_stored = i_wr_start ? accept : wr_store_r;
  assign store_want = beat && (i_wr_start ? accept : (wr_store_r && (wr_count_r < wr_max_r)));
  assign rd_bank    = i_rd_cell[CELL_W-1-:BANK_W];

  always_comb begin
    open_banks = i_cand_valid;
    preferred  = best_r[NUM_BANKS];
    if (i_rd_en) begin
      open_banks[rd_bank] = 1'b0;
      preferred = best_r[rd_bank];
    end
    wr_bank = preferred;
    if (!open_banks[preferred]) begin
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (open_banks[b]) begin
          wr_bank = BANK_W'(b);
        end
      end
    end

    // Store whenever a bank is open, because the pick then falls on an open
    // one. The test leaves out the pick, which settles late.
    store = store_want && (open_banks != '0);
    wr_cell = i_cand[wr_bank];
    o_alloc = '0;
    o_alloc[wr_bank] = store;
  end

  // Write the beat, encoded by the receive link
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;

    assign bank_wr = store && (wr_bank == BANK_W'(b));
    assign bank_rd = i_rd_en && (rd_bank == BANK_W'(b));

    iw_ram_1rw #(
        .DEPTH(BANK_CELLS),
        .WIDTH(CELL_CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr || bank_rd),
        .i_we   (bank_wr),
        .i_addr (bank_wr ? wr_cell[BANK_IDX_W-1:0] : i_rd_cell[BANK_IDX_W-1:0]),
        .i_wdata(i_wr_code),
        .o_rdata(o_rdata[b])
    );
  end

  // Follow the packet being written
  logic               last_beat;
  logic [BEATS_W-1:0] count_before;
  logic [BEATS_W-1:0] count_after;
  logic [BEATS_W-1:0] cells_max;
  logic [ LANE_W-1:0] pkt_lane;

  logic               beat_past_len;

  assign last_beat = beat && i_wr_last && (i_wr_start || wr_open_r);
  assign beat_past_len = beat && !i_wr_start && wr_store_r && (wr_count_r >= wr_max_r);
  assign count_before = i_wr_start ? '0 : wr_count_r;
  assign cells_max = i_wr_start ? cells_needed : wr_max_r;
  assign pkt_lane = i_wr_start ? i_wr_lane : wr_lane_r;
  assign o_ret_lane = pkt_lane;

  // Work out the count and the cells set aside for either store, and let the
  // store pick last
  always_comb begin
    if (store) begin
      count_after = count_before + BEATS_W'(1);
      o_ret_cells = cells_max - count_before - BEATS_W'(1);
      o_ret_valid = last_beat && pkt_stored && ((count_before + BEATS_W'(1)) < cells_max);
    end else begin
      count_after = count_before;
      o_ret_cells = cells_max - count_before;
      o_ret_valid = last_beat && pkt_stored && (count_before < cells_max);
    end
  end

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
    if (clear) begin
      wr_dropped_r <= 1'b0;
    end else if (start_beat || open_member_drop) begin
      wr_dropped_r <= !start_beat;
    end
    if (clear) begin
      wr_unqueued_r <= 1'b0;
    end else if (start_beat || open_unqueued) begin
      wr_unqueued_r <= !start_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_beat) begin
      wr_head_r    <= wr_cell;
      wr_max_r     <= cells_needed;
      wr_lane_r    <= i_wr_lane;
      wr_credits_r <= i_wr_credits;
    end
    if (start_beat || i_link_restart) begin
      wr_counted_r <= !i_link_restart;
    end
    if (beat && (i_wr_start || wr_open_r)) begin
      wr_count_r <= count_after;
      wr_cut_r   <= !i_wr_start && (wr_cut_r || beat_past_len);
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
  // The registered tail flag picks the link fields, because a beat link and a
  // tail link never share a cycle. Admission and the port reset then reach
  // only the write enable, and not the check bits of the link RAM.
  logic open_valid;

  always_comb begin
    o_link_we = tail_pend_r || (store && !i_wr_start);
    if (tail_pend_r) begin
      o_link_addr  = tail_cell_r;
      o_link_next  = '0;
      o_link_last  = 1'b1;
      o_link_bytes = tail_bytes_r;
      o_link_lane  = tail_lane_r;
    end else begin
      o_link_addr  = wr_prev_r;
      o_link_next  = wr_cell;
      o_link_last  = 1'b0;
      o_link_bytes = wr_prev_bytes_r;
      o_link_lane  = wr_lane_r;
    end
  end

  assign open_valid   = (wr_open_r && wr_store_r) || tail_pend_r;
  assign o_open_valid = open_valid;
  assign o_open_head  = wr_head_r;
  assign o_open_count = wr_count_r;
  assign o_open_need  = (wr_open_r && wr_store_r) ? wr_max_r - wr_count_r : '0;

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
    tail_in.lane       = pkt_lane;
    tail_in.credits    = i_wr_start ? i_wr_credits : wr_credits_r;
    tail_in.cells      = count_after;
    tail_in.counted    = (i_wr_start || wr_counted_r) && !i_link_restart;
    tail_in.dropped    = !i_wr_start && (wr_dropped_r || open_member_drop);
    tail_in.cut        = !i_wr_start && (wr_cut_r || beat_past_len);
    tail_in.unqueued   = !i_wr_start && (wr_unqueued_r || open_unqueued);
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
        tail_r[s].counted <= tail_r[s-1].counted && !i_link_restart;
        tail_r[s].dropped <= tail_r[s-1].dropped || (i_members_drop && member_valid[s-1]);
        tail_r[s].unqueued <= tail_r[s-1].unqueued || (i_unqueued && tail_r[s-1].valid
            && tail_r[s-1].stored && (tail_r[s-1].head == arrival_out.head));
      end
    end
  end

  assign arrival_out = arrival_r[LKP_LAT-1];
  assign tail_out = tail_r[VRD_LAT-1];

  // List the packets that a rewind in this cycle would drop
  // A tail stage ahead of the verdict has written all its cells and set the
  // others aside. The packet still arriving holds all the cells of its LEN.
  assign open_member = wr_open_r && wr_store_r && wr_counted_r && !wr_dropped_r
      && (wr_lane_r < LANE_W'(NUM_DATA_VLS));
  assign open_member_drop = i_members_drop && open_member;

  always_comb begin
    for (int s = 0; s < VRD_LAT - 1; s++) begin
      member_valid[s]     = tail_r[s].valid && tail_r[s].stored && tail_r[s].counted
          && !tail_r[s].dropped && (tail_r[s].lane < LANE_W'(NUM_DATA_VLS));
      o_member_lane[s] = tail_r[s].lane;
      o_member_credits[s] = tail_r[s].credits;
      o_member_cells[s] = tail_r[s].cells;
    end
    member_valid[VRD_LAT-1]     = open_member;
    o_member_lane[VRD_LAT-1]    = wr_lane_r;
    o_member_credits[VRD_LAT-1] = wr_credits_r;
    o_member_cells[VRD_LAT-1]   = wr_max_r;
  end

  assign o_member_valid = member_valid;

  // Find the start beat at its lookup result among the packets still to be judged
  // A rewind drops only packets whose first beats came in the VRD_LAT - 1 cycles
  // before it, so the registered drop flags are settled by the lookup result.
  logic arr_open;
  logic arr_dropped;
  logic arr_pend;

  always_comb begin
    arr_open    = wr_open_r && wr_store_r && (wr_head_r == arrival_out.head);
    arr_dropped = arr_open && wr_dropped_r;
    arr_pend    = arr_open;
    for (int t = 0; t < VRD_LAT; t++) begin
      if (tail_r[t].valid && tail_r[t].stored && (tail_r[t].head == arrival_out.head)) begin
        arr_dropped = arr_dropped || tail_r[t].dropped;
        arr_pend    = arr_pend || (t < VRD_LAT - 1);
      end
    end
  end

  assign open_unqueued = i_unqueued && arr_open;
  assign o_arr_dropped = arrival_out.valid && arrival_out.stored && arr_dropped;
  assign o_arr_pend    = arrival_out.valid && arrival_out.stored && arr_pend;
  assign o_vrd_unqueued = tail_out.valid && tail_out.stored && tail_out.unqueued;
  assign o_window_pend = pending(i_window_head, open_valid, wr_head_r, tail_r);
  assign o_dead_pend   = pending(i_dead_head, open_valid, wr_head_r, tail_r);
  assign o_ret_dropped  = !i_wr_start && wr_dropped_r;

  for (genvar q = 0; q < 2; q++) begin : g_query
    always_comb begin
      o_query_pend[q] = pending(i_query_head[q], open_valid, wr_head_r, tail_r);
      o_query_early[q] = undecided(i_query_head[q], open_valid && !wr_dropped_r, wr_head_r, tail_r);
      o_query_cut[q] = 1'b0;
      for (int t = 0; t < VRD_LAT; t++) begin
        if (tail_r[t].valid && tail_r[t].stored && tail_r[t].cut && (tail_r[t].head == i_query_head[q])) begin
          o_query_cut[q] = 1'b1;
        end
      end
    end
  end

  // Record known-bad packets by head, and those dropped for sequence
  logic [NUM_CELLS-1:0] bad_r;
  logic [NUM_CELLS-1:0] seq_r;
  logic                 vrd_bad;
  logic                 vrd_seq;

  // A packet cut at its LEN counts as bad whatever its verdict
  assign vrd_bad = tail_out.valid && tail_out.stored && ((i_vrd != VRD_GOOD) || tail_out.cut);
  assign vrd_seq = vrd_bad && (i_vrd == VRD_SEQ);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      bad_r <= '0;
      seq_r <= '0;
    end else begin
      if (tail_out.valid && tail_out.stored) begin
        bad_r[tail_out.head] <= vrd_bad;
        seq_r[tail_out.head] <= vrd_seq;
      end
      if (accept) begin
        bad_r[wr_cell] <= 1'b0;
        seq_r[wr_cell] <= 1'b0;
      end
    end
  end

  // Count idle cycles inside the packet being written
  // The count starts from the idle cycles that the start beat spent in the
  // receive link, so a long stretch right after it marks the packet at once.
  logic [IDLE_W-1:0] idle_r;
  logic              idle_beat;
  logic              idle_start;
  logic              slow_r;
  logic [CELL_W-1:0] slow_head_r;

  assign idle_beat  = wr_open_r && wr_store_r && !beat;
  assign idle_start = accept && !i_wr_last && (i_wr_idle > RX_IDLE_W'(MAX_RX_IDLE));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      idle_r      <= '0;
      slow_r      <= 1'b0;
      slow_head_r <= '0;
    end else begin
      if (start_beat) begin
        idle_r <= IDLE_W'(i_wr_idle);
      end else if (idle_beat && (idle_r <= IDLE_W'(MAX_RX_IDLE))) begin
        idle_r <= idle_r + IDLE_W'(1);
      end
      if (idle_start) begin
        slow_r      <= 1'b1;
        slow_head_r <= wr_cell;
      end else if (idle_beat && (idle_r == IDLE_W'(MAX_RX_IDLE)) && !slow_r) begin
        slow_r      <= 1'b1;
        slow_head_r <= wr_head_r;
      end else if (tail_out.valid && (tail_out.head == slow_head_r)) begin
        slow_r <= 1'b0;
      end
    end
  end

  assign o_slow_valid = slow_r;
  assign o_slow_head = slow_head_r;

  // Outputs
  assign o_adm_valid = start_beat;
  assign o_accept = accept;
  assign o_accept_head = wr_cell;
  assign o_adm_cells = cells_needed;
  assign o_arr_valid = arrival_out.valid;
  assign o_arr_stored = arrival_out.stored;
  assign o_arr_reason = arrival_out.reason;
  assign o_arr_head = arrival_out.head;
  assign o_arr_lane = arrival_out.lane;
  assign o_arr_credits = arrival_out.credits;
  assign o_arr_beats = arrival_out.beats;
  assign o_arr_time = arrival_out.arrival;
  assign o_arr_bad = bad_r[arrival_out.head] || (vrd_bad && (tail_out.head == arrival_out.head));
  assign o_arr_seq = seq_r[arrival_out.head] || (vrd_seq && (tail_out.head == arrival_out.head));
  assign o_vrd_valid = tail_out.valid && tail_out.stored;
  assign o_vrd_bad = vrd_bad;
  assign o_vrd_seq = vrd_seq;
  assign o_tail_valid = tail_out.valid && (tail_out.lane < LANE_W'(NUM_DATA_VLS));
  assign o_tail_stored = tail_out.stored;
  assign o_tail_drop = tail_out.counted && ((i_vrd == VRD_BAD) || (i_vrd == VRD_SEQ));
  assign o_tail_lane = tail_out.lane;
  assign o_tail_credits = tail_out.credits;
  assign o_tail_cells = tail_out.cells;
  assign o_tail_dropped = tail_out.dropped;
  assign o_vrd_head = tail_out.head;
  assign o_bad = bad_r;
  assign o_seq = seq_r;

  // Assertions
`ifndef SYNTHESIS
  a_lookup_in_step :
  assert property (@(posedge i_clk) disable iff (clear) i_lkp_valid == arrival_out.valid)
  else $error("port %0d: lookup result out of step with start beats", i_port);

  a_verdict_in_step :
  assert property (@(posedge i_clk) disable iff (clear) i_vrd_valid == tail_out.valid)
  else $error("port %0d: verdict out of step with last beats", i_port);

  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (clear) !(store && !i_wr_start && tail_pend_r))
  else $error("port %0d: beat link and tail link in one cycle", i_port);

  a_write_finds_cell :
  assert property (@(posedge i_clk) disable iff (clear) store_want |-> open_banks[wr_bank])
  else $error("port %0d: admitted beat finds no free cell outside the bank being read", i_port);

  a_one_slow :
  assert property (@(posedge i_clk) disable iff (clear)
    idle_start || (idle_beat && (idle_r == IDLE_W'(MAX_RX_IDLE))) |-> !slow_r)
  else $error("port %0d: two slow packets at once", i_port);

  a_beats_in_packet :
  assert property (@(posedge i_clk) disable iff (clear)
    beat && !i_wr_start |-> wr_open_r && !tail_pend_r)
  else $error("port %0d: beat outside a packet", i_port);

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (clear) start_beat |-> !wr_open_r)
  else $error("port %0d: start beat inside a packet", i_port);

  a_lane_valid :
  assert property (@(posedge i_clk) disable iff (clear) start_beat |-> lane_data || lane_mgmt)
  else $error("port %0d: start beat on lane %0d", i_port, i_wr_lane);

  a_one_bank_access :
  assert property (@(posedge i_clk) disable iff (clear) store && i_rd_en |-> wr_bank != rd_bank)
  else $error("port %0d: read and write in one bank", i_port);

  logic new_head_pending;

  assign new_head_pending = pending(wr_cell, open_valid, wr_head_r, tail_r);

  a_head_verdict_once :
  assert property (@(posedge i_clk) disable iff (clear) accept |-> !new_head_pending)
  else $error("port %0d: head %0d reused before its verdict", i_port, wr_cell);
`endif

endmodule
