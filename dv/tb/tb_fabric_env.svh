// Testbench environment of two switches joined by parallel links
class tb_fabric_env;
  localparam int NUM_SWITCHES = 2;

  int               num_ports;
  int               hosts_per_switch;
  int               num_links;
  int               num_hosts;
  bit               adaptive_en;
  bit               retry_en;
  virtual tb_apb_if apb_vif[NUM_SWITCHES];

  tb_ref_model      model  [NUM_SWITCHES];
  tb_apb_driver     apb    [NUM_SWITCHES];
  tb_fabric_sb      sb;
  tb_subnet_manager sm;
  tb_channel        chan   [];
  tb_host           host   [];
  tb_link           link   [];
  longint           cycle;

  // Hosts take ports 0 up, the links the ports above them
  function new(int num_ports, int hosts_per_switch, bit adaptive_en, bit retry_en,
               virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    this.num_ports = num_ports;
    this.hosts_per_switch = hosts_per_switch;
    this.num_links = num_ports - hosts_per_switch;
    this.num_hosts = NUM_SWITCHES * hosts_per_switch;
    this.adaptive_en = adaptive_en;
    this.retry_en = retry_en;
    apb_vif[0] = apb0;
    apb_vif[1] = apb1;
    cycle = 0;
    foreach (model[s]) begin
      model[s] = new(num_ports, adaptive_en, retry_en);
      apb[s] = new(apb_vif[s]);
    end
    sb = new(model[0], model[1], num_ports, hosts_per_switch);
    sm = new(apb[0], model[0], num_ports);
    sm.num_switches = NUM_SWITCHES;
    chan = new[num_hosts];
    host = new[num_hosts];
    link = new[num_links];
    for (int h = 0; h < num_hosts; h++) begin
      tb_endpoint ep;
      chan[h] = new(h, null, sb);
      host[h] = new(h, host_lid(h), retry_en, chan[h], sb);
      ep = sm.add_endpoint($sformatf("host%0d", h), host_lid(h));
      ep.attach(h / hosts_per_switch, h % hosts_per_switch);
    end
    for (int i = 0; i < num_links; i++) sm.add_link(0, hosts_per_switch + i, 1, hosts_per_switch + i);
  endfunction

  // Every host owns an aligned block of four LIDs
  static function int host_lid(int h);
    return 4 * (h + 1);
  endfunction

  function void set_host_if(int h, virtual tb_port_if vif);
    chan[h].vif = vif;
  endfunction

  function void make_link(int i, virtual tb_port_if vif0, virtual tb_port_if vif1);
    link[i] = new(i, vif0, hosts_per_switch + i, vif1, hosts_per_switch + i, sb);
  endfunction

  task run();
    forever begin
      @(posedge apb_vif[0].clk);
      cycle = apb_vif[0].cycle;
      tb_report::cycle = cycle;
      foreach (host[h]) step_host(h);
      foreach (link[i]) link[i].step(cycle);
    end
  endtask

  function void step_host(int h);
    tb_beat_t beat;
    longint   sent_cycle;
    chan[h].sample_out(cycle);
    while (chan[h].pull_out(cycle, beat, sent_cycle)) host[h].rx_beat(beat, sent_cycle);
    beat = chan[h].up ? host[h].tx_step(cycle) : tb_beat_t'('0);
    chan[h].push_in(beat, cycle);
    chan[h].drive(cycle);
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge apb_vif[0].clk);
  endtask

  // Reset both switches together and wait for their tables and free lists
  task bring_up();
    bit [31:0] data;
    @(posedge apb_vif[0].clk);
    foreach (apb_vif[s]) apb_vif[s].rst_n <= 1'b0;
    repeat (16) @(posedge apb_vif[0].clk);
    foreach (model[s]) model[s].reset(apb_vif[0].cycle);
    foreach (apb_vif[s]) apb_vif[s].rst_n <= 1'b1;
    foreach (apb[s]) begin
      apb[s].read(REG_BUILD, data);
      if (data[7:0] != 8'(num_ports) || data[8] != adaptive_en || data[9] != retry_en)
        tb_report::fail($sformatf("switch %0d BUILD reads %08h", s, data));
    end
    foreach (apb[s]) begin
      int tries = 0;
      do begin
        wait_cycles(64);
        apb[s].read(REG_STATUS, data);
      end while (!data[0] && ++tries < 200);
      if (!data[0]) tb_report::fail($sformatf("switch %0d: STATUS.INIT_DONE did not rise", s));
    end
    tb_report::note("both switches initialized");
  endtask

  // Compute up*/down* routes and program each switch over its own port
  task program_routes(int adaptive_bits);
    sm.compute_routes();
    foreach (apb[s]) begin
      apb[s].write(REG_CFG, 32'(adaptive_bits));
      model[s].adaptive_bits = adaptive_bits;
      sm.program_switch(s, apb[s], model[s]);
    end
  endtask

  // Raise every host link and switch link and wait for ACTIVE everywhere
  task links_up();
    int waited = 0;
    foreach (chan[h]) begin
      chan[h].set_link(1'b1);
      host[h].link_change(1'b1, cycle);
      model[h/hosts_per_switch].note_link(h % hosts_per_switch, 1'b1, cycle);
    end
    foreach (link[i]) begin
      link[i].set_link(1'b1);
      foreach (model[s]) model[s].note_link(hosts_per_switch + i, 1'b1, cycle);
    end
    forever begin
      int n = 0;
      foreach (host[h]) n += (host[h].state == HOST_ACTIVE);
      if (n == num_hosts) break;
      if (waited > 20000) begin
        tb_report::fail($sformatf("only %0d of %0d host links active", n, num_hosts));
        return;
      end
      wait_cycles(16);
      waited += 16;
    end
    wait_cycles(64);
    foreach (apb[s]) begin
      bit [31:0] lo, hi;
      apb[s].read(REG_LINK_STATE_LO, lo);
      apb[s].read(REG_LINK_STATE_HI, hi);
      for (int p = 0; p < num_ports; p++) begin
        int state = (p < 16) ? lo[2*p+:2] : hi[2*(p-16)+:2];
        if (state != 2)
          tb_report::fail($sformatf("switch %0d LINK_STATE of port %0d reads %0d, not ACTIVE", s, p,
                                    state));
      end
    end
    tb_report::note($sformatf("%0d host links and %0d switch links active", num_hosts, num_links));
  endtask

  function int hosts_busy();
    int n = 0;
    foreach (host[h]) n += host[h].busy();
    return n;
  endfunction

  // Wait until the hosts are idle and deliveries stop
  task drain(int limit = 200000);
    int quiet = 0;
    int last = sb.total_delivered;
    int waited = 0;
    while (hosts_busy() != 0 && waited < limit) begin
      wait_cycles(100);
      waited += 100;
    end
    if (hosts_busy() != 0)
      tb_report::fail($sformatf("hosts still hold %0d packets after %0d cycles", hosts_busy(), waited));
    while (sb.pending.num() != 0 && quiet < 3000) begin
      wait_cycles(100);
      quiet = (sb.total_delivered == last) ? quiet + 100 : 0;
      last  = sb.total_delivered;
    end
    tb_report::note($sformatf("drained: %0d injected, %0d delivered, %0d outstanding, %0d and %0d crossed the links",
                              sb.total_injected, sb.total_delivered, sb.pending.num(), sb.crossed[0],
                              sb.crossed[1]));
  endtask

  // Reconcile discard, error and packet counters of both switches
  // Credit is not reconciled here, the single-switch tests do that. The runs
  // put no fault on any link, so every packet sent on a lane is accepted.
  task final_check();
    int exact[2][MAX_PORTS][NUM_DISC];
    int slack[2][MAX_PORTS][NUM_DISC];
    int vague[2][MAX_PORTS];
    bit [31:0] data;
    sb.fabric_discards(cycle, exact, slack, vague);
    foreach (apb[s]) begin
      for (int p = 0; p < num_ports; p++) begin
        int sum = 0;
        int sum_exact = 0;
        for (int r = 1; r < NUM_DISC; r++) begin
          apb[s].read(port_reg(p, PREG_DISC_COUNT + 20'(4 * r)), data);
          sum += data;
          sum_exact += exact[s][p][r];
          if (int'(data) < exact[s][p][r] || int'(data) > exact[s][p][r] + slack[s][p][r])
            tb_report::fail($sformatf("switch %0d port %0d DISC_COUNT[%s] reads %0d, expected %0d to %0d",
                                      s, p, disc_e'(r), data, exact[s][p][r],
                                      exact[s][p][r] + slack[s][p][r]));
        end
        if (sum != sum_exact + vague[s][p])
          tb_report::fail($sformatf("switch %0d port %0d counts %0d discards, expected %0d", s, p, sum,
                                    sum_exact + vague[s][p]));
        for (int c = 0; c <= ERR_RD_UNDERRUN; c++) begin
          apb[s].read(port_reg(p, PREG_ERR_COUNT + 20'(4 * c)), data);
          if (data != 0)
            tb_report::fail($sformatf("switch %0d port %0d ERR_COUNT[%s] reads %0d with no fault put on",
                                      s, p, err_index_e'(c), data));
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          int sent = (p < hosts_per_switch) ? sb.delivered_vl[s*hosts_per_switch+p][l] :
              link[p-hosts_per_switch].pkts_vl[s][l];
          int taken = (p < hosts_per_switch) ? sb.injected_vl[s*hosts_per_switch+p][l] :
              link[p-hosts_per_switch].pkts_vl[1-s][l];
          apb[s].read(port_reg(p, PREG_TX_PKTS + 20'(4 * l)), data);
          if (int'(data) != sent)
            tb_report::fail($sformatf("switch %0d port %0d TX_PKTS[%0d] reads %0d, %0d seen on its link",
                                      s, p, l, data, sent));
          apb[s].read(port_reg(p, PREG_RX_PKTS + 20'(4 * l)), data);
          if (int'(data) != taken)
            tb_report::fail($sformatf("switch %0d port %0d RX_PKTS[%0d] reads %0d, %0d sent to it on its link",
                                      s, p, l, data, taken));
        end
      end
    end
    tb_report::note("discard, error, TX_PKTS and RX_PKTS counters reconciled on both switches");
  endtask
endclass
