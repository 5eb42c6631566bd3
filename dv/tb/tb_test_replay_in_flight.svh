// Replay at an output with committed packets in flight
class tb_test_replay_in_flight extends tb_failure_test;
  localparam int SRC = 0;
  localparam int OTHER = 5;
  localparam int OUT = 2;
  localparam int REPLAYS = 12;
  localparam int GAP = 400;
  localparam int BASE_HOLD = 300;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_random_traffic sources[2];
    int inputs[2] = '{SRC, OTHER};
    int stomped_before[2];
    int bad_before;
    int damaged_before;
    int replays_seen = 0;
    bit retry = env.retry_en && env.host[OUT].retry;
    tb_report::cycle_limit = 200000;
    start(0);

    // Both inputs keep OUT busy with largest and single-beat packets on two VLs
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].sizes = '{MIN_PKT_BYTES, BEAT_BYTES, 1024, MAX_PKT_BYTES, MAX_PKT_BYTES};
      sources[i].dlids.push_back(lid_of(OUT));
      sources[i].sls = '{i, 2 + i};
      env.host[inputs[i]].source = sources[i];
      stomped_before[i] = env.sb.stomped_rx[inputs[i]];
    end
    env.wait_cycles(1000);
    bad_before = env.host[OUT].bad_rcvd;
    damaged_before = env.chan[OUT].out_faults;
    // A held PCS takes no control beat either, so the gap check allows the hold
    if (!retry) env.ctl_gap_limit += BASE_HOLD;
    if (!retry)
      tb_report::note($sformatf(
                      "%s: this build runs no link-level retry, so port %0d's PCS is held for %0d cycles in place of each replay",
                      name,
                      OUT,
                      BASE_HOLD
                      ));

    // Damage a packet toward OUT's host a few LSNs ahead, so that its replay
    // meets the packets committed behind it
    for (int i = 0; i < REPLAYS; i++) begin
      if (retry) begin
        int damaged = env.chan[OUT].out_faults;
        env.chan[OUT].out_corrupt_lsn = (env.chan[OUT].last_tx_lsn + 2 + i % 3) % 4096;
        for (int waited = 0; waited < GAP && env.chan[OUT].out_faults == damaged; waited++)
        env.wait_cycles(1);
        if (env.chan[OUT].out_faults != damaged) replays_seen++;
        env.chan[OUT].out_corrupt_lsn = -1;
      end else begin
        env.chan[OUT].ready_pct = 0;
        env.wait_cycles(BASE_HOLD);
        env.chan[OUT].ready_pct = 100;
      end
      env.wait_cycles(GAP);
      tb_report::note($sformatf(
                      "%s: round %0d, %0d injected, %0d delivered, port %0d sent %0d",
                      name,
                      i,
                      env.sb.total_injected,
                      env.sb.total_delivered,
                      OUT,
                      env.sb.delivered[OUT]
                      ));
    end
    foreach (sources[i]) sources[i].running = 1'b0;

    // Every damaged packet came again, and no packet left stomped
    if (retry) begin
      tb_report::note($sformatf(
                      "%s: %0d packets damaged toward host %0d, which took %0d bad copies and %0d replayed packets",
                      name,
                      env.chan[OUT].out_faults - damaged_before,
                      OUT,
                      env.host[OUT].bad_rcvd - bad_before,
                      env.host[OUT].dup_dropped
                      ));
      if (replays_seen != REPLAYS)
        tb_report::fail($sformatf(
                        "only %0d of %0d planned packets were damaged toward host %0d",
                        replays_seen,
                        REPLAYS,
                        OUT
                        ));
    end
    foreach (inputs[i]) begin
      if (env.sb.stomped_rx[inputs[i]] != stomped_before[i])
        tb_report::fail($sformatf(
                        "%0d packets from port %0d left stomped",
                        env.sb.stomped_rx[inputs[i]] - stomped_before[i],
                        inputs[i]
                        ));
    end
    finish();
  endtask
endclass
