// Allocator round pipeline
module iw_alloc_round
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1,
    localparam int IN_W        = $clog2(NUM_PORTS),
    localparam int OUT_W       = $clog2(NUM_OUTS),
    localparam int INFL_W      = PKT_CREDITS_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window requests
    input req_t [NUM_PORTS-1:0][NUM_LANES-1:0] i_req,

    // Registered availability, credit and replay room
    input logic [NUM_PORTS-1:0]                              i_in_ok,
    input logic [ NUM_OUTS-1:0]                              i_avail,
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] i_cred_lvl,
    input logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            i_room_lvl,

    // Reservations and their forced matches
    input logic [ NUM_OUTS-1:0]              i_res_valid,
    input logic [ NUM_OUTS-1:0][CLASS_W-1:0] i_res_cls,
    input logic [ NUM_OUTS-1:0]              i_res_short,
    input logic [ NUM_OUTS-1:0][ PORT_W-1:0] i_res_in,
    input logic [ NUM_OUTS-1:0][ LANE_W-1:0] i_res_lane,
    input logic [NUM_PORTS-1:0]              i_force,
    input logic [NUM_PORTS-1:0][ PORT_W-1:0] i_force_out,
    input logic [NUM_PORTS-1:0][ LANE_W-1:0] i_force_lane,
    input logic [NUM_PORTS-1:0][ CAND_W-1:0] i_force_cand,
    input logic [NUM_PORTS-1:0][CLASS_W-1:0] i_force_cls,
    input pkt_t [NUM_PORTS-1:0]              i_force_pkt,

    // VL arbiter ranking of each output
    input logic     [NUM_OUTS-1:0][ NUM_CLASSES-1:0][NUM_CLASSES-1:0] i_before,
    input logic     [NUM_OUTS-1:0][ NUM_CLASSES-1:0]                  i_prefer,
    input arb_tag_t [NUM_OUTS-1:0][NUM_DATA_VLS-1:0]                  i_tag,

    // Matches at the commit stage
    output match_t [NUM_PORTS-1:0] o_match,
    output logic   [ NUM_OUTS-1:0] o_round_at_out,

    // Known matches not yet committed, for the availability prediction
    output logic [NUM_PORTS-1:0][1:0] o_infl_in,
    output logic [ NUM_OUTS-1:0][1:0] o_infl_out,

    // Classes waiting at each output whatever the booking, and credits of grants and matches
    // not yet committed
    output logic [NUM_OUTS-1:0][ NUM_CLASSES-1:0]             o_has,
    output logic [NUM_OUTS-1:0][NUM_DATA_VLS-1:0][INFL_W-1:0] o_infl_vl,

    // Lanes refused for credit or room, one cycle after the request stage
    output logic [NUM_PORTS-1:0][NUM_LANES-1:0]              o_ref,
    output logic [NUM_PORTS-1:0][NUM_LANES-1:0][ PORT_W-1:0] o_ref_out,
    output logic [NUM_PORTS-1:0][NUM_LANES-1:0][ CAND_W-1:0] o_ref_cand,
    output logic [NUM_PORTS-1:0][NUM_LANES-1:0][CLASS_W-1:0] o_ref_cls,
    output pkt_t [NUM_PORTS-1:0][NUM_LANES-1:0]              o_ref_pkt
);

  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0] matrix_t;
  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0][LANE_W-1:0] lane_matrix_t;
  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0][CLASS_W-1:0] cls_matrix_t;
  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0][RANK_W-1:0] rank_matrix_t;
  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0][CAND_W-1:0] cand_matrix_t;
  typedef pkt_t [NUM_PORTS-1:0][NUM_LANES-1:0] pkt_matrix_t;
  typedef logic [NUM_PORTS-1:0][NUM_OUTS-1:0][NUM_CLASSES-1:0] wait_matrix_t;

  // Registered window requests and forced matches
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          req_valid_r;
  logic         [NUM_PORTS-1:0]                                           force_offered;
  logic         [NUM_PORTS-1:0]                                           force_r;
  logic         [NUM_PORTS-1:0][     PORT_W-1:0]                          force_out_r;
  logic         [NUM_PORTS-1:0][     LANE_W-1:0]                          force_lane_r;
  logic         [NUM_PORTS-1:0][     CAND_W-1:0]                          force_cand_r;
  logic         [NUM_PORTS-1:0][    CLASS_W-1:0]                          force_cls_r;
  req_t         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          req_r;
  req_t         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          req_view;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][NUM_CAND-1:0][OUT_W-1:0] dist_r;

  // Request stage
  matrix_t                                                                s0_req;
  lane_matrix_t                                                           s0_lane;
  cls_matrix_t                                                            s0_cls;
  rank_matrix_t                                                           s0_rank;
  cand_matrix_t                                                           s0_cand;
  pkt_matrix_t                                                            s0_pkt;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          s0_ref;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][  PORT_W-1:0]            s0_ref_out;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][  CAND_W-1:0]            s0_ref_cand;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][ CLASS_W-1:0]            s0_ref_cls;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          force_hot;
  logic         [ NUM_OUTS-1:0]                                           force_col;
  wait_matrix_t                                                           s0_waiting;
  logic         [ NUM_OUTS-1:0][NUM_CLASSES-1:0]                          waiting_r;

  // Stage 1: first grant
  matrix_t                                                                r1_req;
  lane_matrix_t                                                           r1_lane;
  cls_matrix_t                                                            r1_cls;
  rank_matrix_t                                                           r1_rank;
  cand_matrix_t                                                           r1_cand;
  pkt_matrix_t                                                            r1_pkt;
  logic         [NUM_PORTS-1:0]                                           r1_force;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          r1_force_hot;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          r1_ref;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][  PORT_W-1:0]            r1_ref_out;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][  CAND_W-1:0]            r1_ref_cand;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0][ CLASS_W-1:0]            r1_ref_cls;
  logic         [ NUM_OUTS-1:0][  NUM_PORTS-1:0]                          grant1;
  logic         [ NUM_OUTS-1:0][NUM_CLASSES-1:0]                          win1;
  logic         [ NUM_OUTS-1:0][NUM_CLASSES-1:0]                          has1;
  arb_tag_t     [ NUM_OUTS-1:0]                                           tag1;

  // Stage 2: first accept
  matrix_t                                                                r2_req;
  lane_matrix_t                                                           r2_lane;
  cls_matrix_t                                                            r2_cls;
  rank_matrix_t                                                           r2_rank;
  cand_matrix_t                                                           r2_cand;
  pkt_matrix_t                                                            r2_pkt;
  logic         [NUM_PORTS-1:0]                                           r2_force;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          r2_force_hot;
  logic         [ NUM_OUTS-1:0][  NUM_PORTS-1:0]                          r2_grant;
  arb_tag_t     [ NUM_OUTS-1:0]                                           r2_tag;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          acc1;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          acc1_lane;
  match_t       [NUM_PORTS-1:0]                                           m1;

  // Stage 3: second grant
  matrix_t                                                                r3_req;
  lane_matrix_t                                                           r3_lane;
  cls_matrix_t                                                            r3_cls;
  rank_matrix_t                                                           r3_rank;
  cand_matrix_t                                                           r3_cand;
  pkt_matrix_t                                                            r3_pkt;
  match_t       [NUM_PORTS-1:0]                                           r3_m1;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          r3_m1_hot;
  logic         [ NUM_OUTS-1:0]                                           r3_out_taken;
  logic         [ NUM_OUTS-1:0][  NUM_PORTS-1:0]                          req2;
  logic         [ NUM_OUTS-1:0][  NUM_PORTS-1:0]                          grant2;
  logic         [ NUM_OUTS-1:0][NUM_CLASSES-1:0]                          win2;
  logic         [ NUM_OUTS-1:0][NUM_CLASSES-1:0]                          has2;
  arb_tag_t     [ NUM_OUTS-1:0]                                           tag2;

  // Stage 4: second accept
  lane_matrix_t                                                           r4_lane;
  cls_matrix_t                                                            r4_cls;
  rank_matrix_t                                                           r4_rank;
  cand_matrix_t                                                           r4_cand;
  pkt_matrix_t                                                            r4_pkt;
  match_t       [NUM_PORTS-1:0]                                           r4_m1;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          r4_m1_hot;
  logic         [ NUM_OUTS-1:0]                                           r4_out_taken;
  logic         [ NUM_OUTS-1:0][  NUM_PORTS-1:0]                          r4_grant;
  arb_tag_t     [ NUM_OUTS-1:0]                                           r4_tag;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          acc2;
  logic         [NUM_PORTS-1:0][  NUM_LANES-1:0]                          acc2_lane;
  match_t       [NUM_PORTS-1:0]                                           m2;

  // Stage 5: commit
  match_t       [NUM_PORTS-1:0]                                           r5_match;
  logic         [NUM_PORTS-1:0][   NUM_OUTS-1:0]                          r5_hot;

  // Rotating pointers
  logic         [ NUM_OUTS-1:0][       IN_W-1:0]                          grant_ptr_r;
  logic         [NUM_PORTS-1:0][            2:0]                          lane_ptr_r;
  logic         [NUM_PORTS-1:0][      OUT_W-1:0]                          out_ptr_r;

  logic         [ NUM_OUTS-1:0]                                           req_any;
  logic         [ NUM_OUTS-1:0]                                           force_clash;

  logic                                                                   unused_bits;

  assign unused_bits = ^{has1, has2};

  // Index of the single set bit of a vector
  function automatic logic [PORT_W-1:0] index_of(input logic [NUM_OUTS-1:0] hot);
    logic [PORT_W-1:0] idx;
    idx = '0;
    for (int n = 0; n < NUM_OUTS; n++) begin
      if (hot[n]) begin
        idx = idx | PORT_W'(n);
      end
    end
    return idx;
  endfunction

  // Credits of the packet on one lane
  function automatic logic [PKT_CREDITS_W-1:0] lane_credits(input pkt_t [NUM_LANES-1:0] pkts,
                                                            input logic [LANE_W-1:0] lane);
    logic [PKT_CREDITS_W-1:0] credits;
    credits = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane == LANE_W'(l)) begin
        credits = pkts[l].credits;
      end
    end
    return credits;
  endfunction

  // Register the window requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          req_valid_r[i][l] <= i_req[i][l].valid;
        end
      end
    end
  end

  // Register each candidate's distance from the output pointer with the request
  // The pointer is the one of the cycle before, which only delays the tie-break.
  always_ff @(posedge i_clk) begin
    req_r <= i_req;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int k = 0; k < NUM_CAND; k++) begin
          logic [OUT_W:0] port;
          port = (OUT_W + 1)'(i_req[i][l].cand[k].port);
          if (port >= (OUT_W + 1)'(out_ptr_r[i])) begin
            dist_r[i][l][k] <= OUT_W'(port - (OUT_W + 1)'(out_ptr_r[i]));
          end else begin
            dist_r[i][l][k] <= OUT_W'(port + (OUT_W + 1)'(NUM_OUTS) - (OUT_W + 1)'(out_ptr_r[i]));
          end
        end
      end
    end
  end

  // Force an armed reservation when the window offers its packet with the reserved output
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      force_offered[i] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if ((i_force_lane[i] == LANE_W'(l)) && i_req[i][l].valid &&
            (i_req[i][l].slot == i_force_pkt[i].slot) && (i_req[i][l].gen == i_force_pkt[i].gen)) begin
          for (int k = 0; k < NUM_CAND; k++) begin
            if ((i_force_cand[i] == CAND_W'(k)) && i_req[i][l].cand[k].valid &&
                (i_req[i][l].cand[k].port == i_force_out[i])) begin
              force_offered[i] = i_force[i];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r <= '0;
    end else begin
      force_r <= force_offered;
    end
  end

  always_ff @(posedge i_clk) begin
    force_out_r  <= i_force_out;
    force_lane_r <= i_force_lane;
    force_cand_r <= i_force_cand;
    force_cls_r  <= i_force_cls;
  end

  always_comb begin
    req_view = req_r;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        req_view[i][l].valid = req_valid_r[i][l];
      end
    end
  end

  // Request stage of every input
  // The reservations are matched to the input here, so every request stage is alike.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req
    logic [NUM_OUTS-1:0] res_mine;

    always_comb begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        res_mine[o] = i_res_in[o] == PORT_W'(i);
      end
    end

    iw_alloc_req #(
        .NUM_PORTS  (NUM_PORTS),
        .ADAPTIVE_EN(ADAPTIVE_EN),
        .RETRY_EN   (RETRY_EN)
    ) u_req (
        .i_req      (req_view[i]),
        .i_in_ok    (i_in_ok[i] && !force_r[i]),
        .i_avail    (i_avail & ~force_col),
        .i_prefer   (i_prefer),
        .i_cred_lvl (i_cred_lvl),
        .i_room_lvl (i_room_lvl),
        .i_res_valid(i_res_valid),
        .i_res_cls  (i_res_cls),
        .i_res_short(i_res_short),
        .i_res_mine (res_mine),
        .i_res_lane (i_res_lane),
        .i_lane_ptr (lane_ptr_r[i]),
        .i_cand_dist(dist_r[i]),
        .o_req      (s0_req[i]),
        .o_lane     (s0_lane[i]),
        .o_cls      (s0_cls[i]),
        .o_rank     (s0_rank[i]),
        .o_cand     (s0_cand[i]),
        .o_waiting  (s0_waiting[i]),
        .o_refused  (s0_ref[i]),
        .o_ref_out  (s0_ref_out[i]),
        .o_ref_cand (s0_ref_cand[i]),
        .o_ref_cls  (s0_ref_cls[i])
    );
  end

  // Place the forced matches of reservations
  always_comb begin
    force_col = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        force_hot[i][o] = force_r[i] && (force_out_r[i] == PORT_W'(o));
      end
      force_col = force_col | force_hot[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        s0_pkt[i][l] = '{
            slot: req_r[i][l].slot,
            gen: req_r[i][l].gen,
            head: req_r[i][l].head,
            beats: req_r[i][l].beats,
            credits: req_r[i][l].credits
        };
      end
    end
  end

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_req   <= '0;
      r1_force <= '0;
      r1_ref   <= '0;
    end else begin
      r1_req   <= s0_req;
      r1_force <= force_r;
      r1_ref   <= s0_ref;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_pkt       <= s0_pkt;
    r1_force_hot <= force_hot;
    r1_ref_out   <= s0_ref_out;
    r1_ref_cand  <= s0_ref_cand;
    r1_ref_cls   <= s0_ref_cls;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (force_hot[i][o]) begin
          r1_lane[i][o] <= force_lane_r[i];
          r1_cls[i][o]  <= force_cls_r[i];
          r1_rank[i][o] <= '0;
          r1_cand[i][o] <= force_cand_r[i];
        end else begin
          r1_lane[i][o] <= s0_lane[i][o];
          r1_cls[i][o]  <= s0_cls[i][o];
          r1_rank[i][o] <= s0_rank[i][o];
          r1_cand[i][o] <= s0_cand[i][o];
        end
      end
    end
  end

  // First grant of every output
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_grant1
    logic [NUM_PORTS-1:0] col_req;
    logic [NUM_PORTS-1:0][CLASS_W-1:0] col_cls;

    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        col_req[i] = r1_req[i][o];
        col_cls[i] = r1_cls[i][o];
      end
    end

    iw_alloc_grant #(
        .NUM_PORTS(NUM_PORTS)
    ) u_grant (
        .i_rst_n (i_rst_n),
        .i_req   (col_req),
        .i_cls   (col_cls),
        .i_before(i_before[o]),
        .i_ptr   (grant_ptr_r[o]),
        .o_grant (grant1[o]),
        .o_win   (win1[o]),
        .o_has   (has1[o])
    );
  end

  // Gather the classes waiting at each output for the VL arbiters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        logic [NUM_CLASSES-1:0] any;
        any = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          any = any | s0_waiting[i][o];
        end
        waiting_r[o] <= any;
      end
    end
  end

  assign o_has = waiting_r;

  // Tag each grant with the arbiter entry that ranked its class
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      tag1[o] = '{tbl: TBL_NONE, pass: '0};
      tag2[o] = '{tbl: TBL_NONE, pass: '0};
      for (int c = 0; c < NUM_DATA_VLS; c++) begin
        tag1[o] = tag1[o] | ({$bits(arb_tag_t) {win1[o][c]}} & i_tag[o][c]);
        tag2[o] = tag2[o] | ({$bits(arb_tag_t) {win2[o][c]}} & i_tag[o][c]);
      end
    end
  end

  // Stage 2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_req   <= '0;
      r2_force <= '0;
      r2_grant <= '0;
    end else begin
      r2_req   <= r1_req;
      r2_force <= r1_force;
      r2_grant <= grant1;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_lane      <= r1_lane;
    r2_cls       <= r1_cls;
    r2_rank      <= r1_rank;
    r2_cand      <= r1_cand;
    r2_pkt       <= r1_pkt;
    r2_force_hot <= r1_force_hot;
    r2_tag       <= tag1;
  end

  // First accept of every input
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_accept1
    logic [ NUM_OUTS-1:0] row_grant;
    logic [ NUM_OUTS-1:0] pick;
    logic [NUM_LANES-1:0] pick_lane;

    always_comb begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        row_grant[o] = r2_grant[o][i];
      end
    end

    iw_alloc_accept #(
        .NUM_PORTS(NUM_PORTS)
    ) u_accept (
        .i_grant   (row_grant),
        .i_lane    (r2_lane[i]),
        .i_rank    (r2_rank[i]),
        .i_lane_ptr(lane_ptr_r[i]),
        .o_accept  (pick),
        .o_lane    (pick_lane)
    );

    // A forced match takes its output without a grant
    always_comb begin
      acc1[i]      = pick;
      acc1_lane[i] = pick_lane;
      if (r2_force[i]) begin
        acc1[i]      = r2_force_hot[i];
        acc1_lane[i] = '0;
        for (int o = 0; o < NUM_OUTS; o++) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            acc1_lane[i][l] = acc1_lane[i][l] |
                (r2_force_hot[i][o] && (r2_lane[i][o] == LANE_W'(l)));
          end
        end
      end
    end
  end

  // Build the first matches
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      m1[i]        = '0;
      m1[i].valid  = acc1[i] != '0;
      m1[i].forced = r2_force[i];
      m1[i].out    = index_of(acc1[i]);
      for (int o = 0; o < NUM_OUTS; o++) begin
        m1[i].lane = m1[i].lane | ({LANE_W{acc1[i][o]}} & r2_lane[i][o]);
        m1[i].cand = m1[i].cand | ({CAND_W{acc1[i][o]}} & r2_cand[i][o]);
        m1[i].cls  = m1[i].cls | ({CLASS_W{acc1[i][o]}} & r2_cls[i][o]);
        m1[i].tag  = m1[i].tag | ({$bits(arb_tag_t) {acc1[i][o] && !r2_force[i]}} & r2_tag[o]);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        m1[i].pkt = m1[i].pkt | ({$bits(pkt_t) {acc1_lane[i][l]}} & r2_pkt[i][l]);
      end
    end
  end

  // Move the pointers on first-iteration accepts, a cycle later from the stage 3 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_ptr_r <= '0;
      lane_ptr_r  <= '0;
      out_ptr_r   <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (r3_m1[i].valid && !r3_m1[i].forced) begin
          if (r3_m1[i].lane != LANE_W'(MGMT_LANE)) begin
            lane_ptr_r[i] <= 3'(r3_m1[i].lane + LANE_W'(1));
          end
          out_ptr_r[i] <= (r3_m1[i].out == PORT_W'(NUM_PORTS)) ? '0 :
              OUT_W'(r3_m1[i].out + PORT_W'(1));
        end
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (r3_m1_hot[i][o] && !r3_m1[i].forced) begin
            grant_ptr_r[o] <= (i == NUM_PORTS - 1) ? '0 : IN_W'(i + 1);
          end
        end
      end
    end
  end

  // Stage 3 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r3_req <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        r3_m1[i].valid <= 1'b0;
      end
      r3_m1_hot <= '0;
    end else begin
      r3_req    <= r2_req;
      r3_m1     <= m1;
      r3_m1_hot <= acc1;
    end
  end

  always_ff @(posedge i_clk) begin
    r3_lane <= r2_lane;
    r3_cls  <= r2_cls;
    r3_rank <= r2_rank;
    r3_cand <= r2_cand;
    r3_pkt  <= r2_pkt;
  end

  // Second grant among the unmatched
  always_comb begin
    r3_out_taken = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      r3_out_taken = r3_out_taken | r3_m1_hot[i];
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        req2[o][i] = r3_req[i][o] && !r3_m1[i].valid && !r3_out_taken[o];
      end
    end
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_grant2
    logic [NUM_PORTS-1:0][CLASS_W-1:0] col_cls;

    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        col_cls[i] = r3_cls[i][o];
      end
    end

    iw_alloc_grant #(
        .NUM_PORTS(NUM_PORTS)
    ) u_grant (
        .i_rst_n (i_rst_n),
        .i_req   (req2[o]),
        .i_cls   (col_cls),
        .i_before(i_before[o]),
        .i_ptr   (grant_ptr_r[o]),
        .o_grant (grant2[o]),
        .o_win   (win2[o]),
        .o_has   (has2[o])
    );
  end

  // Stage 4 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r4_grant <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        r4_m1[i].valid <= 1'b0;
      end
      r4_m1_hot <= '0;
    end else begin
      r4_grant  <= grant2;
      r4_m1     <= r3_m1;
      r4_m1_hot <= r3_m1_hot;
    end
  end

  always_ff @(posedge i_clk) begin
    r4_lane <= r3_lane;
    r4_cls  <= r3_cls;
    r4_rank <= r3_rank;
    r4_cand <= r3_cand;
    r4_pkt  <= r3_pkt;
    r4_tag  <= tag2;
  end

  // Second accept
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_accept2
    logic [NUM_OUTS-1:0] row_grant;

    always_comb begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        row_grant[o] = r4_grant[o][i];
      end
    end

    iw_alloc_accept #(
        .NUM_PORTS(NUM_PORTS)
    ) u_accept (
        .i_grant   (row_grant),
        .i_lane    (r4_lane[i]),
        .i_rank    (r4_rank[i]),
        .i_lane_ptr(lane_ptr_r[i]),
        .o_accept  (acc2[i]),
        .o_lane    (acc2_lane[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      m2[i]        = '0;
      m2[i].valid  = acc2[i] != '0;
      m2[i].forced = 1'b0;
      m2[i].out    = index_of(acc2[i]);
      for (int o = 0; o < NUM_OUTS; o++) begin
        m2[i].lane = m2[i].lane | ({LANE_W{acc2[i][o]}} & r4_lane[i][o]);
        m2[i].cand = m2[i].cand | ({CAND_W{acc2[i][o]}} & r4_cand[i][o]);
        m2[i].cls  = m2[i].cls | ({CLASS_W{acc2[i][o]}} & r4_cls[i][o]);
        m2[i].tag  = m2[i].tag | ({$bits(arb_tag_t) {acc2[i][o]}} & r4_tag[o]);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        m2[i].pkt = m2[i].pkt | ({$bits(pkt_t) {acc2_lane[i][l]}} & r4_pkt[i][l]);
      end
    end
  end

  // Stage 5 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        r5_match[i].valid <= 1'b0;
      end
      r5_hot <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        r5_match[i] <= r4_m1[i].valid ? r4_m1[i] : m2[i];
        r5_hot[i]   <= r4_m1[i].valid ? r4_m1_hot[i] : acc2[i];
      end
    end
  end

  assign o_match = r5_match;

  // Count the known matches still in flight
  always_comb begin
    o_round_at_out = '0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic at3;
      logic at4;
      at3 = 1'b0;
      at4 = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        at3 = at3 || r3_m1_hot[i][o];
        at4 = at4 || r4_m1_hot[i][o];
        o_round_at_out[o] = o_round_at_out[o] || r5_hot[i][o];
      end
      o_infl_out[o] = 2'(at3) + 2'(at4) + 2'(o_round_at_out[o]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_infl_in[i] = 2'(r3_m1[i].valid) + 2'(r4_m1[i].valid) + 2'(r5_match[i].valid);
    end
  end

  // Add up, per output and VL, the credits of grants and matches ahead of the next grant
  // Each stage holds at most one grant or match per output, so each term is a one-hot select.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic [PKT_CREDITS_W-1:0] at2;
        logic [PKT_CREDITS_W-1:0] at3;
        logic [PKT_CREDITS_W-1:0] at4;
        logic [PKT_CREDITS_W-1:0] at4_grant;
        logic [PKT_CREDITS_W-1:0] at5;
        at2       = '0;
        at3       = '0;
        at4       = '0;
        at4_grant = '0;
        at5       = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (r2_grant[o][i] && (r2_cls[i][o] == CLASS_W'(v))) begin
            at2 = at2 | lane_credits(r2_pkt[i], r2_lane[i][o]);
          end
          if (r3_m1_hot[i][o] && (r3_m1[i].cls == CLASS_W'(v))) begin
            at3 = at3 | r3_m1[i].pkt.credits;
          end
          if (r4_m1_hot[i][o] && (r4_m1[i].cls == CLASS_W'(v))) begin
            at4 = at4 | r4_m1[i].pkt.credits;
          end
          if (r4_grant[o][i] && (r4_cls[i][o] == CLASS_W'(v))) begin
            at4_grant = at4_grant | lane_credits(r4_pkt[i], r4_lane[i][o]);
          end
          if (r5_hot[i][o] && (r5_match[i].cls == CLASS_W'(v))) begin
            at5 = at5 | r5_match[i].pkt.credits;
          end
        end
        o_infl_vl[o][v] = INFL_W'(at2) + INFL_W'(at3) + INFL_W'(at4) + INFL_W'(at4_grant) +
            INFL_W'(at5);
      end
    end
  end

  // Report refusals with the packet fields of the same round
  assign o_ref      = r1_ref;
  assign o_ref_out  = r1_ref_out;
  assign o_ref_cand = r1_ref_cand;
  assign o_ref_cls  = r1_ref_cls;
  assign o_ref_pkt  = r1_pkt;

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    a_grant1_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(grant1[o]))
    else $error("output %0d: first grant %b is not one-hot", o, grant1[o]);

    a_grant2_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(grant2[o]))
    else $error("output %0d: second grant %b is not one-hot", o, grant2[o]);

    a_win_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(
        win1[o]
    ) && ((grant1[o] != '0) == (win1[o] != '0)))
    else $error("output %0d: winning class %b does not match its grant", o, win1[o]);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_accept1_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(acc1[i]))
    else $error("input %0d: first accept %b is not one-hot", i, acc1[i]);

    a_accept2_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(acc2[i]))
    else $error("input %0d: second accept %b is not one-hot", i, acc2[i]);

    a_accept1_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !r2_force[i] && m1[i].valid |-> r2_grant[m1[i].out][i])
    else $error("input %0d: accepted output %0d that did not grant it", i, m1[i].out);

    a_accept2_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && m2[i].valid |-> !r4_m1[i].valid && ((r4_out_taken & acc2[i]) == '0))
    else $error("input %0d: second iteration matched a taken input or output", i);
  end

  // Forced matches and requests, for the checks
  always_comb begin
    req_any      = '0;
    r4_out_taken = '0;
    force_clash  = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      req_any      = req_any | s0_req[i];
      r4_out_taken = r4_out_taken | r4_m1_hot[i];
      for (int j = 0; j < i; j++) begin
        force_clash = force_clash | (force_hot[i] & force_hot[j]);
      end
    end
  end

  a_force_matching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> (force_clash == '0))
  else $error("forced matches share an output: %b", force_clash);

  a_req_no_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> ((req_any & force_col) == '0))
  else $error("a request names an output held by a forced match");

endmodule
