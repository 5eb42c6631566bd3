// One VL without credit while another drains
class tb_test_vl_blocked extends tb_test;
  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_random_traffic source;
    int blocked_cycles = 20000;
    int vl0_before;
    int vl0_after;
    int vl0_pending;
    bit [31:0] data;
    tb_report::cycle_limit = 300000;

    // Output 1 gives no credit on VL 1
    env.host[1].grant[1]   = 0;
    start();

    // Input 0 fills VL 1 toward output 1 and streams VL 0 to the same output
    source = new();
    source.dlids.push_back(lid_of(1));
    source.sls = '{0, 1};
    source.small_pct = 50;
    source.lane_bytes[0] = 256;
    env.host[0].source = source;
    env.wait_cycles(blocked_cycles / 2);
    vl0_before = env.sb.delivered_vl[1][0];
    for (int i = 0; i < 5; i++) begin
      env.wait_cycles(blocked_cycles / 10);
      tb_report::note($sformatf(
                      "%s: output 1 has sent %0d packets on VL 0 and %0d on VL 1",
                      name,
                      env.sb.delivered_vl[1][0],
                      env.sb.delivered_vl[1][1]
                      ));
    end
    vl0_after = env.sb.delivered_vl[1][0];

    // The input must have used all its VL 1 credit without a drop
    if (env.host[0].txq[1].size() == 0 || env.host[0].credit_free(
            1
        ) >= env.host[0].txq[1][0].credits()) begin
      tb_report::fail(
          $sformatf("input 0 did not run out of VL 1 credit (%0d free)", env.host[0].credit_free(1)
          ));
    end
    if (env.sb.delivered_vl[1][1] != 0) tb_report::fail("output 1 sent on VL 1 without credit");
    for (int r = 1; r < NUM_DISC; r++) begin
      env.apb.read(port_reg(0, PREG_DISC_COUNT + 20'(4 * r)), data);
      if (data != 0)
        tb_report::fail(
            $sformatf("input 0 discarded %0d packets as %s while VL 1 was blocked", data, disc_e'(r)
            ));
    end

    // VL 0 keeps flowing behind the blocked VL
    vl0_pending = 0;
    foreach (env.sb.pending[id]) vl0_pending += (env.sb.pending[id].hdr.vl == 0);
    tb_report::note($sformatf(
                    "%s: VL 0 carried %.1f bytes a cycle at output 1 while VL 1 was blocked, %0d VL 0 packets in flight",
                    name,
                    real'(256 * (vl0_after - vl0_before)) / (blocked_cycles / 2),
                    vl0_pending
                    ));
    if (vl0_after == vl0_before) tb_report::fail("VL 0 stopped while VL 1 was blocked");
    if (vl0_pending > 64)
      tb_report::fail($sformatf("%0d VL 0 packets held back behind VL 1", vl0_pending));

    // Return the credit and drain
    source.running = 1'b0;
    env.host[1].grant[1] = 512;
    env.host[1].set_withhold(1, 1'b0);
    finish();
  endtask
endclass
