// Control beats with neither INIT nor INIT_ACK
class tb_test_ctl_neither extends tb_failure_test;
  localparam int PLAIN = 2;
  localparam int INPUT = 1;
  localparam int OUT = 5;
  localparam int GRANT = 100;
  localparam int RAISE = 1500;
  localparam int PACKETS = 12;
  localparam int QUIET = 1500;
  localparam int WAIT_LIMIT = 1000;
  localparam int DELIVER_LIMIT = 20000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // An ACTIVE beat of host p with INIT_ACK cleared and the limits raised by raise blocks
  function ctl_t neither_beat(int p, int raise);
    ctl_t c = '0;
    tb_host h = env.host[p];
    c.flags.limit_vld = 1'b1;
    c.flags.resync_vld = 1'b1;
    for (int v = 0; v < NUM_DATA_VLS; v++) c.limit[v] = h.last_limit_sent[v] + 12'(raise);
    for (int v = 0; v < NUM_DATA_VLS; v++) c.sent[v] = h.sent[v];
    c.resync_tag = h.retry ? h.next_lsn : '0;
    if (h.retry) begin
      c.flags.ack_vld = 1'b1;
      c.ack_lsn = h.exp_lsn;
    end
    return c;
  endfunction

  task send_beat(int p, ctl_t c);
    env.host[p].raw_ctl.push_back(c);
    for (int waited = 0; waited < WAIT_LIMIT && env.host[p].raw_ctl.size() != 0; waited++) env.wait_cycles(1);
    if (env.host[p].raw_ctl.size() != 0) tb_report::fail($sformatf("host %0d could not send its control beat", p));
  endtask

  task read_ctl_bad(int p, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * ERR_CTL_BAD)), data);
    value = int'(data);
  endtask

  task check_active(int p);
    bit [31:0] state;
    env.apb.read(REG_LINK_STATE_LO, state);
    if (state[2*p+:2] != 2) tb_report::fail($sformatf("LINK_STATE of port %0d reads %0d", p, state[2*p+:2]));
    if (env.host[p].state != HOST_ACTIVE) tb_report::fail($sformatf("host %0d left ACTIVE", p));
  endtask

  // Case A: the beat is ignored and counted
  task plain_case();
    int bad_before, bad_after;
    read_ctl_bad(PLAIN, bad_before);
    send_beat(PLAIN, neither_beat(PLAIN, 0));
    env.wait_cycles(200);
    read_ctl_bad(PLAIN, bad_after);
    tb_report::note($sformatf("%s: port %0d took a control beat with neither flag, CTL_BAD +%0d", name, PLAIN,
                              bad_after - bad_before));
    if (bad_after - bad_before != 1)
      tb_report::fail($sformatf("port %0d moved ERR_COUNT[CTL_BAD] by %0d for a control beat with neither INIT nor INIT_ACK, expected 1",
                                PLAIN, bad_after - bad_before));
    check_active(PLAIN);
  endtask

  // Case B: limits raised by such a beat must not be used
  task credit_case();
    tb_packet packets[$];
    tb_host h = env.host[OUT];
    longint blocks_before = h.raw_blocks[0];
    int sent_before = env.sb.delivered[OUT];
    int bad_before, bad_after;
    read_ctl_bad(OUT, bad_before);

    // Stop the host's own control beats, then send the raised limits
    h.ctl_interval = 4 * QUIET;
    h.set_withhold(0, 1'b1);
    env.wait_cycles(4);
    send_beat(OUT, neither_beat(OUT, RAISE));
    for (int i = 0; i < PACKETS; i++) begin
      tb_packet pkt = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), 0, 0, MAX_PKT_BYTES);
      packets.push_back(pkt);
      env.host[INPUT].enqueue(pkt);
    end
    tb_report::note($sformatf("%s: port %0d holds %0d blocks of credit on VL 0, a beat with neither flag raises every limit by %0d, and %0d packets of %0d bytes are sent to it",
                              name, OUT, h.last_limit_sent[0] - 12'(h.raw_blocks[0]), RAISE, PACKETS, MAX_PKT_BYTES));
    env.wait_cycles(QUIET);
    read_ctl_bad(OUT, bad_after);
    tb_report::note($sformatf("%s: port %0d sent %0d blocks on VL 0 (%0d packets) in %0d cycles, CTL_BAD +%0d", name, OUT,
                              h.raw_blocks[0] - blocks_before, env.sb.delivered[OUT] - sent_before, QUIET,
                              bad_after - bad_before));
    if (h.raw_blocks[0] - blocks_before > GRANT)
      tb_report::fail($sformatf("port %0d sent %0d blocks on VL 0 against %0d blocks of credit", OUT,
                                h.raw_blocks[0] - blocks_before, GRANT));
    if (env.sb.delivered[OUT] == sent_before)
      tb_report::fail($sformatf("port %0d sent nothing with %0d blocks of credit", OUT, GRANT));
    if (bad_after - bad_before != 1)
      tb_report::fail($sformatf("port %0d moved ERR_COUNT[CTL_BAD] by %0d, expected 1", OUT, bad_after - bad_before));
    check_active(OUT);

    // Return credit, and every packet must then leave
    h.ctl_interval = 64;
    h.set_withhold(0, 1'b0);
    for (int waited = 0; waited < DELIVER_LIMIT && packets[$].rx_cycle < 0; waited += 100) env.wait_cycles(100);
    if (packets[$].rx_cycle < 0) tb_report::fail($sformatf("%s never left", packets[$].describe()));
  endtask

  virtual task run();
    tb_report::cycle_limit = 200000;
    env.host[OUT].grant[0] = GRANT;
    start(0);
    plain_case();
    credit_case();
    finish();
  endtask
endclass
