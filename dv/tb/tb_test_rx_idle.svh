// Idle cycles inside packets, within and beyond MAX_RX_IDLE
class tb_test_rx_idle extends tb_failure_test;
  localparam int SRC = 1;
  localparam int OUT = 4;
  localparam int DELIVER_LIMIT = 3000;

  // A late stretch this long makes a beat late for any read that began within
  // the latency target
  localparam int LATE_IDLE = 120;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Sum of every receive error and discard counter of every port
  task read_counts(output int errs, output int discards);
    bit [31:0] data;
    errs = 0;
    discards = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      for (int c = 0; c < NUM_ERR; c++) begin
        env.apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * c)), data);
        errs += int'(data);
      end
      for (int r = 1; r < NUM_DISC; r++) begin
        env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
        discards += int'(data);
      end
    end
  endtask

  // Send one packet with the given idle plan alone, then a plain one behind it
  // The expected outcome is whole, whole after its last beat, cut short with a
  // stomped CRC, or stomped when only the last beat is late.
  task send_case(string label, int beats, int idle_at[$], int idle_len[$], string expect_outcome);
    int num_bytes = (beats == MAX_PKT_BEATS) ? MAX_PKT_BYTES : beats * BEAT_BYTES;
    tb_packet pkt = tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), 0, 0, num_bytes);
    tb_packet next = tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), 0, 0, 2 * BEAT_BYTES);
    int errs_before, errs_after, disc_before, disc_after, under_before, under_after;
    int idle = 0;
    int waited = 0;
    foreach (idle_at[i]) begin
      pkt.idle_before[idle_at[i]] = idle_len[i];
      idle += idle_len[i];
    end
    read_counts(errs_before, disc_before);
    read_underruns(SRC, under_before);
    if (expect_outcome inside {"cut", "stomped"}) env.sb.may_lose[pkt.id] = 1'b1;
    env.host[SRC].enqueue(pkt);
    env.host[SRC].enqueue(next);
    while ((env.sb.pending.exists(
        pkt.id
    ) || env.sb.pending.exists(
        next.id
    )) && waited < DELIVER_LIMIT) begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(100);
    read_counts(errs_after, disc_after);
    read_underruns(SRC, under_after);
    tb_report::note($sformatf(
                    "%s: %s, %0d beats with %0d idle cycles: in at %0d to %0d, out at %0d, %0d bytes%s, RD_UNDERRUN %s",
                    name,
                    label,
                    beats,
                    idle,
                    pkt.arrival_cycle,
                    pkt.tail_cycle,
                    pkt.rx_cycle,
                    pkt.rx_bytes,
                    pkt.stomped ? " stomped" : "",
                    (under_after < 0) ? "unread" : $sformatf("+%0d", under_after - under_before)
                    ));

    // Check the outcome against the expected one
    if (env.sb.pending.exists(pkt.id)) begin
      tb_report::fail($sformatf("%s: packet %0d never left", label, pkt.id));
    end else if (expect_outcome inside {"cut", "stomped"}) begin
      if (!pkt.stomped || pkt.rx_bytes > pkt.num_bytes || (expect_outcome == "cut" && pkt.rx_bytes == pkt.num_bytes))
        tb_report::fail($sformatf(
                        "%s: packet %0d left with %0d of %0d bytes%s, not %s with a stomped CRC",
                        label,
                        pkt.id,
                        pkt.rx_bytes,
                        pkt.num_bytes,
                        pkt.stomped ? " stomped" : "",
                        expect_outcome == "cut" ? "cut short" : "ended"
                        ));
      if (under_after >= 0 && under_after != under_before + 1)
        tb_report::fail($sformatf(
                        "%s: RD_UNDERRUN of port %0d moved by %0d for one cut packet",
                        label,
                        SRC,
                        under_after - under_before
                        ));
    end else begin
      if (under_after >= 0 && under_after != under_before)
        tb_report::fail($sformatf(
                        "%s: RD_UNDERRUN of port %0d moved by %0d for a packet sent whole",
                        label,
                        SRC,
                        under_after - under_before
                        ));
      if (expect_outcome == "after tail" && pkt.rx_cycle <= pkt.tail_cycle)
        tb_report::fail($sformatf(
                        "%s: packet %0d left at cycle %0d, not after its last beat came in at cycle %0d",
                        label,
                        pkt.id,
                        pkt.rx_cycle,
                        pkt.tail_cycle
                        ));
    end
    if (env.sb.pending.exists(next.id))
      tb_report::fail($sformatf("%s: packet %0d behind it never left", label, next.id));
    if (errs_after != errs_before || disc_after != disc_before)
      tb_report::fail($sformatf(
                      "%s: %0d receive errors and %0d discards counted",
                      label,
                      errs_after - errs_before,
                      disc_after - disc_before
                      ));
  endtask

  virtual task run();
    tb_report::cycle_limit = 100000;
    start(0);

    // Within the limit: whole, with the idle cycles spread or in one stretch
    send_case("spread within the limit", MAX_PKT_BEATS, '{8, 16, 24}, '{3, 3, MAX_RX_IDLE - 6},
              "whole");
    send_case("one stretch within the limit", MAX_PKT_BEATS, '{20}, '{MAX_RX_IDLE}, "whole");
    send_case("two beats within the limit", 2, '{1}, '{MAX_RX_IDLE}, "whole");

    // Beyond the limit before any commit
    // The stretch starts after the header beat, so its ninth idle cycle comes
    // before the header can have been looked up and the packet committed.
    send_case("long stretch after the header", MAX_PKT_BEATS, '{1}, '{3 * MAX_RX_IDLE},
              "after tail");
    send_case("short packet past the limit early", 3, '{1, 2},
              '{MAX_RX_IDLE / 2 + 1, MAX_RX_IDLE / 2 + 1}, "after tail");

    // Beyond the limit after the commit
    // The first 31 beats come without a gap, so the latency target has the
    // first beat out by cycle 40 and beat 31 due long before it arrives.
    send_case("late stretch after the commit", MAX_PKT_BEATS, '{31}, '{LATE_IDLE}, "cut");
    send_case("late stretch before the last beat", MAX_PKT_BEATS, '{32}, '{LATE_IDLE}, "stomped");
    finish();
  endtask
endclass
