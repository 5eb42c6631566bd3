// One VL holding most of the buffer while another drains at line rate
class tb_test_bank_pressure extends tb_failure_test;
  localparam int SRC = 0;
  localparam int HELD_OUT = 1;
  localparam int DRAIN_OUT = 2;
  localparam int HELD_VL = 1;
  localparam int DRAIN_VL = 0;
  localparam int WINDOW = 10000;
  localparam real LINE_GBPS = 400.0;
  localparam real TOLERANCE = 0.01;
  localparam int RESET_CYCLES = 50;

  // Buffer split of the input: the held VL reserves about half of the cells that
  // back credit and may take the whole shared pool as well
  // A credit is one cell, so the draining VL gets 300 cells to cover the credit
  // round trip at 400 Gb/s with 4,160-byte packets of 65 credits each. With retry
  // 140 of the 896 cells are kept for packets dropped at their verdicts, and the
  // held VL reserves that much less.
  localparam int HELD_RESERVED = 440;
  localparam int KEPT_CELLS = 140;
  localparam int DRAIN_RESERVED = 300;
  localparam int OTHER_RESERVED = 20;
  localparam int MGMT_CELLS = 16;
  localparam int POOL_CELLS = 896;
  localparam int SHARED_CELLS = POOL_CELLS - HELD_RESERVED - DRAIN_RESERVED - 6 * OTHER_RESERVED - MGMT_CELLS;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Write the input's buffer split, which takes effect at its next reset
  task split_buffer();
    int restarts = env.host[SRC].restarts;
    int held_reserved = HELD_RESERVED - (env.retry_en ? KEPT_CELLS : 0);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      int reserved = (v == HELD_VL) ? held_reserved : (v == DRAIN_VL) ? DRAIN_RESERVED : OTHER_RESERVED;
      env.apb.write(port_reg(SRC, PREG_RESERVED + 20'(4 * v)), 32'(reserved));
      env.apb.write(port_reg(SRC, PREG_SHARED_MAX + 20'(4 * v)), 32'(SHARED_CELLS));
    end
    env.apb.write(port_reg(SRC, PREG_MGMT_CELLS), 32'(MGMT_CELLS));
    env.apb.write(REG_PORT_RESET, 32'(1 << SRC));
    env.wait_cycles(RESET_CYCLES);
    env.apb.write(REG_PORT_RESET, 32'h0);
    for (int waited = 0; waited < 20000 && env.host[SRC].restarts == restarts; waited += 8)
      env.wait_cycles(8);
    for (int waited = 0; waited < 20000 && env.host[SRC].state != HOST_ACTIVE; waited += 8)
      env.wait_cycles(8);
    if (env.host[SRC].state != HOST_ACTIVE)
      tb_report::fail($sformatf("port %0d did not come back", SRC));
    tb_report::note($sformatf(
                    "%s: port %0d reserves %0d cells for VL %0d, %0d for VL %0d, shared pool %0d",
                    name,
                    SRC,
                    held_reserved,
                    HELD_VL,
                    DRAIN_RESERVED,
                    DRAIN_VL,
                    SHARED_CELLS
                    ));
  endtask

  virtual task run();
    tb_random_traffic source;
    longint sent_start;
    longint carried_start;
    longint stalls_start;
    real carried_gbps;
    real pace_slack;
    int waited = 0;
    int underruns;
    bit [31:0] data;
    tb_report::cycle_limit = 300000;

    // The held output gives no credit on the held VL
    env.host[HELD_OUT].grant[HELD_VL] = 0;
    start(0);
    split_buffer();

    // Send the held VL to its full credit and the draining VL at line rate
    source = new();
    source.dlids = '{lid_of(DRAIN_OUT)};
    source.lane_dlids[HELD_VL] = '{lid_of(HELD_OUT)};
    source.sls = '{HELD_VL, DRAIN_VL};
    source.min_bytes = 2 * BLOCK_BYTES;
    source.small_pct = 50;
    env.host[SRC].source = source;
    pace(SRC, LINE_GBPS);
    while (waited < 50000 && !(env.host[SRC].txq[HELD_VL].size() != 0 && env.host[SRC].credit_free(
        HELD_VL
    ) < env.host[SRC].txq[HELD_VL][0].credits())) begin
      env.wait_cycles(100);
      waited += 100;
    end
    tb_report::note($sformatf("%s: VL %0d out of credit after %0d cycles", name, HELD_VL, waited));
    if (waited >= 50000)
      tb_report::fail($sformatf("input %0d never used its VL %0d credit", SRC, HELD_VL));

    // Measure the draining VL with the held one full
    // The host is paced at line rate and only the draining VL can send, so the
    // VL carries line rate unless the buffer makes the host wait for credit.
    sent_start = env.host[SRC].data_sent;
    carried_start = env.sb.bytes_vl[DRAIN_OUT][DRAIN_VL];
    stalls_start = env.host[SRC].credit_stalls;
    env.wait_cycles(WINDOW);
    carried_gbps = real'(env.sb.bytes_vl[DRAIN_OUT][DRAIN_VL] - carried_start) * 8.0 * CLOCK_HZ / real'(WINDOW) / 1.0e9;
    pace_slack = 2.0 * real'(MAX_PKT_BYTES) / (LINE_GBPS * 1.0e9 / 8.0 / CLOCK_HZ * real'(WINDOW));
    tb_report::note($sformatf(
                    "%s: VL %0d carried %.1f Gb/s to port %0d with VL %0d held, %0d packets sent, %0d credit waits",
                    name,
                    DRAIN_VL,
                    carried_gbps,
                    DRAIN_OUT,
                    HELD_VL,
                    env.host[SRC].data_sent - sent_start,
                    env.host[SRC].credit_stalls - stalls_start
                    ));
    if (carried_gbps < LINE_GBPS * (1.0 - TOLERANCE - pace_slack))
      tb_report::fail($sformatf(
                      "VL %0d carried %.1f Gb/s beside the held VL, short of %.0f Gb/s",
                      DRAIN_VL,
                      carried_gbps,
                      LINE_GBPS
                      ));
    if (env.sb.delivered_vl[HELD_OUT][HELD_VL] != 0)
      tb_report::fail($sformatf("port %0d sent on VL %0d without credit", HELD_OUT, HELD_VL));

    // Nothing dropped, cut or late anywhere
    for (int p = 0; p < env.num_ports; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
        if (data != 0)
          tb_report::fail($sformatf("port %0d counts %0d %s with a VL held", p, data, disc_e'(r)));
      end
    end
    read_underruns(SRC, underruns);
    tb_report::note($sformatf("%s: RD_UNDERRUN of port %0d reads %0d", name, SRC, underruns));
    if (underruns > 0) tb_report::fail($sformatf("port %0d counts %0d read underruns", SRC, underruns));

    // Return the credit and drain
    source.running = 1'b0;
    env.host[SRC].pace_bytes = 0.0;
    env.host[HELD_OUT].grant[HELD_VL] = 512;
    env.host[HELD_OUT].set_withhold(HELD_VL, 1'b0);
    finish();
  endtask
endclass
