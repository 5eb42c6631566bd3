// Input buffer lane queues
module iw_ibuf_laneq
  import iw_pkg::*;
#(
    parameter  int FRONT_DEPTH = 3,
    parameter  int NUM_GROUPS  = 40,
    localparam int GROUP_W     = $clog2(NUM_GROUPS),
    localparam int TAG_W       = GROUP_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Halted: no refill, and nothing offered or retired
    input logic i_halt,

    // Descriptor of a packet to queue, in arrival order
    input logic              i_push,
    input desc_t             i_push_desc,
    input logic  [TAG_W-1:0] i_push_tag,

    // Group epochs: a head whose tag names an older epoch is retired
    input logic [NUM_GROUPS-1:0] i_epoch,

    // Verdict known bad this cycle, and every verdict known bad before, with those for sequence
    input logic                 i_vrd_bad,
    input logic                 i_vrd_seq,
    input logic [   CELL_W-1:0] i_vrd_head,
    input logic [NUM_CELLS-1:0] i_bad,
    input logic [NUM_CELLS-1:0] i_seq,

    // Lane queue heads to the window
    output logic  [NUM_LANES-1:0] o_q_valid,
    output desc_t [NUM_LANES-1:0] o_q_desc,
    input  logic  [NUM_LANES-1:0] i_q_pop,
    output logic [NUM_GROUPS-1:0] o_pop_group,

    // Retired heads, removed here and never shown to the window
    output logic              o_dead_valid,
    output logic [CELL_W-1:0] o_dead_head,
    output logic [ TAG_W-1:0] o_dead_tag,
    input  logic              i_dead_take,

    // Descriptor removed in the cycle after its bad verdict, with its group tag
    output logic              o_remove_valid,
    output logic [CELL_W-1:0] o_remove_head,
    output logic              o_remove_seq,
    output logic [ TAG_W-1:0] o_remove_tag,
    output logic              o_remove_retired,

    // Check bit events
    output logic o_ecc_single,
    output logic o_ecc_double
);

  localparam int COUNT_W = CELL_W + 1;
  localparam int FRONT_W = $clog2(FRONT_DEPTH + 1);
  localparam int FRONT_SLOTS = 2 ** FRONT_W;
  localparam int LANE_IDX_W = $clog2(NUM_LANES);

  typedef struct packed {
    logic               valid;
    logic               epoch;
    logic [GROUP_W-1:0] group;
  } tag_t;

  // Descriptor fields kept in RAM; the lane is the list and the head the address
  typedef struct packed {
    cand_t [NUM_CAND-1:0]     cand;
    logic                     adaptive;
    logic [LID_W-1:0]         block;
    logic [BEATS_W-1:0]       beats;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [TIME_W-1:0]        arrival;
    tag_t                     tag;
  } stored_t;

  localparam int STORED_W = $bits(stored_t);
  localparam int STORED_CODE_W = STORED_W + secded_par_w(STORED_W);
  localparam int LINK_CODE_W = CELL_W + secded_par_w(CELL_W);

  // Lists in RAM
  logic    [             NUM_LANES-1:0][    COUNT_W-1:0] count_r;
  logic    [             NUM_LANES-1:0][    COUNT_W-1:0] count_nxt;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] first_r;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] first_nxt;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] first_now;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] last_r;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] last_nxt;

  // Front FIFOs in flops, read at a pointer
  desc_t   [             NUM_LANES-1:0][FRONT_SLOTS-1:0] front_r;
  desc_t   [             NUM_LANES-1:0][FRONT_SLOTS-1:0] front_nxt;
  tag_t    [             NUM_LANES-1:0][FRONT_SLOTS-1:0] front_tag_r;
  tag_t    [             NUM_LANES-1:0][FRONT_SLOTS-1:0] front_tag_nxt;
  logic    [             NUM_LANES-1:0][    FRONT_W-1:0] front_count_r;
  logic    [             NUM_LANES-1:0][    FRONT_W-1:0] front_count_nxt;
  logic    [             NUM_LANES-1:0][    FRONT_W-1:0] front_rd_r;
  logic    [             NUM_LANES-1:0][    FRONT_W-1:0] front_rd_nxt;
  desc_t   [             NUM_LANES-1:0]                  head_desc;

  // Copies of each head's tag, cell and bad flag, for the paths into the pop
  tag_t    [             NUM_LANES-1:0]                  head_tag_r;
  tag_t    [             NUM_LANES-1:0]                  head_tag_nxt;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] head_cell_r;
  logic    [             NUM_LANES-1:0][     CELL_W-1:0] head_cell_nxt;
  logic    [             NUM_LANES-1:0]                  head_bad_r;
  logic    [             NUM_LANES-1:0]                  head_bad_nxt;
  logic    [             NUM_LANES-1:0][ NUM_GROUPS-1:0] head_group_r;
  logic    [             NUM_LANES-1:0][ NUM_GROUPS-1:0] head_group_nxt;

  // Refill in flight, landing in the next cycle
  logic                                                  fill_valid_r;
  logic    [            LANE_IDX_W-1:0]                  fill_lane_r;
  logic    [                CELL_W-1:0]                  fill_head_r;
  logic                                                  fill_more_r;

  // Write to the lists, registered ahead of the RAMs
  logic                                                  desc_wr_r;
  logic    [                CELL_W-1:0]                  desc_addr_r;
  logic                                                  link_wr_r;
  logic    [                CELL_W-1:0]                  link_addr_r;
  logic    [           LINK_CODE_W-1:0]                  link_code_r;
  logic                                                  hold_r;
  logic    [            LANE_IDX_W-1:0]                  hold_lane_r;

  // RAM ports
  logic                                                  desc_wr_en;
  logic    [         STORED_CODE_W-1:0]                  desc_wr_code;
  logic    [         STORED_CODE_W-1:0]                  desc_rd_code;
  logic                                                  link_wr_en;
  logic    [                CELL_W-1:0]                  link_wr_addr;
  logic    [           LINK_CODE_W-1:0]                  link_wr_code;
  logic    [           LINK_CODE_W-1:0]                  link_rd_code;
  logic                                                  rd_en;
  logic    [                CELL_W-1:0]                  rd_addr;

  // Decode the refill
  stored_t                                               fill_stored;
  logic                                                  fill_single;
  logic                                                  fill_double;
  logic    [                CELL_W-1:0]                  fill_next;
  logic                                                  next_single;
  logic                                                  next_double;
  desc_t                                                 fill_desc;
  logic    [              STORED_W-1:0]                  fill_stored_bits;
  logic    [STORED_CODE_W-STORED_W-1:0]                  fill_syndrome;
  logic    [    LINK_CODE_W-CELL_W-1:0]                  next_syndrome;
  logic                                                  unused_syndromes;

  // Syndromes are not logged here
  assign unused_syndromes = ^{fill_syndrome, next_syndrome};

  iw_secded_dec #(
      .DATA_W(STORED_W)
  ) u_desc_dec (
      .i_code    (desc_rd_code),
      .o_data    (fill_stored_bits),
      .o_single  (fill_single),
      .o_double  (fill_double),
      .o_syndrome(fill_syndrome)
  );

  iw_secded_dec #(
      .DATA_W(CELL_W)
  ) u_link_dec (
      .i_code    (link_rd_code),
      .o_data    (fill_next),
      .o_single  (next_single),
      .o_double  (next_double),
      .o_syndrome(next_syndrome)
  );

  assign fill_stored = stored_t'(fill_stored_bits);

  always_comb begin
    fill_desc          = '0;
    fill_desc.cand     = fill_stored.cand;
    fill_desc.adaptive = fill_stored.adaptive;
    fill_desc.block    = fill_stored.block;
    fill_desc.lane     = LANE_W'(fill_lane_r);
    fill_desc.head     = fill_head_r;
    fill_desc.beats    = fill_stored.beats;
    fill_desc.credits  = fill_stored.credits;
    fill_desc.arrival  = fill_stored.arrival;
    fill_desc.bad      = i_bad[fill_head_r] || (i_vrd_bad && (i_vrd_head == fill_head_r));
    fill_desc.seq      = i_seq[fill_head_r] || (i_vrd_seq && (i_vrd_head == fill_head_r));
  end

  assign o_ecc_single = fill_valid_r && (fill_single || (fill_more_r && next_single));
  assign o_ecc_double = fill_valid_r && (fill_double || (fill_more_r && next_double));

  // Take the first packet of each list, or the one the refill has just named
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      first_now[l] = first_r[l];
      if (fill_valid_r && fill_more_r && (fill_lane_r == LANE_IDX_W'(l))) begin
        first_now[l] = fill_next;
      end
    end
  end

  // Read each FIFO's head at its pointer
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      head_desc[l] = front_r[l][front_rd_r[l]];
    end
  end

  // Find the descriptor that a bad verdict names
  // Every later packet is pushed at least two cycles after the verdict of an
  // earlier one, so a judged packet still queued is the latest push, and it is
  // removed from the tail of its lane in the cycle after the verdict: from the
  // list, from a refill in flight, which then never lands, or from the front
  // FIFO. Only the latest push is tracked, with the list's last entry before it.
  logic                  last_valid_r;
  logic [    CELL_W-1:0] last_head_r;
  logic [LANE_IDX_W-1:0] last_lane_r;
  tag_t                  last_tag_r;
  logic [    CELL_W-1:0] last_before_r;
  logic                  remove_r;
  logic                  remove_seq_r;
  logic                  remove;
  logic                  remove_list;
  logic                  remove_flight;
  logic                  remove_front;
  logic [   COUNT_W-1:0] remove_count;
  logic [   FRONT_W-1:0] remove_front_count;

  always_comb begin
    remove_count       = '0;
    remove_front_count = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (last_lane_r == LANE_IDX_W'(l)) begin
        remove_count       = count_r[l];
        remove_front_count = front_count_r[l];
      end
    end
    remove        = remove_r && last_valid_r && !i_halt;
    remove_list   = remove && (remove_count != '0);
    remove_flight = remove && !remove_list && fill_valid_r && (fill_lane_r == last_lane_r);
    remove_front  = remove && !remove_list && !remove_flight;
  end

  // Pick a lane to refill
  // A lane with a removal due in this cycle is not refilled, so a refill never
  // reads the removed descriptor. The mask comes from registers alone, because
  // the list's count behind the removal would lengthen the refill pick.
  logic [ NUM_LANES-1:0] fill_req;
  logic [ NUM_LANES-1:0] fill_grant;
  logic [LANE_IDX_W-1:0] fill_idx;
  logic                  fill;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [FRONT_W:0] taken;
      taken = (FRONT_W + 1)'(front_count_r[l])
          + (FRONT_W + 1)'(fill_valid_r && (fill_lane_r == LANE_IDX_W'(l)));
      fill_req[l] = (count_r[l] != '0) && (taken < (FRONT_W + 1)'(FRONT_DEPTH)) && !i_halt
          && !(hold_r && (hold_lane_r == LANE_IDX_W'(l)))
          && !(remove_r && last_valid_r && (last_lane_r == LANE_IDX_W'(l)));
    end
  end

  iw_rr_arb #(
      .N(NUM_LANES)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req),
      .i_update   (1'b1),
      .o_grant    (fill_grant),
      .o_grant_idx(fill_idx)
  );

  // Read the granted lane's fields by the one-hot grant
  logic [ CELL_W-1:0] fill_first;
  logic [COUNT_W-1:0] fill_count;

  always_comb begin
    fill_first = '0;
    fill_count = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      fill_first = fill_first | (first_now[l] & {CELL_W{fill_grant[l]}});
      fill_count = fill_count | (count_r[l] & {COUNT_W{fill_grant[l]}});
    end
  end

  assign fill    = fill_grant != '0;
  assign rd_en   = fill;
  assign rd_addr = fill_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      fill_lane_r <= fill_idx;
      fill_head_r <= rd_addr;
      fill_more_r <= fill_count > COUNT_W'(1);
    end
  end

  // Find retired heads and remove one a cycle
  // The retire check reads the epochs through each head's one-hot group, and
  // the first retired lane is kept one-hot. With no head retired, lane 0 is
  // still selected, so the dead outputs show lane 0's head as before.
  logic [ NUM_LANES-1:0] head_dead;
  logic [ NUM_LANES-1:0] dead_first;
  logic [ NUM_LANES-1:0] lane_pop;
  logic                  dead_pop;
  logic [2**GROUP_W-1:0] epoch_all;

  assign epoch_all = (2 ** GROUP_W)'(i_epoch);

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      head_dead[l] = (front_count_r[l] != '0) && head_tag_r[l].valid
          && (head_tag_r[l].epoch != ((head_group_r[l] & i_epoch) != '0)) && !head_bad_r[l]
          && !i_halt;
    end
    dead_first = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (head_dead[l]) begin
        dead_first    = '0;
        dead_first[l] = 1'b1;
      end
    end
    dead_first[0] = dead_first[0] || (head_dead == '0);
  end

  always_comb begin
    dead_pop = (head_dead != '0) && i_dead_take;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_pop[l] = i_q_pop[l] || (dead_pop && dead_first[l]);
    end
  end

  always_comb begin
    o_dead_head = '0;
    o_dead_tag  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      o_dead_head = o_dead_head | (head_cell_r[l] & {CELL_W{dead_first[l]}});
      o_dead_tag  = o_dead_tag | (head_tag_r[l] & {TAG_W{dead_first[l]}});
    end
  end

  assign o_dead_valid = head_dead != '0;

  // Name the group of the head that the window takes
  always_comb begin
    o_pop_group = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      o_pop_group = o_pop_group | (head_group_r[l] & {NUM_GROUPS{i_q_pop[l]}});
    end
  end

  // Follow the latest push until it leaves its lane or is removed
  logic last_popped;

  always_comb begin
    last_popped = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if ((last_lane_r == LANE_IDX_W'(l)) && lane_pop[l] && (head_cell_r[l] == last_head_r)) begin
        last_popped = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      remove_r     <= 1'b0;
    end else begin
      last_valid_r <= i_push || (last_valid_r && !remove && !last_popped);
      remove_r <= i_vrd_bad && !i_halt && ((i_push && (i_push_desc.head == i_vrd_head))
          || (last_valid_r && (last_head_r == i_vrd_head)));
    end
  end

  always_ff @(posedge i_clk) begin
    remove_seq_r <= i_vrd_seq;
  end

  assign o_remove_valid   = remove;
  assign o_remove_head    = last_head_r;
  assign o_remove_seq     = remove_seq_r;
  assign o_remove_tag     = last_tag_r;
  assign o_remove_retired = last_tag_r.valid && (last_tag_r.epoch != epoch_all[last_tag_r.group]);

  // Queue a pushed packet: straight into its front FIFO while the RAM list is empty
  // Whether the FIFO has room depends on its pop, which comes late, so each lane works out
  // both cases and its own pop picks one.
  logic    [LANE_IDX_W-1:0] push_lane;
  logic    [ NUM_LANES-1:0] push_write;
  logic    [ NUM_LANES-1:0] front_if_stay;
  logic    [ NUM_LANES-1:0] front_if_pop;
  logic    [ NUM_LANES-1:0] list_if_stay;
  logic    [ NUM_LANES-1:0] list_if_pop;
  logic    [ NUM_LANES-1:0] push_list_at;
  logic                     push_list;
  logic                     push_list_empty;
  logic                     push_list_short;
  stored_t                  push_stored;
  stored_t                  desc_stored_r;

  logic    [   COUNT_W-1:0] push_count;
  logic    [    CELL_W-1:0] push_last;

  assign push_lane = i_push_desc.lane[LANE_IDX_W-1:0];

  always_comb begin
    push_count = '0;
    push_last  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (push_lane == LANE_IDX_W'(l)) begin
        push_count = count_r[l];
        push_last  = last_r[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      push_write[l] = i_push && (push_lane == LANE_IDX_W'(l)) && (count_r[l] == '0)
          && !(fill_valid_r && (fill_lane_r == LANE_IDX_W'(l)));
      front_if_stay[l] = push_write[l] && (front_count_r[l] < FRONT_W'(FRONT_DEPTH));
      front_if_pop[l] = push_write[l]
          && ((front_count_r[l] - FRONT_W'(1)) < FRONT_W'(FRONT_DEPTH));
      list_if_stay[l] = i_push && (push_lane == LANE_IDX_W'(l)) && !front_if_stay[l];
      list_if_pop[l] = i_push && (push_lane == LANE_IDX_W'(l)) && !front_if_pop[l];
      push_list_at[l] = lane_pop[l] ? list_if_pop[l] : list_if_stay[l];
    end
  end

  assign push_list = push_list_at != '0;
  assign push_list_empty = (push_count - COUNT_W'(fill && (fill_idx == push_lane))) == '0;
  assign push_list_short = (push_count - COUNT_W'(fill && (fill_idx == push_lane))) <= COUNT_W'(1);

  always_comb begin
    push_stored.cand     = i_push_desc.cand;
    push_stored.adaptive = i_push_desc.adaptive;
    push_stored.block    = i_push_desc.block;
    push_stored.beats    = i_push_desc.beats;
    push_stored.credits  = i_push_desc.credits;
    push_stored.arrival  = i_push_desc.arrival;
    push_stored.tag      = tag_t'(i_push_tag);
  end

  // Register the list writes
  // The link is encoded ahead of its register, so that the list macros' write
  // pins see only a register. A list that held at most one packet before the
  // push has its first descriptor or link in that write, so its refill waits a
  // cycle, because a read of the word being written returns the old word. The
  // address and data registers load at every push and are read only under
  // their write flags, which keeps the late pop off their enables.
  logic [LINK_CODE_W-1:0] push_link_code;

  iw_secded_enc #(
      .DATA_W(CELL_W)
  ) u_link_enc (
      .i_data(i_push_desc.head),
      .o_code(push_link_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r <= 1'b0;
      link_wr_r <= 1'b0;
      hold_r    <= 1'b0;
    end else begin
      desc_wr_r <= push_list;
      link_wr_r <= push_list && !push_list_empty;
      hold_r    <= push_list && push_list_short;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      last_head_r   <= i_push_desc.head;
      last_lane_r   <= push_lane;
      last_tag_r    <= tag_t'(i_push_tag);
      last_before_r <= push_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      desc_addr_r   <= i_push_desc.head;
      desc_stored_r <= push_stored;
      link_addr_r   <= push_last;
      link_code_r   <= push_link_code;
      hold_lane_r   <= push_lane;
    end
  end

  // Encode the descriptor in two parts
  // The group tag arrives late, so the other fields' check bits are registered
  // and the tag's share is added next cycle. The code is linear, so they sum.
  localparam int STORED_PAR_W = STORED_CODE_W - STORED_W;

  stored_t                     push_untagged;
  stored_t                     tag_only;
  logic    [STORED_CODE_W-1:0] push_untagged_code;
  logic    [STORED_CODE_W-1:0] tag_only_code;
  logic    [ STORED_PAR_W-1:0] untagged_check_r;

  always_comb begin
    push_untagged     = push_stored;
    push_untagged.tag = '0;
    tag_only          = '0;
    tag_only.tag      = desc_stored_r.tag;
  end

  iw_secded_enc #(
      .DATA_W(STORED_W)
  ) u_desc_enc (
      .i_data(push_untagged),
      .o_code(push_untagged_code)
  );

  iw_secded_enc #(
      .DATA_W(STORED_W)
  ) u_tag_enc (
      .i_data(tag_only),
      .o_code(tag_only_code)
  );

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      untagged_check_r <= push_untagged_code[STORED_CODE_W-1:STORED_W];
    end
  end

  // Only the check bits of the two parts are used
  logic unused_part_data;
  assign unused_part_data = ^{push_untagged_code[STORED_W-1:0], tag_only_code[STORED_W-1:0]};

  assign desc_wr_en = desc_wr_r;
  assign desc_wr_code = {untagged_check_r ^ tag_only_code[STORED_CODE_W-1:STORED_W], desc_stored_r};
  assign link_wr_en = link_wr_r;
  assign link_wr_addr = link_addr_r;
  assign link_wr_code = link_code_r;

  // Update the lists
  // The push is added last, under the lane's own pop.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [COUNT_W-1:0] count_kept;
      logic [ CELL_W-1:0] last_kept;
      count_kept = count_r[l];
      last_kept  = last_r[l];
      if (fill && (fill_idx == LANE_IDX_W'(l))) begin
        count_kept = count_kept - COUNT_W'(1);
      end
      if (remove_list && (last_lane_r == LANE_IDX_W'(l))) begin
        count_kept = count_kept - COUNT_W'(1);
        if (count_r[l] > COUNT_W'(1)) begin
          last_kept = last_before_r;
        end
      end
      count_nxt[l] = count_kept;
      first_nxt[l] = first_now[l];
      last_nxt[l]  = last_kept;
      if (push_list_at[l]) begin
        count_nxt[l] = count_kept + COUNT_W'(1);
        last_nxt[l]  = i_push_desc.head;
        if (push_list_empty) begin
          first_nxt[l] = i_push_desc.head;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= first_nxt;
    last_r  <= last_nxt;
  end

  // Update the front FIFOs: mark bad, drop a removed tail, write the refill or
  // the pushed packet, then pop
  // A FIFO has one entry more than it may hold, and a write goes to the entry
  // after the last one held whether or not the head leaves, so a pop moves only
  // the read pointer and the count. A pushed packet is written there even when
  // the FIFO is full and keeps no head, but then it is not counted.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [FRONT_W-1:0] kept;
      logic [FRONT_W-1:0] tail;
      logic               land;
      for (int e = 0; e < FRONT_SLOTS; e++) begin
        front_nxt[l][e] = front_r[l][e];
        if (i_vrd_bad && (front_r[l][e].head == i_vrd_head)) begin
          front_nxt[l][e].bad = 1'b1;
          front_nxt[l][e].seq = i_vrd_seq;
        end
      end
      front_tag_nxt[l] = front_tag_r[l];
      kept = front_count_r[l] - FRONT_W'(remove_front && (last_lane_r == LANE_IDX_W'(l)));
      tail = front_rd_r[l] + kept;
      land = fill_valid_r && (fill_lane_r == LANE_IDX_W'(l)) && !remove_flight;
      if (land) begin
        front_nxt[l][tail] = fill_desc;
        front_tag_nxt[l][tail] = fill_stored.tag;
      end else if (push_write[l]) begin
        front_nxt[l][tail] = i_push_desc;
        front_tag_nxt[l][tail] = tag_t'(i_push_tag);
      end
      if (lane_pop[l]) begin
        front_count_nxt[l] = kept - FRONT_W'(1) + FRONT_W'(land || front_if_pop[l]);
        front_rd_nxt[l] = front_rd_r[l] + FRONT_W'(1);
      end else begin
        front_count_nxt[l] = kept + FRONT_W'(land || front_if_stay[l]);
        front_rd_nxt[l] = front_rd_r[l];
      end
    end
  end

  // Copy the entry that will be the head, after the pointer's move
  // The group is decoded for both entries ahead of the pop's pick.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [FRONT_W-1:0] next_head;
      logic               valid_if_stay;
      logic               valid_if_pop;
      logic [GROUP_W-1:0] group_if_stay;
      logic [GROUP_W-1:0] group_if_pop;
      next_head = lane_pop[l] ? front_rd_r[l] + FRONT_W'(1) : front_rd_r[l];
      head_tag_nxt[l]  = front_tag_nxt[l][next_head];
      head_cell_nxt[l] = front_nxt[l][next_head].head;
      head_bad_nxt[l]  = front_nxt[l][next_head].bad;
      valid_if_stay = front_tag_nxt[l][front_rd_r[l]].valid;
      group_if_stay = front_tag_nxt[l][front_rd_r[l]].group;
      valid_if_pop  = front_tag_nxt[l][front_rd_r[l]+FRONT_W'(1)].valid;
      group_if_pop  = front_tag_nxt[l][front_rd_r[l]+FRONT_W'(1)].group;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        head_group_nxt[l][g] = lane_pop[l] ? valid_if_pop && (group_if_pop == GROUP_W'(g))
            : valid_if_stay && (group_if_stay == GROUP_W'(g));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_tag_r   <= head_tag_nxt;
    head_cell_r  <= head_cell_nxt;
    head_bad_r   <= head_bad_nxt;
    head_group_r <= head_group_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_count_r <= '0;
      front_rd_r    <= '0;
    end else begin
      front_count_r <= front_count_nxt;
      front_rd_r    <= front_rd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    front_r     <= front_nxt;
    front_tag_r <= front_tag_nxt;
  end

  // Show a head's descriptor while its FIFO holds one, even a retired head
  // The window reads it only with the valid flag, so the retire check, which
  // reads the group epochs, stays off the descriptor's wide output. A head
  // marked bad is never valid, because the lane queue removes it.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_q_valid[l] = (front_count_r[l] != '0) && !head_dead[l] && !head_bad_r[l] && !i_halt;
      o_q_desc[l]  = '0;
      if (front_count_r[l] != '0) begin
        o_q_desc[l]      = head_desc[l];
        o_q_desc[l].lane = LANE_W'(l);
      end
    end
  end

  // Descriptor and list RAMs, indexed by head cell
  iw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(STORED_CODE_W)
  ) u_desc_ram (
      .i_clk    (i_clk),
      .i_wr_en  (desc_wr_en),
      .i_wr_addr(desc_addr_r),
      .i_wr_data(desc_wr_code),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(desc_rd_code)
  );

  iw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_list_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_code),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(link_rd_code)
  );

  // Assertions
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_q_pop) && ((i_q_pop & ~o_q_valid) == '0))
  else $error("pop %b of a lane with no descriptor", i_q_pop);

  logic [NUM_LANES-1:0] head_retired;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      head_retired[l] = head_tag_r[l].valid
          && (head_tag_r[l].epoch != epoch_all[head_tag_r[l].group]);
    end
  end

  a_pop_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_q_pop & head_retired) == '0)
  else $error("pop %b of a head whose group has retired", i_q_pop);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_head_checks
    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (front_count_r[l] != '0) |-> (head_tag_r[l] == front_tag_r[l][front_rd_r[l]])
        && (head_cell_r[l] == front_r[l][front_rd_r[l]].head)
        && (head_bad_r[l] == front_r[l][front_rd_r[l]].bad))
    else $error("lane %0d: head copies differ from the entry at the read pointer", l);

    a_head_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (front_count_r[l] != '0) |-> head_group_r[l]
        == (NUM_GROUPS'(head_tag_r[l].valid) << head_tag_r[l].group))
    else $error("lane %0d: head group %b differs from its tag", l, head_group_r[l]);
  end

  a_dead_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dead_pop |-> (i_q_pop & dead_first) == '0)
  else $error("retired head of lanes %b also taken by the window", dead_first);

  a_push_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> i_push_desc.lane < LANE_W'(NUM_LANES))
  else $error("push to lane %0d", i_push_desc.lane);

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_q_pop, i_push}))
  else $error("pop or push unknown");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_checks
    if (FRONT_DEPTH < 2 ** FRONT_W - 1) begin : g_front_range
      a_front_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        front_count_r[l] <= FRONT_W'(FRONT_DEPTH))
      else $error("lane %0d: front FIFO holds %0d", l, front_count_r[l]);
    end

    a_list_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[l] <= COUNT_W'(NUM_CELLS))
    else $error("lane %0d: list holds %0d", l, count_r[l]);
  end

  a_fill_after_desc_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_en && desc_wr_en |-> rd_addr != desc_addr_r)
  else $error("refill reads descriptor %0d in the cycle it is written", rd_addr);

  a_fill_after_link_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_en && link_wr_en |-> rd_addr != link_wr_addr)
  else $error("refill reads list link %0d in the cycle it is written", rd_addr);

  // Heads held in a lane queue, a refill in flight included
  logic [NUM_CELLS-1:0] queued_r;
  logic [NUM_CELLS-1:0] removed_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_pop[l]) begin
          queued_r[head_cell_r[l]] <= 1'b0;
        end
      end
      if (remove) begin
        queued_r[last_head_r] <= 1'b0;
      end
      if (i_push) begin
        queued_r[i_push_desc.head] <= 1'b1;
      end
    end
  end

  always_comb begin
    removed_now = '0;
    removed_now[last_head_r] = remove;
  end

  a_bad_removed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_halt)
    (queued_r & i_bad & ~removed_now) == '0)
  else $error("bad descriptor left in a lane queue after the cycle of its removal");

  a_remove_list_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remove_list |-> last_r[last_lane_r] == last_head_r)
  else
    $error(
        "lane %0d: head %0d removed from its list, which ends at %0d",
        last_lane_r,
        last_head_r,
        last_r[last_lane_r]
    );

  a_remove_flight_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remove_flight |-> fill_head_r == last_head_r)
  else
    $error(
        "lane %0d: head %0d removed while head %0d is read", last_lane_r, last_head_r, fill_head_r
    );

  logic [FRONT_W-1:0] remove_front_at;

  assign remove_front_at = front_rd_r[last_lane_r] + remove_front_count - FRONT_W'(1);

  a_remove_front_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remove_front |-> (remove_front_count != '0)
      && (front_r[last_lane_r][remove_front_at].head == last_head_r)
      && front_r[last_lane_r][remove_front_at].bad)
  else
    $error(
        "lane %0d: head %0d removed, which is not the front FIFO's last entry",
        last_lane_r,
        last_head_r
    );

  a_remove_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remove |-> !i_push)
  else $error("lane %0d: head %0d removed in the cycle of a push", last_lane_r, last_head_r);

  a_verdict_names_latest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_halt)
    i_vrd_bad && queued_r[i_vrd_head] |-> last_valid_r && (last_head_r == i_vrd_head) && !i_push)
  else $error("bad verdict for head %0d, which is queued but not the latest push", i_vrd_head);

  a_refill_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> queued_r[rd_addr])
  else $error("refill reads head %0d, which is not queued", rd_addr);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_shown_checks
    a_bad_hidden :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_q_valid[l] |-> !i_bad[o_q_desc[l].head] && !o_q_desc[l].bad)
    else $error("lane %0d: head %0d shown after its bad verdict", l, o_q_desc[l].head);
  end

  a_fill_lands_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid_r |-> (front_count_r[fill_lane_r] - FRONT_W'(lane_pop[fill_lane_r])) < FRONT_W'(FRONT_DEPTH))
  else $error("refill of lane %0d lands in a full front FIFO", fill_lane_r);
`endif

endmodule
