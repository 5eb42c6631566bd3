// Link drops at a busy output
class tb_test_output_drop extends tb_failure_test;
  localparam int OUT = 4;
  localparam int WINDOW = 2000;
  localparam real IDLE_LIMIT = 0.01;
  localparam int STAGE_FILL = 300;

  int inputs[3] = '{0, 3, 6};
  int downs []  = '{1, 2, 5, 20, 60, 200, 600};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task read_flush(output int at_out, output int at_inputs);
    int value;
    read_disc(OUT, DISC_FLUSH, at_out);
    at_inputs = 0;
    foreach (inputs[i]) begin
      read_disc(inputs[i], DISC_FLUSH, value);
      at_inputs += value;
    end
  endtask

  // Largest packets from two inputs, and OUT must not idle
  task check_full_rate(string phase);
    tb_random_traffic sources[2];
    longint beats_start;
    real idle_share;
    foreach (sources[i]) begin
      sources[i] = new();
      sources[i].sizes.push_back(MAX_PKT_BYTES);
      sources[i].dlids.push_back(lid_of(OUT));
      sources[i].sls = '{i};
      env.host[inputs[i]].source = sources[i];
    end
    env.wait_cycles(500);
    beats_start = env.chan[OUT].tx_beats;
    env.wait_cycles(WINDOW);
    idle_share = 1.0 - real'(env.chan[OUT].tx_beats - beats_start) / real'(WINDOW);
    tb_report::note($sformatf(
                    "%s: %s, port %0d idle in %.2f%% of %0d cycles with largest packets waiting",
                    name,
                    phase,
                    OUT,
                    100.0 * idle_share,
                    WINDOW
                    ));
    if (idle_share > IDLE_LIMIT)
      tb_report::fail($sformatf(
                      "%s: port %0d idled in %.2f%% of %0d cycles with largest packets waiting for it",
                      phase,
                      OUT,
                      100.0 * idle_share,
                      WINDOW
                      ));
    foreach (sources[i]) sources[i].running = 1'b0;
    env.wait_cycles(300);
  endtask

  virtual task run();
    tb_random_traffic sources[3];
    int flush_base, input_base, flush_now, input_now;
    tb_report::cycle_limit = 200000;
    start(0);
    check_full_rate("before the drops");

    // Three inputs keep OUT busy with every size on three VLs
    foreach (inputs[i]) begin
      sources[i] = new();
      sources[i].sizes = '{MIN_PKT_BYTES, BEAT_BYTES, 512, MAX_PKT_BYTES};
      sources[i].dlids.push_back(lid_of(OUT));
      sources[i].sls = '{i};
      env.host[inputs[i]].source = sources[i];
    end
    read_flush(flush_base, input_base);

    // Drop OUT's link at random points and hold it down for a while
    // The first drop comes with the PCS held from before the drop until the
    // link is back, so that the staging FIFO is full when the link bounces.
    foreach (downs[k]) begin
      longint fall;
      env.wait_cycles($urandom_range(700, 300));
      if (k == 0) begin
        env.chan[OUT].ready_pct = 0;
        env.wait_cycles(STAGE_FILL);
      end
      fall = env.cycle;
      env.change_link(OUT, 1'b0);
      fork
        watch_tx_quiet(OUT, fall + downs[k]);
      join_none
      env.wait_cycles(downs[k]);
      env.change_link(OUT, 1'b1);
      env.chan[OUT].ready_pct = 100;
      env.wait_active();
      read_flush(flush_now, input_now);
      tb_report::note($sformatf(
                      "%s: drop %0d of %0d cycles at cycle %0d, DISC_FLUSH at port %0d now %0d, at the inputs %0d",
                      name,
                      k,
                      downs[k],
                      fall,
                      OUT,
                      flush_now - flush_base,
                      input_now - input_base
                      ));
    end
    foreach (sources[i]) sources[i].running = 1'b0;
    env.drain();

    // Committed packets are flushed at OUT alone
    read_flush(flush_now, input_now);
    if (input_now != input_base)
      tb_report::fail($sformatf(
                      "the inputs count %0d packets as DISC_FLUSH, which only port %0d counts",
                      input_now - input_base,
                      OUT
                      ));
    if (flush_now == flush_base)
      tb_report::fail($sformatf("no drop found a packet committed to port %0d", OUT));
    check_full_rate("after the drops");
    finish();
  endtask
endclass
