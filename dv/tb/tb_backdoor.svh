// RAM arrays that the ECC tests damage, and the writes seen on them
typedef enum int {
  RAM_CELL0,
  RAM_CELL1,
  RAM_DESC,
  RAM_LIST,
  RAM_LINK,
  RAM_TABLE0,
  RAM_TABLE1,
  RAM_TABLE2,
  RAM_TABLE3,
  RAM_REPLAY
} ram_e;

// Widest RAM word the spy keeps
localparam int SPY_DATA_W = 2048;

class tb_backdoor;
  // Writes of one port's RAMs, in order, while the spy is on
  static bit     spy_on = 1'b0;
  static int     spy_port = -1;
  static ram_e   wr_ram[$];
  static int     wr_addr[$];
  static bit [SPY_DATA_W-1:0] wr_data[$];

  // One pending request to flip bits of a word
  static bit     flip_req = 1'b0;
  static int     flip_port;
  static ram_e   flip_ram;
  static int     flip_addr;
  static int     flip_bits[$];
  static time    flip_after = 0;

  // A flip armed on the n-th write to one of the given RAMs, applied the cycle after it
  static bit     arm_on = 1'b0;
  static ram_e   arm_rams[$];
  static int     arm_skip;
  static int     arm_bits[$];
  static int     arm_addr = -1;

  static function void note_write(ram_e ram, int addr, bit [SPY_DATA_W-1:0] data = '0);
    wr_ram.push_back(ram);
    wr_addr.push_back(addr);
    wr_data.push_back(data);
    if (arm_on && ram inside {arm_rams}) begin
      if (arm_skip-- == 0) begin
        arm_on = 1'b0;
        arm_addr = addr;
        flip_port = spy_port;
        flip_ram = ram;
        flip_addr = addr;
        flip_bits = arm_bits;
        flip_after = $time;
        flip_req = 1'b1;
      end
    end
  endfunction

  // Flip bits of the word of the n-th write to come, counted from 0, to one of the given RAMs
  static function void arm(ram_e rams[$], int skip, int bits[$]);
    arm_rams = rams;
    arm_skip = skip;
    arm_bits = bits;
    arm_addr = -1;
    arm_on = 1'b1;
  endfunction

  static function void spy(int port);
    wr_ram.delete();
    wr_addr.delete();
    wr_data.delete();
    spy_port = port;
    spy_on = 1'b1;
  endfunction

  // Last word written to one of the given RAMs since the spy started, or -1
  static function int last_write(ram_e rams[$], output ram_e ram, input int skip = 0);
    for (int i = wr_ram.size() - 1; i >= 0; i--) begin
      if (wr_ram[i] inside {rams}) begin
        if (skip-- > 0) continue;
        ram = wr_ram[i];
        return wr_addr[i];
      end
    end
    return -1;
  endfunction

  // First word written to one of the given RAMs since the spy started, or -1
  static function int first_write(ram_e rams[$], output ram_e ram);
    foreach (wr_ram[i]) begin
      if (wr_ram[i] inside {rams}) begin
        ram = wr_ram[i];
        return wr_addr[i];
      end
    end
    return -1;
  endfunction
endclass
