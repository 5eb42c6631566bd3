// Allocator request stage of one input
module iw_alloc_req
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1,
    localparam int OUT_W       = $clog2(NUM_OUTS)
) (
    // Lane heads offered by the window, registered
    input req_t [NUM_LANES-1:0] i_req,

    // Registered availability, credit and replay room
    input logic                                              i_in_ok,
    input logic [ NUM_OUTS-1:0]                              i_avail,
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] i_cred_lvl,
    input logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            i_room_lvl,

    // Classes each output would take now
    input logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] i_prefer,

    // Reservations held against starvation
    input logic [NUM_OUTS-1:0]              i_res_valid,
    input logic [NUM_OUTS-1:0][CLASS_W-1:0] i_res_cls,
    input logic [NUM_OUTS-1:0]              i_res_short,
    input logic [NUM_OUTS-1:0]              i_res_mine,
    input logic [NUM_OUTS-1:0][ LANE_W-1:0] i_res_lane,

    // Rotating lane pointer of this input, and each candidate's distance from its output
    // pointer
    input logic [          2:0]                          i_lane_ptr,
    input logic [NUM_LANES-1:0][NUM_CAND-1:0][OUT_W-1:0] i_cand_dist,

    // One request per output, after the lane choice
    output logic [NUM_OUTS-1:0]              o_req,
    output logic [NUM_OUTS-1:0][ LANE_W-1:0] o_lane,
    output logic [NUM_OUTS-1:0][CLASS_W-1:0] o_cls,
    output logic [NUM_OUTS-1:0][ RANK_W-1:0] o_rank,
    output logic [NUM_OUTS-1:0][ CAND_W-1:0] o_cand,

    // Classes with a packet for each output that its credit and room fit, whatever the booking
    output logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] o_waiting,

    // Lanes refused for credit or replay room
    output logic [NUM_LANES-1:0]              o_refused,
    output logic [NUM_LANES-1:0][ PORT_W-1:0] o_ref_out,
    output logic [NUM_LANES-1:0][ CAND_W-1:0] o_ref_cand,
    output logic [NUM_LANES-1:0][CLASS_W-1:0] o_ref_cls
);

  localparam int NC = ADAPTIVE_EN ? NUM_CAND : 1;
  localparam int NUM_DATA_LANES = NUM_LANES - 1;

  // Candidates
  logic [NUM_LANES-1:0][            NC-1:0]               cand_ok;
  logic [NUM_LANES-1:0][            NC-1:0][ CLASS_W-1:0] cand_cls;
  logic [NUM_LANES-1:0][            NC-1:0][NUM_OUTS-1:0] hit;
  logic [NUM_LANES-1:0][            NC-1:0][   LVL_W-1:0] cand_lvl;
  logic [NUM_LANES-1:0][            NC-1:0][   OUT_W-1:0] cand_dist;
  logic [NUM_LANES-1:0][            NC-1:0][  RANK_W-1:0] cand_rank;
  logic [NUM_LANES-1:0][            NC-1:0]               cand_refused;

  // Lanes per output
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               want;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0][  CAND_W-1:0] want_cand;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0][ CLASS_W-1:0] want_cls;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0][   LVL_W-1:0] want_lvl;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0][  RANK_W-1:0] want_rank;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               base;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               fits;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               ok;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               refusal;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               pick;
  logic [ NUM_OUTS-1:0][NUM_DATA_LANES-1:0]               pref_pick;
  logic [ NUM_OUTS-1:0][     NUM_LANES-1:0]               preferred;

  logic                                                   unused_bits;

  assign unused_bits = ^{i_req};

  // Decode the candidates of every lane head
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NC; k++) begin
        cand_ok[l][k] = i_req[l].valid && i_req[l].cand[k].valid &&
            (i_req[l].cand[k].port < PORT_W'(NUM_OUTS)) &&
            ((l == MGMT_LANE) || (i_req[l].cand[k].vl < VL_W'(NUM_DATA_VLS)));
        cand_cls[l][k] = (l == MGMT_LANE) ? MGMT_CLASS : CLASS_W'(i_req[l].cand[k].vl);
        for (int o = 0; o < NUM_OUTS; o++) begin
          hit[l][k][o] = cand_ok[l][k] && (i_req[l].cand[k].port == PORT_W'(o));
        end
      end
    end
  end

  // Gather the lanes that want each output, through their first matching candidate
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        want[o][l]      = 1'b0;
        want_cand[o][l] = '0;
        want_cls[o][l]  = '0;
        for (int k = NC - 1; k >= 0; k--) begin
          if (hit[l][k][o]) begin
            want[o][l]      = 1'b1;
            want_cand[o][l] = CAND_W'(k);
            want_cls[o][l]  = cand_cls[l][k];
          end
        end
      end
    end
  end

  // Check availability, credit, replay room and reservations
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        logic credit_fit;
        logic room_fit;
        logic blocked;
        if ((o == NUM_PORTS) || (l == MGMT_LANE)) begin
          want_lvl[o][l] = LVL_MAX;
        end else begin
          want_lvl[o][l] = i_cred_lvl[o%NUM_PORTS][want_cls[o][l][2:0]];
        end
        credit_fit = want_lvl[o][l] >= LVL_W'(i_req[l].credits);
        if (!RETRY_EN || (o == NUM_PORTS)) begin
          room_fit = 1'b1;
        end else begin
          room_fit = i_room_lvl[o%NUM_PORTS] >= ROOM_LVL_W'(i_req[l].beats);
        end
        blocked = i_res_valid[o] && ((i_res_cls[o] == want_cls[o][l]) || i_res_short[o]) &&
            !(i_res_mine[o] && (i_res_lane[o] == LANE_W'(l)));
        base[o][l] = want[o][l] && i_avail[o] && i_in_ok && !blocked;
        fits[o][l] = credit_fit && room_fit;
        ok[o][l] = base[o][l] && fits[o][l];
        refusal[o][l] = base[o][l] && !fits[o][l];
      end
    end
  end

  // Choose one lane per output: the management lane, then by the lane pointer a lane whose
  // VL the output's arbiter would take now
  // A lane of any other VL is held back, because its match would fail at the commit and
  // would take the input's turn from a lane that can go.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        preferred[o][l] = 1'b0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (want_cls[o][l] == CLASS_W'(c)) begin
            preferred[o][l] = ok[o][l] && i_prefer[o][c];
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_lane_pick
    iw_alloc_pick #(
        .N(NUM_DATA_LANES)
    ) u_pref_pick (
        .i_req  (preferred[o][NUM_DATA_LANES-1:0]),
        .i_ptr  (i_lane_ptr),
        .o_grant(pref_pick[o])
    );

    assign pick[o] = ok[o][MGMT_LANE] ? NUM_LANES'(1) << MGMT_LANE : {1'b0, pref_pick[o]};
  end

  // Rank the candidates of each lane by credit, then by the output pointer
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NC; k++) begin
        cand_lvl[l][k] = '0;
        for (int o = 0; o < NUM_OUTS; o++) begin
          cand_lvl[l][k] = cand_lvl[l][k] | ({LVL_W{hit[l][k][o]}} & want_lvl[o][l]);
        end
        cand_dist[l][k] = i_cand_dist[l][k];
      end
      for (int k = 0; k < NC; k++) begin
        cand_rank[l][k] = '0;
        for (int j = 0; j < NC; j++) begin
          if ((j != k) && cand_ok[l][j] &&
              ((cand_lvl[l][j] > cand_lvl[l][k]) ||
               ((cand_lvl[l][j] == cand_lvl[l][k]) &&
                ((cand_dist[l][j] < cand_dist[l][k]) ||
                 ((cand_dist[l][j] == cand_dist[l][k]) && (j < k)))))) begin
            cand_rank[l][k] = cand_rank[l][k] + RANK_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        want_rank[o][l] = '0;
        for (int k = 0; k < NC; k++) begin
          if (want_cand[o][l] == CAND_W'(k)) begin
            want_rank[o][l] = cand_rank[l][k];
          end
        end
      end
    end
  end

  // Drive one request per output
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_req[o]  = pick[o] != '0;
      o_lane[o] = '0;
      o_cls[o]  = '0;
      o_rank[o] = '0;
      o_cand[o] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        o_lane[o] = o_lane[o] | ({LANE_W{pick[o][l]}} & LANE_W'(l));
        o_cls[o]  = o_cls[o] | ({CLASS_W{pick[o][l]}} & want_cls[o][l]);
        o_rank[o] = o_rank[o] | ({RANK_W{pick[o][l]}} & want_rank[o][l]);
        o_cand[o] = o_cand[o] | ({CAND_W{pick[o][l]}} & want_cand[o][l]);
      end
    end
  end

  // Gather the classes waiting at each output
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_waiting[o] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (want[o][l] && fits[o][l]) begin
          o_waiting[o][want_cls[o][l]] = 1'b1;
        end
      end
    end
  end

  // Report lanes refused for credit or room alone, with their first such candidate
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic any_ok;
      logic any_refusal;
      any_ok      = 1'b0;
      any_refusal = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        any_ok      = any_ok || ok[o][l];
        any_refusal = any_refusal || refusal[o][l];
      end
      for (int k = 0; k < NC; k++) begin
        cand_refused[l][k] = 1'b0;
        for (int o = 0; o < NUM_OUTS; o++) begin
          cand_refused[l][k] = cand_refused[l][k] || (hit[l][k][o] && refusal[o][l]);
        end
      end
      o_refused[l]  = any_refusal && !any_ok;
      o_ref_out[l]  = '0;
      o_ref_cand[l] = '0;
      o_ref_cls[l]  = '0;
      for (int k = NC - 1; k >= 0; k--) begin
        if (cand_refused[l][k]) begin
          o_ref_out[l]  = i_req[l].cand[k].port;
          o_ref_cand[l] = CAND_W'(k);
          o_ref_cls[l]  = cand_cls[l][k];
        end
      end
    end
  end

  // Output checks
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    always_comb begin
      a_lane_onehot :
      assert final ($isunknown(
          {i_req, i_avail, i_in_ok}
      ) || ($onehot0(
          pick[o]
      ) && ((pick[o] & ~ok[o]) == '0) && (o_req[o] == (pick[o] != '0))))
      else $error("output %0d: lane choice %b of lanes %b", o, pick[o], ok[o]);

      a_request_available :
      assert final ($isunknown({i_req, i_avail, i_in_ok}) || !o_req[o] || (i_avail[o] && i_in_ok))
      else $error("request to output %0d that is not available", o);
    end
  end

endmodule
