// Allocator commit stage
module iw_alloc_commit
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    parameter  int IN_DEPTH    = 8,
    parameter  int OUT_DEPTH   = 8,
    parameter  int EXP_DEPTH   = 4,
    localparam int NUM_OUTS    = NUM_PORTS + 1,
    localparam int IN_CNT_W    = $clog2(IN_DEPTH + 1),
    localparam int OUT_CNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Round matches
    input match_t [NUM_PORTS-1:0] i_match,
    input logic   [ NUM_OUTS-1:0] i_round_at_out,

    // Express requests, straight from the windows
    input req_t [NUM_PORTS-1:0]             i_exp,
    input logic [NUM_PORTS-1:0][LANE_W-1:0] i_exp_lane,

    // Window slots, registered
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Credit and replay room of every output
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,
    input logic [NUM_PORTS-1:0][      REPLAY_W:0]               i_replay_room,

    // Inputs and outputs
    input logic [NUM_PORTS-1:0]                i_in_rst,
    input logic [NUM_PORTS-1:0][ IN_CNT_W-1:0] i_in_count,
    input logic [ NUM_OUTS-1:0][OUT_CNT_W-1:0] i_out_count,
    input logic [ NUM_OUTS-1:0]                i_out_usable,

    // VL arbiter state once the update of this cycle is in
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_high,
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_low,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_high,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_low,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_renew_high,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_renew_low,
    input logic     [NUM_PORTS-1:0]                   i_low_ok,
    input logic     [NUM_PORTS-1:0][ NUM_CLASSES-1:0] i_exp_ok,
    input arb_tag_t [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_exp_tag,

    // Reservations
    input logic [NUM_OUTS-1:0]              i_res_valid,
    input logic [NUM_OUTS-1:0][ PORT_W-1:0] i_res_in,
    input logic [NUM_OUTS-1:0][ LANE_W-1:0] i_res_lane,
    input logic [NUM_OUTS-1:0][ SLOT_W-1:0] i_res_slot,
    input logic [NUM_OUTS-1:0][  GEN_W-1:0] i_res_gen,
    input logic [NUM_OUTS-1:0][CLASS_W-1:0] i_res_cls,
    input logic [NUM_OUTS-1:0]              i_res_short,

    // Commits to the windows, registered, and their pushes to the queues
    output commit_t    [NUM_PORTS-1:0] o_commit,
    output logic       [NUM_PORTS-1:0] o_in_push,
    output in_entry_t  [NUM_PORTS-1:0] o_in_entry,
    output logic       [ NUM_OUTS-1:0] o_out_push,
    output out_entry_t [ NUM_OUTS-1:0] o_out_entry,

    // Charges, registered
    output charge_t [NUM_PORTS-1:0] o_charge,

    // Credit and room left once every decided commit is charged, registered
    output logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_credit_left,
    output logic [NUM_PORTS-1:0][      REPLAY_W:0]               o_room_left,

    // VL arbiter updates
    output logic     [NUM_PORTS-1:0]                    o_upd_valid,
    output logic     [NUM_PORTS-1:0][      CLASS_W-1:0] o_upd_cls,
    output arb_tag_t [NUM_PORTS-1:0]                    o_upd_tag,
    output logic     [NUM_PORTS-1:0][PKT_CREDITS_W-1:0] o_upd_credits,

    // Commits and credit refusals, for the starvation trackers
    output logic [NUM_PORTS-1:0]             o_done,
    output logic [NUM_PORTS-1:0]             o_fail,
    output logic [NUM_PORTS-1:0][LANE_W-1:0] o_evt_lane,
    output logic [NUM_PORTS-1:0][SLOT_W-1:0] o_evt_slot,
    output logic [NUM_PORTS-1:0][ GEN_W-1:0] o_evt_gen
);

  localparam int NC = ADAPTIVE_EN ? NUM_CAND : 1;
  localparam int NEED_W = CREDIT_W + 1;
  localparam int ROOM_W = REPLAY_W + 1;
  localparam int IN_W = $clog2(NUM_PORTS);

  // Decision of one input, kept for a cycle after it is made
  typedef struct packed {
    logic                valid;
    logic                express;
    logic [PORT_W-1:0]   out;
    logic [NUM_OUTS-1:0] out_hot;
    logic [LANE_W-1:0]   lane;
    logic [CAND_W-1:0]   cand;
    logic [CLASS_W-1:0]  cls;
    arb_tag_t            tag;
    pkt_t                pkt;
  } taken_t;

  // Decisions of the last two cycles
  // The round and express choices are registered apart, so that the decision ends at two
  // valid bits and the choice between them is made from registers in the next cycle.
  taken_t   [NUM_PORTS-1:0]                                 round_r;
  taken_t   [NUM_PORTS-1:0]                                 exp_r;
  taken_t   [NUM_PORTS-1:0]                                 round_nxt;
  taken_t   [NUM_PORTS-1:0]                                 exp_nxt;
  taken_t   [NUM_PORTS-1:0]                                 taken_r;
  taken_t   [NUM_PORTS-1:0]                                 prev_r;
  logic     [NUM_PORTS-1:0]                                 fail_r;
  logic     [NUM_PORTS-1:0][      LANE_W-1:0]               fail_lane_r;
  logic     [NUM_PORTS-1:0][      SLOT_W-1:0]               fail_slot_r;
  logic     [NUM_PORTS-1:0][       GEN_W-1:0]               fail_gen_r;

  // Charges of the decisions not yet in the credit and room inputs
  charge_t  [ NUM_OUTS-1:0]                                 pend;
  charge_t  [NUM_PORTS-1:0]                                 charge_r;
  logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit_left_r;
  logic     [NUM_PORTS-1:0][      ROOM_W-1:0]               room_left_r;

  // Queue room once the last decisions are pushed
  logic     [NUM_PORTS-1:0]                                 in_room;
  logic     [ NUM_OUTS-1:0]                                 out_room;
  logic     [ NUM_OUTS-1:0]                                 out_exp_room;

  // Round checks
  logic     [NUM_PORTS-1:0]                                 round_live;
  logic     [NUM_PORTS-1:0]                                 round_fit;
  logic     [NUM_PORTS-1:0]                                 round_ok;

  // Express checks
  logic     [NUM_PORTS-1:0]                                 exp_hit;
  logic     [NUM_PORTS-1:0][      CAND_W-1:0]               exp_cand;
  logic     [NUM_PORTS-1:0][     CLASS_W-1:0]               exp_cls;
  logic     [NUM_PORTS-1:0][    CREDIT_W-1:0]               exp_credit;
  logic     [NUM_PORTS-1:0][      ROOM_W-1:0]               exp_room;
  logic     [NUM_PORTS-1:0]                                 exp_arb;
  arb_tag_t [NUM_PORTS-1:0]                                 exp_tag;
  logic     [NUM_PORTS-1:0]                                 exp_ok;

  // Commit of each output, gathered in the decision cycle and registered
  // The fields are gathered from the candidates, which are known before the checks end, so
  // that only the valid bit waits for the decision and the next cycle starts from registers.
  typedef struct packed {
    logic [PORT_W-1:0]        src;
    logic [CLASS_W-1:0]       cls;
    arb_tag_t                 tag;
    logic [PKT_CREDITS_W-1:0] credits;
    logic [BEATS_W-1:0]       beats;
  } out_cand_t;

  out_cand_t [NUM_OUTS-1:0] out_cand;
  logic      [NUM_OUTS-1:0] out_take;
  out_cand_t [NUM_OUTS-1:0] out_cand_r;
  logic      [NUM_OUTS-1:0] out_take_r;

  logic                     unused_bits;

  assign unused_bits = ^{i_exp, pend[NUM_PORTS]};

  // Slot still holds the packet, and none of the last two decisions took it
  function automatic logic slot_held(input int i, input logic [LANE_W-1:0] lane,
                                     input logic [SLOT_W-1:0] slot, input logic [GEN_W-1:0] gen);
    logic held;
    held = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane == LANE_W'(l)) begin
        held = i_slot_live[i][l][slot] && (i_slot_gen[i][l][slot] == gen);
      end
    end
    if (taken_r[i].valid && (taken_r[i].lane == lane) && (taken_r[i].pkt.slot == slot) &&
        (taken_r[i].pkt.gen == gen)) begin
      held = 1'b0;
    end
    if (prev_r[i].valid && (prev_r[i].lane == lane) && (prev_r[i].pkt.slot == slot) &&
        (prev_r[i].pkt.gen == gen)) begin
      held = 1'b0;
    end
    return held;
  endfunction

  // Reservation of an output against a packet that is not its own
  function automatic logic reserved_away(
      input logic [NUM_OUTS-1:0] out_hot, input logic [PORT_W-1:0] src,
      input logic [LANE_W-1:0] lane, input logic [SLOT_W-1:0] slot, input logic [GEN_W-1:0] gen,
      input logic [CLASS_W-1:0] cls);
    logic away;
    away = 1'b0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      if (out_hot[o] && i_res_valid[o] && ((i_res_cls[o] == cls) || i_res_short[o]) &&
          !((i_res_in[o] == src) && (i_res_lane[o] == lane) && (i_res_slot[o] == slot) &&
            (i_res_gen[o] == gen))) begin
        away = 1'b1;
      end
    end
    return away;
  endfunction

  // Take the decision of the last cycle from its two registers
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      taken_r[i] = round_r[i].valid ? round_r[i] : exp_r[i];
    end
  end

  // Turn the registered commit of each output into its queue push and charge
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_out_push[o] = out_take_r[o];
      o_out_entry[o] = '{
          src: out_cand_r[o].src,
          vl: class_vl(out_cand_r[o].cls),
          credits: out_cand_r[o].credits,
          beats: out_cand_r[o].beats
      };
      pend[o] = '{
          valid: out_take_r[o],
          vl: class_vl(out_cand_r[o].cls),
          credits: (out_cand_r[o].cls == MGMT_CLASS) ? '0 : out_cand_r[o].credits,
          beats: out_cand_r[o].beats
      };
    end
  end

  // Queue room, counting the pushes of this cycle
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_room[i] = taken_r[i].valid ? (i_in_count[i] < IN_CNT_W'(IN_DEPTH - 1)) :
          (i_in_count[i] < IN_CNT_W'(IN_DEPTH));
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_room[o] = o_out_push[o] ? (i_out_count[o] < OUT_CNT_W'(OUT_DEPTH - 1)) :
          (i_out_count[o] < OUT_CNT_W'(OUT_DEPTH));
      out_exp_room[o] = o_out_push[o] ? (i_out_count[o] < OUT_CNT_W'(EXP_DEPTH - 1)) :
          (i_out_count[o] < OUT_CNT_W'(EXP_DEPTH));
    end
  end

  // Keep the credit and room left after the charges not yet in the inputs
  // A charge reaches the credit input three cycles after its decision, so the two
  // decisions before this one are taken off here and the last one at the check.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_left_r <= '0;
      room_left_r   <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        logic [ROOM_W-1:0] room_used;
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          logic [CREDIT_W-1:0] used;
          used = '0;
          if (charge_r[o].valid && (charge_r[o].vl == VL_W'(v))) begin
            used = used + CREDIT_W'(charge_r[o].credits);
          end
          if (pend[o].valid && (pend[o].vl == VL_W'(v))) begin
            used = used + CREDIT_W'(pend[o].credits);
          end
          credit_left_r[o][v] <= (i_credit[o][v] > used) ? i_credit[o][v] - used : '0;
        end
        room_used = '0;
        if (charge_r[o].valid) begin
          room_used = room_used + ROOM_W'(charge_r[o].beats);
        end
        if (pend[o].valid) begin
          room_used = room_used + ROOM_W'(pend[o].beats);
        end
        room_left_r[o] <= (i_replay_room[o] > room_used) ? i_replay_room[o] - room_used : '0;
      end
    end
  end

  assign o_credit_left = credit_left_r;
  assign o_room_left   = room_left_r;

  // Check every round match against exact state
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic    [NUM_OUTS-1:0] out_hot;
      logic                   ext;
      logic                   out_ok;
      logic                   credit_ok;
      logic                   room_ok;
      logic                   arb_ok;
      logic    [CREDIT_W-1:0] base;
      logic    [  ROOM_W-1:0] base_room;
      logic    [  NEED_W-1:0] need;
      logic    [  ROOM_W-1:0] need_room;
      charge_t                last;
      logic    [  PASS_W-1:0] pass_high;
      logic    [  PASS_W-1:0] pass_low;
      logic                   fresh_high;
      logic                   fresh_low;
      logic                   renew_high;
      logic                   renew_low;
      logic                   low_ok;

      ext = i_match[i].out < PORT_W'(NUM_PORTS);
      for (int n = 0; n < NUM_OUTS; n++) begin
        out_hot[n] = i_match[i].out == PORT_W'(n);
      end

      // Select the output's state
      base       = '0;
      base_room  = '0;
      last       = '0;
      pass_high  = '0;
      pass_low   = '0;
      fresh_high = 1'b0;
      fresh_low  = 1'b0;
      renew_high = 1'b0;
      renew_low  = 1'b0;
      low_ok     = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        base_room = base_room | ({ROOM_W{out_hot[o]}} & room_left_r[o]);
        last      = last | ({$bits(charge_t) {out_hot[o]}} & pend[o]);
        pass_high = pass_high | ({PASS_W{out_hot[o]}} & i_pass_high[o]);
        pass_low  = pass_low | ({PASS_W{out_hot[o]}} & i_pass_low[o]);
        low_ok    = low_ok | (out_hot[o] & i_low_ok[o]);
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          logic hit;
          hit        = out_hot[o] && (i_match[i].cls == CLASS_W'(v));
          base       = base | ({CREDIT_W{hit}} & credit_left_r[o][v]);
          fresh_high = fresh_high | (hit & i_fresh_high[o][v]);
          fresh_low  = fresh_low | (hit & i_fresh_low[o][v]);
          renew_high = renew_high | (hit & i_renew_high[o][v]);
          renew_low  = renew_low | (hit & i_renew_low[o][v]);
        end
      end

      round_live[i] = slot_held(i, i_match[i].lane, i_match[i].pkt.slot, i_match[i].pkt.gen);
      out_ok = (out_hot & i_out_usable & out_room) != '0;

      // Credit and room, with the commit of the last cycle taken off
      need = NEED_W'(i_match[i].pkt.credits);
      if (last.valid && (last.vl == class_vl(i_match[i].cls))) begin
        need = need + NEED_W'(last.credits);
      end
      need_room = ROOM_W'(i_match[i].pkt.beats) + (last.valid ? ROOM_W'(last.beats) : '0);
      credit_ok = !ext || (i_match[i].cls == MGMT_CLASS) || ({1'b0, base} >= need);
      room_ok = !RETRY_EN || !ext || (base_room >= need_room);

      // Weight left in the pass, or the new pass the grant was ranked for
      arb_ok = 1'b1;
      if (ext && !i_match[i].forced && (i_match[i].cls != MGMT_CLASS)) begin
        if (i_match[i].tag.tbl == TBL_HIGH) begin
          arb_ok = fresh_high || (renew_high && (i_match[i].tag.pass == pass_high + PASS_W'(1)));
        end else if (i_match[i].tag.tbl == TBL_LOW) begin
          arb_ok = low_ok &&
              (fresh_low || (renew_low && (i_match[i].tag.pass == pass_low + PASS_W'(1))));
        end
      end

      round_fit[i] = credit_ok && room_ok;
      round_ok[i] = i_match[i].valid && !i_in_rst[i] && in_room[i] && out_ok && round_live[i] &&
          round_fit[i] && arb_ok &&
          !reserved_away(
        out_hot,
        PORT_W'(i),
        i_match[i].lane,
        i_match[i].pkt.slot,
        i_match[i].pkt.gen,
        i_match[i].cls
      );
    end
  end

  // Prepare the express checks from the decision the window follows, two cycles back
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic                   ext;
      charge_t                last;
      logic    [CREDIT_W-1:0] base;
      logic    [  ROOM_W-1:0] base_room;
      logic    [CREDIT_W-1:0] used;
      logic    [  ROOM_W-1:0] used_room;

      ext        = prev_r[i].out < PORT_W'(NUM_PORTS);
      base       = '1;
      base_room  = '1;
      last       = '0;
      exp_arb[i] = 1'b1;
      exp_tag[i] = '{tbl: TBL_NONE, pass: '0};
      if (ext) begin
        base       = '0;
        base_room  = '0;
        exp_arb[i] = 1'b0;
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        base_room = base_room | ({ROOM_W{prev_r[i].out_hot[o]}} & room_left_r[o]);
        last      = last | ({$bits(charge_t) {prev_r[i].out_hot[o]}} & pend[o]);
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          logic hit;
          hit        = prev_r[i].out_hot[o] && (prev_r[i].cls == CLASS_W'(v));
          base       = base | ({CREDIT_W{hit}} & credit_left_r[o][v]);
          exp_arb[i] = exp_arb[i] | (hit & i_exp_ok[o][v]);
          exp_tag[i] = exp_tag[i] | ({$bits(arb_tag_t) {hit}} & i_exp_tag[o][v]);
        end
      end
      if (ext && (prev_r[i].cls == MGMT_CLASS)) begin
        exp_arb[i] = 1'b1;
      end
      used = (last.valid && (last.vl == class_vl(prev_r[i].cls))) ? CREDIT_W'(last.credits) : '0;
      used_room = last.valid ? ROOM_W'(last.beats) : '0;
      exp_credit[i] = !ext ? '1 : (base > used) ? base - used : '0;
      exp_room[i] = !ext ? '1 : (base_room > used_room) ? base_room - used_room : '0;
    end
  end

  // Check every express request against the output of that decision
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic live;
      logic credit_ok;
      logic room_ok;

      exp_hit[i]  = 1'b0;
      exp_cand[i] = '0;
      exp_cls[i]  = '0;
      for (int k = NC - 1; k >= 0; k--) begin
        if (i_exp[i].cand[k].valid && (i_exp[i].cand[k].port == prev_r[i].out)) begin
          exp_hit[i] = 1'b1;
          exp_cand[i] = CAND_W'(k);
          exp_cls[i]  = (i_exp_lane[i] == LANE_W'(MGMT_LANE)) ? MGMT_CLASS :
              CLASS_W'(i_exp[i].cand[k].vl);
        end
      end

      live = slot_held(i, i_exp_lane[i], i_exp[i].slot, i_exp[i].gen);
      credit_ok = (prev_r[i].cls == MGMT_CLASS) || (exp_credit[i] >= CREDIT_W'(i_exp[i].credits));
      room_ok = !RETRY_EN || (exp_room[i] >= ROOM_W'(i_exp[i].beats));

      exp_ok[i] = prev_r[i].valid && i_exp[i].valid && (i_exp_lane[i] == prev_r[i].lane) &&
          exp_hit[i] && (exp_cls[i] == prev_r[i].cls) && live && !i_in_rst[i] && in_room[i] &&
          ((prev_r[i].out_hot & i_out_usable & out_exp_room) != '0) && credit_ok && room_ok &&
          exp_arb[i] && !i_match[i].valid && ((prev_r[i].out_hot & i_round_at_out) == '0) &&
          !reserved_away(prev_r[i].out_hot, PORT_W'(i), i_exp_lane[i], i_exp[i].slot, i_exp[i].gen,
                         exp_cls[i]);
    end
  end

  // Take the round match, else the express request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      round_nxt[i] = '{
          valid: round_ok[i],
          express: 1'b0,
          out: i_match[i].out,
          out_hot: '0,
          lane: i_match[i].lane,
          cand: i_match[i].cand,
          cls: i_match[i].cls,
          tag:
          (
          i_match[i].forced || (i_match[i].cls == MGMT_CLASS)
          ) ?
          '{tbl: TBL_NONE, pass: '0}
          :
          i_match[i].tag,
          pkt: i_match[i].pkt
      };
      exp_nxt[i] = '{
          valid: exp_ok[i],
          express: 1'b1,
          out: prev_r[i].out,
          out_hot: prev_r[i].out_hot,
          lane: i_exp_lane[i],
          cand: exp_cand[i],
          cls: exp_cls[i],
          tag: (exp_cls[i] == MGMT_CLASS) ? '{tbl: TBL_NONE, pass: '0} : exp_tag[i],
          pkt: '{
              slot: i_exp[i].slot,
              gen: i_exp[i].gen,
              head: i_exp[i].head,
              beats: i_exp[i].beats,
              credits: i_exp[i].credits
          }
      };
      for (int n = 0; n < NUM_OUTS; n++) begin
        round_nxt[i].out_hot[n] = i_match[i].out == PORT_W'(n);
      end
    end
  end

  // Gather the candidate of each output: its round match, else the express request that
  // follows the output's commit of two cycles back
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_cand_t round_cand;
      out_cand_t exp_cand_o;
      logic      take;
      round_cand = '0;
      exp_cand_o = '0;
      take       = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic round_at;
        logic exp_at;
        out_cand_t one;
        round_at = i_match[i].valid && round_nxt[i].out_hot[o];
        exp_at = prev_r[i].valid && prev_r[i].out_hot[o];
        one = '{
            src: PORT_W'(i),
            cls: round_nxt[i].cls,
            tag: round_nxt[i].tag,
            credits: round_nxt[i].pkt.credits,
            beats: round_nxt[i].pkt.beats
        };
        round_cand = round_cand | ({$bits(out_cand_t) {round_at}} & one);
        one = '{
            src: PORT_W'(i),
            cls: exp_nxt[i].cls,
            tag: exp_nxt[i].tag,
            credits: exp_nxt[i].pkt.credits,
            beats: exp_nxt[i].pkt.beats
        };
        exp_cand_o = exp_cand_o | ({$bits(out_cand_t) {exp_at}} & one);
        take = take | (round_at && round_ok[i]) | (exp_at && exp_ok[i]);
      end
      out_cand[o] = i_round_at_out[o] ? round_cand : exp_cand_o;
      out_take[o] = take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_take_r <= '0;
    end else begin
      out_take_r <= out_take;
    end
  end

  always_ff @(posedge i_clk) begin
    out_cand_r <= out_cand;
  end

  // Register the decisions and the credit refusals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        round_r[i].valid <= 1'b0;
        exp_r[i].valid   <= 1'b0;
        prev_r[i].valid  <= 1'b0;
      end
      fail_r   <= '0;
      charge_r <= '0;
    end else begin
      round_r <= round_nxt;
      exp_r   <= exp_nxt;
      prev_r  <= taken_r;
      for (int i = 0; i < NUM_PORTS; i++) begin
        fail_r[i] <= i_match[i].valid && round_live[i] && !round_fit[i];
      end
      charge_r <= pend[NUM_PORTS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      fail_lane_r[i] <= i_match[i].lane;
      fail_slot_r[i] <= i_match[i].pkt.slot;
      fail_gen_r[i]  <= i_match[i].pkt.gen;
    end
  end

  // Drive the commits and the input queue pushes
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_commit[i] = '{
          valid: taken_r[i].valid,
          lane: taken_r[i].lane,
          slot: taken_r[i].pkt.slot,
          cand: taken_r[i].cand,
          express: taken_r[i].express
      };
      o_in_push[i] = taken_r[i].valid;
      o_in_entry[i] = '{
          out: taken_r[i].out,
          head: taken_r[i].pkt.head,
          beats: taken_r[i].pkt.beats,
          vl: class_vl(taken_r[i].cls)
      };
    end
  end

  // Update the arbiter of each external output
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      o_upd_valid[o]   = out_take_r[o];
      o_upd_cls[o]     = out_cand_r[o].cls;
      o_upd_tag[o]     = out_cand_r[o].tag;
      o_upd_credits[o] = out_cand_r[o].credits;
    end
  end

  assign o_charge = charge_r;

  // Report commits and credit refusals
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_done[i]     = taken_r[i].valid;
      o_fail[i]     = fail_r[i];
      o_evt_lane[i] = fail_r[i] ? fail_lane_r[i] : taken_r[i].lane;
      o_evt_slot[i] = fail_r[i] ? fail_slot_r[i] : taken_r[i].pkt.slot;
      o_evt_gen[i]  = fail_r[i] ? fail_gen_r[i] : taken_r[i].pkt.gen;
    end
  end

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    logic [NUM_PORTS-1:0] from;
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        from[i] = taken_r[i].valid && taken_r[i].out_hot[o];
      end
    end

    a_output_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(from))
    else $error("output %0d booked by inputs %b in one commit cycle", o, from);

    a_output_gather :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> (out_take_r[o] == (from != '0)) &&
        (!out_take_r[o] || from[out_cand_r[o].src[IN_W-1:0]]))
    else $error("output %0d: registered commit does not match the inputs' commits", o);

    a_output_usable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_out_push[o] |-> i_out_count[o] < OUT_CNT_W'(OUT_DEPTH))
    else $error("push to output %0d without queue room", o);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_credit_checks
    a_within_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && pend[o].valid && (pend[o].vl != MGMT_VL) |->
        {1'b0, i_credit[o][pend[o].vl[2:0]]} >=
        (CREDIT_W + 1)'(pend[o].credits) +
        ((charge_r[o].valid && (charge_r[o].vl == pend[o].vl)) ?
         (CREDIT_W + 1)'(charge_r[o].credits) : '0))
    else
      $error(
          "output %0d: commit of %0d credits on VL %0d beyond credit %0d",
          o,
          pend[o].credits,
          pend[o].vl,
          i_credit[o][pend[o].vl[2:0]]
      );

    if (RETRY_EN) begin : g_room
      a_within_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && pend[o].valid |->
          {1'b0, i_replay_room[o]} >= (REPLAY_W + 2)'(pend[o].beats) +
          (charge_r[o].valid ? (REPLAY_W + 2)'(charge_r[o].beats) : '0))
      else
        $error(
            "output %0d: commit of %0d beats beyond replay room %0d",
            o,
            pend[o].beats,
            i_replay_room[o]
        );
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_slot_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && taken_r[i].valid && prev_r[i].valid |->
        !((taken_r[i].lane == prev_r[i].lane) && (taken_r[i].pkt.slot == prev_r[i].pkt.slot) &&
          (taken_r[i].pkt.gen == prev_r[i].pkt.gen)))
    else
      $error(
          "input %0d: slot %0d of lane %0d committed twice", i, taken_r[i].pkt.slot, taken_r[i].lane
      );

    a_no_commit_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_in_rst[i] |-> !round_nxt[i].valid && !exp_nxt[i].valid)
    else $error("input %0d: commit while in reset", i);

    a_commit_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
        {round_nxt[i].valid, exp_nxt[i].valid}
    ))
    else $error("input %0d: commit decision is unknown", i);

    a_input_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> !(round_r[i].valid && exp_r[i].valid))
    else $error("input %0d: round match and express request committed together", i);
  end

endmodule
