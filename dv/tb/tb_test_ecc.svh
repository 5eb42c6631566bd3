// ECC errors put into the RAM arrays behind the wrappers
class tb_test_ecc extends tb_failure_test;
  localparam int SOURCE_TABLE = 0;
  localparam int SOURCE_BUFFER = 1;
  localparam int SOURCE_POINTER = 3;
  localparam int IRQ_SINGLE = 0;
  localparam int IRQ_DOUBLE = 1;
  localparam int IRQ_FATAL = 2;
  localparam int INPUT = 0;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Flip bits of one word of a port's RAM; bits 0 and 1 share a check word in every layout
  task flip(int port, ram_e ram, int addr, int bits[$]);
    tb_backdoor::flip_port = port;
    tb_backdoor::flip_ram = ram;
    tb_backdoor::flip_addr = addr;
    tb_backdoor::flip_bits = bits;
    tb_backdoor::flip_req = 1'b1;
    env.wait_cycles(2);
    if (tb_backdoor::flip_req) tb_report::fail("bit flip not applied");
    tb_report::note($sformatf("%s: flipped %0d bit%s of word %0d of %s at port %0d", name, bits.size(),
                              bits.size() > 1 ? "s" : "", addr, ram.name(), port));
  endtask

  // The n-th word written to the given RAMs since the spy started
  function int nth_write(ram_e rams[$], int n, output ram_e ram);
    foreach (tb_backdoor::wr_ram[i]) begin
      if (!(tb_backdoor::wr_ram[i] inside {rams})) continue;
      if (n-- == 0) begin
        ram = tb_backdoor::wr_ram[i];
        return tb_backdoor::wr_addr[i];
      end
    end
    return -1;
  endfunction

  function int count_writes(ram_e rams[$]);
    int n = 0;
    foreach (tb_backdoor::wr_ram[i]) n += (tb_backdoor::wr_ram[i] inside {rams});
    return n;
  endfunction

  // The first error is logged with its kind, source and port, and clears on a write of 1
  task check_log(bit double_bit, int source, int port);
    bit [31:0] data;
    env.apb.read(REG_ECC_LOG, data);
    if (!data[31] || data[30] != double_bit || int'(data[18:16]) != source || int'(data[5:0]) != port) begin
      tb_report::fail($sformatf("ECC_LOG reads %08h, expected a %s error of source %0d at port %0d", data,
                                double_bit ? "double" : "single", source, port));
    end
    env.apb.write(REG_ECC_LOG, 32'h8000_0000);
    env.apb.read(REG_ECC_LOG, data);
    if (data[31]) tb_report::fail($sformatf("ECC_LOG reads %08h after a write of 1 to VALID", data));
  endtask

  // The cause is set, held off o_irq while masked, drives it once enabled, and clears on a write of 1
  task check_irq(int cause);
    bit [31:0] data;
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
    env.apb.read(REG_IRQ_STATUS, data);
    if (!data[cause]) tb_report::fail($sformatf("IRQ_STATUS reads %02h, cause %0d not raised", data[7:0], cause));
    env.wait_cycles(2);
    if (env.apb_vif.irq !== 1'b0) tb_report::fail($sformatf("o_irq high with cause %0d raised and every cause masked", cause));
    env.apb.write(REG_IRQ_ENABLE, 32'(1 << cause));
    env.wait_cycles(2);
    if (env.apb_vif.irq !== 1'b1) tb_report::fail($sformatf("o_irq low with cause %0d raised and enabled", cause));
    env.apb.write(REG_IRQ_STATUS, 32'(1 << cause));
    env.apb.read(REG_IRQ_STATUS, data);
    if (data[cause]) tb_report::fail($sformatf("IRQ_STATUS bit %0d still set after a write of 1", cause));
    env.wait_cycles(2);
    if (env.apb_vif.irq !== 1'b0) tb_report::fail($sformatf("o_irq high after cause %0d was cleared", cause));
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task read_err(int port, err_index_e index, output int value);
    bit [31:0] data;
    env.apb.read(port_reg(port, PREG_ERR_COUNT + 20'(4 * int'(index))), data);
    value = int'(data);
  endtask

  // Hold a packet in the input until its output gets credit
  task hold_packet(int out, int num_bytes, output tb_packet pkt);
    pkt = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(out), 0, 0, num_bytes);
    env.host[INPUT].enqueue(pkt);
    for (int waited = 0; waited < 2000 && pkt.arrival_cycle < 0; waited += 10) env.wait_cycles(10);
    env.wait_cycles(MAX_PKT_BEATS + 40);
  endtask

  function void give_credit(int out);
    env.host[out].grant[0] = 512;
    env.host[out].set_withhold(0, 1'b0);
  endfunction

  task run_buffer();
    ram_e cells[$] = '{RAM_CELL0, RAM_CELL1};
    ram_e ram;
    tb_packet a, b, c;
    int addr, value, stomped_before;

    // Single-bit error in a cell of a waiting packet
    tb_backdoor::spy(INPUT);
    hold_packet(2, 1024, a);
    addr = nth_write(cells, 2, ram);
    if (addr < 0) tb_report::fail("no cell write seen for the packet");
    else flip(INPUT, ram, addr, '{5});
    give_credit(2);
    env.wait_cycles(400);
    if (env.sb.pending.exists(a.id)) tb_report::fail("packet with a corrected cell not delivered");
    env.sb.ecc_expect[INPUT][0]++;
    read_err(INPUT, ERR_ECC_SINGLE, value);
    if (value != 1) tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d after one single-bit error", value));
    check_log(1'b0, SOURCE_BUFFER, INPUT);
    check_irq(IRQ_SINGLE);

    // Double-bit error in the last cell of a long packet, found after its start
    tb_backdoor::spy(INPUT);
    hold_packet(3, MAX_PKT_BYTES, b);
    addr = nth_write(cells, count_writes(cells) - 1, ram);
    if (addr < 0) tb_report::fail("no cell write seen for the packet");
    else flip(INPUT, ram, addr, '{0, 1});
    env.sb.may_lose[b.id] = 1'b1;
    stomped_before = env.sb.stomped_rx[INPUT];
    give_credit(3);
    env.wait_cycles(400);
    // With retry the scoreboard keeps a stomped packet pending for a replay that
    // never comes here, because the stomp is the switch's own
    if (env.sb.stomped_rx[INPUT] != stomped_before + 1 || (!env.sb.retry && env.sb.pending.exists(b.id)))
      tb_report::fail("packet with a double-bit error after its start did not leave with a stomped CRC");
    else tb_report::note($sformatf("%s: packet with a double-bit error in its last cell left stomped", name));
    env.sb.ecc_expect[INPUT][1]++;
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    if (value != 1) tb_report::fail($sformatf("ERR_COUNT[ECC_DOUBLE] reads %0d after one double-bit error", value));
    check_log(1'b1, SOURCE_BUFFER, INPUT);
    check_irq(IRQ_DOUBLE);

    // Double-bit error in the first cell, found before the start
    tb_backdoor::spy(INPUT);
    hold_packet(4, 1024, c);
    addr = nth_write(cells, 0, ram);
    if (addr < 0) tb_report::fail("no cell write seen for the packet");
    else flip(INPUT, ram, addr, '{0, 1});
    env.sb.may_lose[c.id] = 1'b1;
    stomped_before = env.sb.stomped_rx[INPUT];
    give_credit(4);
    env.wait_cycles(400);
    if (env.sb.stomped_rx[INPUT] == stomped_before + 1) begin
      tb_report::note($sformatf("%s: packet with a double-bit error in its first cell left stomped", name));
    end else if (env.sb.pending.exists(c.id)) begin
      tb_report::note($sformatf("%s: packet with a double-bit error in its first cell was discarded", name));
    end else begin
      tb_report::fail("packet with a double-bit error in its first cell left as good");
    end
    env.sb.ecc_expect[INPUT][1]++;
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    if (value != 2) tb_report::fail($sformatf("ERR_COUNT[ECC_DOUBLE] reads %0d after two double-bit errors", value));
    check_log(1'b1, SOURCE_BUFFER, INPUT);

    // The link goes on
    hold_packet(5, 512, a);
    env.wait_cycles(200);
    if (env.sb.pending.exists(a.id)) tb_report::fail("input stopped after the double-bit errors");

    // Check that no good copy followed the stomped ones
    if (env.sb.retry && !(env.sb.pending.exists(b.id) && env.sb.pending.exists(c.id)))
      tb_report::fail("a packet with a double-bit error in a cell left as good after its stomped copy");
  endtask

  // Read an entry of one port's copy of the table
  task read_entry(int index, int copy, output bit [31:0] data);
    env.apb.write(REG_FT_INDEX, {10'b0, 6'(copy), 2'b0, 14'(index)});
    env.apb.read(REG_FT_DATA, data);
  endtask

  task run_table();
    ram_e banks[$] = '{RAM_TABLE0, RAM_TABLE1, RAM_TABLE2, RAM_TABLE3};
    ram_e ram;
    tb_packet pkt;
    bit [31:0] data;
    int addr, value, invalid_before;

    // Single-bit error: corrected at lookup and at an APB read
    tb_backdoor::spy(INPUT);
    route(500, 5);
    env.wait_cycles(8);
    addr = tb_backdoor::last_write(banks, ram);
    if (addr < 0) tb_report::fail("no table write seen");
    else flip(INPUT, ram, addr, '{0});
    read_entry(500, INPUT, data);
    if (!data[31] || int'(data[5:0]) != 5 || !data[8] || data[9])
      tb_report::fail($sformatf("FT_DATA reads %08h for an entry with a single-bit error", data));
    pkt = tb_traffic::make(INPUT, lid_of(INPUT), 500, 0, 0, 256);
    env.host[INPUT].enqueue(pkt);
    env.wait_cycles(300);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("packet on an entry with a single-bit error not delivered");
    read_err(INPUT, ERR_ECC_SINGLE, value);
    tb_report::note($sformatf("%s: ERR_COUNT[ECC_SINGLE] reads %0d after an APB read and a lookup of the entry", name,
                              value));
    if (value < 1 || value > 2) tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d, expected 1 or 2", value));
    else env.sb.ecc_expect[INPUT][0] = value;
    check_log(1'b0, SOURCE_TABLE, INPUT);
    check_irq(IRQ_SINGLE);

    // Double-bit error: the entry is invalid for lookups until it is rewritten
    tb_backdoor::spy(INPUT);
    route(504, 6);
    env.wait_cycles(8);
    addr = tb_backdoor::last_write(banks, ram);
    if (addr < 0) tb_report::fail("no table write seen");
    else flip(INPUT, ram, addr, '{0, 1});
    read_disc(INPUT, DISC_INVALID, invalid_before);
    pkt = tb_traffic::make(INPUT, lid_of(INPUT), 504, 0, 0, 256);
    env.sb.may_lose[pkt.id] = 1'b1;
    env.host[INPUT].enqueue(pkt);
    env.wait_cycles(300);
    read_disc(INPUT, DISC_INVALID, value);
    if (!env.sb.pending.exists(pkt.id) || value != invalid_before + 1)
      tb_report::fail($sformatf("packet on an uncorrectable entry: delivered %0d, DISC_INVALID rose by %0d",
                                !env.sb.pending.exists(pkt.id), value - invalid_before));
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    if (value != 1) tb_report::fail($sformatf("ERR_COUNT[ECC_DOUBLE] reads %0d after one lookup of a bad entry", value));
    check_log(1'b1, SOURCE_TABLE, INPUT);
    check_irq(IRQ_DOUBLE);
    read_entry(504, INPUT, data);
    if (!data[9]) tb_report::fail($sformatf("FT_DATA reads %08h for an entry with a double-bit error", data));
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    env.sb.ecc_expect[INPUT][1] = value;
    env.apb.write(REG_ECC_LOG, 32'h8000_0000);
    env.apb.write(REG_IRQ_STATUS, 32'hFF);

    // Another port's copy is intact, and a rewrite mends this one
    pkt = tb_traffic::make(1, lid_of(1), 504, 0, 0, 256);
    env.host[1].enqueue(pkt);
    route(504, 6);
    env.wait_cycles(20);
    pkt = tb_traffic::make(INPUT, lid_of(INPUT), 504, 0, 0, 256);
    env.host[INPUT].enqueue(pkt);
    env.wait_cycles(300);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("packet on a rewritten entry not delivered");
  endtask

  task run_pointer();
    ram_e descs[$] = '{RAM_DESC, RAM_LIST, RAM_LINK};
    ram_e links[$] = '{RAM_LINK, RAM_LIST};
    ram_e ram;
    tb_packet pkt;
    bit [31:0] data;
    int addr, value;
    tb_random_traffic others[$];
    int restarts_before[MAX_PORTS];

    // Other ports carry traffic among themselves throughout
    for (int p = 3; p < env.num_ports; p++) begin
      int dlids[$];
      for (int q = 3; q < env.num_ports; q++) if (q != p) dlids.push_back(lid_of(q));
      others.push_back(small_source(dlids, '{0, 1, 2}));
      env.host[p].source = others[$];
    end

    // Single-bit error in the last descriptor or pointer word written for the waiting packets
    tb_backdoor::spy(INPUT);
    for (int i = 0; i < 3; i++) hold_packet(1, 512, pkt);
    addr = tb_backdoor::last_write(descs, ram);
    if (addr < 0) tb_report::fail("no descriptor or pointer write seen");
    else flip(INPUT, ram, addr, '{0});
    give_credit(1);
    env.wait_cycles(400);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("packet with a corrected pointer word not delivered");
    env.sb.ecc_expect[INPUT][0]++;
    read_err(INPUT, ERR_ECC_SINGLE, value);
    if (value != 1) tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d after one single-bit error", value));
    check_log(1'b0, SOURCE_POINTER, INPUT);

    // Double-bit error in a next pointer of a waiting packet is fatal for the port
    tb_backdoor::spy(INPUT);
    for (int i = 0; i < 3; i++) hold_packet(2, 1024, pkt);
    addr = tb_backdoor::last_write(links, ram);
    if (addr < 0) tb_report::fail("no next-pointer write seen");
    else flip(INPUT, ram, addr, '{0, 1});
    env.sb.allow_loss_from(INPUT);
    give_credit(2);
    env.wait_cycles(400);
    env.apb.read(REG_FATAL, data);
    if (data != 32'(1 << INPUT)) tb_report::fail($sformatf("FATAL reads %08h after a double-bit pointer error at port %0d",
                                                           data, INPUT));
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    tb_report::note($sformatf("%s: ERR_COUNT[ECC_DOUBLE] reads %0d after one double-bit pointer error", name, value));
    if (value < 1 || value > 2) tb_report::fail($sformatf("ERR_COUNT[ECC_DOUBLE] reads %0d after one double-bit error",
                                                          value));
    else env.sb.ecc_expect[INPUT][1] = value;
    check_log(1'b1, SOURCE_POINTER, INPUT);
    check_irq(IRQ_FATAL);

    // A port reset recovers it, and no other link restarts
    for (int p = 0; p < env.num_ports; p++) restarts_before[p] = env.host[p].restarts;
    env.host[INPUT].allow_cut = 1'b1;
    env.apb.write(REG_PORT_RESET, 32'(1 << INPUT));
    env.model.note_link(INPUT, 1'b0, env.cycle);
    env.sb.aborted_max[INPUT] += 2;
    env.wait_cycles(100);
    env.apb.write(REG_PORT_RESET, 32'h0);
    for (int waited = 0; waited < 20000 && env.host[INPUT].restarts == 0; waited += 8) env.wait_cycles(8);
    for (int waited = 0; waited < 20000 && env.host[INPUT].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
    env.model.note_link(INPUT, 1'b1, env.cycle);
    env.host[INPUT].allow_cut = 1'b0;
    env.apb.read(REG_FATAL, data);
    if (data != 0) tb_report::fail($sformatf("FATAL reads %08h after the port reset", data));
    for (int p = 0; p < env.num_ports; p++) begin
      if (p != INPUT && env.host[p].restarts != restarts_before[p])
        tb_report::fail($sformatf("the reset of port %0d restarted the link of port %0d", INPUT, p));
    end
    hold_packet(5, 512, pkt);
    env.wait_cycles(300);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("port did not carry traffic after its reset");
    else tb_report::note($sformatf("%s: port %0d carries traffic again after its reset", name, INPUT));
    foreach (others[i]) others[i].running = 1'b0;
  endtask

  virtual task run();
    tb_report::cycle_limit = 200000;
    for (int p = 1; p <= 4; p++) env.host[p].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    case (name)
      "ecc_buffer": run_buffer();
      "ecc_table": run_table();
      default: run_pointer();
    endcase
    tb_backdoor::spy_on = 1'b0;
    for (int p = 1; p <= 4; p++) give_credit(p);
    finish();
  endtask
endclass
