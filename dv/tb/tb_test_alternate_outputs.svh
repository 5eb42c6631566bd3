// Single-beat packets from one input to alternating outputs
class tb_test_alternate_outputs extends tb_test;
  localparam int SRC = 1;
  localparam int OUT_A = 2;
  localparam int OUT_B = 6;
  localparam int BURST = 2000;
  localparam int TARGET = 40;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Send the burst, then check that it left once each, in order, and without a backlog
  task run_phase(string phase, int vl_b);
    tb_list_traffic burst = new(env.sb);
    tb_packet pkts[$];
    longint stalls_start = env.host[SRC].credit_stalls;
    longint worst = 0;
    longint first_in, last_out;
    for (int i = 0; i < BURST; i++) begin
      bit to_b = (i % 2 == 1);
      tb_packet pkt = tb_traffic::make(
          SRC,
          lid_of(
              SRC
          ),
          lid_of(
              to_b ? OUT_B : OUT_A
          ),
          to_b ? vl_b : 0,
          to_b ? vl_b : 0,
          MIN_PKT_BYTES
      );
      burst.add(pkt);
      pkts.push_back(pkt);
    end
    env.host[SRC].source = burst;
    wait_traffic(1000, 20000);
    env.wait_cycles(200);
    foreach (pkts[i]) begin
      if (env.sb.pending.exists(pkts[i].id)) begin
        tb_report::fail($sformatf("%s: %s never left", phase, pkts[i].describe()));
        continue;
      end
      if (pkts[i].rx_cycle - pkts[i].arrival_cycle > worst)
        worst = pkts[i].rx_cycle - pkts[i].arrival_cycle;
    end
    first_in = pkts[0].arrival_cycle;
    last_out = pkts[$].rx_cycle;
    tb_report::note($sformatf(
                    "%s: %s, %0d packets in %0d cycles from first in to last out, worst latency %0d cycles, %0d credit waits",
                    name,
                    phase,
                    BURST,
                    last_out - first_in,
                    worst,
                    env.host[SRC].credit_stalls - stalls_start
                    ));

    // The switch keeps up with one packet a cycle, so no backlog builds
    if (worst > TARGET)
      tb_report::fail(
          $sformatf(
          "%s: a packet took %0d cycles, over %0d, so a backlog built", phase, worst, TARGET));
    if (env.host[SRC].credit_stalls != stalls_start)
      tb_report::fail($sformatf(
                      "%s: input %0d waited %0d cycles for credit",
                      phase,
                      SRC,
                      env.host[SRC].credit_stalls - stalls_start
                      ));
  endtask

  virtual task run();
    tb_report::cycle_limit = 100000;
    start(0);
    run_phase("one VL", 0);
    run_phase("a VL per output", 1);
    finish();
  endtask
endclass
