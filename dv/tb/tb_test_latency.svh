// Latency target: first beat in to first beat out
class tb_test_latency extends tb_test;
  localparam int TARGET = 40;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int n = env.num_ports;
    int pairs[][2] = '{'{0, 1}, '{0, n - 1}, '{n - 1, 0}, '{n / 2 - 1, n / 2}, '{3, n - 5}};
    int sizes[] = '{64, 128, 256, 1024, 4160};
    longint worst = 0;
    tb_report::cycle_limit = 200000;
    if (n != MAX_PORTS)
      tb_report::fail($sformatf(
                      "%s is measured at %0d ports, this build has %0d", name, MAX_PORTS, n));
    start();

    // Send each packet alone on the idle switch
    foreach (pairs[i]) begin
      foreach (sizes[j]) begin
        int src = pairs[i][0];
        int dst = pairs[i][1];
        int waited = 0;
        longint latency;
        tb_packet pkt = tb_traffic::make(src, lid_of(src), lid_of(dst), 0, 0, sizes[j]);
        env.host[src].enqueue(pkt);
        while ((pkt.tx_cycle < 0 || env.sb.pending.exists(
            pkt.id
        )) && waited < 5000) begin
          env.wait_cycles(1);
          waited++;
        end
        if (pkt.rx_cycle < 0) begin
          tb_report::fail($sformatf("%s not delivered", pkt.describe()));
          continue;
        end
        latency = pkt.rx_cycle - pkt.arrival_cycle;
        if (latency > worst) worst = latency;
        tb_report::note(
            $sformatf(
            "%s: port %0d to %0d, %0d bytes: %0d cycles", name, src, dst, sizes[j], latency));
        env.wait_cycles(100);
      end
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
