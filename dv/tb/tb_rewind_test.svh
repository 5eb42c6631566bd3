// Drops at a rewind with every credit in use
class tb_rewind_test extends tb_test;
  localparam int NUM_SENDERS = 4;
  localparam int FIRST_HELD_OUT = 4;
  localparam int ROUNDS = 4;

  // Packets ahead of a held lane's queue, more than the window's four slots of a lane
  localparam int LANE_HEAD_PACKETS = 6;

  // Credit of a largest packet, and the cycles a held VL's credit must keep still
  localparam int LARGEST_CREDITS = 65;
  localparam int SETTLE_CYCLES = 300;
  localparam int PIN_LIMIT = 20000;
  localparam int SEND_LIMIT = 5000;
  localparam int DRAIN_LIMIT = 60000;

  int refused_seen[NUM_SENDERS];
  int refused_hold[NUM_SENDERS];
  string refusals[NUM_SENDERS];
  bit feed[NUM_SENDERS][NUM_DATA_VLS];
  bit feeding;
  int fed;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // An output of the senders other than p, which never holds credit back for long
  function int open_output(int p);
    int q = $urandom_range(NUM_SENDERS - 2, 0);
    return (q >= p) ? q + 1 : q;
  endfunction

  function tb_packet make(int p, int dst, int vl, int bytes, fault_e fault = FAULT_NONE);
    tb_packet pkt = tb_traffic::make(p, lid_of(p), lid_of(dst), vl, vl, bytes);
    pkt.fault = fault;
    return pkt;
  endfunction

  function tb_packet make_any(int p, int dst, int vl);
    return make(p, dst, vl, 4 * $urandom_range(MAX_PKT_BYTES / 4, MIN_PKT_BYTES / 4));
  endfunction

  task automatic read_disc(int port, disc_e reason, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_DISC_COUNT + 20'(4 * reason)), data);
    value = int'(data);
  endtask

  // Credit left and the next packet's need on each VL of a sender
  function string lanes(int p);
    string s = "";
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int need = env.host[p].txq[v].size() ? env.host[p].txq[v][0].credits() : 0;
      s = {s, $sformatf(" %0d/%0d", env.host[p].credit_free(v), need)};
    end
    return s;
  endfunction

  // Keep the fed lanes of every sender queued, so that only credit stops them
  task automatic run_feeder();
    while (feeding) begin
      for (int p = 0; p < NUM_SENDERS; p++) begin
        for (int v = 0; v < NUM_DATA_VLS; v++) begin
          if (!feed[p][v] || env.host[p].txq[v].size() >= 2) continue;
          env.host[p].enqueue(make_any(p, open_output(p), v));
          fed++;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  function void feed_all(int p, bit value);
    for (int v = 0; v < NUM_DATA_VLS; v++) feed[p][v] = value;
  endfunction

  // Send packets and wait until every one has gone out
  task automatic send_wait(int p, tb_packet pkts[$], output bit ok);
    int waited = 0;
    int unsent = pkts.size();
    foreach (pkts[i]) env.host[p].enqueue(pkts[i]);
    while (unsent != 0 && waited < SEND_LIMIT) begin
      env.wait_cycles(1);
      waited++;
      unsent = 0;
      foreach (pkts[i]) unsent += (pkts[i].tx_cycle < 0);
    end
    ok = (unsent == 0);
    if (!ok)
      tb_report::fail($sformatf(
                      "input %0d left %0d of %0d packets unsent for %0d cycles",
                      p,
                      unsent,
                      pkts.size(),
                      SEND_LIMIT
                      ));
  endtask

  // Fill a lane at a held output until its credit is at least one largest packet and
  // under two, and stays so for the settle time
  task automatic pin_held(int p, int vl, int held_out, output bit ok);
    int waited = 0;
    ok = 1'b0;
    while (waited < PIN_LIMIT) begin
      int free = env.host[p].credit_free(vl);
      if (free < LARGEST_CREDITS) begin
        tb_report::fail(
            $sformatf("input %0d has %0d credits on vl %0d, less than a largest packet", p, free, vl
            ));
        return;
      end
      if (free < 2 * LARGEST_CREDITS) begin
        env.wait_cycles(SETTLE_CYCLES);
        waited += SETTLE_CYCLES;
        if (env.host[p].credit_free(vl) == free) begin
          ok = 1'b1;
          return;
        end
      end else begin
        int credits = free - LARGEST_CREDITS - $urandom_range(LARGEST_CREDITS / 2, 0);
        tb_packet filler[$];
        if (credits > LARGEST_CREDITS) credits = LARGEST_CREDITS;
        filler.push_back(make(p, held_out, vl, BLOCK_BYTES * credits));
        send_wait(p, filler, ok);
        if (!ok) return;
        env.wait_cycles(16);
        waited += 16;
      end
    end
    tb_report::fail($sformatf(
                    "input %0d vl %0d credit did not settle within two largest packets in %0d cycles",
                    p,
                    vl,
                    PIN_LIMIT
                    ));
  endtask

  // Use a flowing lane's credit up, then wait until a largest packet's worth is back
  task automatic pin_flowing(int p, int vl, int dst, output bit ok);
    int waited = 0;
    ok = 1'b0;
    while (env.host[p].credit_free(
        vl
    ) >= LARGEST_CREDITS) begin
      int credits = env.host[p].credit_free(vl) - LARGEST_CREDITS + 1;
      tb_packet filler[$];
      if (credits > LARGEST_CREDITS) credits = LARGEST_CREDITS;
      filler.push_back(make(p, dst, vl, BLOCK_BYTES * credits));
      send_wait(p, filler, ok);
      if (!ok) return;
    end
    while (env.host[p].credit_free(
        vl
    ) < LARGEST_CREDITS && waited < PIN_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    ok = (env.host[p].credit_free(vl) >= LARGEST_CREDITS);
    if (!ok)
      tb_report::fail($sformatf(
                      "input %0d vl %0d credit did not come back to %0d in %0d cycles",
                      p,
                      vl,
                      LARGEST_CREDITS,
                      PIN_LIMIT
                      ));
  endtask

  // Send two packets back to back, ahead of the lanes, within the sender's credit
  task automatic send_pair(int p, tb_packet first, tb_packet second, output bit ok);
    int v1 = first.hdr.vl;
    int v2 = second.hdr.vl;
    int waited = 0;
    ok = 1'b0;
    if (v1 == v2) begin
      if (env.host[p].credit_free(v1) < first.credits() + second.credits()) begin
        tb_report::fail($sformatf("input %0d lacks the credit of its pair on vl %0d", p, v1));
        return;
      end
    end else if (env.host[p].credit_free(
            v1
        ) < first.credits() || env.host[p].credit_free(
            v2
        ) < second.credits()) begin
      tb_report::fail($sformatf(
                      "input %0d lacks the credit of its pair on vls %0d and %0d", p, v1, v2));
      return;
    end
    env.host[p].raw_q.push_back(first);
    env.host[p].raw_q.push_back(second);
    while ((second.arrival_cycle < 0 || first.tail_cycle < 0) && waited < SEND_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (second.arrival_cycle < 0 || first.tail_cycle < 0) begin
      tb_report::fail($sformatf("input %0d did not send its pair in %0d cycles", p, SEND_LIMIT));
      return;
    end

    // The second packet must be written before the first one's verdict
    if (second.arrival_cycle - first.tail_cycle >= VRD_LAT) begin
      tb_report::fail($sformatf(
                      "input %0d took %s %0d cycles after the last beat of %s, too late to be written before its verdict",
                      p,
                      second.describe(),
                      second.arrival_cycle - first.tail_cycle,
                      first.describe()
                      ));
      return;
    end
    ok = 1'b1;
  endtask

  // Take the count of refusals during a hold
  task note_refusals(string phase);
    for (int p = 0; p < NUM_SENDERS; p++) begin
      int refused;
      read_disc(p, DISC_NO_CREDIT, refused);
      refused_hold[p] = refused - refused_seen[p];
      tb_report::note($sformatf(
                      "%s: input %0d DISC_NO_CREDIT %0d %s, credit left and next need by VL:%s",
                      name,
                      p,
                      refused,
                      phase,
                      lanes(
                          p
                      )
                      ));
    end
  endtask

  // Take the count of refusals at the end of a round
  task count_refusals(string phase);
    for (int p = 0; p < NUM_SENDERS; p++) begin
      int refused;
      read_disc(p, DISC_NO_CREDIT, refused);
      tb_report::note($sformatf("%s: input %0d DISC_NO_CREDIT %0d %s", name, p, refused, phase));
      if (refused != refused_seen[p])
        refusals[p] = {
          refusals[p],
          $sformatf(
              "%s%0d %s (%0d while held)",
              refusals[p].len() ? ", " : "",
              refused - refused_seen[p],
              phase,
              refused_hold[p]
          )
        };
      refused_seen[p] = refused;
      refused_hold[p] = 0;
    end
  endtask

  // No sender may find its input without credit
  function void check_refusals();
    for (int p = 0; p < NUM_SENDERS; p++)
    if (refused_seen[p] != 0)
      tb_report::fail($sformatf(
                      "input %0d refused %0d packets sent within its advertised credit: %s",
                      p,
                      refused_seen[p],
                      refusals[p]
                      ));
  endfunction

  // Give a held VL of an output its partner's credit back
  function void release_vl(int out, int vl);
    env.host[out].grant[vl] = 512;
    env.host[out].set_withhold(vl, 1'b0);
  endfunction

  // Packets still to leave, leaving out without retry the bad ones, which are dropped
  function int left_over();
    int n = 0;
    foreach (env.sb.pending[id]) n += (env.retry_en || env.sb.pending[id].fault == FAULT_NONE);
    return n;
  endfunction

  // Wait until every packet has left or been dropped
  task automatic drain_round(int round);
    int waited = 0;
    while ((env.hosts_busy() != 0 || left_over() != 0) && waited < DRAIN_LIMIT) begin
      env.wait_cycles(100);
      waited += 100;
    end
    if (env.hosts_busy() != 0 || left_over() != 0)
      tb_report::fail($sformatf(
                      "round %0d left %0d packets queued and %0d outstanding after %0d cycles",
                      round,
                      env.hosts_busy(),
                      left_over(),
                      waited
                      ));
    else
      tb_report::note(
          $sformatf(
          "%s: round %0d drained in %0d cycles, %0d replays so far", name, round, waited, replays()
          ));
  endtask

  function int replays();
    int n = 0;
    foreach (env.host[p]) n += env.host[p].replays;
    return n;
  endfunction
endclass
