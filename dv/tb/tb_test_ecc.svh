// ECC errors put into the RAM arrays behind the wrappers
class tb_test_ecc extends tb_failure_test;
  localparam int SOURCE_TABLE = 0;
  localparam int SOURCE_BUFFER = 1;
  localparam int SOURCE_REPLAY = 2;
  localparam int SOURCE_POINTER = 3;
  localparam int IRQ_SINGLE = 0;
  localparam int IRQ_DOUBLE = 1;
  localparam int IRQ_FATAL = 2;
  localparam int INPUT = 0;
  localparam int REPLAY_OUT = 2;
  localparam int LOCAL_LID = 3000;
  localparam int SEND_LIMIT = 128;
  localparam int DESC_SETTLE = 24;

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

  // Index in the spy's log of the n-th write to the given RAMs, or -1
  function int nth_index(ram_e rams[$], int n);
    foreach (tb_backdoor::wr_ram[i]) begin
      if (!(tb_backdoor::wr_ram[i] inside {rams})) continue;
      if (n-- == 0) return i;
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
    if (env.sb.stomped_rx[INPUT] != stomped_before + 1 || env.sb.pending.exists(b.id))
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
    if (env.sb.stomped_rx[INPUT] != stomped_before + 1 || env.sb.pending.exists(c.id))
      tb_report::fail("packet with a double-bit error in its first cell did not leave with a stomped CRC");
    else tb_report::note($sformatf("%s: packet with a double-bit error in its first cell left stomped", name));
    env.sb.ecc_expect[INPUT][1]++;
    read_err(INPUT, ERR_ECC_DOUBLE, value);
    if (value != 2) tb_report::fail($sformatf("ERR_COUNT[ECC_DOUBLE] reads %0d after two double-bit errors", value));
    check_log(1'b1, SOURCE_BUFFER, INPUT);

    // The link goes on
    hold_packet(5, 512, a);
    env.wait_cycles(200);
    if (env.sb.pending.exists(a.id)) tb_report::fail("input stopped after the double-bit errors");

    // Check that each damaged packet left once
    // The input took both with a good CRC, so no replay brings them again, and a second
    // copy from the buffer would be a new LSN that the host accepts.
    for (int out = 3; out <= 4; out++) begin
      if (env.host[out].data_rcvd != 1)
        tb_report::fail($sformatf("host %0d accepted %0d packets for one stomped packet", out, env.host[out].data_rcvd));
    end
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
    ram_e links[$] = '{RAM_LINK, RAM_LIST};
    ram_e ram;
    tb_packet pkt;
    tb_packet held[$];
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

    // Single-bit error in a lane-queue descriptor of eight waiting packets
    // The window holds the four oldest packets of a lane, so only later ones reach the descriptor RAM.
    tb_backdoor::spy(INPUT);
    for (int i = 0; i < 8; i++) begin
      hold_packet(1, 512, pkt);
      held.push_back(pkt);
    end
    tb_report::note($sformatf("%s: writes seen for 8 waiting packets: %0d descriptor, %0d list, %0d link", name,
                              count_writes('{RAM_DESC}), count_writes('{RAM_LIST}), count_writes('{RAM_LINK})));
    addr = tb_backdoor::last_write('{RAM_DESC, RAM_LIST}, ram);
    if (addr < 0) tb_report::fail("no descriptor write seen for 8 waiting packets");
    else flip(INPUT, ram, addr, '{0});
    give_credit(1);
    env.wait_cycles(600);
    foreach (held[i]) begin
      if (env.sb.pending.exists(held[i].id))
        tb_report::fail($sformatf("packet %0d of 8 not delivered after a corrected descriptor", i));
    end
    env.sb.ecc_expect[INPUT][0]++;
    read_err(INPUT, ERR_ECC_SINGLE, value);
    if (value != 1) tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d after one single-bit error", value));
    check_log(1'b0, SOURCE_POINTER, INPUT);

    // Single-bit error in the head's next pointer of the last of three waiting packets
    // A link word is written for every cell, the last one's too, and the reader never
    // follows the last, so the word written for the packet's head cell is taken.
    tb_backdoor::spy(INPUT);
    for (int i = 0; i < 3; i++) hold_packet(3, 512, pkt);
    addr = tb_backdoor::last_write(links, ram, 512 / BEAT_BYTES - 1);
    if (addr < 0) tb_report::fail("no next-pointer write seen");
    else flip(INPUT, ram, addr, '{0});
    give_credit(3);
    env.wait_cycles(400);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("packet with a corrected next pointer not delivered");
    env.sb.ecc_expect[INPUT][0]++;
    read_err(INPUT, ERR_ECC_SINGLE, value);
    if (value != 2) tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d after two single-bit errors", value));
    check_log(1'b0, SOURCE_POINTER, INPUT);

    // Double-bit error in a next pointer of a waiting packet is fatal for the port
    tb_backdoor::spy(INPUT);
    for (int i = 0; i < 3; i++) hold_packet(2, 1024, pkt);
    addr = tb_backdoor::last_write(links, ram, 1024 / BEAT_BYTES - 1);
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

  // Bit offset of a 64-bit word within a logged RAM word, matching where mask is set, or -1
  function int find_word(bit [SPY_DATA_W-1:0] word, bit [63:0] value, bit [63:0] mask);
    for (int o = 0; o + 64 <= SPY_DATA_W; o++) if (((word[o+:64] ^ value) & mask) == '0) return o;
    return -1;
  endfunction

  // Damage one word of a packet held in the replay buffer, then let a replay read it
  // The host's control beats are held back and the packet is damaged on its wire, so only
  // its replay can deliver it.
  task replay_case(int kind);
    ram_e rams[$] = '{RAM_REPLAY};
    string what[3] = '{"a single-bit error", "a double-bit error in its payload",
                       "a double-bit error in its header word"};
    int out = REPLAY_OUT;
    int beat = (kind == 2) ? 0 : 3;
    tb_packet pkt;
    int index, offset, value, flush_before, flush_after, restarts, dups, stomped_before;
    bit [SPY_DATA_W-1:0] word;
    bit [63:0] mask;
    int bits[$];

    read_disc(out, DISC_FLUSH, flush_before);
    restarts = env.host[out].restarts;
    dups = env.host[out].dup_dropped;
    stomped_before = env.sb.stomped_rx[INPUT];

    // Send an 8-beat packet and find its beats in the replay buffer
    tb_backdoor::spy(out);
    env.chan[out].drop_ctl_in = 1'b1;
    env.chan[out].out_corrupt_lsn = (env.chan[out].last_tx_lsn + 1) % 4096;
    pkt = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(out), 0, 0, 1024);
    if (kind != 0) env.sb.may_lose[pkt.id] = 1'b1;
    env.host[INPUT].enqueue(pkt);
    for (int waited = 0; waited < 2000 && count_writes(rams) < 8; waited += 4) env.wait_cycles(4);
    index = nth_index(rams, beat);
    if (count_writes(rams) < 8 || index < 0) begin
      tb_report::fail($sformatf("%0d replay buffer writes seen at port %0d for an 8-beat packet", count_writes(rams),
                                out));
      env.chan[out].drop_ctl_in = 1'b0;
      return;
    end
    word = tb_backdoor::wr_data[index];

    // Pick the bits: any one for a single error, two of one data word for a double error
    if (kind == 2) begin
      mask = 64'hFFFF_FFFF_000F_FE01;
      offset = find_word(word, pkt.beat[0][63:0], mask);
      bits = '{offset + 40, offset + 41};
    end else begin
      mask = '1;
      offset = find_word(word, pkt.beat[beat][63:0], mask);
      bits = (kind == 0) ? '{offset + 5} : '{offset + 8, offset + 9};
    end
    if (offset < 0) begin
      tb_report::fail($sformatf("beat %0d of the packet not found in its replay buffer word", beat));
      env.chan[out].drop_ctl_in = 1'b0;
      return;
    end
    flip(out, RAM_REPLAY, tb_backdoor::wr_addr[index], bits);
    env.chan[out].drop_ctl_in = 1'b0;
    env.wait_cycles(1500);
    if (kind == 2) begin
      for (int waited = 0; waited < 20000 && env.host[out].state != HOST_ACTIVE; waited += 8) env.wait_cycles(8);
      env.wait_cycles(100);
    end
    dups = env.host[out].dup_dropped - dups;
    read_disc(out, DISC_FLUSH, flush_after);

    // Outcome on the link
    case (kind)
      0: begin
        if (env.sb.pending.exists(pkt.id))
          tb_report::fail($sformatf("packet replayed with %s not delivered intact", what[kind]));
      end
      1: begin
        if (env.sb.pending.exists(pkt.id) || env.sb.stomped_rx[INPUT] != stomped_before + 1)
          tb_report::fail($sformatf("packet replayed with %s did not arrive with a stomped CRC", what[kind]));
      end
      default: begin
        if (env.host[out].restarts != restarts + 1)
          tb_report::fail($sformatf("port %0d restarted its link %0d times after %s in a replayed beat", out,
                                    env.host[out].restarts - restarts, what[kind]));
        if (flush_after != flush_before + 1)
          tb_report::fail($sformatf("port %0d counted %0d DISC_FLUSH for its one outstanding packet", out,
                                    flush_after - flush_before));
        if (!env.sb.pending.exists(pkt.id)) begin
          tb_report::fail("packet whose replay restarted the link was delivered");
        end else begin
          env.sb.pending.delete(pkt.id);
          env.sb.may_lose.delete(pkt.id);
          env.flush_slack[out] += flush_after - flush_before;
        end
      end
    endcase
    if (kind != 2 && (env.host[out].restarts != restarts || flush_after != flush_before))
      tb_report::fail($sformatf("port %0d restarted or flushed after %s in a replayed beat", out, what[kind]));

    // Counters, log and interrupt
    read_err(out, kind == 0 ? ERR_ECC_SINGLE : ERR_ECC_DOUBLE, value);
    if (value - env.sb.ecc_expect[out][kind != 0] < 1 || value - env.sb.ecc_expect[out][kind != 0] > 1 + dups)
      tb_report::fail($sformatf("ERR_COUNT[%s] of port %0d rose by %0d after %s, read by %0d replays",
                                kind == 0 ? "ECC_SINGLE" : "ECC_DOUBLE", out,
                                value - env.sb.ecc_expect[out][kind != 0], what[kind], 1 + dups));
    env.sb.ecc_expect[out][kind != 0] = value;
    check_log(kind != 0, SOURCE_REPLAY, out);
    if (kind < 2) check_irq(kind == 0 ? IRQ_SINGLE : IRQ_DOUBLE);
    else env.apb.write(REG_IRQ_STATUS, 32'hFF);
    tb_report::note($sformatf("%s: packet replayed by port %0d with %s: %s", name, out, what[kind],
                              kind == 0 ? "delivered intact" : kind == 1 ? "stomped" : "link restarted"));
  endtask

  task run_replay();
    tb_packet pkt;
    if (!env.retry_en) begin
      give_credit(REPLAY_OUT);
      tb_report::note($sformatf("%s: this build has no replay buffer, so only traffic through port %0d is checked",
                                name, REPLAY_OUT));
      hold_packet(REPLAY_OUT, 1024, pkt);
      env.wait_cycles(200);
      if (env.sb.pending.exists(pkt.id)) tb_report::fail("packet through the port not delivered");
      return;
    end
    give_credit(REPLAY_OUT);
    env.apb.write(REG_REPLAY_TIMEOUT, 32'd400);
    for (int kind = 0; kind < 3; kind++) replay_case(kind);

    // The port carries traffic after its restart
    hold_packet(REPLAY_OUT, 1024, pkt);
    env.wait_cycles(200);
    if (env.sb.pending.exists(pkt.id)) tb_report::fail("port did not carry traffic after its link restart");
  endtask

  // One single-bit error in a word written for a burst of management packets for the local port
  task mgmt_single(ram_e rams[$], int skip, int source, string what);
    tb_packet sent[$];
    bit [31:0] status;
    int count;
    bit applied;
    tb_backdoor::spy(INPUT);
    tb_backdoor::arm(rams, skip, '{3});
    for (int i = 0; i < 4; i++) begin
      sent.push_back(tb_traffic::make(INPUT, lid_of(INPUT), LOCAL_LID, 0, MGMT_VL, 256));
      env.host[INPUT].enqueue(sent[$]);
    end
    env.wait_cycles(400);
    applied = !tb_backdoor::arm_on;
    tb_backdoor::arm_on = 1'b0;
    if (!applied) tb_report::fail($sformatf("no write of a %s seen for %0d management packets", what, sent.size()));
    else tb_report::note($sformatf("%s: flipped 1 bit of word %0d of a %s written for management packets", name,
                                   tb_backdoor::arm_addr, what));

    // Every packet arrives intact
    for (int i = 0; i < sent.size(); i++) begin
      env.apb.read(REG_MRX_STATUS, status);
      if (status[31]) tb_report::fail($sformatf("management packet with a corrected %s shows STOMPED", what));
      pop_local(count);
      if (count == 0) break;
    end
    foreach (sent[i]) begin
      if (env.sb.pending.exists(sent[i].id))
        tb_report::fail($sformatf("management packet %0d lost after a corrected %s", sent[i].id, what));
    end
    if (!applied) return;
    check_single(source);
  endtask

  // ERR_COUNT[ECC_SINGLE] of the input rose by one, and ECC_LOG names the source
  task check_single(int source);
    int value;
    env.sb.ecc_expect[INPUT][0]++;
    read_err(INPUT, ERR_ECC_SINGLE, value);
    if (value != env.sb.ecc_expect[INPUT][0])
      tb_report::fail($sformatf("ERR_COUNT[ECC_SINGLE] reads %0d after %0d single-bit errors", value,
                                env.sb.ecc_expect[INPUT][0]));
    env.sb.ecc_expect[INPUT][0] = value;
    check_log(1'b0, source, INPUT);
  endtask

  // One single-bit error in a lane-queue descriptor of management packets behind a stalled output
  // The output takes packets until it has no room left, and the lane's four window slots hold
  // the next ones, so packets are sent one at a time until the first descriptor write.
  // Stopping there keeps the input's management region (16 cells) from filling, so no packet
  // is dropped. The cap only bounds the loop.
  task mgmt_descriptor(int out);
    tb_packet sent[$];
    int full_before, full_after;
    bit applied;

    // Send until a descriptor is written
    tb_backdoor::spy(INPUT);
    tb_backdoor::arm('{RAM_DESC}, 0, '{3});
    read_disc(INPUT, DISC_MGMT_FULL, full_before);
    env.chan[out].ready_pct = 0;
    while (tb_backdoor::arm_on && sent.size() < SEND_LIMIT) begin
      sent.push_back(tb_traffic::make(INPUT, lid_of(INPUT), lid_of(out), 0, MGMT_VL, MIN_PKT_BYTES));
      env.host[INPUT].enqueue(sent[$]);
      for (int waited = 0; waited < 200 && sent[$].arrival_cycle < 0; waited++) env.wait_cycles(1);
      env.wait_cycles(DESC_SETTLE);
    end
    applied = !tb_backdoor::arm_on;
    tb_backdoor::arm_on = 1'b0;
    if (!applied) tb_report::fail($sformatf("no write of a descriptor seen for %0d management packets", sent.size()));
    else tb_report::note($sformatf("%s: flipped 1 bit of word %0d of a descriptor written for management packet %0d to output %0d",
                                   name, tb_backdoor::arm_addr, sent.size(), out));

    // Release the output and wait for every packet
    env.wait_cycles(100);
    env.chan[out].ready_pct = 100;
    for (int waited = 0; waited < 2000; waited += 20) begin
      bit left = 1'b0;
      foreach (sent[i]) left |= env.sb.pending.exists(sent[i].id);
      if (!left) break;
      env.wait_cycles(20);
    end
    env.wait_cycles(100);
    env.host[out].max_ctl_gap = 0;
    foreach (sent[i]) begin
      if (env.sb.pending.exists(sent[i].id))
        tb_report::fail($sformatf("management packet %0d lost after a corrected descriptor", sent[i].id));
    end
    read_disc(INPUT, DISC_MGMT_FULL, full_after);
    if (full_after != full_before)
      tb_report::fail($sformatf("DISC_MGMT_FULL of port %0d rose by %0d for %0d management packets", INPUT,
                                full_after - full_before, sent.size()));
    if (applied) check_single(SOURCE_POINTER);
  endtask

  task run_mgmt();
    route(LOCAL_LID, env.num_ports);
    env.wait_cycles(20);
    mgmt_single('{RAM_CELL0, RAM_CELL1}, 1, SOURCE_BUFFER, "cell");
    mgmt_single('{RAM_LINK, RAM_LIST}, 0, SOURCE_POINTER, "next pointer");
    mgmt_descriptor(5);
    check_irq(IRQ_SINGLE);
    env.apb.write(REG_IRQ_STATUS, 32'hFF);
  endtask

  virtual task run();
    tb_report::cycle_limit = 200000;
    for (int p = 1; p <= 4; p++) env.host[p].grant[0] = 0;
    start(env.adaptive_en ? 2 : 0);
    case (name)
      "ecc_buffer": run_buffer();
      "ecc_table": run_table();
      "ecc_replay": run_replay();
      "ecc_mgmt": run_mgmt();
      default: run_pointer();
    endcase
    tb_backdoor::spy_on = 1'b0;
    for (int p = 1; p <= 4; p++) give_credit(p);
    finish();
  endtask
endclass
