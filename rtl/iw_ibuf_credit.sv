// Input buffer credit
module iw_ibuf_credit
  import iw_pkg::*;
#(
    parameter  int NUM_FREES  = 4,
    parameter  int BLOCKS_LAG = CRC_LAT + 1,
    parameter  bit RETRY_EN   = 1,
    localparam int COUNT_W    = CELL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Buffer configuration, steady outside reset
    input logic [NUM_DATA_VLS-1:0][CELL_W-1:0] i_reserved,
    input logic [NUM_DATA_VLS-1:0][CELL_W-1:0] i_shared_max,
    input logic [      CELL_W-1:0]             i_mgmt_cells,
    input logic                                i_grant_en,

    // Packet admission: credits used on the start beat and cells set aside
    input logic                     i_adm_valid,
    input logic                     i_adm_store,
    input logic [       LANE_W-1:0] i_adm_lane,
    input logic [PKT_CREDITS_W-1:0] i_adm_credits,
    input logic [      BEATS_W-1:0] i_adm_cells,

    // Link restart, which clears blocks received, and a verdict that puts
    // later packets out of sequence
    input logic i_link_restart,
    input logic i_rewind,

    // Verdict of a data packet, whether it leaves blocks received, the cells
    // it wrote and whether a rewind dropped it before
    input logic                     i_tail_valid,
    input logic                     i_tail_stored,
    input logic                     i_tail_drop,
    input logic [       LANE_W-1:0] i_tail_lane,
    input logic [PKT_CREDITS_W-1:0] i_tail_credits,
    input logic [      BEATS_W-1:0] i_tail_cells,
    input logic                     i_tail_dropped,

    // Packets that a rewind in this cycle drops, with the cells each holds or
    // will still write
    input  logic [VRD_LAT-1:0]                    i_member_valid,
    input  logic [VRD_LAT-1:0][       LANE_W-1:0] i_member_lane,
    input  logic [VRD_LAT-1:0][PKT_CREDITS_W-1:0] i_member_credits,
    input  logic [VRD_LAT-1:0][      BEATS_W-1:0] i_member_cells,
    output logic                                  o_members_drop,

    // Cells set aside for a packet and never written, and whether an earlier
    // rewind dropped it
    input logic               i_ret_valid,
    input logic [ LANE_W-1:0] i_ret_lane,
    input logic [BEATS_W-1:0] i_ret_cells,
    input logic               i_ret_dropped,

    // Cells returned, and whether their packet still waits for its verdict
    input logic [NUM_FREES-1:0]             i_free,
    input logic [NUM_FREES-1:0][LANE_W-1:0] i_free_lane,
    input logic [NUM_FREES-1:0]             i_free_early,

    // Credit limits
    input  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_blocks_rcvd,
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_limit,

    // State for admission and checks
    output logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] o_promised,
    output logic [     COUNT_W-1:0]              o_mgmt_held,
    output logic [     COUNT_W+3:0]              o_pool_used
);

  localparam int USE_W = COUNT_W + 2;
  localparam int SUM_W = COUNT_W + 4;
  localparam int GAP_W = COUNT_W + 2;
  localparam int PHASE_W = 2;
  localparam int VL_IDX_W = $clog2(NUM_DATA_VLS);
  localparam int DELAY = BLOCKS_LAG - 1;
  localparam int KEPT_CELLS = RETRY_EN ? VERDICT_CELLS : 0;

  typedef enum logic [PHASE_W-1:0] {
    PHASE_SAMPLE = 2'd0,
    PHASE_SPLIT  = 2'd1,
    PHASE_SUM    = 2'd2,
    PHASE_GRANT  = 2'd3
  } phase_e;

  typedef struct packed {
    logic                     valid;
    logic [VL_IDX_W-1:0]      vl;
    logic [PKT_CREDITS_W-1:0] credits;
  } use_t;

  // Check the lag
  if (BLOCKS_LAG < 2) begin : g_lag_check
    $error("iw_ibuf_credit needs BLOCKS_LAG of 2 or more, not %0d", BLOCKS_LAG);
  end

  // Per-lane state: cells held by packets, credit promised and not used
  logic [   NUM_LANES-1:0][ COUNT_W-1:0] held_r;
  logic [   NUM_LANES-1:0][ COUNT_W-1:0] held_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] promised_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] promised_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] limit_part_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] limit_part_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] grant;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit_r;

  // Keep the charge with retry until a packet's verdict or its drop
  // Spare cells are the credits beyond a packet's cells and the cells it never
  // wrote, early cells came back before the verdict, debt is what the verdict
  // reserve lent to dropped packets, and short is credit in the limit that the
  // reserve could not back.
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] spare_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] spare_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] early_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] early_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] debt_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] debt_nxt;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] short_r;
  logic [NUM_DATA_VLS-1:0][ COUNT_W-1:0] short_nxt;
  logic [     COUNT_W-1:0]               lent_r;
  logic [     COUNT_W-1:0]               lent_nxt;

  // Credit used by the admitted or refused packet
  // Without retry a refused packet still counts in blocks received, so it uses
  // what credit there is. With retry it is left out of blocks received.
  logic [    VL_IDX_W-1:0]               adm_vl;
  logic                                  adm_data;
  logic [     COUNT_W-1:0]               adm_use;
  use_t                                  use_now;
  use_t [       DELAY-1:0]               use_r;

  assign adm_vl   = i_adm_lane[VL_IDX_W-1:0];
  assign adm_data = i_adm_valid && (i_adm_lane < LANE_W'(NUM_DATA_VLS));

  always_comb begin
    adm_use = COUNT_W'(i_adm_credits);
    if (!i_adm_store && (RETRY_EN || (promised_r[adm_vl] < adm_use))) begin
      adm_use = RETRY_EN ? '0 : promised_r[adm_vl];
    end
    use_now.valid   = adm_data;
    use_now.vl      = adm_vl;
    use_now.credits = PKT_CREDITS_W'(adm_use);
  end

  // Delay the use to meet the blocks received
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_r <= '0;
    end else begin
      use_r[0] <= use_now;
      for (int s = 1; s < DELAY; s++) begin
        use_r[s] <= use_r[s-1];
      end
    end
  end

  // Return cells to the counts one cycle late
  // The free cell search sees a returned cell one cycle after its return, so the
  // counts wait as long and never promise a cell that cannot yet be allocated.
  logic [NUM_FREES-1:0]             free_r;
  logic [NUM_FREES-1:0][LANE_W-1:0] free_lane_r;
  logic [NUM_FREES-1:0]             free_early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '0;
    end else begin
      free_r <= i_free;
    end
    free_lane_r  <= i_free_lane;
    free_early_r <= i_free_early;
  end

  // Count the cells returned per lane, early or not
  // A dropped packet's never-written cells come back as returned cells.
  logic [   NUM_LANES-1:0][COUNT_W-1:0] returned;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] early_in;
  logic                                 ret_data;
  logic                                 ret_open;

  assign ret_data = RETRY_EN && i_ret_valid && (i_ret_lane < LANE_W'(NUM_DATA_VLS));

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      returned[l] = '0;
      for (int f = 0; f < NUM_FREES; f++) begin
        returned[l] = returned[l] + COUNT_W'(free_r[f] && (free_lane_r[f] == LANE_W'(l)));
      end
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      early_in[v] = '0;
      for (int f = 0; f < NUM_FREES; f++) begin
        early_in[v] = early_in[v]
            + COUNT_W'(RETRY_EN && free_r[f] && free_early_r[f] && (free_lane_r[f] == LANE_W'(v)));
      end
    end
  end

  // Count the late frees themselves, which equals the returned cells less the
  // early ones without the subtraction
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] late_frees;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      late_frees[v] = '0;
      for (int f = 0; f < NUM_FREES; f++) begin
        late_frees[v] = late_frees[v] + COUNT_W'(free_r[f] && !(RETRY_EN && free_early_r[f])
                                                 && (free_lane_r[f] == LANE_W'(v)));
      end
    end
  end

  // Split the late returns from the early ones, for either decision of the rewind
  // This block stays apart from the counts above, because the drop flag of a
  // return depends on the early count through the rewind's decision. Every
  // count that the decision reaches is worked out for both decisions, and the
  // decision picks last.
  logic [1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] late;
  logic [1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] ret_aside;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        late[d][v]      = late_frees[v];
        ret_aside[d][v] = '0;
        if (ret_data && (i_ret_lane == LANE_W'(v))) begin
          if (i_ret_dropped || ((d == 1) && ret_open)) begin
            late[d][v] = late[d][v] + COUNT_W'(i_ret_cells);
          end else begin
            ret_aside[d][v] = COUNT_W'(i_ret_cells);
          end
        end
      end
    end
  end

  // Settle the verdict of a packet not dropped before
  // A drop promises the packet's whole credit. The verdict reserve takes over
  // the cells the packet still holds, as far as it has cells free, and any
  // rest is short.
  logic [VL_IDX_W-1:0] tail_vl;
  logic                judged;
  logic                fresh;
  logic                own_drop;
  logic [ COUNT_W-1:0] own_early;
  logic [ COUNT_W-1:0] own_hold;
  logic [ COUNT_W-1:0] own_take;
  logic [ COUNT_W-1:0] own_miss;
  logic [ COUNT_W-1:0] room;
  logic [ COUNT_W-1:0] room_left;

  assign tail_vl   = i_tail_lane[VL_IDX_W-1:0];
  assign judged    = RETRY_EN && i_tail_valid && i_tail_stored;
  assign fresh     = judged && !i_tail_dropped;
  assign own_drop  = fresh && i_tail_drop;
  assign own_early = early_r[tail_vl] + early_in[tail_vl];
  assign room      = COUNT_W'(KEPT_CELLS) - lent_r;

  // Work out the hold and take for every VL, and let the judged VL pick them
  // The pick then follows the compares with the room instead of leading them.
  // The hold's excess over the room gives both the compare and the miss.
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] vl_hold;
  logic [NUM_DATA_VLS-1:0][  GAP_W-1:0] vl_over;
  logic [NUM_DATA_VLS-1:0]              vl_under;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] vl_take;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] vl_miss;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      vl_hold[v]  = COUNT_W'(i_tail_cells) - early_r[v] - early_in[v];
      vl_over[v]  = GAP_W'(vl_hold[v]) - GAP_W'(room);
      vl_under[v] = vl_over[v][GAP_W-1];
      vl_take[v]  = vl_under[v] ? vl_hold[v] : room;
      vl_miss[v]  = vl_under[v] ? '0 : COUNT_W'(vl_over[v]);
    end
    own_hold  = vl_hold[tail_vl];
    own_take  = own_drop ? vl_take[tail_vl] : '0;
    own_miss  = own_drop ? vl_miss[tail_vl] : '0;
    room_left = room - own_take;
  end

  // Drop the packets still waiting at a rewind, all of them or none
  // The judged packet takes the reserve first. The others go whole or wait
  // for their own verdicts.
  // Both cases of the judged packet's take are tested at once, and its drop
  // picks the answer last. A take of all the room left leaves room only for
  // packets without cells.
  logic [     COUNT_W-1:0]              member_need;
  logic                                 fits_kept;
  logic                                 fits_taken;
  logic [NUM_DATA_VLS-1:0]              vl_fits;
  logic                                 members_drop;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] lane_credits;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] lane_cells;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] member_credits;

  always_comb begin
    member_need = '0;
    for (int m = 0; m < VRD_LAT; m++) begin
      if (i_member_valid[m]) begin
        member_need = member_need + COUNT_W'(i_member_cells[m]);
      end
    end
    fits_kept = member_need <= room;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      vl_fits[v] = vl_under[v]
          ? ((USE_W'(member_need) + USE_W'(vl_hold[v])) <= USE_W'(room)) : (member_need == '0);
    end
    fits_taken = vl_fits[tail_vl];
    members_drop = RETRY_EN && i_rewind && !i_link_restart && (i_member_valid != '0)
        && (own_drop ? fits_taken : fits_kept);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      lane_credits[v] = '0;
      lane_cells[v]   = '0;
      for (int m = 0; m < VRD_LAT; m++) begin
        if (i_member_valid[m] && (i_member_lane[m] == LANE_W'(v))) begin
          lane_credits[v] = lane_credits[v] + COUNT_W'(i_member_credits[m]);
          lane_cells[v]   = lane_cells[v] + COUNT_W'(i_member_cells[m]);
        end
      end
      member_credits[v] = members_drop ? lane_credits[v] : '0;
    end
  end

  assign o_members_drop = members_drop;

  // Drop the returned cells of the packet still arriving with the rewind
  // Its cells come back only with its last beat, never with a start beat.
  assign ret_open = i_member_valid[VRD_LAT-1];

  // Update held cells, promised credit and the charge kept until the verdict
  logic [NUM_DATA_VLS-1:0][    CREDIT_W-1:0]              rej_add;
  logic [NUM_DATA_VLS-1:0][     COUNT_W-1:0]              promise_back;
  logic [NUM_DATA_VLS-1:0][     COUNT_W-1:0]              promise_add;
  logic [NUM_DATA_VLS-1:0][     COUNT_W-1:0]              spare_add;
  logic [NUM_DATA_VLS-1:0][     COUNT_W-1:0]              spare_free;
  logic [NUM_DATA_VLS-1:0][     COUNT_W-1:0]              pay_short;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] promise_add_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] spare_add_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] spare_free_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] pay_short_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] promised_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] limit_part_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] spare_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] debt_d;
  logic [             1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] short_d;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      held_nxt[l] = held_r[l] - returned[l];
      if (i_ret_valid && (i_ret_lane == LANE_W'(l))) begin
        held_nxt[l] = held_nxt[l] - COUNT_W'(i_ret_cells);
      end
      if (i_adm_valid && i_adm_store && (i_adm_lane == LANE_W'(l))) begin
        held_nxt[l] = held_nxt[l] + COUNT_W'(i_adm_cells);
      end
    end

    // The judged packet's own verdict
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      rej_add[v]      = '0;
      promise_back[v] = '0;
      early_nxt[v]    = early_r[v] + early_in[v];
      if (judged && (i_tail_lane == LANE_W'(v))) begin
        if (i_tail_drop) begin
          rej_add[v] = CREDIT_W'(i_tail_credits);
        end else if (i_tail_dropped) begin
          promise_back[v] = COUNT_W'(i_tail_credits);
        end
      end
      if (fresh && (i_tail_lane == LANE_W'(v))) begin
        early_nxt[v] = '0;
      end
    end

    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic               own_vl;
        logic [COUNT_W-1:0] credits;
        logic [COUNT_W-1:0] cells;
        logic [COUNT_W-1:0] debt_due;
        logic [  GAP_W-1:0] debt_gap;
        logic [  GAP_W-1:0] grant_gap;
        logic [  GAP_W-1:0] short_gap;
        logic [COUNT_W-1:0] grant_kept;
        logic [COUNT_W-1:0] short_rest;
        own_vl              = i_tail_lane == LANE_W'(v);
        credits             = (d == 1) ? lane_credits[v] : '0;
        cells               = (d == 1) ? lane_cells[v] : '0;
        promise_add_d[d][v] = credits;
        spare_add_d[d][v]   = ret_aside[d][v];
        spare_free_d[d][v]  = credits - cells;
        debt_due            = debt_r[v] + cells;
        short_d[d][v]       = '0;
        if (RETRY_EN && i_adm_valid && i_adm_store && (i_adm_lane == LANE_W'(v))) begin
          spare_add_d[d][v] = spare_add_d[d][v] + COUNT_W'(i_adm_credits >> 1);
        end
        if (fresh && own_vl) begin
          spare_free_d[d][v] = spare_free_d[d][v] + COUNT_W'(i_tail_credits)
              - COUNT_W'(i_tail_cells);
        end
        if (own_drop && own_vl) begin
          promise_add_d[d][v] = promise_add_d[d][v] + COUNT_W'(i_tail_credits) - vl_miss[v];
          debt_due            = debt_due + vl_take[v];
          short_d[d][v]       = vl_miss[v];
        end

        // Returned cells promise short credit first, then pay the debt
        // The debt includes this cycle's, because the cells a packet still
        // arriving never writes come back in the cycle of the rewind that drops
        // it. Each payment is the smaller of two amounts, so what stays is one
        // sum clamped at zero and at its first term. The grant pays what short
        // credit the returned cells leave.
        pay_short_d[d][v] = (late[d][v] < short_r[v]) ? late[d][v] : short_r[v];
        debt_gap = GAP_W'(debt_due) + GAP_W'(short_r[v]) - GAP_W'(late[d][v]);
        grant_gap = GAP_W'(grant[v]) + GAP_W'(late[d][v]) - GAP_W'(short_r[v]);
        short_gap = GAP_W'(short_r[v]) - GAP_W'(late[d][v]) - GAP_W'(grant[v]);
        if (late[d][v] <= short_r[v]) begin
          debt_d[d][v] = debt_due;
        end else begin
          debt_d[d][v] = debt_gap[GAP_W-1] ? '0 : COUNT_W'(debt_gap);
        end
        if (late[d][v] >= short_r[v]) begin
          grant_kept = grant[v];
        end else begin
          grant_kept = grant_gap[GAP_W-1] ? '0 : COUNT_W'(grant_gap);
        end
        short_rest = short_gap[GAP_W-1] ? '0 : COUNT_W'(short_gap);
        short_d[d][v] = short_d[d][v] + short_rest;

        spare_d[d][v] = spare_r[v] + spare_add_d[d][v] - spare_free_d[d][v];
        promised_d[d][v] = promised_r[v] + grant[v] + promise_add_d[d][v] + pay_short_d[d][v]
            - promise_back[v];
        limit_part_d[d][v] = limit_part_r[v] + grant_kept + COUNT_W'(rej_add[v]);
        if (use_now.valid && (use_now.vl == VL_IDX_W'(v))) begin
          promised_d[d][v] = promised_d[d][v] - COUNT_W'(use_now.credits);
        end
        if (use_r[DELAY-1].valid && (use_r[DELAY-1].vl == VL_IDX_W'(v))) begin
          limit_part_d[d][v] = limit_part_d[d][v] - COUNT_W'(use_r[DELAY-1].credits);
        end

        // Forget short credit at a link restart
        // The limit starts again from blocks received of zero, and short credit
        // in it would let a first transmission past the promise, where it is
        // refused.
        if (RETRY_EN && i_link_restart) begin
          limit_part_d[d][v] = limit_part_d[d][v] - short_d[d][v];
          short_d[d][v]      = '0;
        end
      end
    end

    // Take the counts of the rewind's decision
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      promise_add[v]    = promise_add_d[members_drop][v];
      spare_add[v]      = spare_add_d[members_drop][v];
      spare_free[v]     = spare_free_d[members_drop][v];
      pay_short[v]      = pay_short_d[members_drop][v];
      promised_nxt[v]   = promised_d[members_drop][v];
      limit_part_nxt[v] = limit_part_d[members_drop][v];
      spare_nxt[v]      = spare_d[members_drop][v];
      debt_nxt[v]       = debt_d[members_drop][v];
      short_nxt[v]      = short_d[members_drop][v];
    end
  end

  // Count the cells that the verdict reserve lends and gets back
  // The cells paid back are summed over the VLs for either decision of the
  // rewind and without the judged packet's take, and the decision picks last.
  // Cells a that pay a debt d and then a further debt x give min(a, d) and
  // then min(a - min(a, d), x), so the take is paid only from what its own VL
  // has left over. What the reserve still lends for the take is the part of it
  // beyond that rest, worked out for every VL before the judged VL picks it.
  logic [1:0][     COUNT_W-1:0]              paid_sum;
  logic [1:0][NUM_DATA_VLS-1:0][COUNT_W-1:0] vl_unpaid;
  logic [1:0][     COUNT_W-1:0]              lent_d;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      paid_sum[d] = '0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic [COUNT_W-1:0] late_cells;
        logic [COUNT_W-1:0] due;
        logic [COUNT_W-1:0] paid;
        logic [  GAP_W-1:0] left_gap;
        logic [COUNT_W-1:0] left;
        late_cells = late_frees[v];
        if (ret_data && (i_ret_lane == LANE_W'(v)) && (i_ret_dropped || ((d == 1) && ret_open))) begin
          late_cells = late_cells + COUNT_W'(i_ret_cells);
        end
        due = debt_r[v] + ((d == 1) ? lane_cells[v] : '0);
        left_gap = GAP_W'(late_cells) - GAP_W'(short_r[v]) - GAP_W'(due);
        if (late_cells <= short_r[v]) begin
          paid = '0;
        end else if (!left_gap[GAP_W-1]) begin
          paid = due;
        end else begin
          paid = late_cells - short_r[v];
        end
        paid_sum[d] = paid_sum[d] + paid;
        left = left_gap[GAP_W-1] ? '0 : COUNT_W'(left_gap);
        vl_unpaid[d][v] = (vl_take[v] > left) ? vl_take[v] - left : '0;
      end
      lent_d[d] = lent_r + ((d == 1) ? member_need : '0) - paid_sum[d]
          + (own_drop ? vl_unpaid[d][tail_vl] : '0);
    end
    lent_nxt = lent_d[members_drop];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      promised_r   <= '0;
      limit_part_r <= '0;
      spare_r      <= '0;
      early_r      <= '0;
      debt_r       <= '0;
      short_r      <= '0;
      lent_r       <= '0;
    end else begin
      held_r       <= held_nxt;
      promised_r   <= promised_nxt;
      limit_part_r <= limit_part_nxt;
      spare_r      <= RETRY_EN ? spare_nxt : '0;
      early_r      <= RETRY_EN ? early_nxt : '0;
      debt_r       <= RETRY_EN ? debt_nxt : '0;
      short_r      <= RETRY_EN ? short_nxt : '0;
      lent_r       <= RETRY_EN ? lent_nxt : '0;
    end
  end

  // Size the shared pool in two steps
  logic [SUM_W-1:0] reserved_lo_r;
  logic [SUM_W-1:0] reserved_hi_r;
  logic [SUM_W-1:0] reserved_all;
  logic [USE_W-1:0] pool_size;

  always_comb begin
    reserved_all = reserved_lo_r + reserved_hi_r + SUM_W'(KEPT_CELLS);
    pool_size = (reserved_all < SUM_W'(POOL_CELLS)) ? USE_W'(SUM_W'(POOL_CELLS) - reserved_all)
        : '0;
  end

  always_ff @(posedge i_clk) begin
    reserved_lo_r <= SUM_W'(i_mgmt_cells) + SUM_W'(i_reserved[0]) + SUM_W'(i_reserved[1])
        + SUM_W'(i_reserved[2]) + SUM_W'(i_reserved[3]);
    reserved_hi_r <= SUM_W'(i_reserved[4]) + SUM_W'(i_reserved[5]) + SUM_W'(i_reserved[6])
        + SUM_W'(i_reserved[7]);
  end

  // Grant pipeline
  // Grants are made in one phase of four from a sample taken in the first phase.
  // Between sample and grant the use of every VL can only fall, so a grant never
  // promises a cell twice. A VL's use leaves out what the verdict reserve lent
  // it.
  phase_e                                 phase_r;
  logic   [NUM_DATA_VLS-1:0][  USE_W-1:0] use_sample_r;
  logic   [NUM_DATA_VLS-1:0][COUNT_W-1:0] room_reserved_r;
  logic   [NUM_DATA_VLS-1:0][  USE_W-1:0] shared_used_r;
  logic   [NUM_DATA_VLS-1:0][COUNT_W-1:0] room_shared;
  logic   [NUM_DATA_VLS-1:0][COUNT_W-1:0] offer;
  logic   [NUM_DATA_VLS-1:0][COUNT_W-1:0] offer_r;
  logic   [NUM_DATA_VLS-1:0]              offer_any;
  logic   [NUM_DATA_VLS-1:0]              offer_any_r;
  logic   [       SUM_W-1:0]              pool_used;
  logic   [       USE_W-1:0]              pool_free;
  logic   [NUM_DATA_VLS-1:0]              shared_req;
  logic   [NUM_DATA_VLS-1:0]              shared_pick;
  logic   [    VL_IDX_W-1:0]              shared_idx;
  logic                                   granting;
  logic   [NUM_DATA_VLS-1:0][  USE_W-1:0] use_now_vl;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      use_now_vl[v] = USE_W'(held_r[v]) + USE_W'(promised_r[v]) + USE_W'(spare_r[v])
          + USE_W'(early_r[v]) - USE_W'(debt_r[v]);
    end
  end

  // Offer each VL its shared room, as far as the pool has room
  // The offers are settled in the phase before the grant, so the grant only
  // picks among registers.
  always_comb begin
    pool_used = '0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      pool_used = pool_used + SUM_W'(shared_used_r[v]);
    end
    pool_free = (SUM_W'(pool_size) > pool_used) ? USE_W'(SUM_W'(pool_size) - pool_used) : '0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      room_shared[v] = ((room_reserved_r[v] == '0)
                        && (USE_W'(i_shared_max[v]) > shared_used_r[v]))
          ? COUNT_W'(USE_W'(i_shared_max[v]) - shared_used_r[v]) : '0;
      offer[v] = (USE_W'(room_shared[v]) > pool_free) ? COUNT_W'(pool_free) : room_shared[v];
      offer_any[v] = (room_shared[v] != '0) && (pool_free != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_SAMPLE;
    end else begin
      phase_r <= phase_e'(phase_r + PHASE_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (phase_r == PHASE_SAMPLE) begin
        use_sample_r[v] <= use_now_vl[v];
      end
      if (phase_r == PHASE_SPLIT) begin
        room_reserved_r[v] <= (use_sample_r[v] < USE_W'(i_reserved[v]))
            ? COUNT_W'(USE_W'(i_reserved[v]) - use_sample_r[v]) : '0;
        shared_used_r[v] <= (use_sample_r[v] > USE_W'(i_reserved[v]))
            ? use_sample_r[v] - USE_W'(i_reserved[v]) : '0;
      end
      if (phase_r == PHASE_SUM) begin
        offer_r[v]     <= offer[v];
        offer_any_r[v] <= offer_any[v];
      end
    end
  end

  // Grant reserved room to every VL and shared room to one VL in turn
  // A VL with reserved room is offered no shared room, so its grant is one or
  // the other and never their sum.
  assign granting = (phase_r == PHASE_GRANT) && i_grant_en;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      shared_req[v] = granting && offer_any_r[v];
    end
  end

  iw_rr_arb #(
      .N(NUM_DATA_VLS)
  ) u_shared_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (shared_req),
      .i_update   (granting),
      .o_grant    (shared_pick),
      .o_grant_idx(shared_idx)
  );

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      grant[v] = '0;
      if (granting) begin
        grant[v] = shared_pick[v] ? offer_r[v] : room_reserved_r[v];
      end
    end
  end

  // The one-hot pick selects the offer, so the index goes unused
  logic unused_idx;
  assign unused_idx = ^shared_idx;

  // Advertise blocks received plus credit promised and not seen used
  // A drop at the verdict is added in its own cycle, because blocks received
  // already fell in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        limit_r[v] <= i_blocks_rcvd[v] + CREDIT_W'(limit_part_r[v]) + rej_add[v];
      end
    end
  end

  // Cells charged and credit promised, with the management region and the
  // verdict reserve in full
  always_comb begin
    o_pool_used = (COUNT_W + 4)'(i_mgmt_cells) + (COUNT_W + 4)'(KEPT_CELLS)
        - (COUNT_W + 4)'(lent_r);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      o_pool_used = o_pool_used + (COUNT_W + 4)'(held_r[v]) + (COUNT_W + 4)'(promised_r[v])
          + (COUNT_W + 4)'(spare_r[v]) + (COUNT_W + 4)'(early_r[v]);
    end
  end

  assign o_limit     = limit_r;
  assign o_promised  = promised_r;
  assign o_mgmt_held = held_r[MGMT_LANE];

  // Assertions
`ifndef SYNTHESIS
  // A link restart clears blocks received a cycle later, and the limit follows
  // a cycle after that, so the forward check rests for three cycles.
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks_past_r;
  logic                                  past_valid_r;
  logic [             2:0]               restart_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r   <= 1'b0;
      restart_past_r <= '0;
    end else begin
      past_valid_r   <= 1'b1;
      restart_past_r <= {restart_past_r[1:0], i_link_restart};
    end
    blocks_past_r <= i_blocks_rcvd;
  end

  // Follow the credit promised at a rewind that the limit takes in later
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] ahead_r;
  logic [NUM_DATA_VLS-1:0][COUNT_W-1:0] in_flight;
  logic [     COUNT_W-1:0]              debt_sum;
  int                                   early_vls;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        ahead_r[v] <= ahead_r[v] + member_credits[v]
            - ((judged && i_tail_dropped && (tail_vl == VL_IDX_W'(v))) ? COUNT_W'(i_tail_credits) : '0);
      end
    end
  end

  always_comb begin
    debt_sum  = '0;
    early_vls = 0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      debt_sum = debt_sum + debt_r[v];
      early_vls += int'(early_r[v] != '0);
      in_flight[v] = '0;
      for (int s = 0; s < DELAY; s++) begin
        if (use_r[s].valid && (use_r[s].vl == VL_IDX_W'(v))) begin
          in_flight[v] = in_flight[v] + COUNT_W'(use_r[s].credits);
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_vl_checks
    a_use_within_promise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      use_now.valid && (use_now.vl == VL_IDX_W'(v)) |-> COUNT_W'(use_now.credits) <= promised_r[v])
    else $error("VL %0d: credit used beyond the promise", v);

    a_within_vl_maximum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      use_now_vl[v] <= USE_W'(i_reserved[v]) + USE_W'(i_shared_max[v]))
    else
      $error(
          "VL %0d: use %0d (%0d held, %0d promised) past reserved plus shared maximum",
          v,
          use_now_vl[v],
          held_r[v],
          promised_r[v]
      );

    a_limit_backed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      limit_part_r[v] + ahead_r[v] == promised_r[v] + short_r[v] + in_flight[v])
    else
      $error(
          "VL %0d: limit holds %0d credits, %0d promised, %0d short, %0d in flight, %0d promised ahead",
          v,
          limit_part_r[v],
          promised_r[v],
          short_r[v],
          in_flight[v],
          ahead_r[v]
      );

    a_limit_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && !i_link_restart && (restart_past_r == '0)
      && ((i_blocks_rcvd[v] + rej_add[v] - blocks_past_r[v]) < CREDIT_W'(NUM_CELLS))
      |=> ((limit_r[v] - $past(
        limit_r[v]
    )) < CREDIT_W'(2 * NUM_CELLS)))
    else $error("VL %0d: limit moved back from %0d to %0d", v, $past(limit_r[v]), limit_r[v]);

    a_debt_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) debt_r[v] <= held_r[v])
    else
      $error(
          "VL %0d: debt of %0d cells, more than the %0d cells held",
          v,
          $sampled(
              debt_r[v]
          ),
          $sampled(
              held_r[v]
          )
      );

    a_spare_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      USE_W'(spare_r[v]) + USE_W'(spare_add[v]) >= USE_W'(spare_free[v]))
    else $error("VL %0d: %0d spare cells, fewer than a verdict frees", v, spare_r[v]);

    a_promise_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      promise_back[v] <= promised_r[v] + grant[v] + promise_add[v] + pay_short[v])
    else $error("VL %0d: %0d credits taken back, more than promised", v, promise_back[v]);
  end

  // Keep the pool's use and size of the phase before the grant
  logic [SUM_W-1:0] pool_used_r;
  logic [USE_W-1:0] pool_size_r;

  always_ff @(posedge i_clk) begin
    if (phase_r == PHASE_SUM) begin
      pool_used_r <= pool_used;
    end
    pool_size_r <= pool_size;
  end

  a_pool_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_GRANT |-> SUM_W'(pool_used_r) <= SUM_W'(pool_size_r)
                              || !i_grant_en || (shared_pick == '0))
  else $error("shared pool overdrawn");

  for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_offer_checks
    a_offer_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_GRANT && offer_any_r[v] |-> room_reserved_r[v] == '0 && offer_r[v] != '0)
    else $error("VL %0d: shared room offered beside %0d reserved cells", v, room_reserved_r[v]);
  end

  a_held_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[MGMT_LANE] <= COUNT_W'(NUM_CELLS))
  else $error("management cells held %0d", held_r[MGMT_LANE]);

  a_lent_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lent_r <= COUNT_W'(KEPT_CELLS))
  else $error("verdict reserve lent %0d cells of %0d", lent_r, KEPT_CELLS);

  a_lent_debts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lent_r == debt_sum)
  else $error("verdict reserve lent %0d cells, debts %0d", lent_r, debt_sum);

  // Report every drop that finds too little of the verdict reserve free
  // Short credit and the wait of a rewind's packets for their own verdicts
  // keep the pool rule then, but a packet sent within the limit can be refused.
  logic rewind_members;

  assign rewind_members = RETRY_EN && i_rewind && !i_link_restart && (i_member_valid != '0);

  a_drop_backed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_miss == '0)
  else
    $error(
        "VL %0d: drop at the verdict found %0d cells of the verdict reserve free for %0d, %0d credits short",
        $sampled(
            tail_vl
        ),
        $sampled(
            room
        ),
        $sampled(
            own_hold
        ),
        $sampled(
            own_miss
        )
    );

  a_members_backed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind_members |-> members_drop)
  else
    $error(
        "rewind left waiting packets of %0d cells for their own verdicts with %0d cells of the verdict reserve free",
        $sampled(
            member_need
        ),
        $sampled(
            room_left
        )
    );

  a_early_one_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_vls <= 1)
  else $error("early cells on %0d VLs", early_vls);

  a_early_judged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fresh |-> (own_early <= COUNT_W'(i_tail_cells))
              && ((early_r == '0) || (early_r[tail_vl] != '0)))
  else
    $error("VL %0d: %0d early cells at a verdict of %0d cells", tail_vl, own_early, i_tail_cells);
`endif

endmodule
