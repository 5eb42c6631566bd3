// Answer of an ACTIVE port to a late copy of its partner's CONFIRM beat
class tb_test_init_ack_answer extends tb_test;
  // An idle port is at a packet boundary at once. The beat takes effect at its
  // tail verdict, for which the testbench allows ACK_SLACK cycles, and the
  // answer then needs a few cycles through the transmit path.
  localparam int ANSWER_LIMIT = tb_env::ACK_SLACK + 16;
  localparam int TRIALS = 4;
  localparam int WAIT_LIMIT = 1000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Send INIT with INIT_ACK from host p right after the port's own control beat
  task trial(int p);
    ctl_t c = '0;
    int rcvd;
    int restarts = env.host[p].restarts;
    longint taken;
    longint answer = -1;
    bit [31:0] state;

    // Wait for the port's interval beat, so the next one is CTL_INTERVAL away
    rcvd = env.host[p].ctl_rcvd;
    for (int waited = 0; waited < WAIT_LIMIT && env.host[p].ctl_rcvd == rcvd; waited++) env.wait_cycles(1);
    if (env.host[p].ctl_rcvd == rcvd) begin
      tb_report::fail($sformatf("port %0d sent no control beat in %0d cycles", p, WAIT_LIMIT));
      return;
    end

    // Copy the limits already sent, so that taking them changes nothing
    c.flags.init = 1'b1;
    c.flags.init_ack = 1'b1;
    c.flags.limit_vld = 1'b1;
    for (int v = 0; v < NUM_DATA_VLS; v++) c.limit[v] = env.host[p].last_limit_sent[v];
    env.host[p].raw_ctl.push_back(c);
    for (int waited = 0; waited < WAIT_LIMIT && env.host[p].raw_ctl.size() != 0; waited++) env.wait_cycles(1);
    taken = env.host[p].raw_ctl_cycle + env.chan[p].delay_in + 1;

    // Find the port's next control beat
    rcvd = env.host[p].ctl_rcvd;
    for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
      env.wait_cycles(1);
      if (env.host[p].ctl_rcvd != rcvd && env.host[p].last_ctl_rx >= taken) begin
        answer = env.host[p].last_ctl_rx;
        break;
      end
      rcvd = env.host[p].ctl_rcvd;
    end
    tb_report::note($sformatf("%s: port %0d took INIT with INIT_ACK at cycle %0d and sent its next control beat %0d cycles later (limit %0d)",
                              name, p, taken, answer - taken, ANSWER_LIMIT));
    if (answer < 0)
      tb_report::fail($sformatf("port %0d sent no control beat in %0d cycles after INIT with INIT_ACK", p, WAIT_LIMIT));
    else if (answer - taken > ANSWER_LIMIT)
      tb_report::fail($sformatf("port %0d answered INIT with INIT_ACK after %0d cycles, over %0d", p, answer - taken,
                                ANSWER_LIMIT));
    else if (env.host[p].last_ctl_in.flags.init || !env.host[p].last_ctl_in.flags.init_ack)
      tb_report::fail($sformatf("port %0d answered with INIT %0d and INIT_ACK %0d, not as an ACTIVE port", p,
                                env.host[p].last_ctl_in.flags.init, env.host[p].last_ctl_in.flags.init_ack));

    // The port must stay ACTIVE
    env.wait_cycles(64);
    env.apb.read(REG_LINK_STATE_LO, state);
    if (state[2*p+:2] != 2) tb_report::fail($sformatf("LINK_STATE of port %0d reads %0d after the beat", p, state[2*p+:2]));
    if (env.host[p].restarts != restarts || env.host[p].state != HOST_ACTIVE)
      tb_report::fail($sformatf("port %0d restarted on INIT with INIT_ACK", p));
  endtask

  virtual task run();
    tb_report::cycle_limit = 100000;
    start(0);
    tb_report::note($sformatf("%s: CTL_INTERVAL %0d, an answer is due within %0d cycles", name, CTL_INTERVAL_RESET,
                              ANSWER_LIMIT));
    for (int i = 0; i < TRIALS; i++) trial((2 * i + 1) % env.num_ports);

    // Then with traffic on the other ports
    for (int p = 0; p < env.num_ports; p += 2) begin
      tb_random_traffic source = new();
      source.budget = 100;
      for (int q = 0; q < env.num_ports; q += 2) if (q != p) source.dlids.push_back(lid_of(q));
      env.host[p].source = source;
    end
    for (int i = 0; i < TRIALS; i++) trial((2 * i + 1) % env.num_ports);
    finish();
  endtask
endclass
