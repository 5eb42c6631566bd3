// Largest packet behind small flows at a congested output
class tb_test_credit_starve extends tb_test;
  localparam int LARGE_SRC = 0;
  localparam int OUT = 7;
  localparam int VL = 0;
  localparam int PARTNER_CREDIT = 80;
  localparam int FREE_BLOCKS = 8;
  localparam int FREE_PERIOD = 16;
  localparam int SMALL_LEAD = 800;
  localparam int AFTER_CYCLES = 1000;
  localparam int STOPPED_LIMIT = 40000;

  // The credit starvation rules reserve the output's VL for the packet 16 +
  // STARVE_CYCLES (256) + 2 cycles after its first beat, and at most
  // NUM_PORTS - 1 reservations of other inputs come first. The partner then
  // returns the 65 blocks in about 130 cycles, and the packet is committed
  // within 8 cycles of its credit. 1,000 cycles to its first beat out leave the
  // margin for the control beats and the path to the pins.
  localparam int LEAVE_LIMIT = 1000;

  int small_src[2] = '{1, 2};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Packets of an input that have left the switch
  function int delivered_from(int p);
    int left = 0;
    foreach (env.sb.pending[id]) left += (env.sb.pending[id].src == p);
    return env.sb.injected[p] - left;
  endfunction

  virtual task run();
    tb_random_traffic sources[2];
    tb_packet biggest;
    int at_start[2];
    int meanwhile[2];
    int later[2];
    longint waited = 0;
    tb_report::cycle_limit = 200000;

    // Congest output 7's partner, which offers 80 blocks on VL 0 and frees 8 every 16 cycles
    env.host[OUT].grant[VL] = PARTNER_CREDIT;
    env.host[OUT].free_blocks = FREE_BLOCKS;
    env.host[OUT].free_period = FREE_PERIOD;
    start(0);
    env.apb.write(REG_HOQ_LIMIT, 0);
    env.apb.write(REG_LIFETIME, 0);

    // Start the 64-byte flows of inputs 1 and 2 to output 7
    foreach (sources[i]) begin
      sources[i] = new();
      sources[i].dlids.push_back(lid_of(OUT));
      sources[i].sls = '{VL};
      sources[i].lane_bytes[VL] = MIN_PKT_BYTES;
      env.host[small_src[i]].source = sources[i];
    end
    tb_report::note($sformatf(
                    "%s: output %0d's partner offers %0d blocks on vl %0d and frees %0d every %0d cycles",
                    name,
                    OUT,
                    PARTNER_CREDIT,
                    VL,
                    FREE_BLOCKS,
                    FREE_PERIOD
                    ));
    env.wait_cycles(SMALL_LEAD);

    // Send one largest packet from input 0 there
    biggest = tb_traffic::make(LARGE_SRC, lid_of(LARGE_SRC), lid_of(OUT), VL, VL, MAX_PKT_BYTES);
    env.host[LARGE_SRC].enqueue(biggest);
    while (biggest.arrival_cycle < 0 && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (biggest.arrival_cycle < 0) begin
      tb_report::fail("input 0 did not send its packet within 1,000 cycles");
      return;
    end
    foreach (small_src[i]) at_start[i] = delivered_from(small_src[i]);
    tb_report::note($sformatf(
                    "%s: %s came in at cycle %0d, %0d and %0d small packets delivered so far",
                    name,
                    biggest.describe(),
                    biggest.arrival_cycle,
                    at_start[0],
                    at_start[1]
                    ));

    // Watch it up to the bound
    waited = 0;
    while (env.sb.pending.exists(
        biggest.id
    ) && env.cycle < biggest.arrival_cycle + LEAVE_LIMIT + 16) begin
      env.wait_cycles(10);
      waited += 10;
      if (waited % 200 == 0)
        tb_report::note($sformatf(
                        "%s: largest packet waits, %0d cycles, %0d and %0d small packets delivered",
                        name,
                        env.cycle - biggest.arrival_cycle,
                        delivered_from(
                            small_src[0]
                        ),
                        delivered_from(
                            small_src[1]
                        )
                        ));
    end
    foreach (small_src[i]) meanwhile[i] = delivered_from(small_src[i]) - at_start[i];
    if (env.sb.pending.exists(
            biggest.id
        ) || biggest.rx_cycle - biggest.arrival_cycle > LEAVE_LIMIT) begin
      tb_report::fail($sformatf(
                      "%s did not leave output %0d within %0d cycles of its arrival while %0d and %0d small packets from inputs 1 and 2 left there",
                      biggest.describe(),
                      OUT,
                      LEAVE_LIMIT,
                      meanwhile[0],
                      meanwhile[1]
                      ));
    end else begin
      tb_report::note($sformatf(
                      "%s: largest packet left %0d cycles after it came in, %0d and %0d small packets left meanwhile",
                      name,
                      biggest.rx_cycle - biggest.arrival_cycle,
                      meanwhile[0],
                      meanwhile[1]
                      ));
    end

    // Check that the small flows go on
    foreach (small_src[i]) begin
      if (env.host[small_src[i]].queued() == 0)
        tb_report::fail($sformatf("input %0d stopped offering small packets", small_src[i]));
    end
    if (meanwhile[0] + meanwhile[1] == 0)
      tb_report::fail("no small packet left while the largest packet waited");
    env.wait_cycles(AFTER_CYCLES);
    foreach (small_src[i]) later[i] = delivered_from(small_src[i]) - at_start[i] - meanwhile[i];
    tb_report::note($sformatf(
                    "%s: %0d and %0d small packets left in the next %0d cycles",
                    name,
                    later[0],
                    later[1],
                    AFTER_CYCLES
                    ));
    if (later[0] + later[1] == 0)
      tb_report::fail("the small flows stopped after the largest packet");

    // Stop the small flows, and wait for a packet that missed its bound
    foreach (sources[i]) sources[i].running = 1'b0;
    waited = 0;
    while (env.sb.pending.exists(
        biggest.id
    ) && waited < STOPPED_LIMIT) begin
      env.wait_cycles(100);
      waited += 100;
    end
    if (biggest.rx_cycle >= 0 && biggest.rx_cycle - biggest.arrival_cycle > LEAVE_LIMIT)
      tb_report::note($sformatf(
                      "%s: largest packet left %0d cycles after it came in, once the small flows stopped",
                      name,
                      biggest.rx_cycle - biggest.arrival_cycle
                      ));
    finish();
  endtask
endclass
