// Interrupt causes, error logs, and the reset values of counters and logs
class tb_test_irq extends tb_failure_test;
  localparam int CAUSE_CRC = 3;
  localparam int CAUSE_LINK_DOWN = 4;
  localparam int CAUSE_MRX = 5;
  localparam int CAUSE_MTX = 6;
  localparam int CAUSE_DISCARD = 7;
  localparam int LOCAL_LID = 3000;
  localparam int CRC_PORT = 3;

  int checked;

  function new(string name, tb_env env);
    super.new(name, env);
    checked = 0;
  endfunction

  function bit irq();
    return env.apb_vif.irq === 1'b1;
  endfunction

  // Clear every cause and check that the interrupt falls
  task clear_all();
    bit [31:0] status;
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'hFF);
    env.apb.read(REG_IRQ_STATUS, status);
    if (status[7:0] != 0) tb_report::fail($sformatf("IRQ_STATUS reads %02h after every cause was cleared", status[7:0]));
    env.wait_cycles(2);
    if (irq()) tb_report::fail("o_irq high with every cause clear and disabled");
  endtask

  // After the cause's event: the status bit is set, the enable drives o_irq, a write of 1 clears it
  task check_cause(int cause, string what);
    check_raised(cause, what);
    check_cleared(cause, what);
  endtask

  task check_raised(int cause, string what);
    bit [31:0] status;
    env.wait_cycles(50);
    env.apb.read(REG_IRQ_STATUS, status);
    if (!status[cause]) begin
      tb_report::fail($sformatf("IRQ_STATUS bit %0d not set by %s (reads %02h)", cause, what, status[7:0]));
      return;
    end
    if (irq()) tb_report::fail($sformatf("o_irq high for cause %0d with no cause enabled", cause));
    env.apb.write(REG_IRQ_ENABLE, 32'(~(1 << cause)) & 32'hFF);
    env.wait_cycles(2);
    env.apb.read(REG_IRQ_STATUS, status);
    if (irq() != ((status[7:0] & ~(8'(1) << cause)) != 0))
      tb_report::fail($sformatf("o_irq is %0d with cause %0d masked and status %02h", irq(), cause, status[7:0]));
    env.apb.write(REG_IRQ_ENABLE, 32'(1 << cause));
    env.wait_cycles(2);
    if (!irq()) tb_report::fail($sformatf("o_irq low with cause %0d set and enabled", cause));
  endtask

  task check_cleared(int cause, string what);
    bit [31:0] status;
    env.apb.write(REG_IRQ_STATUS, 32'(1 << cause));
    env.apb.read(REG_IRQ_STATUS, status);
    env.wait_cycles(2);
    if (status[cause]) tb_report::fail($sformatf("IRQ_STATUS bit %0d still set after a write of 1", cause));
    if (irq()) tb_report::fail($sformatf("o_irq high after cause %0d was cleared", cause));
    tb_report::note($sformatf("%s: cause %0d (%s) raised, masked, enabled and cleared", name, cause, what));
    checked++;
    clear_all();
  endtask

  // Read one register and compare it with its reset value
  task expect_reset(bit [19:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    env.apb.read(addr, data);
    if (data != value) tb_report::fail($sformatf("%s reads %08h after the global reset, reset value %08h", what, data,
                                                 value));
  endtask

  // Sum of one per-port counter array over every port
  task sum_counters(bit [19:0] base, int entries, output longint total);
    bit [31:0] data;
    total = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      for (int i = 0; i < entries; i++) begin
        env.apb.read(port_reg(p, base + 20'(4 * i)), data);
        total += data;
      end
    end
  endtask

  // PORT_RESET keeps the port's counters, and the global reset returns every
  // counter, log and register that was changed to its reset value
  task check_reset_values();
    bit [19:0] arrays[4] = '{PREG_DISC_COUNT, PREG_ERR_COUNT, PREG_RX_PKTS, PREG_TX_PKTS};
    int sizes[4] = '{NUM_DISC, NUM_ERR, NUM_LANES, NUM_LANES};
    string names[4] = '{"DISC_COUNT", "ERR_COUNT", "RX_PKTS", "TX_PKTS"};
    bit [31:0] held[4][$];
    bit [31:0] data;
    tb_packet pkt;
    longint total;

    // Leave a CRC error in the log and a cause in IRQ_STATUS
    pkt = tb_traffic::make(CRC_PORT, lid_of(CRC_PORT), lid_of(0), 0, 0, 256);
    pkt.fault = FAULT_CRC;
    env.host[CRC_PORT].enqueue(pkt);
    env.host[CRC_PORT].enqueue(tb_traffic::make(CRC_PORT, lid_of(CRC_PORT), FWD_ENTRIES + 9, 0, 0, 64));
    env.wait_cycles(300);
    env.apb.read(REG_IRQ_STATUS, data);
    if (data[CAUSE_DISCARD] !== 1'b1) tb_report::fail($sformatf("IRQ_STATUS reads %02h before the reset check", data[7:0]));

    // Hold one port in reset and check that its counters stay
    foreach (arrays[a]) begin
      for (int i = 0; i < sizes[a]; i++) begin
        env.apb.read(port_reg(CRC_PORT, arrays[a] + 20'(4 * i)), data);
        held[a].push_back(data);
      end
    end
    env.host[CRC_PORT].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << CRC_PORT));
    env.model.note_link(CRC_PORT, 1'b0, env.apb.last_cycle);
    env.wait_cycles(200);
    foreach (arrays[a]) begin
      for (int i = 0; i < sizes[a]; i++) begin
        env.apb.read(port_reg(CRC_PORT, arrays[a] + 20'(4 * i)), data);
        if (data != held[a][i])
          tb_report::fail($sformatf("port %0d %s[%0d] reads %0d in PORT_RESET, %0d before it", CRC_PORT, names[a], i, data,
                                    held[a][i]));
      end
    end
    tb_report::note($sformatf("%s: counters of port %0d kept while it is held in reset", name, CRC_PORT));

    // Move registers away from their reset values
    env.apb.write(REG_CTL_THRESHOLD, 32'd21);
    env.apb.write(REG_HOQ_LIMIT, 32'd777);
    env.apb.write(REG_IRQ_ENABLE, 32'h5A);
    env.apb.write(port_reg(2, PREG_SL2VL_LO), 32'h0123_4567);
    env.apb.write(port_reg(2, PREG_VL_ENABLE), 32'h0F);
    env.apb.write(port_reg(2, PREG_HIGH_LIMIT), 32'd9);
    env.apb.write(port_reg(2, PREG_ARB_LOW + 20'd4), 32'h0000_2203);
    env.apb.write(port_reg(2, PREG_ARB_HIGH), 32'h0000_1101);
    env.apb.write(port_reg(2, PREG_MGMT_CELLS), 32'd24);

    // Every counter must have counted something for the reset check to mean anything
    foreach (arrays[a]) begin
      sum_counters(arrays[a], sizes[a], total);
      if (total == 0) tb_report::fail($sformatf("every %s reads 0 before the global reset", names[a]));
    end
    env.apb.read(REG_CRC_LOG, data);
    if (!data[31]) tb_report::fail($sformatf("CRC_LOG reads %08h before the global reset", data));

    // Reset the block and read everything back while the tables are swept
    env.reset(16);
    env.host[CRC_PORT].allow_cut = 1'b0;
    foreach (arrays[a]) begin
      sum_counters(arrays[a], sizes[a], total);
      if (total != 0) tb_report::fail($sformatf("%s counters sum to %0d after the global reset", names[a], total));
    end
    expect_reset(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reset(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_reset(REG_CRC_LOG, 32'h0, "CRC_LOG");
    expect_reset(REG_ECC_LOG, 32'h0, "ECC_LOG");
    expect_reset(REG_PORT_RESET, 32'h0, "PORT_RESET");
    expect_reset(REG_CFG, 32'h0, "CFG");
    expect_reset(REG_CTL_THRESHOLD, 32'd8, "CTL_THRESHOLD");
    expect_reset(REG_HOQ_LIMIT, 32'h0, "HOQ_LIMIT");
    expect_reset(REG_MRX_STATUS, 32'h0, "MRX_STATUS");
    expect_reset(REG_MTX_CTRL, 32'h0, "MTX_CTRL");
    expect_reset(port_reg(2, PREG_SL2VL_LO), 32'h7654_3210, "SL2VL_LO of port 2");
    expect_reset(port_reg(2, PREG_VL_ENABLE), 32'hFF, "VL_ENABLE of port 2");
    expect_reset(port_reg(2, PREG_HIGH_LIMIT), 32'h0, "HIGH_LIMIT of port 2");
    expect_reset(port_reg(2, PREG_ARB_LOW + 20'd4), 32'h0000_0401, "ARB_LOW[1] of port 2");
    expect_reset(port_reg(2, PREG_ARB_HIGH), 32'h0, "ARB_HIGH[0] of port 2");
    expect_reset(port_reg(2, PREG_MGMT_CELLS), 32'd16, "MGMT_CELLS of port 2");
    tb_report::note($sformatf("%s: counters, logs and registers back to their reset values after the global reset",
                              name));
  endtask

  virtual task run();
    tb_list_traffic list = new(env.sb);
    tb_packet pkt;
    bit [31:0] data;
    tb_report::cycle_limit = 200000;
    start(env.adaptive_en ? 2 : 0);
    env.host[1].source = list;
    clear_all();

    // Receive CRC error, with the first one in CRC_LOG
    env.apb.read(REG_CRC_LOG, data);
    if (data[31]) tb_report::fail($sformatf("CRC_LOG reads %08h before any error", data));
    pkt = tb_traffic::make(CRC_PORT, lid_of(CRC_PORT), lid_of(0), 0, 0, 256);
    pkt.fault = FAULT_CRC;
    env.host[CRC_PORT].enqueue(pkt);
    check_cause(CAUSE_CRC, "a receive CRC error");
    env.apb.read(REG_CRC_LOG, data);
    if (!data[31] || int'(data[5:0]) != CRC_PORT) tb_report::fail($sformatf("CRC_LOG reads %08h after a CRC error on port %0d",
                                                                         data, CRC_PORT));
    env.apb.write(REG_CRC_LOG, 32'h8000_0000);
    env.apb.read(REG_CRC_LOG, data);
    if (data[31]) tb_report::fail($sformatf("CRC_LOG reads %08h after a write of 1 to VALID", data));

    // Any discard
    list.add(tb_traffic::make(1, lid_of(1), FWD_ENTRIES + 5, 0, 0, 64));
    check_cause(CAUSE_DISCARD, "a packet without a route");

    // Management receive queue not empty, then management transmit done
    route(LOCAL_LID, env.num_ports);
    list.add(tb_traffic::make(1, lid_of(1), LOCAL_LID, 0, MGMT_VL, 128));
    env.wait_cycles(200);
    begin
      tb_test_mgmt mgmt = new("irq", env);
      int count;
      // The queue is read empty before the cause is cleared, since it reports a queue not empty
      check_raised(CAUSE_MRX, "a management packet for the local port");
      mgmt.pop_local(count);
      check_cleared(CAUSE_MRX, "a management packet for the local port");
      mgmt.send_mtx(2, 64, pkt);
      check_cause(CAUSE_MTX, "a management packet sent from software");
    end

    // A link goes down
    env.change_link(6, 1'b0);
    check_cause(CAUSE_LINK_DOWN, "a link drop");
    env.change_link(6, 1'b1);
    env.wait_active();
    tb_report::note($sformatf("%s: %0d interrupt causes checked; the ECC causes are checked by the ECC tests", name,
                              checked));
    finish();
    check_reset_values();
  endtask
endclass
