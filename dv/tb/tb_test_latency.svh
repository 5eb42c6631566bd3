// Latency target: first beat in to first beat out
class tb_test_latency extends tb_test;
  localparam int TARGET = 40;

  // A PCS at 400 Gb/s brings a beat every 1.152 cycles of the 460.8 Gb/s interface
  localparam real LINE_CYCLES_PER_BEAT = 460.8 / 400.0;

  longint worst;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Idle cycles before each beat of a largest packet arriving at 400 Gb/s
  function void plan_line_rate(tb_packet pkt);
    for (int b = 1; b < pkt.num_beats(); b++) begin
      int due = int'($ceil(b * LINE_CYCLES_PER_BEAT));
      int prev = int'($ceil((b - 1) * LINE_CYCLES_PER_BEAT));
      if (due - prev > 1) pkt.idle_before[b] = due - prev - 1;
    end
  endfunction

  // Send one packet alone on the idle switch and measure it
  task measure(int src, int dst, int num_bytes, string plan);
    int waited = 0;
    int idle = 0;
    longint latency;
    tb_packet pkt = tb_traffic::make(src, lid_of(src), lid_of(dst), 0, 0, num_bytes);
    case (plan)
      "line rate": plan_line_rate(pkt);
      "front": pkt.idle_before[1] = MAX_RX_IDLE;
      "spread": begin
        for (int b = 4; b < pkt.num_beats() && idle < MAX_RX_IDLE; b += 4) begin
          pkt.idle_before[b] = 1;
          idle++;
        end
      end
      default: ;
    endcase
    idle = 0;
    foreach (pkt.idle_before[b]) idle += pkt.idle_before[b];
    env.host[src].enqueue(pkt);
    while ((pkt.tx_cycle < 0 || env.sb.pending.exists(
        pkt.id
    )) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (pkt.rx_cycle < 0) begin
      tb_report::fail($sformatf("%s not delivered", pkt.describe()));
      return;
    end
    latency = pkt.rx_cycle - pkt.arrival_cycle;
    if (latency > worst) worst = latency;
    tb_report::note($sformatf(
                    "%s: port %0d to %0d, %0d bytes, %0d idle cycles inside (%s): %0d cycles",
                    name,
                    src,
                    dst,
                    num_bytes,
                    idle,
                    plan,
                    latency
                    ));
    if (latency > TARGET)
      tb_report::fail($sformatf(
                      "%0d bytes from port %0d to %0d with %0d idle cycles inside took %0d cycles",
                      num_bytes,
                      src,
                      dst,
                      idle,
                      latency
                      ));
    env.wait_cycles(100);
  endtask

  virtual task run();
    int n = env.num_ports;
    int pairs[][2] = '{'{0, 1}, '{0, n - 1}, '{n - 1, 0}, '{n / 2 - 1, n / 2}, '{3, n - 5}};
    int sizes[] = '{64, 128, 256, 1024, 4160};
    string idle_plans[] = '{"front", "spread"};
    worst = 0;
    tb_report::cycle_limit = 200000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    start();

    // Send each packet alone on the idle switch, then a largest packet at 400 Gb/s
    // The MAX_RX_IDLE cases run as their own test, latency_idle.
    if (name == "latency_idle") begin
      foreach (pairs[i])
        foreach (idle_plans[k]) measure(pairs[i][0], pairs[i][1], MAX_PKT_BYTES, idle_plans[k]);
    end else begin
      foreach (pairs[i]) foreach (sizes[j]) measure(pairs[i][0], pairs[i][1], sizes[j], "none");
      foreach (pairs[i]) measure(pairs[i][0], pairs[i][1], MAX_PKT_BYTES, "line rate");
    end
    tb_report::note($sformatf(
                    "%s: worst first-beat-in to first-beat-out latency %0d cycles (target %0d)",
                    name,
                    worst,
                    TARGET
                    ));
    if (worst > TARGET)
      tb_report::fail($sformatf("latency %0d cycles misses the %0d-cycle target", worst, TARGET));
    finish();
  endtask
endclass
