// PCS stalls inside a largest packet
class tb_test_pcs_stall extends tb_failure_test;
  localparam int SRC = 1;
  localparam int OTHER = 6;
  localparam int THIRD = 7;
  localparam int TARGET = 40;
  localparam int OUT = 3;
  localparam int WINDOW = 2000;
  localparam real IDLE_LIMIT = 0.01;
  localparam int DELIVER_LIMIT = 4000;

  int others[2] = '{OTHER, THIRD};
  tb_random_traffic background[2];

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Wait until every packet has left
  task wait_delivered(tb_packet pkts[$]);
    for (int waited = 0; waited < DELIVER_LIMIT; waited += 10) begin
      int left = 0;
      foreach (pkts[i]) left += (pkts[i].rx_cycle < 0);
      if (left == 0) break;
      env.wait_cycles(10);
    end
    foreach (pkts[i]) begin
      if (pkts[i].rx_cycle < 0) tb_report::fail($sformatf("%s never left", pkts[i].describe()));
    end
  endtask

  // Measure OUT with largest packets waiting for it, and require it never to idle
  task check_full_rate(string phase);
    longint beats_start = env.chan[OUT].tx_beats;
    longint gaps_start = env.chan[OUT].tx_gaps;
    real idle_share;
    env.wait_cycles(WINDOW);
    idle_share = 1.0 - real'(env.chan[OUT].tx_beats - beats_start) / real'(WINDOW);
    tb_report::note($sformatf(
                    "%s: %s, port %0d idle in %.2f%% of %0d cycles, %0d cycles without a beat inside a packet",
                    name,
                    phase,
                    OUT,
                    100.0 * idle_share,
                    WINDOW,
                    env.chan[OUT].tx_gaps - gaps_start
                    ));
    if (idle_share > IDLE_LIMIT)
      tb_report::fail($sformatf(
                      "%s: port %0d idled in %.2f%% of %0d cycles with largest packets waiting for it",
                      phase,
                      OUT,
                      100.0 * idle_share,
                      WINDOW
                      ));
  endtask

  // A packet from SRC alone with idle cycles inside it, within MAX_RX_IDLE
  task input_stall(int at_beat, int idle_len);
    tb_packet pkt = tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), 1, 1, MAX_PKT_BYTES);
    longint   gaps_start = env.chan[OUT].tx_gaps;
    int under_before, under_after;
    read_underruns(SRC, under_before);
    pkt.idle_before[at_beat] = idle_len;
    env.host[SRC].enqueue(pkt);
    wait_delivered('{pkt});
    read_underruns(SRC, under_after);
    tb_report::note($sformatf(
                    "%s: input stall of %0d cycles before beat %0d: in at %0d to %0d, out at %0d, %0d bytes%s",
                    name,
                    idle_len,
                    at_beat,
                    pkt.arrival_cycle,
                    pkt.tail_cycle,
                    pkt.rx_cycle,
                    pkt.rx_bytes,
                    pkt.stomped ? " stomped" : ""
                    ));
    if (pkt.rx_cycle - pkt.arrival_cycle > TARGET)
      tb_report::fail($sformatf(
                      "packet %0d with %0d idle cycles inside took %0d cycles, over %0d",
                      pkt.id,
                      idle_len,
                      pkt.rx_cycle - pkt.arrival_cycle,
                      TARGET
                      ));
    if (env.chan[OUT].tx_gaps != gaps_start)
      tb_report::fail($sformatf(
                      "port %0d left %0d cycles without a beat inside a packet after an input stall of %0d",
                      OUT,
                      env.chan[OUT].tx_gaps - gaps_start,
                      idle_len
                      ));
    if (under_after >= 0 && under_after != under_before)
      tb_report::fail($sformatf(
                      "RD_UNDERRUN of port %0d moved by %0d for a packet within MAX_RX_IDLE",
                      SRC,
                      under_after - under_before
                      ));
  endtask

  // Hold OUT's PCS for some cycles once a largest packet is part way out
  task output_stall(int hold, int after_beats);
    tb_packet pkt = tb_traffic::make(SRC, lid_of(SRC), lid_of(OUT), 1, 1, MAX_PKT_BYTES);
    tb_packet behind[$];
    int waited = 0;
    longint held_at;
    for (int i = 0; i < 3; i++)
      behind.push_back(tb_traffic::make(
                       SRC, lid_of(SRC), lid_of(OUT), 1, 1, (i == 1) ? MIN_PKT_BYTES : MAX_PKT_BYTES
                       ));
    env.host[SRC].enqueue(pkt);
    foreach (behind[i]) env.host[SRC].enqueue(behind[i]);

    // Find the packet on OUT's pins, then hold the PCS
    while (waited < DELIVER_LIMIT && !(env.host[OUT].rx_beats.size() >= after_beats &&
                                        env.host[OUT].rx_beats[0].data[95:64] == pkt.id)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= DELIVER_LIMIT) begin
      tb_report::fail($sformatf(
                      "packet %0d never reached beat %0d at port %0d", pkt.id, after_beats, OUT));
      return;
    end
    held_at = env.cycle;
    env.chan[OUT].ready_pct = 0;
    env.wait_cycles(hold);
    env.chan[OUT].ready_pct = 100;
    tb_report::note($sformatf(
                    "%s: port %0d PCS held for %0d cycles from cycle %0d, after beat %0d of packet %0d",
                    name,
                    OUT,
                    hold,
                    held_at,
                    after_beats,
                    pkt.id
                    ));
    behind.push_front(pkt);
    wait_delivered(behind);
  endtask

  // Largest packets to OUT from two inputs, on two VLs
  function void start_background();
    foreach (others[i]) begin
      background[i] = new();
      background[i].sizes.push_back(MAX_PKT_BYTES);
      background[i].dlids.push_back(lid_of(OUT));
      background[i].sls = '{2 + i};
      env.host[others[i]].source = background[i];
    end
  endfunction

  task stop_background();
    foreach (background[i]) background[i].running = 1'b0;
    for (int waited = 0; waited < DELIVER_LIMIT && env.sb.pending.num() != 0; waited += 10)
      env.wait_cycles(10);
  endtask

  virtual task run();
    int stall_beats[] = '{1, 8, 16, 24, 31};
    int holds[] = '{1, 7, 40, 200, 1000};
    tb_report::cycle_limit = 150000;

    // The longest hold also holds OUT's control beats
    env.ctl_gap_limit += holds[holds.size()-1];
    start(0);
    start_background();
    env.wait_cycles(500);
    check_full_rate("before the stalls");
    stop_background();

    // Input PCS stalls of MAX_RX_IDLE and of two cycles in one stretch, each
    // packet alone, so that it is cut through while it arrives
    foreach (stall_beats[i]) input_stall(stall_beats[i], MAX_RX_IDLE);
    foreach (stall_beats[i]) input_stall(stall_beats[i], 2);

    // Output PCS stalls inside a packet with more committed behind it
    start_background();
    env.wait_cycles(500);
    foreach (holds[i]) output_stall(holds[i], 4 + 6 * i);
    check_full_rate("after the stalls");
    stop_background();
    finish();
  endtask
endclass
