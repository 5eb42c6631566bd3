// Allocator commit, booking counts and staging admission
module iw_alloc_commit
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    parameter  bit RETRY_EN  = 1,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int IN_W      = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Matches of the round that commits now, its requests and packets, and the iteration-1
    // matches among them
    input match_t   [NUM_PORTS-1:0]                i_match,
    input logic     [NUM_PORTS-1:0][ NUM_OUTS-1:0] i_match_hot,
    input out_req_t [NUM_PORTS-1:0][ NUM_OUTS-1:0] i_round,
    input pkt_t     [NUM_PORTS-1:0][NUM_LANES-1:0] i_pkt,
    input match_t   [NUM_PORTS-1:0]                i_ahead,

    // Window slots
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic [NUM_PORTS-1:0][NUM_LANES-1:0][SLOTS-1:0]            i_slot_live,

    // Transmit links and port state
    input logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,
    input logic [NUM_PORTS-1:0][      REPLAY_W:0]               i_replay_room,
    input logic [NUM_PORTS-1:0]                                 i_out_ready,
    input logic [NUM_PORTS-1:0]                                 i_link_up,
    input logic [NUM_PORTS-1:0]                                 i_port_rst,
    input logic [  NUM_PORTS:0][     STAGE_W-1:0]               i_stage_occ,

    // VL arbiter state with the commit of the cycle before in
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_high,
    input logic     [NUM_PORTS-1:0][      PASS_W-1:0] i_pass_low,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_high,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_fresh_low,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_renew_high,
    input logic     [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_renew_low,
    input logic     [NUM_PORTS-1:0]                   i_low_ok,
    input arb_tag_t [NUM_PORTS-1:0][NUM_DATA_VLS-1:0] i_tag,

    // Round masks
    output logic [NUM_PORTS-1:0]                              o_in_ok,
    output logic [ NUM_OUTS-1:0]                              o_out_ok,
    output logic [ NUM_OUTS-1:0][     STAGE_W-1:0]            o_stage_room,
    output logic [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][LVL_W-1:0] o_cred_lvl,
    output logic [NUM_PORTS-1:0][  ROOM_LVL_W-1:0]            o_room_lvl,
    output logic [NUM_PORTS-1:0][   NUM_LANES-1:0][SLOTS-1:0] o_committed,
    output logic [ NUM_OUTS-1:0]                              o_out_avail,

    // Commits
    output commit_t [NUM_PORTS-1:0] o_commit,
    output start_t  [NUM_PORTS-1:0] o_start,
    output charge_t [NUM_PORTS-1:0] o_charge,
    output logic    [NUM_PORTS-1:0][IN_W-1:0] o_charge_src,

    // Commit to each output for its VL arbiter
    output logic     [NUM_PORTS-1:0]                    o_upd_valid,
    output logic     [NUM_PORTS-1:0][      CLASS_W-1:0] o_upd_cls,
    output arb_tag_t [NUM_PORTS-1:0]                    o_upd_tag,
    output logic     [NUM_PORTS-1:0][PKT_CREDITS_W-1:0] o_upd_credits
);

  // Cycles from a start to the staging count, and the booked cycles to remember
  localparam int STAGE_LAG = START_LAT + XBAR_LAT;
  localparam int ROOM_W = REPLAY_W + 1;
  localparam int SUM_W = STAGE_W + 2;

  // Booking and staging
  logic    [NUM_PORTS-1:0][      BOOK_W-1:0]                               in_count_r;
  logic    [ NUM_OUTS-1:0][      BOOK_W-1:0]                               out_count_r;
  logic    [ NUM_OUTS-1:0][     STAGE_W-1:0]                               booked_r;
  logic    [ NUM_OUTS-1:0][   STAGE_LAG-2:0]                               busy_r;
  logic    [ NUM_OUTS-1:0][     STAGE_W-1:0]                               stage_room;
  logic    [ NUM_OUTS-1:0][       SUM_W-1:0]                               admitted;
  logic    [NUM_PORTS-1:0]                                                 in_free;
  logic    [ NUM_OUTS-1:0]                                                 out_free;
  logic    [NUM_PORTS-1:0]                                                 ahead_pass;
  logic    [NUM_PORTS-1:0]                                                 in_held;
  logic    [ NUM_OUTS-1:0]                                                 out_held;

  // Committed slots
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0]            done_r;
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0][GEN_W-1:0] done_gen_r;
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0]            done;
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0]            done_new_r;
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0]            done_last_r;
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0][        SLOTS-1:0]            pred_done;

  // Credit and room after the commit of the cycle before
  logic    [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][     CREDIT_W-1:0]            credit_left;
  logic    [NUM_PORTS-1:0][      ROOM_W-1:0]                               room_left;

  // Checks
  logic    [NUM_PORTS-1:0][   NUM_LANES-1:0]                               slot_ok;
  logic    [NUM_PORTS-1:0][    NUM_OUTS-1:0]                               req_ok;
  logic    [NUM_PORTS-1:0][    NUM_OUTS-1:0]                               arb_ok;
  logic    [ NUM_OUTS-1:0]                                                 out_alive;
  logic    [NUM_PORTS-1:0][    NUM_OUTS-1:0][      BEATS_W-1:0]            beats;
  logic    [NUM_PORTS-1:0][    NUM_OUTS-1:0][PKT_CREDITS_W-1:0]            credits;
  logic    [NUM_PORTS-1:0]                                                 take;
  logic    [ NUM_OUTS-1:0][   NUM_PORTS-1:0]                               from;

  // Registered commit
  charge_t [NUM_PORTS-1:0]                                                 charge_r;
  logic    [ NUM_OUTS-1:0]                                                 out_take;
  logic    [ NUM_OUTS-1:0][      BOOK_W-1:0]                               out_beats;

  // Weight left in the pass for a class and tag
  // A grant ranked for the pass before, the current pass or the next may start the next
  // pass once the weight has run out, because the ranking runs up to two cycles behind the
  // commits and a VL with a small weight can start a pass every other cycle.
  function automatic logic near_pass(input logic [PASS_W-1:0] tag_pass,
                                     input logic [PASS_W-1:0] pass);
    logic [PASS_W-1:0] ahead;
    ahead = tag_pass - pass;
    return (ahead == PASS_W'(1)) || (ahead == '0) || (ahead == '1);
  endfunction

  function automatic logic weight_ok(
      input logic [PASS_W-1:0] pass_high, input logic [PASS_W-1:0] pass_low, input logic fresh_high,
      input logic fresh_low, input logic renew_high, input logic renew_low, input logic low_ok,
      input arb_tag_t tag);
    if (tag.tbl == TBL_HIGH) begin
      return fresh_high || (renew_high && near_pass(tag.pass, pass_high));
    end else if (tag.tbl == TBL_LOW) begin
      return low_ok && (fresh_low || (renew_low && near_pass(tag.pass, pass_low)));
    end
    return 1'b1;
  endfunction

  // Find when each port is free
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free[i] = in_count_r[i] <= BOOK_W'(1);
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_free[o] = out_count_r[o] <= BOOK_W'(1);
    end
  end

  // Book the ports of the round just ahead's iteration-1 matches that will pass their
  // booking check
  always_comb begin
    out_held = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic dest_free;
      dest_free = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        dest_free = dest_free | (out_free[o] && (i_ahead[i].out == PORT_W'(o)));
      end
      ahead_pass[i] = i_ahead[i].valid && in_free[i] && dest_free;
      in_held[i] = ahead_pass[i] && (i_ahead[i].pkt.beats > BEATS_W'(1));
      for (int o = 0; o < NUM_OUTS; o++) begin
        out_held[o] = out_held[o] | (in_held[i] && (i_ahead[i].out == PORT_W'(o)));
      end
    end
  end

  // Mask a round's requests to ports that can not be free by its commit
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_in_ok[i] = !i_port_rst[i] && (in_count_r[i] <= BOOK_W'(2)) && !in_held[i];
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_out_ok[o] = o_out_avail[o] && (out_count_r[o] <= BOOK_W'(2)) && !out_held[o];
    end
  end

  // Find the staging room: occupancy and booked beats not yet in it
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      admitted[o] = SUM_W'(i_stage_occ[o]) + SUM_W'(booked_r[o]);
      stage_room[o] = (admitted[o] >= SUM_W'(STAGE_DEPTH)) ? '0 :
          STAGE_W'(SUM_W'(STAGE_DEPTH) - admitted[o]);
    end
  end

  // Hand the round the room of the cycle before, to keep the staging count out of the loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stage_room <= '0;
    end else begin
      o_stage_room <= stage_room;
    end
  end

  // Take the commit of the cycle before off credit and replay room
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        logic [CREDIT_W-1:0] used;
        used = (charge_r[o].valid && (charge_r[o].vl == VL_W'(v))) ?
            CREDIT_W'(charge_r[o].credits) : '0;
        credit_left[o][v] = (i_credit[o][v] > used) ? i_credit[o][v] - used : '0;
      end
      room_left[o] = (charge_r[o].valid && (i_replay_room[o] > ROOM_W'(charge_r[o].beats))) ?
          i_replay_room[o] - ROOM_W'(charge_r[o].beats) :
          charge_r[o].valid ? '0 : i_replay_room[o];
    end
  end

  // Register the levels for the request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cred_lvl <= '0;
      o_room_lvl <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          o_cred_lvl[o][v] <= credit_level(credit_left[o][v]);
        end
        o_room_lvl[o] <= room_level(room_left[o]);
      end
    end
  end

  // Register the outputs' availability
  // An output stays unavailable while its booking is too long for a request presented now to pass
  // the round's mask. The window then spends no presentation on it and presents in the last cycle
  // that can still start the packet right after the booking ends.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_out_avail <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        o_out_avail[o] <= i_link_up[o] && !i_port_rst[o] && i_out_ready[o] &&
            (stage_room[o] != '0) && (out_count_r[o] <= BOOK_W'(4));
      end
      o_out_avail[NUM_PORTS] <= stage_room[NUM_PORTS] != '0;
    end
  end

  // Find the slots committed in an earlier cycle, for as long as they hold the same packet
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          done[i][l][s] = done_r[i][l][s] && i_slot_live[i][l][s] &&
              (done_gen_r[i][l][s] == i_slot_gen[i][l][s]);
        end
      end
    end
  end

  // Keep a committed predecessor for a cycle after its slot is refilled
  // The window may refill a slot in the cycle its commit arrives, and the requests it
  // presents in that cycle and the next can still name the committed packet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_new_r  <= '0;
      done_last_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          for (int s = 0; s < SLOTS; s++) begin
            done_new_r[i][l][s] <= take[i] && (i_match[i].lane == LANE_W'(l)) &&
                (i_match[i].pkt.slot == SLOT_W'(s));
          end
        end
      end
      done_last_r <= done | done_new_r;
    end
  end

  assign pred_done   = done | done_new_r | done_last_r;
  assign o_committed = pred_done;

  // Check every lane's packet: same packet in its slot, not committed, and its predecessor
  // committed
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        slot_ok[i][l] = i_slot_live[i][l][i_pkt[i][l].slot] &&
            (i_slot_gen[i][l][i_pkt[i][l].slot] == i_pkt[i][l].gen) &&
            !done[i][l][i_pkt[i][l].slot] && (!i_pkt[i][l].dep || pred_done[i][l][i_pkt[i][l].pred_slot]);
      end
    end
  end

  // Check every request of the round: slot, credit, replay room, staging room and VL weight
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        logic                    credit_ok;
        logic                    room_ok;
        logic                    stage_ok;
        logic                    lane_ok;
        arb_tag_t                tag;
        logic     [CREDIT_W-1:0] credit;
        beats[i][o] = '0;
        credits[i][o] = '0;
        lane_ok = 1'b0;
        for (int l = 0; l < NUM_LANES; l++) begin
          logic hit;
          hit = i_round[i][o].lane == LANE_W'(l);
          beats[i][o] = beats[i][o] | ({BEATS_W{hit}} & i_pkt[i][l].beats);
          credits[i][o] = credits[i][o] | ({PKT_CREDITS_W{hit}} & i_pkt[i][l].credits);
          lane_ok = lane_ok | (hit && slot_ok[i][l]);
        end
        credit = '0;
        credit_ok = 1'b1;
        room_ok = 1'b1;
        tag = '0;
        arb_ok[i][o] = 1'b1;
        stage_ok = {1'b0, beats[i][o]} <= (BEATS_W + 1)'(stage_room[o]);
        if ((o != NUM_PORTS) && (i_round[i][o].cls != MGMT_CLASS)) begin
          credit = credit_left[o%NUM_PORTS][i_round[i][o].cls[2:0]];
          credit_ok = credit >= CREDIT_W'(credits[i][o]);

          // The tag is the one registered with an iteration-1 match, else the current one
          tag = i_ahead[i].valid ? i_ahead[i].tag : i_tag[o%NUM_PORTS][i_round[i][o].cls[2:0]];
          arb_ok[i][o] = weight_ok(
            i_pass_high[o%NUM_PORTS],
            i_pass_low[o%NUM_PORTS],
            i_fresh_high[o%NUM_PORTS][i_round[i][o].cls[2:0]],
            i_fresh_low[o%NUM_PORTS][i_round[i][o].cls[2:0]],
            i_renew_high[o%NUM_PORTS][i_round[i][o].cls[2:0]],
            i_renew_low[o%NUM_PORTS][i_round[i][o].cls[2:0]],
            i_low_ok[o%NUM_PORTS],
            tag
          );
        end
        if (RETRY_EN && (o != NUM_PORTS)) begin
          room_ok = room_left[o%NUM_PORTS] >= ROOM_W'(beats[i][o]);
        end
        req_ok[i][o] = credit_ok && room_ok && stage_ok && arb_ok[i][o] && lane_ok &&
            out_free[o] && in_free[i];
      end
    end
  end

  // Take each input's match if its checks pass and neither port is in reset
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_alive[o] = (o == NUM_PORTS) || (i_link_up[o%NUM_PORTS] && !i_port_rst[o%NUM_PORTS]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        from[o][i] = i_match_hot[i][o] && req_ok[i][o] && out_alive[o] && !i_port_rst[i];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      take[i] = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        take[i] = take[i] || from[o][i];
      end
    end
  end

  // Gather each output's commit
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_take[o]  = from[o] != '0;
      out_beats[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_beats[o] = out_beats[o] | ({BOOK_W{from[o][i]}} & BOOK_W'(beats[i][o]));
      end
    end
  end

  // Register the commits, starts and charges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_commit     <= '0;
      o_start      <= '0;
      charge_r     <= '0;
      o_charge_src <= '0;
      o_upd_valid  <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        o_commit[i] <= '{
            valid: take[i],
            lane: i_match[i].lane,
            slot: i_match[i].pkt.slot,
            cand: i_match[i].cand
        };
        o_start[i] <= '{
            valid: take[i],
            head: i_match[i].pkt.head,
            beats: i_match[i].pkt.beats,
            port: i_match[i].out,
            vl: class_vl(i_match[i].cls)
        };
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        charge_t                charge;
        logic     [   IN_W-1:0] src;
        logic     [CLASS_W-1:0] cls;
        arb_tag_t               tag;
        charge = '0;
        src    = '0;
        cls    = '0;
        tag    = '0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          charge.vl = charge.vl | ({VL_W{from[o][i]}} & class_vl(i_match[i].cls));
          charge.credits = charge.credits | ({PKT_CREDITS_W{from[o][i]}} & i_match[i].pkt.credits);
          charge.beats = charge.beats | ({BEATS_W{from[o][i]}} & i_match[i].pkt.beats);
          src = src | ({IN_W{from[o][i]}} & IN_W'(i));
          cls = cls | ({CLASS_W{from[o][i]}} & i_match[i].cls);
          tag = tag | ({$bits(arb_tag_t) {from[o][i]}} & i_match[i].tag);
        end
        charge.valid = out_take[o];
        charge_r[o] <= charge;
        o_charge_src[o] <= src;
        o_upd_valid[o] <= out_take[o];
        o_upd_cls[o] <= cls;
        o_upd_tag[o] <= tag;
        o_upd_credits[o] <= charge.credits;
      end
    end
  end

  assign o_charge = charge_r;

  // Count down the bookings, and the booked beats not yet in the staging count
  // A booked beat leaves the count in its booked cycle whether or not it came.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r  <= '0;
      out_count_r <= '0;
      booked_r    <= '0;
      busy_r      <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (take[i]) begin
          in_count_r[i] <= BOOK_W'(i_match[i].pkt.beats);
        end else if (in_count_r[i] != '0) begin
          in_count_r[i] <= in_count_r[i] - BOOK_W'(1);
        end
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (out_take[o]) begin
          out_count_r[o] <= out_beats[o];
        end else if (out_count_r[o] != '0) begin
          out_count_r[o] <= out_count_r[o] - BOOK_W'(1);
        end
        busy_r[o]   <= {busy_r[o][STAGE_LAG-3:0], out_count_r[o] != '0};
        booked_r[o] <= booked_r[o] + STAGE_W'(out_beats[o]) - STAGE_W'(busy_r[o][STAGE_LAG-2]);
      end
    end
  end

  // Mark the committed slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (take[i] && (i_match[i].lane == LANE_W'(l)) && (i_match[i].pkt.slot == SLOT_W'(s))) begin
              done_r[i][l][s] <= 1'b1;
            end else if (done_gen_r[i][l][s] != i_slot_gen[i][l][s]) begin
              done_r[i][l][s] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (take[i] && (i_match[i].lane == LANE_W'(l)) && (i_match[i].pkt.slot == SLOT_W'(s))) begin
            done_gen_r[i][l][s] <= i_match[i].pkt.gen;
          end
        end
      end
    end
  end

  // Assertions
  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    a_output_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(from[o]))
    else $error("output %0d committed to inputs %b in one cycle", o, from[o]);

    a_output_booking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && out_take[o] |-> out_count_r[o] <= BOOK_W'(1))
    else $error("output %0d booked while busy for %0d cycles", o, out_count_r[o]);

    a_stage_admission :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> admitted[o] <= SUM_W'(STAGE_DEPTH))
    else $error("output %0d: staging admission %0d past the FIFO depth", o, admitted[o]);

    a_stage_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && (out_count_r[o] == '0) && (busy_r[o] == '0) |-> booked_r[o] == '0)
    else $error("output %0d idle with %0d booked beats left", o, booked_r[o]);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_input_booking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && take[i] |-> in_count_r[i] <= BOOK_W'(1))
    else $error("input %0d booked while busy for %0d cycles", i, in_count_r[i]);

    a_no_commit_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_port_rst[i] |-> !take[i])
    else $error("input %0d: commit while in reset", i);

    a_commit_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(take[i]))
    else $error("input %0d: commit decision is unknown", i);
  end

endmodule
