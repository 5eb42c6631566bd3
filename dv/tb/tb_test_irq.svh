// Interrupt causes, their enables and clearing, and the receive error log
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
  endtask
endclass
