// One VL without credit while another drains
class tb_test_vl_blocked extends tb_test;
  // Beats that may be between the input's pins and the output's at either end of the window
  localparam int IN_FLIGHT_BEATS = 64;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    tb_random_traffic source;
    int blocked_cycles = 8000;
    int vl0_before;
    int vl0_after;
    int vl0_pending;
    longint bytes_before;
    longint stalls_before;
    longint beats_in;
    longint beats_out;
    longint gaps_before;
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
    bytes_before = env.sb.bytes_vl[1][0];
    stalls_before = env.host[0].credit_stalls;
    tb_cycle_stats::clear();
    tb_cycle_stats::on = 1'b1;
    gaps_before = env.chan[1].tx_gaps;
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
    tb_cycle_stats::on = 1'b0;
    beats_in = tb_cycle_stats::in_count[0][tb_cycle_stats::IN_DATA];
    beats_out = tb_cycle_stats::out_count[1][tb_cycle_stats::OUT_SENT];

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
                    "%s: VL 0 carried %.1f bytes a cycle at output 1 while VL 1 was blocked, %0d data beats in and %0d out, %0d credit waits, %0d cycles without a beat inside a packet, %0d VL 0 packets in flight",
                    name,
                    real'(env.sb.bytes_vl[1][0] - bytes_before) / (blocked_cycles / 2),
                    beats_in,
                    beats_out,
                    env.host[0].credit_stalls - stalls_before,
                    env.chan[1].tx_gaps - gaps_before,
                    vl0_pending
                    ));

    // VL 0 drains as fast as its input sends, which never waits for credit,
    // and no beat of it comes late
    if (env.host[0].credit_stalls != stalls_before)
      tb_report::fail(
          $sformatf(
          "input 0 waited %0d cycles for VL 0 credit", env.host[0].credit_stalls - stalls_before));
    if (beats_out < beats_in - IN_FLIGHT_BEATS)
      tb_report::fail($sformatf(
                      "output 1 sent %0d data beats while input 0 sent %0d", beats_out, beats_in));
    if (env.chan[1].tx_gaps != gaps_before)
      tb_report::fail($sformatf(
                      "output 1 left %0d cycles without a beat inside a packet",
                      env.chan[1].tx_gaps - gaps_before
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
