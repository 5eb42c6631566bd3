// Allocator request stage of one input
module iw_alloc_req
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1
) (
    // Lane heads offered by the window, registered
    input req_t [NUM_LANES-1:0] i_req,

    // Input free by the commit, outputs free and open, staging room
    input logic                                 i_in_ok,
    input logic [NUM_OUTS-1:0]                  i_out_ok,
    input logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] i_allow,
    input logic [NUM_OUTS-1:0][    STAGE_W-1:0] i_stage_room,

    // Registered credit and replay-room levels
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] i_cred_lvl,
    input logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            i_room_lvl,

    // Iteration-1 match of this input in the round just ahead
    input match_t i_ahead,

    // Slots of this input committed in an earlier cycle
    input logic [NUM_LANES-1:0][SLOTS-1:0] i_committed,

    // Rotating lane pointer, and the lane that the accept favours
    input logic [   LANE_W-1:0] i_lane_ptr,
    input logic [NUM_LANES-1:0] i_tier_lane,

    // Class each output's grant follows
    input logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] i_class,

    // Reserved classes of each output, and this input's packet that holds a reservation
    input logic [ NUM_OUTS-1:0][NUM_CLASSES-1:0] i_res_busy,
    input logic [NUM_LANES-1:0]                  i_own_lane,
    input logic [ NUM_OUTS-1:0]                  i_own_out,
    input logic [   SLOT_W-1:0]                  i_own_slot,
    input logic [    GEN_W-1:0]                  i_own_gen,

    // One request per output, after the lane choice, with its lane one-hot, whether it is on the
    // output's class, and its accept tier
    output out_req_t [NUM_OUTS-1:0]                o_req,
    output logic     [NUM_OUTS-1:0][NUM_LANES-1:0] o_pick,
    output logic     [NUM_OUTS-1:0]                o_in_class,
    output logic     [NUM_OUTS-1:0][NUM_TIERS-1:0] o_tier,

    // Classes waiting at each output whatever the booking
    output logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] o_waiting,

    // Data lanes whose normal request no candidate has credit for
    output logic [NUM_DATA_VLS-1:0] o_short
);

  localparam int NC = ADAPTIVE_EN ? NUM_CAND : 1;

  // Candidates
  logic [NUM_LANES-1:0][       NC-1:0]               cand_ok;
  logic [NUM_LANES-1:0][       NC-1:0][ CLASS_W-1:0] cand_cls;
  logic [NUM_LANES-1:0][       NC-1:0][NUM_OUTS-1:0] hit;
  logic [NUM_LANES-1:0][       NC-1:0][   LVL_W-1:0] cand_lvl;
  logic [NUM_LANES-1:0][       NC-1:0][  RANK_W-1:0] cand_rank;

  // Lanes
  logic [NUM_LANES-1:0]                              pred_ok;
  logic [NUM_LANES-1:0]                              lane_ok;

  // Lanes per output
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               want;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0][      NC-1:0] want_hot;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0][ CLASS_W-1:0] want_cls;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0][   LVL_W-1:0] want_lvl;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               credit_fit;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               fits;
  logic [NUM_LANES-1:0]                              own_pkt;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               ok;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               pick;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               lane_in_class;
  logic [ NUM_OUTS-1:0][NUM_LANES-1:0]               lane_best;

  logic                                              unused_bits;

  assign unused_bits = ^{i_req, i_ahead};

  // Decode the candidates of every lane head
  // A candidate that repeats an earlier candidate's output is left out.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NC; k++) begin
        cand_ok[l][k] = i_req[l].valid && i_req[l].cand[k].valid &&
            (i_req[l].cand[k].port < PORT_W'(NUM_OUTS)) &&
            ((l == MGMT_LANE) || (i_req[l].cand[k].vl < VL_W'(NUM_DATA_VLS)));
        for (int j = 0; j < k; j++) begin
          if (i_req[l].cand[j].valid && (i_req[l].cand[j].port == i_req[l].cand[k].port)) begin
            cand_ok[l][k] = 1'b0;
          end
        end
        cand_cls[l][k] = (l == MGMT_LANE) ? MGMT_CLASS : CLASS_W'(i_req[l].cand[k].vl);
        for (int o = 0; o < NUM_OUTS; o++) begin
          hit[l][k][o] = cand_ok[l][k] && (i_req[l].cand[k].port == PORT_W'(o));
        end
      end
    end
  end

  // Mask the lanes: kept out after an iteration-1 match, or a dependent whose predecessor
  // can not have committed
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic ahead_lane;
      logic kept_out;
      logic pred_ahead;
      logic pred_done;
      ahead_lane = i_ahead.valid && (i_ahead.lane == LANE_W'(l));
      kept_out = ahead_lane && (i_ahead.pkt.slot == i_req[l].slot) &&
          (i_ahead.pkt.gen == i_req[l].gen);
      pred_ahead = ahead_lane && (i_ahead.pkt.slot == i_req[l].pred_slot) &&
          (i_ahead.pkt.beats <= BEATS_W'(1));
      pred_done = i_committed[l][i_req[l].pred_slot];
      pred_ok[l] = !i_req[l].dep || pred_done || pred_ahead;
      lane_ok[l] = i_in_ok && !kept_out && pred_ok[l];
    end
  end

  // Gather the lanes that want each output
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        want_cls[o][l] = '0;
        for (int k = 0; k < NC; k++) begin
          want_hot[o][l][k] = hit[l][k][o];
          want_cls[o][l] = want_cls[o][l] | ({CLASS_W{hit[l][k][o]}} & cand_cls[l][k]);
        end
        want[o][l] = want_hot[o][l] != '0;
      end
    end
  end

  // Find the lanes that present this input's reserved packet
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      own_pkt[l] = i_own_lane[l] && (i_req[l].slot == i_own_slot) && (i_req[l].gen == i_own_gen);
    end
  end

  // Check credit, replay room, staging room, reservations, and that the output's arbiter would
  // take the class
  // A class the commit would refuse is held back, because its grant would take the output
  // from a class that can go.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        logic room_fit;
        logic stage_fit;
        logic res_ok;
        if ((o == NUM_PORTS) || (l == MGMT_LANE)) begin
          want_lvl[o][l] = LVL_MAX;
        end else begin
          want_lvl[o][l] = i_cred_lvl[o%NUM_PORTS][want_cls[o][l][2:0]];
        end
        credit_fit[o][l] = want_lvl[o][l] >= LVL_W'(i_req[l].credits);
        if (!RETRY_EN || (o == NUM_PORTS)) begin
          room_fit = 1'b1;
        end else begin
          room_fit = i_room_lvl[o%NUM_PORTS] >= ROOM_LVL_W'(i_req[l].beats);
        end
        stage_fit = {1'b0, i_req[l].beats} <= (BEATS_W + 1)'(i_stage_room[o]);
        res_ok = !class_bit(i_res_busy[o], want_cls[o][l]) || (own_pkt[l] && i_own_out[o]);
        fits[o][l] = credit_fit[o][l] && room_fit && res_ok;
        ok[o][l] = want[o][l] && fits[o][l] && stage_fit && lane_ok[l] && i_out_ok[o] &&
            class_bit(i_allow[o], want_cls[o][l]);
      end
    end
  end

  // Choose one lane per output by the lane pointer
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_lane_pick
    iw_alloc_pick #(
        .N(NUM_LANES)
    ) u_lane_pick (
        .i_req  (ok[o]),
        .i_ptr  (i_lane_ptr),
        .o_grant(pick[o])
    );
  end

  // Rank the candidates of each lane by credit, equal levels alike
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NC; k++) begin
        cand_lvl[l][k] = '0;
        for (int o = 0; o < NUM_OUTS; o++) begin
          cand_lvl[l][k] = cand_lvl[l][k] | ({LVL_W{hit[l][k][o]}} & want_lvl[o][l]);
        end
      end
      for (int k = 0; k < NC; k++) begin
        cand_rank[l][k] = '0;
        for (int j = 0; j < NC; j++) begin
          if ((j != k) && cand_ok[l][j] && (cand_lvl[l][j] > cand_lvl[l][k])) begin
            cand_rank[l][k] = cand_rank[l][k] + RANK_W'(1);
          end
        end
      end
    end
  end

  // Find per lane, ahead of the lane choice, whether its request is on the output's class and
  // whether its candidate ranks first
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        logic [RANK_W-1:0] rank;
        rank = '0;
        for (int k = 0; k < NC; k++) begin
          rank = rank | ({RANK_W{want_hot[o][l][k]}} & cand_rank[l][k]);
        end
        lane_best[o][l] = rank == '0;
        lane_in_class[o][l] = class_bit(i_class[o], want_cls[o][l]);
      end
    end
  end

  // Drive one request per output
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_req[o] = '0;
      o_req[o].valid = ok[o] != '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        o_req[o].lane = o_req[o].lane | ({LANE_W{pick[o][l]}} & LANE_W'(l));
        o_req[o].cls  = o_req[o].cls | ({CLASS_W{pick[o][l]}} & want_cls[o][l]);
        for (int k = 0; k < NC; k++) begin
          o_req[o].cand = o_req[o].cand | ({CAND_W{pick[o][l] && want_hot[o][l][k]}} & CAND_W'(k));
          o_req[o].rank = o_req[o].rank | ({RANK_W{pick[o][l] && want_hot[o][l][k]}} &
              cand_rank[l][k]);
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_pick[o] = pick[o];
      o_in_class[o] = (pick[o] & lane_in_class[o]) != '0;
      o_tier[o] = accept_tier((pick[o] & i_tier_lane) != '0, pick[o][MGMT_LANE],
                              (pick[o] & lane_best[o]) != '0);
    end
  end

  // Mark the data lanes whose normal request no candidate has credit for
  // A dependent is left out, because a reservation for it would mask the older packets of its
  // block that it waits for.
  always_comb begin
    for (int l = 0; l < NUM_DATA_VLS; l++) begin
      logic wanted;
      logic covered;
      wanted  = 1'b0;
      covered = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        wanted  = wanted | want[o][l];
        covered = covered | (want[o][l] && credit_fit[o][l]);
      end
      o_short[l] = i_req[l].valid && !i_req[l].dep && wanted && !covered;
    end
  end

  // Gather the classes waiting at each output
  // A dependent whose predecessor can not have committed is left out, because it can only fail.
  // Counted, it kept an output's pass open for its class while its predecessor waited at another
  // output whose pass was held open the same way, and neither pass ever ended.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_waiting[o] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (want[o][l] && fits[o][l] && pred_ok[l]) begin
          o_waiting[o][want_cls[o][l]] = 1'b1;
        end
      end
    end
  end

  // Output checks
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    always_comb begin
      a_lane_onehot :
      assert final ($isunknown(
          {i_req, i_out_ok, i_in_ok, i_lane_ptr}
      ) || ($onehot0(
          pick[o]
      ) && ((pick[o] & ~ok[o]) == '0)))
      else $error("output %0d: lane choice %b of lanes %b", o, pick[o], ok[o]);
    end
  end

endmodule
