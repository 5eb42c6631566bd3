// Input reset with packets committed behind one under way
class tb_test_reset_committed extends tb_failure_test;
  localparam int SRC = 2;
  localparam int FEEDER = 7;
  localparam int LOOKUP_SETTLE = 8;
  localparam int RESET_CYCLES = 16;
  localparam int SETTLE_CYCLES = 400;
  localparam int ACK_SLACK = 32;

  // The reset lands this many cycles after the long packet's first beat came in
  localparam int FIRST_OFFSET = 20;
  localparam int LAST_OFFSET = 64;
  localparam int STEP = 3;

  int outputs[4] = '{5, 0, 3, 6};
  int cover_hits;

  function new(string name, tb_env env);
    super.new(name, env);
    cover_hits = 0;
  endfunction

  // Every discard and error counter summed over every port, SRC's DISC_RESET apart
  task read_counts(output int reset_count, output int others);
    bit [31:0] data;
    reset_count = 0;
    others = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
        if (p == SRC && r == int'(DISC_RESET)) reset_count = int'(data);
        else others += int'(data);
      end
      for (int c = 0; c < NUM_ERR; c++) begin
        env.apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * c)), data);
        others += int'(data);
      end
    end
  endtask

  // Hold SRC in reset and bring it back through the init handshake
  task reset_input(output longint write_cycle);
    int restarts = env.host[SRC].restarts;
    env.apb.write(REG_PORT_RESET, 32'(1 << SRC));
    write_cycle = env.apb.last_cycle;
    env.model.note_link(SRC, 1'b0, write_cycle + LOOKUP_SETTLE);
    env.model.note_either(SRC, write_cycle - LOOKUP_SETTLE, write_cycle);
    if (env.retry_en) env.flush_slack[SRC] += env.chan[SRC].unacked_bound(write_cycle, ACK_SLACK);
    env.wait_cycles(RESET_CYCLES);
    env.apb.write(REG_PORT_RESET, 32'h0);
    env.model.note_link(SRC, 1'b1, env.apb.last_cycle + LOOKUP_SETTLE);
    env.model.note_either(SRC, env.apb.last_cycle - LOOKUP_SETTLE, env.apb.last_cycle);
    for (int waited = 0; waited < 20000 && env.host[SRC].restarts == restarts; waited += 8)
      env.wait_cycles(8);
    for (int waited = 0; waited < 20000 && env.host[SRC].state != HOST_ACTIVE; waited += 8)
      env.wait_cycles(8);
    if (env.host[SRC].state != HOST_ACTIVE)
      tb_report::fail($sformatf("port %0d did not come back", SRC));
  endtask

  // One phase: a largest packet, then three single-beat packets to other outputs, and the reset
  task run_phase(int offset);
    tb_packet pkts[4];
    longint write_cycle;
    int reset_before, others_before, reset_after, others_after;
    int must = 0;
    int may = 0;
    int lost = 0;
    string outcome = "";
    read_counts(reset_before, others_before);
    foreach (pkts[i]) begin
      pkts[i] = tb_traffic::make(SRC, lid_of(SRC), lid_of(outputs[i]), 0, 0,
                                 (i == 0) ? MAX_PKT_BYTES : MIN_PKT_BYTES);
      env.host[SRC].enqueue(pkts[i]);
    end

    // Time the reset from the long packet's first beat into the switch
    for (int waited = 0; waited < 2000 && pkts[0].arrival_cycle < 0; waited++) env.wait_cycles(1);
    while (env.cycle < pkts[0].arrival_cycle + offset - 2) env.wait_cycles(1);
    foreach (pkts[i]) env.sb.may_lose[pkts[i].id] = 1'b1;
    reset_input(write_cycle);
    env.wait_cycles(SETTLE_CYCLES);

    // Sort each packet: sent whole, cut short with a stomp, or lost
    foreach (pkts[i]) begin
      tb_packet pkt = pkts[i];
      string what;
      if (pkt.tx_cycle < 0) begin
        what = "not sent";
        tb_report::fail($sformatf("packet %0d was never sent by its host", pkt.id));
      end else if (pkt.rx_cycle < 0) begin
        lost++;
        what = "lost";

        // A packet taken whole before the reset is counted, and one that never arrived is not
        if (pkt.tail_cycle >= 0 && pkt.tail_cycle < write_cycle) must++;
        else if (pkt.arrival_cycle >= 0 && pkt.arrival_cycle <= write_cycle + LOOKUP_SETTLE) may++;
      end else if (pkt.stomped) begin
        what = $sformatf("cut at %0d bytes", pkt.rx_bytes);
        if (i != 0) tb_report::fail($sformatf("single-beat packet %0d left stomped", pkt.id));
        if (pkt.rx_bytes >= pkt.num_bytes)
          tb_report::fail($sformatf(
                          "packet %0d left stomped with all its %0d bytes", pkt.id, pkt.rx_bytes));
      end else begin
        what = "whole";
      end
      outcome = {outcome, $sformatf(" %s", what)};
    end
    read_counts(reset_after, others_after);
    tb_report::note($sformatf(
                    "%s: reset %0d cycles after the first beat came in: packets%s, DISC_RESET +%0d (%0d to %0d expected)",
                    name,
                    write_cycle - pkts[0].arrival_cycle,
                    outcome,
                    reset_after - reset_before,
                    must,
                    must + may
                    ));

    // The packets behind one that did not start never start
    if (pkts[0].rx_cycle < 0 || pkts[0].stomped) begin
      for (int i = 1; i < 4; i++) begin
        if (pkts[i].rx_cycle >= 0)
          tb_report::fail(
              $sformatf(
              "packet %0d left after packet %0d, which its reset stopped", pkts[i].id, pkts[0].id));
      end
    end
    if (pkts[0].stomped && must == 3) cover_hits++;

    // Cancelled and queued packets count as DISC_RESET, and nothing else counts
    if (reset_after - reset_before < must || reset_after - reset_before > must + may)
      tb_report::fail($sformatf(
                      "port %0d counts %0d DISC_RESET for %0d lost packets, %0d of them taken whole",
                      SRC,
                      reset_after - reset_before,
                      lost,
                      must
                      ));
    if (others_after != others_before)
      tb_report::fail(
          $sformatf("the reset added %0d other discards and errors", others_after - others_before));
  endtask

  virtual task run();
    tb_random_traffic source;
    tb_report::cycle_limit = 300000;
    start(0);
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset += STEP) run_phase(offset);
    tb_report::note($sformatf(
                    "%s: %0d phases reset the input with its long packet under way and the three behind it taken",
                    name,
                    cover_hits
                    ));
    if (cover_hits == 0)
      tb_report::fail(
          "no phase reset the input with its long packet under way and the three behind it taken");

    // The cancelled packets' outputs still take largest packets back to back
    source = new();
    source.sizes.push_back(MAX_PKT_BYTES);
    foreach (outputs[i]) source.dlids.push_back(lid_of(outputs[i]));
    source.budget = 40;
    env.host[FEEDER].source = source;
    wait_traffic(1000, 20000);
    finish();
  endtask
endclass
