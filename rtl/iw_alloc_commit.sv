// Allocator commit stage
module iw_alloc_commit
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Round matches
    input match_t [NUM_PORTS-1:0] i_match,
    input logic   [ NUM_OUTS-1:0] i_round_at_out,

    // Express requests
    input req_t [NUM_PORTS-1:0]             i_exp,
    input logic [NUM_PORTS-1:0][LANE_W-1:0] i_exp_lane,

    // Window slots
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Credit and replay room of every output
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,
    input logic [NUM_PORTS-1:0][      REPLAY_W:0]               i_replay_room,

    // Inputs and outputs
    input logic [NUM_PORTS-1:0] i_in_rst,
    input logic [NUM_PORTS-1:0] i_in_room,
    input logic [ NUM_OUTS-1:0] i_out_room,
    input logic [ NUM_OUTS-1:0] i_out_exp_room,
    input logic [ NUM_OUTS-1:0] i_out_usable,

    // VL arbiter state
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_high,
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_low,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_high,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_low,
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

    // Commits to the windows and queues
    output commit_t    [NUM_PORTS-1:0] o_commit,
    output logic       [NUM_PORTS-1:0] o_in_push,
    output in_entry_t  [NUM_PORTS-1:0] o_in_entry,
    output logic       [ NUM_OUTS-1:0] o_out_push,
    output out_entry_t [ NUM_OUTS-1:0] o_out_entry,

    // Charges, registered
    output charge_t [NUM_PORTS-1:0] o_charge,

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
  localparam int LANE_IDX_W = $clog2(NUM_LANES);

  // Charges of the last cycle, not yet in the credit and room inputs
  charge_t  [NUM_PORTS-1:0]                charge_r;
  charge_t  [NUM_PORTS-1:0]                charge_nxt;

  // Commit of each input in the last cycle
  logic     [NUM_PORTS-1:0]                last_valid_r;
  logic     [NUM_PORTS-1:0][   PORT_W-1:0] last_out_r;
  logic     [NUM_PORTS-1:0][   LANE_W-1:0] last_lane_r;
  logic     [NUM_PORTS-1:0][   SLOT_W-1:0] last_slot_r;
  logic     [NUM_PORTS-1:0][    GEN_W-1:0] last_gen_r;
  logic     [NUM_PORTS-1:0][  CLASS_W-1:0] last_cls_r;

  // Round checks
  logic     [NUM_PORTS-1:0]                round_live;
  logic     [NUM_PORTS-1:0]                round_fit;
  logic     [NUM_PORTS-1:0]                round_ok;

  // Express checks
  logic     [NUM_PORTS-1:0]                exp_hit;
  logic     [NUM_PORTS-1:0][   CAND_W-1:0] exp_cand;
  logic     [NUM_PORTS-1:0][  CLASS_W-1:0] exp_cls;
  logic     [NUM_PORTS-1:0][ CREDIT_W-1:0] exp_credit;
  logic     [NUM_PORTS-1:0][   REPLAY_W:0] exp_room;
  logic     [NUM_PORTS-1:0]                exp_ok;

  // Decisions
  logic     [NUM_PORTS-1:0]                take_round;
  logic     [NUM_PORTS-1:0]                take_exp;
  logic     [NUM_PORTS-1:0][  CLASS_W-1:0] take_cls;
  logic     [NUM_PORTS-1:0][   PORT_W-1:0] take_out;
  pkt_t     [NUM_PORTS-1:0]                take_pkt;
  arb_tag_t [NUM_PORTS-1:0]                take_tag;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0] out_from;

  logic                                    unused_bits;

  assign unused_bits = ^{i_exp};

  // Credit the previous charge leaves on a VL
  function automatic logic [CREDIT_W-1:0] credit_left(
      input logic [CREDIT_W-1:0] credit, input logic pend_valid, input logic [VL_W-1:0] pend_vl,
      input logic [PKT_CREDITS_W-1:0] pend_credits, input logic [CLASS_W-1:0] cls);
    logic [CREDIT_W-1:0] used;
    used = (pend_valid && (pend_vl == class_vl(cls))) ? CREDIT_W'(pend_credits) : '0;
    return (credit > used) ? credit - used : '0;
  endfunction

  // Replay room the previous charge leaves
  function automatic logic [REPLAY_W:0] room_left(
      input logic [REPLAY_W:0] room, input logic pend_valid, input logic [BEATS_W-1:0] pend_beats);
    logic [REPLAY_W:0] used;
    used = pend_valid ? (REPLAY_W + 1)'(pend_beats) : '0;
    return (room > used) ? room - used : '0;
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

  // Check every round match against exact state
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_OUTS-1:0] out_hot;
      logic [LANE_IDX_W-1:0] lane;
      logic ext;
      logic out_ok;
      logic credit_ok;
      logic room_ok;
      logic arb_ok;
      int o;
      lane = LANE_IDX_W'(i_match[i].lane);
      o    = int'(i_match[i].out);
      ext  = i_match[i].out < PORT_W'(NUM_PORTS);
      for (int n = 0; n < NUM_OUTS; n++) begin
        out_hot[n] = i_match[i].out == PORT_W'(n);
      end

      round_live[i] = (i_match[i].lane < LANE_W'(NUM_LANES)) && i_slot_live[i][lane][i_match[i].pkt.slot] &&
          (i_slot_gen[i][lane][i_match[i].pkt.slot] == i_match[i].pkt.gen) &&
          !(last_valid_r[i] && (last_lane_r[i] == i_match[i].lane) && (last_slot_r[i] == i_match[i].pkt.slot) &&
            (last_gen_r[i] == i_match[i].pkt.gen));

      out_ok = (out_hot & i_out_usable & i_out_room) != '0;
      credit_ok = 1'b1;
      room_ok = 1'b1;
      arb_ok = 1'b1;
      if (ext) begin
        if (i_match[i].cls != MGMT_CLASS) begin
          credit_ok = credit_left(
            i_credit[o%NUM_PORTS][i_match[i].cls[2:0]],
            charge_r[o%NUM_PORTS].valid,
            charge_r[o%NUM_PORTS].vl,
            charge_r[o%NUM_PORTS].credits,
            i_match[i].cls
          ) >= CREDIT_W'(i_match[i].pkt.credits);
        end
        if (RETRY_EN) begin
          room_ok = room_left(i_replay_room[o%NUM_PORTS], charge_r[o%NUM_PORTS].valid,
                              charge_r[o%NUM_PORTS].beats) >= (REPLAY_W + 1)'(i_match[i].pkt.beats);
        end
        if (!i_match[i].forced && (i_match[i].cls != MGMT_CLASS)) begin
          if (i_match[i].tag.tbl == TBL_HIGH) begin
            arb_ok = (i_match[i].tag.pass == i_pass_high[o%NUM_PORTS] + PASS_W'(1)) ||
                i_fresh_high[o%NUM_PORTS][i_match[i].cls[2:0]];
          end else if (i_match[i].tag.tbl == TBL_LOW) begin
            arb_ok = (i_match[i].tag.pass == i_pass_low[o%NUM_PORTS] + PASS_W'(1)) ||
                i_fresh_low[o%NUM_PORTS][i_match[i].cls[2:0]];
          end
        end
      end

      round_fit[i] = credit_ok && room_ok;
      round_ok[i]  = i_match[i].valid && !i_in_rst[i] && i_in_room[i] && out_ok && round_live[i] &&
          credit_ok && room_ok && arb_ok &&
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

  // Check every express request against the output of the input's last commit
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_OUTS-1:0] out_hot;
      logic [LANE_IDX_W-1:0] lane;
      logic ext;
      logic live;
      logic credit_ok;
      logic room_ok;
      logic arb_ok;
      int o;
      lane = LANE_IDX_W'(i_exp_lane[i]);
      o    = int'(last_out_r[i]);
      ext  = last_out_r[i] < PORT_W'(NUM_PORTS);
      for (int n = 0; n < NUM_OUTS; n++) begin
        out_hot[n] = last_out_r[i] == PORT_W'(n);
      end

      // Credit and room left for the class of the last commit
      if (ext) begin
        exp_credit[i] = credit_left(
          i_credit[o%NUM_PORTS][last_cls_r[i][2:0]],
          charge_r[o%NUM_PORTS].valid,
          charge_r[o%NUM_PORTS].vl,
          charge_r[o%NUM_PORTS].credits,
          last_cls_r[i]
        );
        exp_room[i] = room_left(i_replay_room[o%NUM_PORTS], charge_r[o%NUM_PORTS].valid,
                                charge_r[o%NUM_PORTS].beats);
      end else begin
        exp_credit[i] = '1;
        exp_room[i]   = '1;
      end

      // Candidate for that output
      exp_hit[i]  = 1'b0;
      exp_cand[i] = '0;
      exp_cls[i]  = '0;
      for (int k = NC - 1; k >= 0; k--) begin
        if (i_exp[i].cand[k].valid && (i_exp[i].cand[k].port == last_out_r[i])) begin
          exp_hit[i] = 1'b1;
          exp_cand[i] = CAND_W'(k);
          exp_cls[i]  = (i_exp_lane[i] == LANE_W'(MGMT_LANE)) ? MGMT_CLASS :
              CLASS_W'(i_exp[i].cand[k].vl);
        end
      end

      live = (i_exp_lane[i] < LANE_W'(NUM_LANES)) && i_slot_live[i][lane][i_exp[i].slot] &&
          (i_slot_gen[i][lane][i_exp[i].slot] == i_exp[i].gen) &&
          !((last_lane_r[i] == i_exp_lane[i]) && (last_slot_r[i] == i_exp[i].slot) &&
            (last_gen_r[i] == i_exp[i].gen));

      credit_ok = (last_cls_r[i] == MGMT_CLASS) || (exp_credit[i] >= CREDIT_W'(i_exp[i].credits));
      room_ok = !RETRY_EN || (exp_room[i] >= (REPLAY_W + 1)'(i_exp[i].beats));
      arb_ok = !ext || i_exp_ok[o%NUM_PORTS][last_cls_r[i]];

      exp_ok[i] = last_valid_r[i] && i_exp[i].valid && (i_exp_lane[i] == last_lane_r[i]) &&
          exp_hit[i] && (exp_cls[i] == last_cls_r[i]) && live && !i_in_rst[i] &&
          i_in_room[i] && ((out_hot & i_out_usable & i_out_exp_room) != '0) && credit_ok &&
          room_ok && arb_ok && !i_match[i].valid && ((out_hot & i_round_at_out) == '0) &&
          !reserved_away(out_hot, PORT_W'(i), i_exp_lane[i], i_exp[i].slot, i_exp[i].gen,
                         exp_cls[i]);
    end
  end

  // Take the round match, else the express request
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      take_round[i] = round_ok[i];
      take_exp[i]   = exp_ok[i];
      if (take_round[i]) begin
        take_cls[i] = i_match[i].cls;
        take_out[i] = i_match[i].out;
        take_pkt[i] = i_match[i].pkt;
        take_tag[i] = i_match[i].forced ? '{tbl: TBL_NONE, pass: '0} : i_match[i].tag;
      end else begin
        take_cls[i] = exp_cls[i];
        take_out[i] = last_out_r[i];
        take_pkt[i] = '{
            slot: i_exp[i].slot,
            gen: i_exp[i].gen,
            head: i_exp[i].head,
            beats: i_exp[i].beats,
            credits: i_exp[i].credits
        };
        take_tag[i] = (last_cls_r[i] == MGMT_CLASS) ?
        '{tbl: TBL_NONE, pass: '0}
        : i_exp_tag[int'(last_out_r[i])%NUM_PORTS][last_cls_r[i][2:0]];
      end
      if (take_cls[i] == MGMT_CLASS) begin
        take_tag[i] = '{tbl: TBL_NONE, pass: '0};
      end

      o_commit[i].valid = take_round[i] || take_exp[i];
      o_commit[i].lane = take_round[i] ? i_match[i].lane : i_exp_lane[i];
      o_commit[i].slot = take_pkt[i].slot;
      o_commit[i].cand = take_round[i] ? i_match[i].cand : exp_cand[i];
      o_commit[i].express = !take_round[i] && take_exp[i];

      o_in_push[i] = o_commit[i].valid;
      o_in_entry[i] = '{
          out: take_out[i],
          head: take_pkt[i].head,
          beats: take_pkt[i].beats,
          vl: class_vl(take_cls[i])
      };
    end
  end

  // Gather the commits of every output
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_out_push[o]  = 1'b0;
      o_out_entry[o] = '0;
      out_from[o]    = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (o_commit[i].valid && (take_out[i] == PORT_W'(o))) begin
          out_from[o][i] = 1'b1;
          o_out_push[o] = 1'b1;
          o_out_entry[o] = '{
              src: PORT_W'(i),
              vl: class_vl(take_cls[i]),
              credits: take_pkt[i].credits,
              beats: take_pkt[i].beats
          };
        end
      end
    end
  end

  // Charge and update the arbiter of each external output
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      charge_nxt[o]    = '0;
      o_upd_valid[o]   = 1'b0;
      o_upd_cls[o]     = '0;
      o_upd_tag[o]     = '{tbl: TBL_NONE, pass: '0};
      o_upd_credits[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (out_from[o][i]) begin
          charge_nxt[o] = '{
              valid: 1'b1,
              vl: class_vl(take_cls[i]),
              credits: (take_cls[i] == MGMT_CLASS) ? '0 : take_pkt[i].credits,
              beats: take_pkt[i].beats
          };
          o_upd_valid[o] = 1'b1;
          o_upd_cls[o] = take_cls[i];
          o_upd_tag[o] = take_tag[i];
          o_upd_credits[o] = take_pkt[i].credits;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r     <= '0;
      last_valid_r <= '0;
    end else begin
      charge_r <= charge_nxt;
      for (int i = 0; i < NUM_PORTS; i++) begin
        last_valid_r[i] <= o_commit[i].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (o_commit[i].valid) begin
        last_out_r[i]  <= take_out[i];
        last_lane_r[i] <= o_commit[i].lane;
        last_slot_r[i] <= take_pkt[i].slot;
        last_gen_r[i]  <= take_pkt[i].gen;
        last_cls_r[i]  <= take_cls[i];
      end
    end
  end

  assign o_charge = charge_r;

  // Report commits and credit refusals
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_done[i]     = o_commit[i].valid;
      o_fail[i]     = i_match[i].valid && round_live[i] && !round_fit[i];
      o_evt_lane[i] = o_commit[i].lane;
      o_evt_slot[i] = take_pkt[i].slot;
      o_evt_gen[i]  = take_pkt[i].gen;
      if (o_fail[i]) begin
        o_evt_lane[i] = i_match[i].lane;
        o_evt_slot[i] = i_match[i].pkt.slot;
        o_evt_gen[i]  = i_match[i].pkt.gen;
      end
    end
  end

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    a_output_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(out_from[o]))
    else $error("output %0d booked by inputs %b in one commit cycle", o, out_from[o]);

    a_output_usable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_out_push[o] |-> i_out_usable[o] && i_out_room[o])
    else $error("commit to output %0d, down or without queue room", o);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_credit_checks
    a_within_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && charge_nxt[o].valid && (charge_nxt[o].vl != MGMT_VL) |->
        {1'b0, i_credit[o][charge_nxt[o].vl[2:0]]} >=
        (CREDIT_W + 1)'(charge_nxt[o].credits) +
        ((charge_r[o].valid && (charge_r[o].vl == charge_nxt[o].vl)) ?
         (CREDIT_W + 1)'(charge_r[o].credits) : '0))
    else
      $error(
          "output %0d: commit of %0d credits on VL %0d beyond credit %0d",
          o,
          charge_nxt[o].credits,
          charge_nxt[o].vl,
          i_credit[o][charge_nxt[o].vl[2:0]]
      );

    if (RETRY_EN) begin : g_room
      a_within_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && charge_nxt[o].valid |->
          {1'b0, i_replay_room[o]} >= (REPLAY_W + 2)'(charge_nxt[o].beats) +
          (charge_r[o].valid ? (REPLAY_W + 2)'(charge_r[o].beats) : '0))
      else
        $error(
            "output %0d: commit of %0d beats beyond replay room %0d",
            o,
            charge_nxt[o].beats,
            i_replay_room[o]
        );
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_input_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> !(take_round[i] && take_exp[i]))
    else $error("input %0d: round match and express request committed together", i);

    a_slot_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_commit[i].valid && last_valid_r[i] |->
        !((o_commit[i].lane == last_lane_r[i]) && (take_pkt[i].slot == last_slot_r[i]) &&
          (take_pkt[i].gen == last_gen_r[i])))
    else
      $error(
          "input %0d: slot %0d of lane %0d committed twice", i, take_pkt[i].slot, o_commit[i].lane
      );

    a_slot_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_commit[i].valid |->
        i_slot_live[i][LANE_IDX_W'(o_commit[i].lane)][take_pkt[i].slot] &&
        (i_slot_gen[i][LANE_IDX_W'(o_commit[i].lane)][take_pkt[i].slot] == take_pkt[i].gen))
    else $error("input %0d: commit of a slot that is empty or of another generation", i);

    a_no_commit_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_in_rst[i] |-> !o_commit[i].valid)
    else $error("input %0d: commit while in reset", i);
  end

endmodule
