// Lookup and forwarding-table testbench
module tb_lookup;
  import iw_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter bit ADAPTIVE_EN = 1;
  parameter int CYCLES = 120_000;

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int HOT_ENTRIES = 256;
  localparam int HIST = 16;
  localparam int PORT_RANGE = 2 ** PORT_W;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic port_rst;
  longint unsigned cycle;
  int unsigned seed;
  int unsigned errors;

  // Lookup inputs
  logic hdr_valid;
  hdr_t hdr;
  cfg_t cfg;
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic [NUM_PORTS-1:0] out_up;

  // Table connections
  logic tbl_rd_en;
  logic [FWD_ROW_W-1:0] tbl_rd_row;
  fwd_entry_t [FWD_BANKS-1:0] tbl_entry;
  logic [FWD_BANKS-1:0] tbl_single;
  logic [FWD_BANKS-1:0] tbl_double;
  logic wr_en;
  logic [FWD_INDEX_W-1:0] wr_index;
  fwd_entry_t wr_entry;
  logic cpu_req;
  logic [FWD_INDEX_W-1:0] cpu_index;
  logic cpu_ack;
  fwd_entry_t cpu_entry;
  logic cpu_single;
  logic cpu_double;
  logic init_done;
  logic ecc_single;
  logic ecc_double;

  // Lookup outputs
  logic lkp_valid;
  lkp_t lkp;
  logic [NUM_DISC-1:0] disc_evt;

  iw_lookup #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN)
  ) u_lookup (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_port_rst  (port_rst),
      .i_port      (PORT_W'(3)),
      .i_hdr_valid (hdr_valid),
      .i_hdr       (hdr),
      .i_cfg       (cfg),
      .i_port_cfg  (port_cfg),
      .i_out_up    (out_up),
      .o_tbl_rd_en (tbl_rd_en),
      .o_tbl_rd_row(tbl_rd_row),
      .i_tbl_entry (tbl_entry),
      .i_tbl_single(tbl_single),
      .i_tbl_double(tbl_double),
      .o_lkp_valid (lkp_valid),
      .o_lkp       (lkp),
      .o_disc_evt  (disc_evt)
  );

  iw_fwd_table u_table (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_en        (tbl_rd_en),
      .i_rd_row       (tbl_rd_row),
      .o_rd_entry     (tbl_entry),
      .o_rd_single    (tbl_single),
      .o_rd_double    (tbl_double),
      .i_wr_en        (wr_en),
      .i_wr_index     (wr_index),
      .i_wr_entry     (wr_entry),
      .i_cpu_rd_req   (cpu_req),
      .i_cpu_rd_index (cpu_index),
      .o_cpu_rd_ack   (cpu_ack),
      .o_cpu_rd_entry (cpu_entry),
      .o_cpu_rd_single(cpu_single),
      .o_cpu_rd_double(cpu_double),
      .o_init_done    (init_done),
      .o_ecc_single   (ecc_single),
      .o_ecc_double   (ecc_double)
  );

  // Reference table: entry and flipped code bits
  fwd_entry_t model_entry[FWD_ENTRIES];
  logic [FWD_CODE_W-1:0] model_flip[FWD_ENTRIES];

  // Packets in the pipeline, by the cycle of their header
  typedef struct {
    bit valid;
    hdr_t hdr;
    int abits;
    bit port_rst_seen;
    fwd_entry_t entry[FWD_BANKS];
    int errs[FWD_BANKS];
    bit alt_valid;
    int alt_bank;
    fwd_entry_t alt_entry;
    bit row_single;
    bit row_double;
  } pkt_t;

  pkt_t pipe[HIST];

  // Expected results by the cycle they are due
  typedef struct {
    bit   valid;
    lkp_t lkp;
    bit   alt_valid;
    lkp_t alt;
    bit   row_single;
    bit   row_double;
    bit   ecc_due;
  } exp_t;

  exp_t expect_at[HIST];
  exp_t ecc_at[HIST];

  // Software read in progress
  bit cpu_pending;
  bit cpu_drop;
  bit cpu_idle;
  int cpu_wait;

  // Statistics
  longint unsigned n_hdr;
  longint unsigned n_checked;
  longint unsigned n_alt;
  longint unsigned n_disc[NUM_DISC];
  longint unsigned n_adaptive;
  longint unsigned n_corrected;
  longint unsigned n_cpu;
  longint unsigned n_writes;
  longint unsigned n_flips;
  longint unsigned n_ecc_single;
  longint unsigned n_ecc_double;
  longint unsigned n_dropped;

  // Phase settings
  int hdr_pct;
  int write_pct;
  int flip_pct;
  int up_pct;
  int far_pct;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $error("tb_lookup cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "tb_lookup: too many errors");
    end
  endtask

  // Pick a random entry, mostly from the hot range
  function automatic int unsigned pick_index();
    if ($urandom_range(99) < 85) begin
      return $urandom_range(HOT_ENTRIES - 1);
    end
    return $urandom_range(FWD_ENTRIES - 1);
  endfunction

  // Build a random entry, sometimes with a port that does not exist
  function automatic fwd_entry_t random_entry();
    fwd_entry_t e;
    e.valid = ($urandom_range(99) < 85);
    if ($urandom_range(99) < 5) begin
      e.port = PORT_W'($urandom_range(PORT_RANGE - 1));
    end else begin
      e.port = PORT_W'($urandom_range(NUM_PORTS));
    end
    return e;
  endfunction

  // Flip one stored code bit of an entry through the RAM model
  task automatic flip_bit(input int unsigned index, input int bit_pos);
    int row;
    row = index >> 2;
    case (index & 3)
      0: u_table.g_bank[0].u_ram.flip_bit(row, bit_pos);
      1: u_table.g_bank[1].u_ram.flip_bit(row, bit_pos);
      2: u_table.g_bank[2].u_ram.flip_bit(row, bit_pos);
      default:
      u_table.g_bank[3].u_ram.flip_bit(row, bit_pos);
    endcase
    model_flip[index][bit_pos] = ~model_flip[index][bit_pos];
  endtask

  // Check one candidate of the reference model
  function automatic void model_cand(
      input hdr_t h, input fwd_entry_t e, input int errs, input port_cfg_t [NUM_PORTS-1:0] pcfg,
      input logic [NUM_PORTS-1:0] up, output cand_t c, output disc_e why);
    bit mgmt;
    logic [VL_W-1:0] vl;
    mgmt = (h.vl == MGMT_VL);
    c = '0;
    why = DISC_NONE;
    if (errs >= 2 || !e.valid || int'(e.port) > NUM_PORTS) begin
      why = DISC_INVALID;
    end else if (int'(e.port) == NUM_PORTS) begin
      if (mgmt) begin
        c.valid = 1'b1;
        c.port = e.port;
        c.vl = MGMT_VL;
      end else begin
        why = DISC_LOCAL_DATA;
      end
    end else if (!up[e.port]) begin
      why = DISC_DOWN;
    end else if (mgmt) begin
      c.valid = 1'b1;
      c.port = e.port;
      c.vl = MGMT_VL;
    end else begin
      vl = pcfg[e.port].sl2vl[h.sl];
      if (vl >= 8 || !pcfg[e.port].vl_enable[vl[2:0]]) begin
        why = DISC_DOWN;
      end else begin
        c.valid = 1'b1;
        c.port = e.port;
        c.vl = vl;
      end
    end
  endfunction

  // Reference lookup of one packet
  function automatic lkp_t model_lookup(
      input hdr_t h, input int abits, input fwd_entry_t entries[FWD_BANKS],
      input int errs[FWD_BANKS], input port_cfg_t [NUM_PORTS-1:0] pcfg,
      input logic [NUM_PORTS-1:0] up);
    lkp_t r;
    int a;
    int span;
    int first;
    bit own;
    disc_e why;
    disc_e first_why;
    cand_t c;
    bit any;
    r = '0;
    a = ADAPTIVE_EN ? ((abits > 2) ? 2 : abits) : 0;
    span = 1 << a;
    r.block = h.dlid & ~LID_W'(span - 1);
    if (h.dlid >= FWD_ENTRIES) begin
      r.disc = DISC_NO_ROUTE;
      return r;
    end
    own = (h.vl == MGMT_VL) || ((h.dlid & (span - 1)) == 0);
    r.adaptive = !own;
    first = own ? (h.dlid & 3) : (r.block & 3);
    if (own) begin
      span = 1;
    end
    any = 0;
    first_why = DISC_NONE;
    for (int k = 0; k < span; k++) begin
      model_cand(h, entries[first+k], errs[first+k], pcfg, up, c, why);
      r.cand[k] = c;
      if (errs[first+k] == 1) begin
        r.corrected = 1'b1;
      end
      if (k == 0) begin
        first_why = why;
      end
      any = any || c.valid;
    end
    r.disc = any ? DISC_NONE : first_why;
    return r;
  endfunction

  // Compare a result with one expectation
  function automatic bit same_result(input lkp_t got, input lkp_t want);
    if (got.disc != want.disc || got.adaptive != want.adaptive || got.block != want.block ||
        got.corrected != want.corrected) begin
      return 0;
    end
    for (int k = 0; k < NUM_CAND; k++) begin
      if (got.cand[k].valid != want.cand[k].valid) begin
        return 0;
      end
      if (want.cand[k].valid &&
          (got.cand[k].port != want.cand[k].port || got.cand[k].vl != want.cand[k].vl)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic string show(input lkp_t r);
    string s;
    s = $sformatf(
        "disc %0d adaptive %0d block %0d corrected %0d cands",
        r.disc,
        r.adaptive,
        r.block,
        r.corrected
    );
    for (int k = 0; k < NUM_CAND; k++) begin
      if (r.cand[k].valid) begin
        s = {s, $sformatf(" %0d:p%0d/vl%0d", k, r.cand[k].port, r.cand[k].vl)};
      end
    end
    return s;
  endfunction

  // Randomize the output state
  task automatic new_port_state(input bit all);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (all || $urandom_range(99) < 20) begin
        out_up[p] = ($urandom_range(99) < up_pct);
      end
      if (all || $urandom_range(99) < 5) begin
        for (int s = 0; s < 16; s++) begin
          port_cfg[p].sl2vl[s] = ($urandom_range(99) < 90) ? VL_W'($urandom_range(7)) :
              VL_W'($urandom_range(15));
        end
        port_cfg[p].vl_enable = ($urandom_range(99) < 50) ? 8'hFF : 8'($urandom);
      end
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_lookup: watchdog at cycle %0d", cycle);
    end
  end

  // Check outputs and drive one cycle of inputs
  // Everything happens at the falling edge: outputs of this cycle are stable, and the
  // inputs set here are taken at the next rising edge.
  task automatic step(input bit send_ok, input bit check_ok);
    int slot;
    int h;
    bit do_write;
    int unsigned w_index;
    fwd_entry_t w_entry;

    slot = int'(cycle % HIST);

    // Check the result due in this cycle
    if (check_ok && port_rst) begin
      if (lkp_valid || disc_evt != '0) begin
        fail("result offered during a port reset");
      end
    end else if (check_ok) begin
      if (expect_at[slot].valid) begin
        if (!lkp_valid) begin
          fail("result missing");
        end else begin
          n_checked++;
          n_alt += expect_at[slot].alt_valid;
          if (same_result(lkp, expect_at[slot].lkp)) begin
            n_disc[lkp.disc]++;
            n_adaptive += lkp.adaptive;
            n_corrected += lkp.corrected;
          end else if (expect_at[slot].alt_valid && same_result(lkp, expect_at[slot].alt)) begin
            n_disc[lkp.disc]++;
          end else begin
            fail($sformatf(
                 "result %s, expected %s%s",
                 show(
                     lkp
                 ),
                 show(
                     expect_at[slot].lkp
                 ),
                 expect_at[slot].alt_valid ? $sformatf(
                     " or %s", show(expect_at[slot].alt)
                 ) : ""
                 ));
          end
          if (lkp.disc == DISC_NONE && disc_evt != '0) begin
            fail("discard event for a forwarded packet");
          end
          if (lkp.disc != DISC_NONE && disc_evt != (NUM_DISC'(1) << lkp.disc)) begin
            fail($sformatf("discard event %b for reason %0d", disc_evt, lkp.disc));
          end
        end
      end else if (lkp_valid) begin
        fail("result without a header");
      end else if (disc_evt != '0) begin
        fail("discard event without a result");
      end

      // Check table ECC events two cycles after the read
      if (ecc_at[slot].ecc_due) begin
        if (ecc_single != ecc_at[slot].row_single || ecc_double != ecc_at[slot].row_double) begin
          fail($sformatf(
               "ECC events %0d/%0d, expected %0d/%0d",
               ecc_single,
               ecc_double,
               ecc_at[slot].row_single,
               ecc_at[slot].row_double
               ));
        end
        n_ecc_single += ecc_single;
        n_ecc_double += ecc_double;
      end else if (ecc_single || ecc_double) begin
        fail("ECC event without a lookup read");
      end
    end
    expect_at[slot] = '{default: 0};
    ecc_at[slot] = '{default: 0};

    // Drop the request in the cycle after its acknowledge, for at least one cycle
    cpu_idle = cpu_drop;
    if (cpu_drop) begin
      cpu_req  = 1'b0;
      cpu_drop = 0;
    end

    // Check a software read
    if (cpu_ack) begin
      int errs;
      errs = $countones(model_flip[cpu_index]);
      if (!cpu_pending) begin
        fail("software read acknowledge without a request");
      end else if (cpu_single != (errs == 1) || cpu_double != (errs == 2) ||
                   (errs < 2 && cpu_entry != model_entry[cpu_index])) begin
        fail($sformatf(
             "software read of %0d: %0d/%0d/%0d, expected %0d (%0d bits flipped)",
             cpu_index,
             cpu_entry,
             cpu_single,
             cpu_double,
             model_entry[cpu_index],
             errs
             ));
      end
      n_cpu++;
      cpu_pending = 0;
      cpu_drop = 1;
    end else if (cpu_pending) begin
      cpu_wait++;
    end

    // Inject flips seen by reads at the end of this cycle
    if (send_ok && $urandom_range(999) < flip_pct) begin
      int unsigned index;
      index = $urandom_range(HOT_ENTRIES - 1);
      if ($countones(model_flip[index]) < 2 && !(cpu_pending && index == cpu_index)) begin
        flip_bit(index, $urandom_range(FWD_CODE_W - 1));
        n_flips++;
      end
    end

    // Choose this cycle's table write
    do_write = send_ok && ($urandom_range(99) < write_pct);
    w_index  = pick_index();
    w_entry  = random_entry();
    if (cpu_pending && w_index == cpu_index) begin
      do_write = 0;
    end

    // Capture table contents for the packet reading in this cycle
    h = int'((cycle + HIST - 1) % HIST);
    if (pipe[h].valid && !pipe[h].port_rst_seen && pipe[h].hdr.dlid < FWD_ENTRIES) begin
      int base;
      base = pipe[h].hdr.dlid & ~3;
      pipe[h].row_single = 0;
      pipe[h].row_double = 0;
      for (int k = 0; k < FWD_BANKS; k++) begin
        pipe[h].entry[k] = model_entry[base+k];
        pipe[h].errs[k]  = $countones(model_flip[base+k]);
        pipe[h].row_single |= (pipe[h].errs[k] == 1);
        pipe[h].row_double |= (pipe[h].errs[k] == 2);
        if (do_write && w_index == base + k) begin
          pipe[h].alt_valid = 1;
          pipe[h].alt_bank  = k;
          pipe[h].alt_entry = w_entry;
        end
      end
      ecc_at[(cycle+2)%HIST].ecc_due = 1;
      ecc_at[(cycle+2)%HIST].row_single = pipe[h].row_single;
      ecc_at[(cycle+2)%HIST].row_double = pipe[h].row_double;
    end

    // Apply the write to the table and its reference
    wr_en = do_write;
    wr_index = FWD_INDEX_W'(w_index);
    wr_entry = w_entry;
    if (do_write) begin
      model_entry[w_index] = w_entry;
      model_flip[w_index]  = '0;
      n_writes++;
    end

    // Change the output state now and then
    if (send_ok && $urandom_range(99) < 3) begin
      new_port_state(0);
    end

    // Predict the packet whose output state is taken in this cycle
    h = int'((cycle + HIST - 2) % HIST);
    if (pipe[h].valid && !pipe[h].port_rst_seen) begin
      exp_t e;
      e = '{default: 0};
      e.valid = 1;
      e.lkp =
          model_lookup(pipe[h].hdr, pipe[h].abits, pipe[h].entry, pipe[h].errs, port_cfg, out_up);
      if (pipe[h].alt_valid) begin
        fwd_entry_t alt_entries[FWD_BANKS];
        int alt_errs[FWD_BANKS];
        alt_entries = pipe[h].entry;
        alt_errs = pipe[h].errs;
        alt_entries[pipe[h].alt_bank] = pipe[h].alt_entry;
        alt_errs[pipe[h].alt_bank] = 0;
        e.alt_valid = 1;
        e.alt = model_lookup(pipe[h].hdr, pipe[h].abits, alt_entries, alt_errs, port_cfg, out_up);
      end
      expect_at[(cycle+4)%HIST] = e;
    end

    // Start a software read now and then
    // The read may take the port in this cycle, so it avoids this cycle's write
    if (send_ok && !cpu_pending && !cpu_req && !cpu_idle && $urandom_range(99) < 2) begin
      int unsigned r_index;
      r_index = pick_index();
      if (!(do_write && r_index == w_index)) begin
        cpu_pending = 1;
        cpu_wait = 0;
        cpu_req = 1'b1;
        cpu_index = FWD_INDEX_W'(r_index);
      end
    end

    // Send a header
    slot = int'(cycle % HIST);
    pipe[slot] = '{default: 0};
    hdr_valid = 1'b0;
    hdr = '0;
    if (send_ok && !port_rst && $urandom_range(99) < hdr_pct) begin
      hdr_t nh;
      nh = '0;
      nh.kind = KIND_DATA;
      nh.vl = ($urandom_range(99) < 10) ? MGMT_VL : VL_W'($urandom_range(7));
      nh.sl = SL_W'($urandom);
      nh.len = LEN_W'($urandom_range(1040, 16));
      nh.slid = LID_W'($urandom);
      if ($urandom_range(99) < far_pct) begin
        nh.dlid = LID_W'($urandom_range(65535, FWD_ENTRIES - 64));
      end else begin
        nh.dlid = LID_W'(pick_index());
      end
      hdr_valid = 1'b1;
      hdr = nh;
      pipe[slot].valid = 1;
      pipe[slot].hdr = nh;
      pipe[slot].abits = int'(cfg.adaptive_bits);
      n_hdr++;
    end

    // Drop packets caught by a port reset in this cycle
    if (port_rst) begin
      for (int i = 0; i < HIST; i++) begin
        if (pipe[i].valid && !pipe[i].port_rst_seen) begin
          pipe[i].port_rst_seen = 1;
          n_dropped++;
        end
        expect_at[i].valid = 0;
      end
    end
  endtask

  // Start a new phase of traffic
  task automatic new_phase();
    hdr_pct = ($urandom_range(3) == 0) ? 100 : $urandom_range(95, 20);
    write_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(60, 5);
    flip_pct = $urandom_range(40);
    up_pct = $urandom_range(100, 50);
    far_pct = $urandom_range(8);
    cfg.adaptive_bits = 2'($urandom_range(3));
    new_port_state(1);
  endtask

  // Run the reset, the initialization sweep and the traffic phases
  initial begin
    int init_cycles;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_lookup: seed %0d, %0d ports, adaptive %0d", seed, NUM_PORTS, ADAPTIVE_EN);

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    port_rst = 1'b0;
    hdr_valid = 1'b0;
    hdr = '0;
    cfg = '0;
    wr_en = 1'b0;
    wr_index = '0;
    wr_entry = '0;
    cpu_req = 1'b0;
    cpu_index = '0;
    cpu_pending = 0;
    cpu_drop = 0;
    port_cfg = '0;
    out_up = '0;
    for (int i = 0; i < FWD_ENTRIES; i++) begin
      model_entry[i] = '0;
      model_flip[i]  = '0;
    end
    for (int i = 0; i < HIST; i++) begin
      pipe[i] = '{default: 0};
      expect_at[i] = '{default: 0};
      ecc_at[i] = '{default: 0};
    end
    hdr_pct = 60;
    write_pct = 0;
    flip_pct = 0;
    up_pct = 100;
    far_pct = 0;
    new_port_state(1);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Look up during the sweep: every entry reads as invalid
    init_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      if (init_done) begin
        break;
      end
      init_cycles++;
      step(0, 1);
      if (init_cycles < 64 && $urandom_range(1)) begin
        hdr_t nh;
        nh = '0;
        nh.vl = VL_W'($urandom_range(7));
        nh.dlid = LID_W'($urandom_range(FWD_ENTRIES - 1));
        hdr_valid = 1'b1;
        hdr = nh;
        pipe[cycle%HIST] = '{default: 0};
        pipe[cycle%HIST].valid = 1;
        pipe[cycle%HIST].hdr = nh;
        pipe[cycle%HIST].abits = int'(cfg.adaptive_bits);
        n_hdr++;
      end
      if (init_cycles > 5000) begin
        $fatal(1, "tb_lookup: table sweep did not finish");
      end
    end
    // The sweep writes one row on every edge after reset, the last one on edge 4,096
    if (init_cycles + 1 != FWD_ROWS) begin
      fail($sformatf("table sweep took %0d edges, expected %0d", init_cycles + 1, FWD_ROWS));
    end
    $display("tb_lookup: sweep done after %0d edges", init_cycles + 1);

    // Traffic phases, with one port reset and one block reset
    for (int c = 0; c < CYCLES; c++) begin
      if (c % 2000 == 0) begin
        new_phase();
      end
      if (c % 10000 == 0) begin
        $display("tb_lookup: cycle %0d, %0d headers, %0d checked, %0d writes, %0d flips", c, n_hdr,
                 n_checked, n_writes, n_flips);
      end
      port_rst = (c % 30000 >= 15000) && (c % 30000 < 15000 + 5 + (c / 30000));
      #1;
      step(1, 1);
      @(negedge clk);
    end

    // Let the pipeline empty
    for (int c = 0; c < HIST; c++) begin
      step(0, 1);
      @(negedge clk);
    end
    if (cpu_pending) begin
      fail($sformatf("software read still waiting after %0d cycles", cpu_wait));
    end

    $display("tb_lookup: %0d headers, %0d results checked, %0d read in a write cycle", n_hdr,
             n_checked, n_alt);
    $display("tb_lookup: forwarded %0d, no route %0d, invalid %0d, down %0d, local data %0d",
             n_disc[DISC_NONE], n_disc[DISC_NO_ROUTE], n_disc[DISC_INVALID], n_disc[DISC_DOWN],
             n_disc[DISC_LOCAL_DATA]);
    $display("tb_lookup: adaptive %0d, corrected %0d, ECC events %0d single %0d double",
             n_adaptive, n_corrected, n_ecc_single, n_ecc_double);
    $display("tb_lookup: %0d writes, %0d flips, %0d software reads, %0d packets cut by reset",
             n_writes, n_flips, n_cpu, n_dropped);

    // Require that every path was taken
    if (n_disc[DISC_NONE] == 0 || n_disc[DISC_NO_ROUTE] == 0 || n_disc[DISC_INVALID] == 0 ||
        n_disc[DISC_DOWN] == 0 || n_disc[DISC_LOCAL_DATA] == 0 || n_cpu == 0 || n_alt == 0 ||
        n_corrected == 0 || n_ecc_double == 0 || n_dropped == 0 ||
        (ADAPTIVE_EN && n_adaptive == 0)) begin
      fail("a result class was never seen");
    end
    if (errors != 0) begin
      $fatal(1, "tb_lookup: %0d errors", errors);
    end
    $display("TEST lookup PASSED");
    $finish;
  end

endmodule
