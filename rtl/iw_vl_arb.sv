// Output VL arbiter
module iw_vl_arb
  import iw_pkg::*;
  import iw_alloc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Output down or in reset: start over
    input logic i_clear,

    // Arbitration tables
    input arb_entry_t [ARB_ENTRIES-1:0] i_high,
    input arb_entry_t [ARB_ENTRIES-1:0] i_low,
    input logic       [            7:0] i_high_limit,

    // Classes waiting at this output whatever the booking, classes requested in this round,
    // and credits of the round just ahead's match per VL
    input logic [ NUM_CLASSES-1:0]                    i_has,
    input logic [ NUM_CLASSES-1:0]                    i_req_cls,
    input logic [NUM_DATA_VLS-1:0][PKT_CREDITS_W+1:0] i_infl,

    // Commit of a packet to this output
    input logic                         i_upd_valid,
    input logic     [      CLASS_W-1:0] i_upd_cls,
    input arb_tag_t                     i_upd_tag,
    input logic     [PKT_CREDITS_W-1:0] i_upd_credits,

    // Class the next round's grant follows, and the tag each data class gets
    output logic     [ NUM_CLASSES-1:0] o_class,
    output arb_tag_t [NUM_DATA_VLS-1:0] o_tag,

    // State for the commit checks, with this cycle's update in: pass numbers, VLs that may
    // commit within the pass, VLs whose commit may start the next pass, and whether a
    // low-table packet may go
    output logic [      PASS_W-1:0] o_pass_high,
    output logic [      PASS_W-1:0] o_pass_low,
    output logic [NUM_DATA_VLS-1:0] o_fresh_high,
    output logic [NUM_DATA_VLS-1:0] o_fresh_low,
    output logic [NUM_DATA_VLS-1:0] o_renew_high,
    output logic [NUM_DATA_VLS-1:0] o_renew_low,
    output logic                    o_low_ok,

    // Classes whose grant the commit would take in this cycle, and in the next one once the
    // round just ahead has committed
    output logic [NUM_CLASSES-1:0] o_go_now,
    output logic [NUM_CLASSES-1:0] o_go_ahead
);

  // A VL counts as waiting for four cycles after its last request
  localparam int HIST = 4;
  localparam int HI_W = 14;
  localparam int TIER_W = 3;
  localparam int ROT_W = 3;
  localparam logic [7:0] NO_LIMIT = 8'hFF;
  localparam int REM_W = PKT_CREDITS_W + 2;
  localparam int BAL_W = ALLOW_W + 2;
  localparam int ALLOW_GRP = 4;
  localparam int GRP_ENTRIES = ARB_ENTRIES / ALLOW_GRP;
  localparam int DEBT_MAX = (MAX_PKT_BYTES + BLOCK_BYTES - 1) / BLOCK_BYTES;
  localparam logic signed [BAL_W:0] DEBT_FLOOR = (BAL_W + 1)'(-DEBT_MAX);

  // Tables and their sums
  arb_entry_t [ ARB_ENTRIES-1:0]                                high_r;
  arb_entry_t [ ARB_ENTRIES-1:0]                                low_r;
  logic       [             7:0]                                high_limit_r;
  logic       [NUM_DATA_VLS-1:0][     ALLOW_W-1:0]              allow_high_r;
  logic       [NUM_DATA_VLS-1:0][     ALLOW_W-1:0]              allow_low_r;
  logic       [NUM_DATA_VLS-1:0][     ALLOW_W-1:0]              allow_high_nxt;
  logic       [NUM_DATA_VLS-1:0][     ALLOW_W-1:0]              allow_low_nxt;
  logic       [NUM_DATA_VLS-1:0]                                listed_high;
  logic       [NUM_DATA_VLS-1:0]                                listed_low;
  logic       [   ALLOW_GRP-1:0][NUM_DATA_VLS-1:0][ALLOW_W-1:0] part_high_r;
  logic       [   ALLOW_GRP-1:0][NUM_DATA_VLS-1:0][ALLOW_W-1:0] part_low_r;

  // Pass state: weight left to each VL, carried over up to one pass
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              bal_high_r;
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              bal_low_r;
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              bal_high_nxt;
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              bal_low_nxt;
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              ref_high;
  logic       [NUM_DATA_VLS-1:0][       BAL_W-1:0]              ref_low;
  logic       [NUM_DATA_VLS-1:0]                                fresh_high_r;
  logic       [NUM_DATA_VLS-1:0]                                fresh_low_r;
  logic       [NUM_DATA_VLS-1:0]                                live_high;
  logic       [NUM_DATA_VLS-1:0]                                live_low;
  logic       [      PASS_W-1:0]                                pass_high_r;
  logic       [      PASS_W-1:0]                                pass_low_r;
  logic       [      PASS_W-1:0]                                pass_high_nxt;
  logic       [      PASS_W-1:0]                                pass_low_nxt;
  logic       [        HI_W-1:0]                                hi_count_r;
  logic       [        HI_W-1:0]                                hi_count_nxt;
  logic       [       ROT_W-1:0]                                rot_r;
  logic       [        HIST-1:0][ NUM_CLASSES-1:0]              hist_r;

  // Commit update
  logic                                                         upd_high;
  logic                                                         upd_low;
  logic       [NUM_DATA_VLS-1:0]                                upd_hot;
  logic                                                         renew_high;
  logic                                                         renew_low;
  logic       [NUM_DATA_VLS-1:0]                                hot_high;
  logic       [NUM_DATA_VLS-1:0]                                hot_low;

  // Commit checks
  logic       [NUM_DATA_VLS-1:0]                                recent;
  logic                                                         high_wait;
  logic                                                         low_wait;
  logic       [NUM_DATA_VLS-1:0]                                others_high;
  logic       [NUM_DATA_VLS-1:0]                                others_low;
  logic                                                         low_turn_live;
  logic                                                         high_ok;
  logic                                                         low_ok;
  logic       [          HI_W:0]                                hi_need;
  logic       [NUM_DATA_VLS-1:0]                                go_high;
  logic       [NUM_DATA_VLS-1:0]                                go_low;
  logic       [NUM_DATA_VLS-1:0]                                renew_ok_high;
  logic       [NUM_DATA_VLS-1:0]                                renew_ok_low;
  logic       [NUM_DATA_VLS-1:0]                                renew_ok_high_r;
  logic       [NUM_DATA_VLS-1:0]                                renew_ok_low_r;

  // Weight left in the pass, less what rounds in flight will take
  logic       [NUM_DATA_VLS-1:0][       REM_W-1:0]              rem_high_r;
  logic       [NUM_DATA_VLS-1:0][       REM_W-1:0]              rem_low_r;
  logic       [NUM_DATA_VLS-1:0]                                proj_high;
  logic       [NUM_DATA_VLS-1:0]                                proj_low;

  // Classes the commit would take
  logic       [NUM_DATA_VLS-1:0]                                gone_high;
  logic       [NUM_DATA_VLS-1:0]                                gone_low;
  logic       [NUM_DATA_VLS-1:0]                                near_high;
  logic       [NUM_DATA_VLS-1:0]                                near_low;
  logic       [NUM_DATA_VLS-1:0]                                keep_high;
  logic       [NUM_DATA_VLS-1:0]                                keep_low;

  // Ranking
  logic                                                         low_turn;
  logic                                                         low_first;
  logic                                                         low_open;
  logic       [NUM_DATA_VLS-1:0]                                hint_high;
  logic       [NUM_DATA_VLS-1:0]                                hint_low;
  logic       [NUM_DATA_VLS-1:0][      TIER_W-1:0]              tier;
  arb_tag_t   [NUM_DATA_VLS-1:0]                                tag_nxt;
  logic       [ NUM_CLASSES-1:0][ NUM_CLASSES-1:0]              before_nxt;
  logic       [ NUM_CLASSES-1:0][ NUM_CLASSES-1:0]              before_r;
  logic       [ NUM_CLASSES-1:0]                                class_nxt;
  logic                                                         order_bad;

  // Fixed order used out of reset: management, then VL number
  function automatic logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] fixed_order();
    logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] order;
    order = '0;
    for (int u = 0; u < NUM_CLASSES; u++) begin
      for (int v = 0; v < NUM_CLASSES; v++) begin
        order[u][v] = (u == int'(MGMT_CLASS)) ? (v != u) : ((v != int'(MGMT_CLASS)) && (u < v));
      end
    end
    return order;
  endfunction

  // Weight left after a new pass: the table weight added, at most twice the weight in all
  function automatic logic [BAL_W-1:0] refill(input logic [BAL_W-1:0] bal,
                                              input logic [ALLOW_W-1:0] allow);
    logic signed [BAL_W:0] sum;
    logic signed [BAL_W:0] cap;
    sum = $signed({bal[BAL_W-1], bal}) + $signed({2'b0, allow});
    cap = $signed({2'b0, allow, 1'b0});
    return (sum > cap) ? BAL_W'(cap) : BAL_W'(sum);
  endfunction

  // Weight left after a commit
  // The debt stops at one largest packet. A VL that starts pass after pass alone, with
  // packets above its weight, would otherwise owe more with every pass and starve once the
  // other VLs come back.
  function automatic logic [BAL_W-1:0] charge(input logic [BAL_W-1:0] bal,
                                              input logic [PKT_CREDITS_W-1:0] credits);
    logic signed [BAL_W:0] left;
    left = $signed({bal[BAL_W-1], bal}) - $signed((BAL_W + 1)'(credits));
    return (left < DEBT_FLOOR) ? BAL_W'(DEBT_FLOOR) : BAL_W'(left);
  endfunction

  // Weight left within twice the weight, for tables written since the last pass
  function automatic logic [BAL_W-1:0] capped(input logic [BAL_W-1:0] bal,
                                              input logic [ALLOW_W-1:0] allow);
    logic signed [BAL_W:0] cap;
    cap = $signed({2'b0, allow, 1'b0});
    return ($signed({bal[BAL_W-1], bal}) > cap) ? BAL_W'(cap) : bal;
  endfunction

  // Signed figures two bits wider than a balance, to compare sums without overflow
  function automatic logic [BAL_W+1:0] wide(input logic [BAL_W-1:0] value);
    return {{2{value[BAL_W-1]}}, value};
  endfunction

  function automatic logic [BAL_W+1:0] amount(input logic [PKT_CREDITS_W-1:0] credits);
    return (BAL_W + 2)'(credits);
  endfunction

  function automatic logic [BAL_W+1:0] sum(input logic [BAL_W-1:0] bal,
                                           input logic [ALLOW_W-1:0] allow);
    return wide(bal) + (BAL_W + 2)'(allow);
  endfunction

  function automatic logic [BAL_W+1:0] cap(input logic [ALLOW_W-1:0] allow);
    return (BAL_W + 2)'({allow, 1'b0});
  endfunction

  function automatic logic above(input logic [BAL_W+1:0] value, input logic [BAL_W+1:0] floor);
    return $signed(value) > $signed(floor);
  endfunction

  function automatic logic near_pass(input logic [PASS_W-1:0] tag_pass,
                                     input logic [PASS_W-1:0] pass);
    return (tag_pass - pass) inside {PASS_W'(1), '0, '1};
  endfunction

  // Balance above a commit's credits
  function automatic logic exceeds(input logic [BAL_W-1:0] bal,
                                   input logic [PKT_CREDITS_W-1:0] credits);
    return !bal[BAL_W-1] && (bal > BAL_W'(credits));
  endfunction

  // Register the tables, then sum the weights of each VL in groups of entries and then over
  // the groups, a register stage apart
  always_ff @(posedge i_clk) begin
    high_r       <= i_high;
    low_r        <= i_low;
    high_limit_r <= i_high_limit;
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < ALLOW_GRP; g++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic [ALLOW_W-1:0] high_sum;
        logic [ALLOW_W-1:0] low_sum;
        high_sum = '0;
        low_sum  = '0;
        for (int e = g * GRP_ENTRIES; e < (g + 1) * GRP_ENTRIES; e++) begin
          if (high_r[e].vl == VL_W'(v)) begin
            high_sum = high_sum + ALLOW_W'(high_r[e].weight);
          end
          if (low_r[e].vl == VL_W'(v)) begin
            low_sum = low_sum + ALLOW_W'(low_r[e].weight);
          end
        end
        part_high_r[g][v] <= high_sum;
        part_low_r[g][v]  <= low_sum;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      allow_high_nxt[v] = (part_high_r[0][v] + part_high_r[1][v]) +
          (part_high_r[2][v] + part_high_r[3][v]);
      allow_low_nxt[v] = (part_low_r[0][v] + part_low_r[1][v]) +
          (part_low_r[2][v] + part_low_r[3][v]);
    end
  end

  always_ff @(posedge i_clk) begin
    allow_high_r <= allow_high_nxt;
    allow_low_r  <= allow_low_nxt;
  end

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      listed_high[v] = allow_high_r[v] != '0;
      listed_low[v]  = allow_low_r[v] != '0;
    end
  end

  // Refill every balance for a new pass, from registers ahead of the update
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      ref_high[v] = refill(bal_high_r[v], allow_high_r[v]);
      ref_low[v]  = refill(bal_low_r[v], allow_low_r[v]);
    end
  end

  // Decode the commit: its table, its VL, and whether it opens a new pass
  // A pass is renewed only by a commit whose VL has no weight left and whose tag names a pass
  // within one of the current one.
  always_comb begin
    upd_high = i_upd_valid && (i_upd_cls != MGMT_CLASS) && (i_upd_tag.tbl == TBL_HIGH);
    upd_low  = i_upd_valid && (i_upd_cls != MGMT_CLASS) && (i_upd_tag.tbl == TBL_LOW);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      upd_hot[v]  = i_upd_cls == CLASS_W'(v);
      hot_high[v] = upd_high && upd_hot[v];
      hot_low[v]  = upd_low && upd_hot[v];
    end
    renew_high = upd_high && ((i_upd_tag.pass - pass_high_r) inside {PASS_W'(1), '0, '1}) &&
        ((upd_hot & fresh_high_r) == '0);
    renew_low = upd_low && ((i_upd_tag.pass - pass_low_r) inside {PASS_W'(1), '0, '1}) &&
        ((upd_hot & fresh_low_r) == '0);
  end

  // Charge the commit to its table
  always_comb begin
    pass_high_nxt = pass_high_r + PASS_W'(renew_high);
    pass_low_nxt  = pass_low_r + PASS_W'(renew_low);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      bal_high_nxt[v] = renew_high ? ref_high[v] : bal_high_r[v];
      bal_low_nxt[v]  = renew_low ? ref_low[v] : bal_low_r[v];
      if (upd_high && upd_hot[v]) begin
        bal_high_nxt[v] = charge(bal_high_nxt[v], i_upd_credits);
      end
      if (upd_low && upd_hot[v]) begin
        bal_low_nxt[v] = charge(bal_low_nxt[v], i_upd_credits);
      end
    end
    hi_count_nxt = hi_count_r;
    if (upd_high) begin
      hi_count_nxt = (hi_count_r > ~HI_W'(i_upd_credits)) ? '1 : hi_count_r + HI_W'(i_upd_credits);
    end else if (upd_low) begin
      hi_count_nxt = '0;
    end
    if (i_clear) begin
      bal_high_nxt = '0;
      bal_low_nxt  = '0;
      hi_count_nxt = '0;
    end
  end

  // Find the VLs with weight left once the commit is charged
  // Every outcome is compared from registers first, and the commit's decode only selects among
  // them. A refilled balance is the smaller of the sum and the cap, so it exceeds a figure
  // exactly when both do, which keeps the refill's own compare out of the way.
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      logic ref_pos_high;
      logic ref_pos_low;
      logic ref_big_high;
      logic ref_big_low;
      ref_pos_high = above(sum(bal_high_r[v], allow_high_r[v]), '0) &&
          above(cap(allow_high_r[v]), '0);
      ref_pos_low = above(sum(bal_low_r[v], allow_low_r[v]), '0) &&
          above(cap(allow_low_r[v]), '0);
      ref_big_high = above(sum(bal_high_r[v], allow_high_r[v]), amount(i_upd_credits)) &&
          above(cap(allow_high_r[v]), amount(i_upd_credits));
      ref_big_low = above(sum(bal_low_r[v], allow_low_r[v]), amount(i_upd_credits)) &&
          above(cap(allow_low_r[v]), amount(i_upd_credits));
      if (hot_high[v]) begin
        live_high[v] = renew_high ? ref_big_high : exceeds(bal_high_r[v], i_upd_credits);
        live_low[v]  = renew_low ? ref_pos_low : fresh_low_r[v];
      end else if (hot_low[v]) begin
        live_high[v] = renew_high ? ref_pos_high : fresh_high_r[v];
        live_low[v]  = renew_low ? ref_big_low : exceeds(bal_low_r[v], i_upd_credits);
      end else begin
        live_high[v] = renew_high ? ref_pos_high : fresh_high_r[v];
        live_low[v]  = renew_low ? ref_pos_low : fresh_low_r[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bal_high_r   <= '0;
      bal_low_r    <= '0;
      fresh_high_r <= '0;
      fresh_low_r  <= '0;
      pass_high_r  <= '0;
      pass_low_r   <= '0;
      hi_count_r   <= '0;
      rot_r        <= '0;
      hist_r       <= '0;
    end else begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        bal_high_r[v] <= capped(bal_high_nxt[v], allow_high_r[v]);
        bal_low_r[v]  <= capped(bal_low_nxt[v], allow_low_r[v]);
      end
      fresh_high_r <= i_clear ? '0 : live_high & listed_high;
      fresh_low_r  <= i_clear ? '0 : live_low & listed_low;
      pass_high_r  <= pass_high_nxt;
      pass_low_r   <= pass_low_nxt;
      hi_count_r   <= hi_count_nxt;
      rot_r        <= rot_r + ROT_W'(1);
      hist_r       <= {hist_r[HIST-2:0], i_has};
    end
  end

  // Find the VLs waiting lately, and per VL whether another VL of its table with weight left
  // waits
  always_comb begin
    recent = '0;
    for (int h = 0; h < HIST; h++) begin
      recent = recent | hist_r[h][NUM_DATA_VLS-1:0];
    end
    high_wait = (listed_high & recent) != '0;
    low_wait  = (listed_low & recent) != '0;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      logic [NUM_DATA_VLS-1:0] rest;
      rest = recent;
      rest[v] = 1'b0;
      others_high[v] = (rest & listed_high & live_high) != '0;
      others_low[v] = (rest & listed_low & live_low) != '0;
    end
  end

  // Give the low table its turn once the high table has sent its limit since the last
  // low-table packet
  always_comb begin
    hi_need = (HI_W + 1)'({high_limit_r, 6'b0}) - (HI_W + 1)'(hi_count_r);
    if (high_limit_r == NO_LIMIT) begin
      low_turn_live = 1'b0;
    end else if (upd_low) begin
      low_turn_live = 1'b0;
    end else if (upd_high) begin
      low_turn_live = hi_need[HI_W] || ((HI_W + 1)'(i_upd_credits) >= hi_need);
    end else begin
      low_turn_live = (hi_count_r != '0) && (hi_need[HI_W] || (hi_need == '0));
    end
  end

  // Let a low-table packet go while no high-table VL waits, or on its turn, and hold the high
  // table while a low-table VL waits for its turn
  assign low_ok  = low_turn_live || !high_wait;
  assign high_ok = !(low_turn_live && low_wait);

  always_comb begin
    go_high       = live_high & listed_high & {NUM_DATA_VLS{high_ok}};
    go_low        = live_low & listed_low;
    renew_ok_high = listed_high & ~others_high & {NUM_DATA_VLS{high_ok}};
    renew_ok_low  = listed_low & ~others_low;
  end

  // Keep the renewal checks for the assertions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      renew_ok_high_r <= '0;
      renew_ok_low_r  <= '0;
    end else begin
      renew_ok_high_r <= o_renew_high;
      renew_ok_low_r  <= o_renew_low;
    end
  end

  // Keep the weight left, saturated, to project the rounds in flight
  // It is taken from the registered balances, a cycle behind the commits, so that no commit
  // reaches these registers in the cycle it is charged.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_high_r <= '0;
      rem_low_r  <= '0;
    end else begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        rem_high_r[v] <= !fresh_high_r[v] ? '0 :
            (bal_high_r[v] > BAL_W'({REM_W{1'b1}})) ? '1 : REM_W'(bal_high_r[v]);
        rem_low_r[v] <= !fresh_low_r[v] ? '0 :
            (bal_low_r[v] > BAL_W'({REM_W{1'b1}})) ? '1 : REM_W'(bal_low_r[v]);
      end
    end
  end

  // A VL counts as fresh for ranking only if its weight outlasts the rounds in flight
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      proj_high[v] = listed_high[v] && (i_infl[v] < rem_high_r[v]);
      proj_low[v]  = listed_low[v] && (i_infl[v] < rem_low_r[v]);
    end
  end

  // Find which table goes first, from registered state only
  // The ranking never sees a commit in the cycle it is charged, so that the ranking registers
  // stay off the commit path.
  assign low_turn = (high_limit_r != NO_LIMIT) && (hi_count_r != '0) &&
      (hi_count_r >= {high_limit_r, 6'b0});
  assign low_first = low_turn && low_wait;
  assign low_open = low_turn || !high_wait;

  // Hint which VLs could start a new pass: no other waiting VL of the table outlasts the
  // rounds in flight
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      logic [NUM_DATA_VLS-1:0] rest;
      rest = recent;
      rest[v] = 1'b0;
      hint_high[v] = (rest & proj_high) == '0;
      hint_low[v] = (rest & proj_low) == '0;
    end
  end

  // Tier of each data VL: what can commit within a pass, then what can start a pass, with
  // the high table first unless the low table has its turn, then what the commit will refuse
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      logic     [TIER_W-1:0] high_tier;
      logic     [TIER_W-1:0] low_tier;
      arb_tag_t              high_tag;
      arb_tag_t              low_tag;
      high_tag = '{tbl: TBL_HIGH, pass: proj_high[v] ? pass_high_r : pass_high_r + PASS_W'(1)};
      low_tag  = '{tbl: TBL_LOW, pass: proj_low[v] ? pass_low_r : pass_low_r + PASS_W'(1)};
      if (!listed_high[v]) begin
        high_tier = TIER_W'(7);
      end else if (low_first || !(proj_high[v] || hint_high[v])) begin
        high_tier = TIER_W'(5);
      end else begin
        high_tier = proj_high[v] ? TIER_W'(1) : TIER_W'(2);
      end
      if (!listed_low[v]) begin
        low_tier = TIER_W'(7);
      end else if (!low_open || !(proj_low[v] || hint_low[v])) begin
        low_tier = TIER_W'(6);
      end else begin
        low_tier = (proj_low[v] ? TIER_W'(1) : TIER_W'(2)) + (low_first ? TIER_W'(0) : TIER_W'(2));
      end
      if (listed_high[v] && (high_tier <= low_tier)) begin
        tier[v]    = high_tier;
        tag_nxt[v] = high_tag;
      end else if (listed_low[v]) begin
        tier[v]    = low_tier;
        tag_nxt[v] = low_tag;
      end else begin
        tier[v]    = TIER_W'(7);
        tag_nxt[v] = '{tbl: TBL_NONE, pass: '0};
      end
    end
  end

  // Rank the classes: management first, then by tier, then in rotating order
  // The rotation moves every cycle so that overlapping rounds favour different VLs.
  always_comb begin
    before_nxt = '0;
    for (int u = 0; u < NUM_DATA_VLS; u++) begin
      before_nxt[MGMT_CLASS][u] = 1'b1;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic [ROT_W-1:0] dist_u;
        logic [ROT_W-1:0] dist_v;
        dist_u = ROT_W'(u) - (rot_r + ROT_W'(1));
        dist_v = ROT_W'(v) - (rot_r + ROT_W'(1));
        if ((u != v) && ((tier[u] < tier[v]) || ((tier[u] == tier[v]) && (dist_u < dist_v)))) begin
          before_nxt[u][v] = 1'b1;
        end
      end
    end
  end

  // Register the ranking, and the classes the commit would take: those with weight left or
  // that may start a pass, and those in neither table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_r <= fixed_order();
      o_tag    <= '0;
    end else begin
      before_r <= before_nxt;
      o_tag    <= tag_nxt;
    end
  end

  // Choose the class the next round's grant follows: the requested class that no other
  // requested class ranks before
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_nxt[c] = i_req_cls[c];
      for (int u = 0; u < NUM_CLASSES; u++) begin
        if (i_req_cls[u] && before_r[u][c]) begin
          class_nxt[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_class <= '0;
    end else begin
      o_class <= class_nxt;
    end
  end

  // Hand the commit checks the state with this cycle's update in
  assign o_pass_high  = pass_high_nxt;
  assign o_pass_low   = pass_low_nxt;
  // A cleared output has no weight left, and so no VL outlasts a pass
  // The clear arrives late from the link, so it only selects the outputs at the end.
  assign o_fresh_high = i_clear ? '0 : go_high;
  assign o_fresh_low  = i_clear ? '0 : go_low;
  assign o_renew_high = i_clear ? listed_high : renew_ok_high;
  assign o_renew_low  = i_clear ? listed_low : renew_ok_low;
  assign o_low_ok     = i_clear ? !high_wait : low_ok;

  // Find the classes whose grant the commit would take, now and after the round just ahead
  // A VL whose weight the round just ahead's match uses up is left to a new pass. The checks
  // repeat the commit's own, so that a grant never goes to a match the commit must drop while
  // another class could have used the output.
  // The pass numbers and the balances after the commit are likewise compared both ways from
  // registers, then chosen by the commit. The commit's credits come off each side ahead of the
  // compare with the credits of the round just ahead, which arrive last.
  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      logic [BAL_W+1:0] infl;
      logic [BAL_W+1:0] credits;
      infl = amount(PKT_CREDITS_W'(i_infl[v]));
      credits = amount(i_upd_credits);
      near_high[v] = renew_high ? near_pass(o_tag[v].pass, pass_high_r + PASS_W'(1)) :
          near_pass(o_tag[v].pass, pass_high_r);
      near_low[v] = renew_low ? near_pass(o_tag[v].pass, pass_low_r + PASS_W'(1)) :
          near_pass(o_tag[v].pass, pass_low_r);
      keep_high[v] = above(cap(allow_high_r[v]), infl) && (hot_high[v] ?
          (renew_high ? (above(sum(bal_high_r[v], allow_high_r[v]) - credits, infl) &&
                         above(cap(allow_high_r[v]) - credits, infl)) :
                        above(wide(bal_high_r[v]) - credits, infl)) :
          (renew_high ? above(sum(bal_high_r[v], allow_high_r[v]), infl) :
                        above(wide(bal_high_r[v]), infl)));
      keep_low[v] = above(cap(allow_low_r[v]), infl) && (hot_low[v] ?
          (renew_low ? (above(sum(bal_low_r[v], allow_low_r[v]) - credits, infl) &&
                        above(cap(allow_low_r[v]) - credits, infl)) :
                       above(wide(bal_low_r[v]) - credits, infl)) :
          (renew_low ? above(sum(bal_low_r[v], allow_low_r[v]), infl) :
                       above(wide(bal_low_r[v]), infl)));
      gone_high[v] = (i_infl[v] != '0) && !keep_high[v];
      gone_low[v] = (i_infl[v] != '0) && !keep_low[v];
      if ((o_tag[v].tbl == TBL_HIGH) && i_clear) begin
        o_go_now[v]   = listed_high[v] && near_high[v];
        o_go_ahead[v] = listed_high[v] && near_high[v];
      end else if (o_tag[v].tbl == TBL_HIGH) begin
        o_go_now[v]   = go_high[v] || (renew_ok_high[v] && near_high[v]);
        o_go_ahead[v] = (go_high[v] && !gone_high[v]) || (renew_ok_high[v] && near_high[v]);
      end else if ((o_tag[v].tbl == TBL_LOW) && i_clear) begin
        o_go_now[v]   = !high_wait && listed_low[v] && near_low[v];
        o_go_ahead[v] = !high_wait && listed_low[v] && near_low[v];
      end else if (o_tag[v].tbl == TBL_LOW) begin
        o_go_now[v] = low_ok && (go_low[v] || (renew_ok_low[v] && near_low[v]));
        o_go_ahead[v] = low_ok && ((go_low[v] && !gone_low[v]) || (renew_ok_low[v] && near_low[v]));
      end else begin
        o_go_now[v]   = 1'b1;
        o_go_ahead[v] = 1'b1;
      end
    end
    o_go_now[MGMT_CLASS]   = 1'b1;
    o_go_ahead[MGMT_CLASS] = 1'b1;
  end

  // Check that the ranking is total and antisymmetric
  always_comb begin
    order_bad = 1'b0;
    for (int u = 0; u < NUM_CLASSES; u++) begin
      for (int v = 0; v < NUM_CLASSES; v++) begin
        if ((u == v) ? before_r[u][v] : (before_r[u][v] == before_r[v][u])) begin
          order_bad = 1'b1;
        end
      end
    end
  end



  // Assertions
  a_update_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
      i_upd_valid
  ) && (!i_upd_valid || !$isunknown(
      {i_upd_cls, i_upd_tag}
  )))
  else $error("commit update is unknown");

  a_update_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_upd_valid |-> i_upd_cls <= MGMT_CLASS)
  else $error("commit of class %0d", i_upd_cls);

  a_class_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(o_class))
  else $error("more than one class chosen: %b", o_class);

  a_before_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !order_bad)
  else $error("class ranking is not a strict order");

  // Weight of a pass: a VL takes a current-pass commit only while its weight lasts
  a_within_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && upd_high && !renew_high |->
      !bal_high_r[i_upd_cls[2:0]][BAL_W-1] && (bal_high_r[i_upd_cls[2:0]] != '0))
  else $error("VL %0d committed past its high-table weight", i_upd_cls);

  a_within_weight_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && upd_low && !renew_low |->
      !bal_low_r[i_upd_cls[2:0]][BAL_W-1] && (bal_low_r[i_upd_cls[2:0]] != '0))
  else $error("VL %0d committed past its low-table weight", i_upd_cls);

  // A new pass only when no other VL of the table with weight left waited
  a_renew_high_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && renew_high |-> renew_ok_high_r[i_upd_cls[2:0]])
  else
    $error("VL %0d started a high-table pass while another VL with weight left waited", i_upd_cls);

  a_renew_low_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && renew_low |-> renew_ok_low_r[i_upd_cls[2:0]])
  else
    $error("VL %0d started a low-table pass while another VL with weight left waited", i_upd_cls);

endmodule
