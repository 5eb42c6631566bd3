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
  RAM_TABLE3
} ram_e;

class tb_backdoor;
  // Writes of one port's RAMs, in order, while the spy is on
  static bit     spy_on = 1'b0;
  static int     spy_port = -1;
  static ram_e   wr_ram[$];
  static int     wr_addr[$];

  // One pending request to flip bits of a word
  static bit     flip_req = 1'b0;
  static int     flip_port;
  static ram_e   flip_ram;
  static int     flip_addr;
  static int     flip_bits[$];

  static function void note_write(ram_e ram, int addr);
    wr_ram.push_back(ram);
    wr_addr.push_back(addr);
  endfunction

  static function void spy(int port);
    wr_ram.delete();
    wr_addr.delete();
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
