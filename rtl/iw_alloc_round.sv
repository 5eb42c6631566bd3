// Allocation rounds, two iterations each
module iw_alloc_round
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS   = 32,
    parameter  bit ADAPTIVE_EN = 1,
    parameter  bit RETRY_EN    = 1,
    localparam int NUM_OUTS    = NUM_PORTS + 1,
    localparam int IN_W        = $clog2(NUM_PORTS),
    localparam int OUT_W       = $clog2(NUM_OUTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests of the windows, registered there
    input req_t [NUM_PORTS-1:0][NUM_LANES-1:0] i_req,

    // Ports free by the commit of a round starting now, and staging room
    input logic [NUM_PORTS-1:0]              i_in_ok,
    input logic [ NUM_OUTS-1:0]              i_out_ok,
    input logic [ NUM_OUTS-1:0][STAGE_W-1:0] i_stage_room,

    // Registered credit and replay-room levels
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] i_cred_lvl,
    input logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            i_room_lvl,

    // Slots committed in an earlier cycle
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0] i_committed,

    // Class each output's arbiter chose, and the tag of each of its data classes
    input logic     [NUM_OUTS-1:0][ NUM_CLASSES-1:0] i_class,
    input arb_tag_t [NUM_OUTS-1:0][NUM_DATA_VLS-1:0] i_tag,

    // Classes whose grant the commit would take, for iteration 2 and for iteration 1's requests
    input logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] i_go_now,
    input logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] i_go_ahead,

    // Reserved classes of each output, and the packet of each input that holds a reservation
    input logic [ NUM_OUTS-1:0][NUM_CLASSES-1:0] i_res_busy,
    input logic [NUM_PORTS-1:0][  NUM_LANES-1:0] i_own_lane,
    input logic [NUM_PORTS-1:0][   NUM_OUTS-1:0] i_own_out,
    input logic [NUM_PORTS-1:0][     SLOT_W-1:0] i_own_slot,
    input logic [NUM_PORTS-1:0][      GEN_W-1:0] i_own_gen,

    // Iteration-1 matches of the round just ahead, registered, and their credits per output
    // and VL
    output match_t [NUM_PORTS-1:0]                                       o_ahead,
    output logic   [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][PKT_CREDITS_W+1:0] o_infl,

    // Matches of the round that commits now, both iterations
    output match_t [NUM_PORTS-1:0]               o_match,
    output logic   [NUM_PORTS-1:0][NUM_OUTS-1:0] o_match_hot,

    // Registered requests of that round, and its packets
    output out_req_t [NUM_PORTS-1:0][ NUM_OUTS-1:0] o_round,
    output pkt_t     [NUM_PORTS-1:0][NUM_LANES-1:0] o_pkt,

    // Classes requested at each output, masked and not
    output logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] o_has,
    output logic [NUM_OUTS-1:0][NUM_CLASSES-1:0] o_waiting,

    // Data lanes of each input whose request no candidate has credit for
    output logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] o_short
);

  // Pointers and tiers
  logic     [ NUM_OUTS-1:0][     IN_W-1:0]                  grant_ptr_r;
  logic     [NUM_PORTS-1:0][    OUT_W-1:0]                  accept_ptr_r;
  logic     [NUM_PORTS-1:0][   LANE_W-1:0]                  lane_ptr_r;
  logic     [NUM_PORTS-1:0][   LANE_W-1:0]                  lane_ptr_nxt;
  logic     [NUM_PORTS-1:0][    OUT_W-1:0]                  accept_ptr_nxt;
  logic     [ NUM_OUTS-1:0][     IN_W-1:0]                  grant_ptr_nxt;
  logic     [ NUM_OUTS-1:0]                                 out_used_nxt;
  logic     [NUM_PORTS-1:0][NUM_LANES-1:0]                  tier_lane;
  logic     [NUM_PORTS-1:0][NUM_LANES-1:0]                  lanes_shown;
  logic     [NUM_PORTS-1:0][NUM_LANES-1:0]                  lanes_shown_r;

  // Iteration 1
  out_req_t [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  req1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0][  NUM_LANES-1:0] pick1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  on_class1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0][  NUM_TIERS-1:0] tier1;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  gclass1;
  logic     [NUM_PORTS-1:0][  NUM_LANES-1:0]                lane_hot1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0][PKT_CREDITS_W-1:0] credits1;
  logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][PKT_CREDITS_W+1:0] infl_nxt;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0][NUM_CLASSES-1:0] waiting;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  gvalid1;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0][    CLASS_W-1:0] gcls1;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  grant1;
  arb_tag_t [ NUM_OUTS-1:0]                                 gtag1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  offer1;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  accept1;
  match_t   [NUM_PORTS-1:0]                                 match1;
  pkt_t     [NUM_PORTS-1:0][NUM_LANES-1:0]                  pkt_in;

  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  ahead_hot_r;

  // Iteration 2
  out_req_t [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  round_r;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  round_valid_r;
  logic     [ NUM_OUTS-1:0]                                 out_used_r;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  gvalid2;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0][    CLASS_W-1:0] gcls2;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  gclass2;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0][  NUM_TIERS-1:0] tier2;
  logic     [ NUM_OUTS-1:0][NUM_PORTS-1:0]                  grant2;
  arb_tag_t [ NUM_OUTS-1:0]                                 gtag2;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  offer2;
  logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0]                  accept2;
  match_t   [NUM_PORTS-1:0]                                 match2;

  // Tag of the class an output granted
  function automatic arb_tag_t class_tag(input arb_tag_t [NUM_DATA_VLS-1:0] tags,
                                         input logic [CLASS_W-1:0] cls);
    arb_tag_t tag;
    tag = '{tbl: TBL_NONE, pass: '0};
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      if (cls == CLASS_W'(v)) begin
        tag = tags[v];
      end
    end
    return tag;
  endfunction

  // Take the packet fields of every lane head
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        pkt_in[i][l] = '{
            dep: i_req[i][l].dep,
            pred_slot: i_req[i][l].pred_slot,
            slot: i_req[i][l].slot,
            gen: i_req[i][l].gen,
            head: i_req[i][l].head,
            beats: i_req[i][l].beats,
            credits: i_req[i][l].credits
        };
        lanes_shown[i][l] = i_req[i][l].valid;
      end
    end
  end

  // Mask and gather the requests of every input
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req
    iw_alloc_req #(
        .NUM_PORTS  (NUM_PORTS),
        .ADAPTIVE_EN(ADAPTIVE_EN),
        .RETRY_EN   (RETRY_EN)
    ) u_req (
        .i_req       (i_req[i]),
        .i_in_ok     (i_in_ok[i]),
        .i_out_ok    (i_out_ok),
        .i_allow     (i_go_ahead),
        .i_stage_room(i_stage_room),
        .i_cred_lvl  (i_cred_lvl),
        .i_room_lvl  (i_room_lvl),
        .i_ahead     (o_ahead[i]),
        .i_committed (i_committed[i]),
        .i_lane_ptr  (lane_ptr_r[i]),
        .i_tier_lane (tier_lane[i]),
        .i_class     (i_class),
        .i_res_busy  (i_res_busy),
        .i_own_lane  (i_own_lane[i]),
        .i_own_out   (i_own_out[i]),
        .i_own_slot  (i_own_slot[i]),
        .i_own_gen   (i_own_gen[i]),
        .o_req       (req1[i]),
        .o_pick      (pick1[i]),
        .o_in_class  (on_class1[i]),
        .o_tier      (tier1[i]),
        .o_waiting   (waiting[i]),
        .o_short     (o_short[i])
    );
  end

  // Turn the requests to face the outputs
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_waiting[o] = '0;
      o_has[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        gvalid1[o][i] = req1[i][o].valid;
        gcls1[o][i] = req1[i][o].cls;
        gclass1[o][i] = on_class1[i][o];
        gvalid2[o][i] = o_round[i][o].valid && !o_ahead[i].valid && !out_used_r[o] &&
            class_bit(i_go_now[o], o_round[i][o].cls);
        gcls2[o][i] = o_round[i][o].cls;
        gclass2[o][i] = class_bit(i_class[o], o_round[i][o].cls);
        o_waiting[o] = o_waiting[o] | waiting[i][o];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          o_has[o][c] = o_has[o][c] || (gvalid1[o][i] && (gcls1[o][i] == CLASS_W'(c)));
        end
      end
    end
  end

  // Grant at every output in both iterations
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_grant
    iw_alloc_grant #(
        .NUM_PORTS(NUM_PORTS)
    ) u_grant1 (
        .i_req     (gvalid1[o]),
        .i_in_class(gclass1[o]),
        .i_ptr     (grant_ptr_r[o]),
        .o_grant   (grant1[o])
    );

    iw_alloc_grant #(
        .NUM_PORTS(NUM_PORTS)
    ) u_grant2 (
        .i_req     (gvalid2[o]),
        .i_in_class(gclass2[o]),
        .i_ptr     (grant_ptr_r[o]),
        .o_grant   (grant2[o])
    );
  end

  // Find the tag each grant carries
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic [CLASS_W-1:0] cls1;
      logic [CLASS_W-1:0] cls2;
      cls1 = '0;
      cls2 = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        cls1 = cls1 | ({CLASS_W{grant1[o][i]}} & gcls1[o][i]);
        cls2 = cls2 | ({CLASS_W{grant2[o][i]}} & gcls2[o][i]);
      end
      gtag1[o] = class_tag(i_tag[o], cls1);
      gtag2[o] = class_tag(i_tag[o], cls2);
    end
  end

  // Accept at every input in both iterations
  // The request stage gives iteration 1's tiers, and iteration 2's come from its registered
  // requests.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        logic favoured;
        favoured = 1'b0;
        for (int l = 0; l < NUM_LANES; l++) begin
          favoured = favoured || (tier_lane[i][l] && (o_round[i][o].lane == LANE_W'(l)));
        end
        offer1[i][o] = grant1[o][i];
        offer2[i][o] = grant2[o][i];
        tier2[i][o] = accept_tier(favoured, o_round[i][o].lane == LANE_W'(MGMT_LANE),
                                  o_round[i][o].rank == '0);
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_accept
    iw_alloc_accept #(
        .NUM_PORTS(NUM_PORTS)
    ) u_accept1 (
        .i_grant (offer1[i]),
        .i_tier  (tier1[i]),
        .i_ptr   (accept_ptr_r[i]),
        .o_accept(accept1[i])
    );

    iw_alloc_accept #(
        .NUM_PORTS(NUM_PORTS)
    ) u_accept2 (
        .i_grant (offer2[i]),
        .i_tier  (tier2[i]),
        .i_ptr   (accept_ptr_r[i]),
        .o_accept(accept2[i])
    );
  end

  // Gather each input's matches
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      match1[i] = '0;
      match2[i] = '0;
      match1[i].valid = accept1[i] != '0;
      match2[i].valid = accept2[i] != '0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        match1[i].out  = match1[i].out | ({PORT_W{accept1[i][o]}} & PORT_W'(o));
        match1[i].lane = match1[i].lane | ({LANE_W{accept1[i][o]}} & req1[i][o].lane);
        match1[i].cand = match1[i].cand | ({CAND_W{accept1[i][o]}} & req1[i][o].cand);
        match1[i].cls  = match1[i].cls | ({CLASS_W{accept1[i][o]}} & req1[i][o].cls);
        match1[i].tag  = match1[i].tag | ({$bits(arb_tag_t) {accept1[i][o]}} & gtag1[o]);
        match2[i].out  = match2[i].out | ({PORT_W{accept2[i][o]}} & PORT_W'(o));
        match2[i].lane = match2[i].lane | ({LANE_W{accept2[i][o]}} & o_round[i][o].lane);
        match2[i].cand = match2[i].cand | ({CAND_W{accept2[i][o]}} & o_round[i][o].cand);
        match2[i].cls  = match2[i].cls | ({CLASS_W{accept2[i][o]}} & o_round[i][o].cls);
        match2[i].tag  = match2[i].tag | ({$bits(arb_tag_t) {accept2[i][o]}} & gtag2[o]);
      end
      lane_hot1[i] = '0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        lane_hot1[i] = lane_hot1[i] | ({NUM_LANES{accept1[i][o]}} & pick1[i][o]);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        match1[i].pkt = match1[i].pkt | ({$bits(pkt_t) {lane_hot1[i][l]}} & pkt_in[i][l]);
        match2[i].pkt = match2[i].pkt |
            ({$bits(pkt_t) {match2[i].lane == LANE_W'(l)}} & o_pkt[i][l]);
      end
      if (!match1[i].valid) begin
        match1[i].pkt = '0;
      end
      if (!match2[i].valid) begin
        match2[i].pkt = '0;
      end
    end
  end

  // Sum the credits of each output's iteration-1 match per VL, ahead of the register
  // The VL arbiters read them first thing in the next cycle, so they are gathered here from the
  // one-hot accepts rather than decoded from the registered matches.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        credits1[i][o] = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          credits1[i][o] = credits1[i][o] | ({PKT_CREDITS_W{pick1[i][o][l]}} & pkt_in[i][l].credits);
        end
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        infl_nxt[o][v] = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          infl_nxt[o][v] = infl_nxt[o][v] | ({(PKT_CREDITS_W + 2) {accept1[i][o] &&
              (req1[i][o].cls == CLASS_W'(v))}} & (PKT_CREDITS_W + 2)'(credits1[i][o]));
        end
      end
    end
  end

  // Match of the round that commits now
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_match[i] = o_ahead[i].valid ? o_ahead[i] : match2[i];
      o_match_hot[i] = ahead_hot_r[i] | accept2[i];
    end
  end

  // Move the pointers on iteration-1 accepts, straight from the one-hot accepts
  // An output grants at most one input and an input accepts at most one output, so ORs stand
  // in for the encoders.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      lane_ptr_nxt[i] = lane_ptr_r[i];
      if (match1[i].valid) begin
        lane_ptr_nxt[i] = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          lane_ptr_nxt[i] = lane_ptr_nxt[i] |
              ({LANE_W{lane_hot1[i][l]}} & LANE_W'((l + 1) % NUM_LANES));
        end
      end
      accept_ptr_nxt[i] = '0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        accept_ptr_nxt[i] = accept_ptr_nxt[i] | ({OUT_W{accept1[i][o]}} & OUT_W'((o + 1) % NUM_OUTS));
      end
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_used_nxt[o] = 1'b0;
      grant_ptr_nxt[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_used_nxt[o] = out_used_nxt[o] | accept1[i][o];
        grant_ptr_nxt[o] = grant_ptr_nxt[o] | ({IN_W{accept1[i][o]}} & IN_W'((i + 1) % NUM_PORTS));
      end
    end
  end

  // Favour a lane, from the lanes shown and the pointer of the round before
  // The pick runs after the registers rather than ahead of them, with the same inputs a cycle
  // later, to keep it off the end of iteration 1.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_tier
    iw_alloc_pick #(
        .N(NUM_LANES)
    ) u_tier_pick (
        .i_req  (lanes_shown_r[i]),
        .i_ptr  (lane_ptr_r[i]),
        .o_grant(tier_lane[i])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_ptr_r   <= '0;
      accept_ptr_r  <= '0;
      lane_ptr_r    <= '0;
      lanes_shown_r <= '0;
      o_ahead       <= '0;
      o_infl        <= '0;
      ahead_hot_r   <= '0;
      out_used_r    <= '0;
      round_valid_r <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        out_used_r[o] <= out_used_nxt[o];
        if (out_used_nxt[o]) begin
          grant_ptr_r[o] <= grant_ptr_nxt[o];
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (match1[i].valid) begin
          accept_ptr_r[i] <= accept_ptr_nxt[i];
        end
        for (int o = 0; o < NUM_OUTS; o++) begin
          round_valid_r[i][o] <= req1[i][o].valid;
        end
      end
      lane_ptr_r    <= lane_ptr_nxt;
      lanes_shown_r <= lanes_shown;
      o_ahead     <= match1;
      o_infl      <= infl_nxt;
      ahead_hot_r <= accept1;
    end
  end

  // Register the round's requests and packets for iteration 2 and the commit
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        round_r[i][o] <= req1[i][o];
      end
    end
    o_pkt <= pkt_in;
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        o_round[i][o] = round_r[i][o];
        o_round[i][o].valid = round_valid_r[i][o];
      end
    end
  end

  // Assertions
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_iterations_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> !(o_ahead[i].valid && match2[i].valid))
    else $error("input %0d matched in both iterations of one round", i);
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    a_output_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(
        grant2[o] & {NUM_PORTS{1'b1}}
    ) && !(out_used_r[o] && grant2[o] != '0))
    else $error("output %0d granted in both iterations of one round", o);
  end

endmodule
