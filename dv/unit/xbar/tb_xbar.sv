// Crossbar unit testbench
module tb_xbar;
  import iw_pkg::*;

  parameter int NUM_PORTS = 32;

  localparam int NUM_COLS = NUM_PORTS + 1;
  localparam int CLOCK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 20_000;
  localparam int ERROR_LIMIT = 20;
  localparam int SB_W = $bits(beat_sb_t);
  localparam int WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam int SB_CODE_LSB = WORDS * WORD_CODE_W;
  localparam int SB_CODE_W = SB_W + secded_par_w(SB_W);
  localparam int CODE_W = SB_CODE_LSB + SB_CODE_W;
  localparam int RAM_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int CODE_INDEX_W = $clog2(CODE_W);
  localparam int HISTORY = 4;

  // Phases: load in percent of rows, pop chance in percent, length in cycles
  localparam int PHASES = 6;
  localparam int PHASE_LOAD[PHASES] = '{90, 60, 100, 90, 40, 0};
  localparam int PHASE_POP[PHASES] = '{50, 90, 100, 0, 70, 100};
  localparam int PHASE_CYCLES[PHASES] = '{1200, 600, 400, 300, 600, 300};

  // Chance per column and cycle of a bit flip while flips are on, in tenths of a percent
  localparam int FLIP_CHANCE = 40;

  typedef struct {
    logic [BEAT_W-1:0] data;
    beat_sb_t          sb;
    longint            row_cycle;
  } beat_t;

  typedef struct {
    bit                double_bit;
    bit                framing;
    logic [BEAT_W-1:0] toggle;
    logic [SB_W-1:0]   sb_toggle;
  } flip_t;

  logic                                     clk;
  logic                                     rst_n;
  int unsigned                              seed;
  longint                                   cycle;
  int unsigned                              errors;
  longint                                   checks;

  // Design under test
  logic        [NUM_PORTS-1:0]              row_valid;
  logic        [NUM_PORTS-1:0][ BEAT_W-1:0] row_data;
  beat_sb_t    [NUM_PORTS-1:0]              row_sb;
  logic        [NUM_PORTS-1:0][NUM_PORTS:0] row_sel;
  logic        [  NUM_PORTS:0]              col_valid;
  logic        [  NUM_PORTS:0][ BEAT_W-1:0] col_data;
  beat_sb_t    [  NUM_PORTS:0]              col_sb;
  logic        [  NUM_PORTS:0]              col_pop;
  logic        [  NUM_PORTS:0][STAGE_W-1:0] stage_occ;
  logic        [  NUM_PORTS:0]              ecc_single;
  logic        [  NUM_PORTS:0]              ecc_double;

  iw_xbar #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_row_valid (row_valid),
      .i_row_data  (row_data),
      .i_row_sb    (row_sb),
      .i_row_sel   (row_sel),
      .o_col_valid (col_valid),
      .o_col_data  (col_data),
      .o_col_sb    (col_sb),
      .i_col_pop   (col_pop),
      .o_stage_occ (stage_occ),
      .o_ecc_single(ecc_single),
      .o_ecc_double(ecc_double)
  );

  // Reference state
  beat_t       expected       [NUM_COLS]     [          $];
  longint      driven         [NUM_COLS];
  longint      popped         [NUM_COLS];
  bit          recent         [NUM_COLS]     [    HISTORY];
  longint      last_pop       [NUM_COLS];
  bit          in_packet      [NUM_COLS];
  bit          bad_packet     [NUM_COLS];
  bit          open_packet    [NUM_COLS];
  beat_sb_t    packet_sb      [NUM_COLS];
  bit          dropping       [NUM_COLS];
  bit          relaxed        [NUM_COLS];
  bit          framing_out    [NUM_COLS];
  longint      dropped        [NUM_COLS];
  longint      episode_dropped[NUM_COLS];
  int unsigned framing_made;
  longint      dropped_total;
  int unsigned peak_occ       [NUM_COLS];
  flip_t       flips          [int unsigned];
  int unsigned singles_made   [NUM_COLS];
  int unsigned doubles_made   [NUM_COLS];
  int unsigned singles_popped [NUM_COLS];
  int unsigned doubles_popped [NUM_COLS];
  int unsigned singles_seen   [NUM_COLS];
  int unsigned doubles_seen   [NUM_COLS];
  int unsigned stomps_forced;
  int unsigned serial;
  int unsigned phase;
  longint      phase_end;
  bit          flips_on;
  bit          running;

  // Stored beats of each column's RAM, by the tag in data bits 31:0
  int unsigned ram_tag        [NUM_COLS]     [STAGE_DEPTH];
  bit          ram_live       [NUM_COLS]     [STAGE_DEPTH];

  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_xbar: stopping after %0d errors", errors);
  endtask

  function automatic int slot_of(input longint at);
    return int'(at % longint'(HISTORY));
  endfunction

  function automatic logic [BEAT_W-1:0] random_data(input int unsigned tag);
    logic [BEAT_W-1:0] data;
    for (int i = 0; i < BEAT_W / 32; i++) data[i*32+:32] = $urandom();
    data[31:0] = tag;
    return data;
  endfunction

  // Take out the beats that the FIFO drops after a bad sideband, up to the next start
  // A beat leaves the reference in its write cycle, and the FIFO drops it then or later.
  function automatic void skip_dropped(input int c);
    while (dropping[c] && expected[c].size() != 0 && !expected[c][0].sb.start
        && expected[c][0].row_cycle + longint'(XBAR_LAT) <= cycle) begin
      void'(expected[c].pop_front());
      dropped[c]++;
      episode_dropped[c]++;
      dropped_total++;
    end
    if (dropping[c] && expected[c].size() != 0 && expected[c][0].sb.start) dropping[c] = 1'b0;
  endfunction

  // Check the occupancy against the rows three cycles back and the pops before this cycle
  // After a bad sideband the FIFO drops beats in cycles that the reference does
  // not follow, so until the next beat is popped the count is only held under
  // the count without the drops.
  task automatic check_occupancy(input int c);
    longint counted;
    counted = driven[c] - popped[c] - dropped[c];
    for (int k = 0; k < XBAR_LAT; k++) counted -= longint'(recent[c][slot_of(cycle-longint'(k))]);
    checks++;
    if (relaxed[c] ? longint'(stage_occ[c]) > counted + episode_dropped[c]
        : longint'(stage_occ[c]) != counted) begin
      fail($sformatf("column %0d occupancy %0d, expected %0d", c, stage_occ[c], counted));
    end
    if (counted > longint'(STAGE_DEPTH)) fail($sformatf("column %0d holds %0d beats", c, counted));
    if (counted > longint'(peak_occ[c])) peak_occ[c] = 32'(counted);
  endtask

  // Check when the head beat may and must be shown
  // A beat written into an empty FIFO is at the head in the next cycle, and
  // otherwise within three cycles of its write or of the pop ahead of it.
  task automatic check_head_time(input int c);
    longint written;
    longint due;
    if (expected[c].size() == 0) begin
      if (col_valid[c]) fail($sformatf("column %0d shows a beat that was never sent", c));
      return;
    end
    written = expected[c][0].row_cycle + longint'(XBAR_LAT);
    due = (last_pop[c] < written) ? written + 1 : ((written > last_pop[c]) ? written : last_pop[c]) + 3;
    checks++;
    if (col_valid[c] && cycle < written + 1) begin
      fail($sformatf("column %0d shows beat %0h before its write", c, expected[c][0].data[31:0]));
    end
    if (!col_valid[c] && cycle >= due && !relaxed[c]) begin
      fail($sformatf(
           "column %0d head empty, beat %0h due in cycle %0d", c, expected[c][0].data[31:0], due));
    end
  endtask

  // Compare a popped beat with the reference
  task automatic check_pop(input int c);
    beat_t                 beat;
    beat_sb_t              want_sb;
    logic     [BEAT_W-1:0] want_data;
    bit                    double_bit;
    bit                    framing;
    if (relaxed[c] && framing_out[c]) begin
      relaxed[c]     = 1'b0;
      framing_out[c] = 1'b0;
    end
    beat = expected[c].pop_front();
    want_data = beat.data;
    want_sb = beat.sb;
    double_bit = 1'b0;
    framing = 1'b0;
    if (flips.exists(beat.data[31:0])) begin
      double_bit = flips[beat.data[31:0]].double_bit;
      framing = flips[beat.data[31:0]].framing;
      want_data ^= flips[beat.data[31:0]].toggle;
      want_sb = beat_sb_t'(want_sb ^ flips[beat.data[31:0]].sb_toggle);
      if (double_bit) doubles_popped[c]++;
      else singles_popped[c]++;
    end
    if (framing) begin
      want_sb.start = !open_packet[c];
      want_sb.last  = 1'b1;
      want_sb.bytes = BYTES_W'(BEAT_BYTES);
      want_sb.stomp = 1'b1;
      if (open_packet[c]) begin
        want_sb.vl  = packet_sb[c].vl;
        want_sb.src = packet_sb[c].src;
      end
      dropping[c]        = 1'b1;
      framing_out[c]     = 1'b1;
      episode_dropped[c] = 0;
    end else if (want_sb.last && (bad_packet[c] || double_bit) && !want_sb.stomp) begin
      want_sb.stomp = 1'b1;
      stomps_forced++;
    end
    bad_packet[c]  = !want_sb.last && (bad_packet[c] || double_bit);
    open_packet[c] = !want_sb.last;
    if (want_sb.start) packet_sb[c] = want_sb;
    checks++;
    if (col_data[c] !== want_data) begin
      fail($sformatf(
           "column %0d beat %0h data differs (got tag %0h)", c, beat.data[31:0], col_data[c][31:0]
           ));
    end
    if (col_sb[c] !== want_sb) begin
      fail($sformatf(
           "column %0d beat %0h sideband %h, expected %h", c, beat.data[31:0], col_sb[c], want_sb));
    end
    if (singles_seen[c] < singles_popped[c] || doubles_seen[c] < doubles_popped[c]) begin
      fail($sformatf("column %0d beat %0h popped before its ECC event", c, beat.data[31:0]));
    end
    popped[c]++;
    last_pop[c] = cycle;
  endtask

  // Drive the rows of the next cycle, each column from one row at most
  task automatic drive_rows();
    bit          taken[NUM_COLS];
    int unsigned load;
    load = running ? PHASE_LOAD[phase] : 0;
    for (int c = 0; c < NUM_COLS; c++) begin
      taken[c] = 1'b0;
      recent[c][slot_of(cycle+1)] = 1'b0;
    end
    for (int r = 0; r < NUM_PORTS; r++) begin
      int       c;
      beat_sb_t sb;
      beat_t    beat;
      row_valid[r] <= 1'b0;
      row_sel[r]   <= NUM_COLS'($urandom());
      row_data[r]  <= random_data($urandom());
      row_sb[r]    <= beat_sb_t'($urandom());
      if ($urandom_range(99) >= load) continue;
      c = $urandom_range(NUM_COLS - 1);
      for (
          int k = 0;
          k < NUM_COLS && (taken[c] || driven[c] - popped[c] >= longint'(STAGE_DEPTH));
          k++
      ) begin
        c = (c + 1) % NUM_COLS;
      end
      if (taken[c] || driven[c] - popped[c] >= longint'(STAGE_DEPTH)) continue;
      taken[c]       = 1'b1;
      sb             = beat_sb_t'($urandom());
      sb.start       = !in_packet[c];
      sb.last        = ($urandom_range(3) == 0);
      sb.stomp       = sb.last && ($urandom_range(15) == 0);
      in_packet[c]   = !sb.last;
      beat.data      = random_data(serial++);
      beat.sb        = sb;
      beat.row_cycle = cycle + 1;
      expected[c].push_back(beat);
      driven[c]++;
      recent[c][slot_of(cycle+1)] = 1'b1;
      row_valid[r] <= 1'b1;
      row_sel[r]   <= (NUM_COLS)'(1) << c;
      row_data[r]  <= beat.data;
      row_sb[r]    <= sb;
    end
  endtask

  // Check the cycle that ends, then drive the next
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int c = 0; c < NUM_COLS; c++) begin
        singles_seen[c] += int'(ecc_single[c]);
        doubles_seen[c] += int'(ecc_double[c]);
        if (ecc_single[c] && ecc_double[c]) fail($sformatf("column %0d both ECC events", c));
        skip_dropped(c);
        check_occupancy(c);
        check_head_time(c);
        if (col_pop[c] && col_valid[c]) check_pop(c);
      end
      for (int c = 0; c < NUM_COLS; c++) begin
        col_pop[c] <= running && ($urandom_range(99) < PHASE_POP[phase]);
      end
      drive_rows();
    end
  end

  // Follow the beats stored in each RAM, and flip bits of a stored beat
  for (genvar c = 0; c < NUM_COLS; c++) begin : g_ram
    always @(posedge clk) begin
      if (rst_n === 1'b1) begin
        if (u_dut.g_col[c].u_stage.u_ram.i_rd_en) begin
          ram_live[c][u_dut.g_col[c].u_stage.u_ram.i_rd_addr] = 1'b0;
        end
        if (u_dut.g_col[c].u_stage.u_ram.i_wr_en) begin
          ram_tag[c][u_dut.g_col[c].u_stage.u_ram.i_wr_addr] =
              u_dut.g_col[c].u_stage.u_ram.i_wr_data[31:0];
          ram_live[c][u_dut.g_col[c].u_stage.u_ram.i_wr_addr] = 1'b1;
        end
      end
    end

    // Flip while the clock is low, so the next read sees it
    always @(negedge clk) begin
      int    start;
      int    addr;
      flip_t flip;
      if (flips_on && $urandom_range(999) < FLIP_CHANCE) begin
        start = $urandom_range(STAGE_DEPTH - 1);
        addr  = -1;
        for (int k = 0; k < STAGE_DEPTH; k++) begin
          int a;
          a = (start + k) % STAGE_DEPTH;
          if (ram_live[c][a] && !flips.exists(ram_tag[c][a])) begin
            addr = a;
            break;
          end
        end
        if (addr >= 0) begin
          flip.toggle    = '0;
          flip.sb_toggle = '0;
          flip.framing   = 1'b0;
          if (!relaxed[c] && $urandom_range(19) == 0) begin
            int unsigned first;
            int unsigned second;
            first = $urandom_range(SB_CODE_W - 1);
            second = (first + 1 + $urandom_range(SB_CODE_W - 2)) % SB_CODE_W;
            flip.double_bit = 1'b1;
            flip.framing    = 1'b1;
            if (first < SB_W) flip.sb_toggle[first] = 1'b1;
            if (second < SB_W) flip.sb_toggle[second] = 1'b1;
            u_dut.g_col[c].u_stage.u_ram.flip_bit(RAM_ADDR_W'(addr),
                                                  CODE_INDEX_W'(SB_CODE_LSB + first));
            u_dut.g_col[c].u_stage.u_ram.flip_bit(RAM_ADDR_W'(addr),
                                                  CODE_INDEX_W'(SB_CODE_LSB + second));
            relaxed[c] = 1'b1;
            doubles_made[c]++;
            framing_made++;
          end else if ($urandom_range(9) < 7) begin
            int unsigned index;
            index = $urandom_range(CODE_W - 1);
            flip.double_bit = 1'b0;
            u_dut.g_col[c].u_stage.u_ram.flip_bit(RAM_ADDR_W'(addr), CODE_INDEX_W'(index));
            singles_made[c]++;
          end else begin
            int unsigned word;
            int unsigned first;
            int unsigned second;
            word = $urandom_range(WORDS - 1);
            first = $urandom_range(WORD_CODE_W - 1);
            second = (first + 1 + $urandom_range(WORD_CODE_W - 2)) % WORD_CODE_W;
            flip.double_bit = 1'b1;
            if (first < ECC_WORD_W) flip.toggle[word*ECC_WORD_W+first] = 1'b1;
            if (second < ECC_WORD_W) flip.toggle[word*ECC_WORD_W+second] = 1'b1;
            u_dut.g_col[c].u_stage.u_ram.flip_bit(RAM_ADDR_W'(addr),
                                                  CODE_INDEX_W'(word * WORD_CODE_W + first));
            u_dut.g_col[c].u_stage.u_ram.flip_bit(RAM_ADDR_W'(addr),
                                                  CODE_INDEX_W'(word * WORD_CODE_W + second));
            doubles_made[c]++;
          end
          flips[ram_tag[c][addr]] = flip;
        end
      end
    end
  end

  // Watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_xbar: watchdog at %0d cycles", cycle);
    end
  end

  initial begin
    int unsigned total_singles;
    int unsigned total_doubles;
    int unsigned full_columns;
    longint      drained_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_xbar: seed %0d, %0d ports", seed, NUM_PORTS);
    errors        = 0;
    checks        = 0;
    serial        = 0;
    stomps_forced = 0;
    framing_made  = 0;
    dropped_total = 0;
    running       = 1'b0;
    flips_on      = 1'b0;
    phase         = 0;
    for (int c = 0; c < NUM_COLS; c++) begin
      driven[c]          = 0;
      popped[c]          = 0;
      last_pop[c]        = -1;
      in_packet[c]       = 1'b0;
      bad_packet[c]      = 1'b0;
      open_packet[c]     = 1'b0;
      packet_sb[c]       = '0;
      dropping[c]        = 1'b0;
      relaxed[c]         = 1'b0;
      framing_out[c]     = 1'b0;
      dropped[c]         = 0;
      episode_dropped[c] = 0;
      peak_occ[c]        = 0;
      singles_made[c]    = 0;
      doubles_made[c]    = 0;
      singles_popped[c]  = 0;
      doubles_popped[c]  = 0;
      singles_seen[c]    = 0;
      doubles_seen[c]    = 0;
      for (int k = 0; k < HISTORY; k++) recent[c][k] = 1'b0;
      for (int a = 0; a < STAGE_DEPTH; a++) ram_live[c][a] = 1'b0;
    end
    row_valid = '0;
    row_sel   = '0;
    for (int r = 0; r < NUM_PORTS; r++) row_data[r] = '0;
    row_sb  = '0;
    col_pop = '0;

    // Reset
    rst_n   = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Run the phases
    running  = 1'b1;
    flips_on = 1'b1;
    for (phase = 0; phase < PHASES; phase++) begin
      $display("tb_xbar: phase %0d from cycle %0d, load %0d%%, pops %0d%%", phase, cycle,
               PHASE_LOAD[phase], PHASE_POP[phase]);
      repeat (PHASE_CYCLES[phase]) @(posedge clk);
    end
    phase = PHASES - 1;

    // Drain
    flips_on = 1'b0;
    drained_at = cycle + 200;
    while (cycle < drained_at) @(posedge clk);
    running = 1'b0;
    repeat (8) @(posedge clk);

    // Check the totals
    total_singles = 0;
    total_doubles = 0;
    full_columns  = 0;
    for (int c = 0; c < NUM_COLS; c++) begin
      if (expected[c].size() != 0)
        fail($sformatf("column %0d kept %0d beats", c, expected[c].size()));
      if (stage_occ[c] != '0)
        fail($sformatf("column %0d occupancy %0d after the drain", c, stage_occ[c]));
      if (singles_seen[c] != singles_made[c]) begin
        fail($sformatf(
             "column %0d: %0d corrected events for %0d single flips",
             c,
             singles_seen[c],
             singles_made[c]
             ));
      end
      if (doubles_seen[c] != doubles_made[c]) begin
        fail($sformatf(
             "column %0d: %0d uncorrectable events for %0d double flips",
             c,
             doubles_seen[c],
             doubles_made[c]
             ));
      end
      total_singles += singles_made[c];
      total_doubles += doubles_made[c];
      if (peak_occ[c] == STAGE_DEPTH) full_columns++;
    end
    $display("tb_xbar: %0d beats, %0d checks, %0d single and %0d double flips, %0d stomps set",
             serial, checks, total_singles, total_doubles, stomps_forced);
    $display("tb_xbar: %0d double flips in the sideband, %0d beats dropped after them",
             framing_made, dropped_total);
    $display("tb_xbar: %0d of %0d columns filled to %0d beats", full_columns, NUM_COLS,
             STAGE_DEPTH);
    if (total_singles == 0 || total_doubles == 0 || stomps_forced == 0 || framing_made == 0) begin
      fail("no single flip, double flip, sideband double flip or forced stomp was exercised");
    end
    if (full_columns == 0) fail("no column was filled");
    if (errors != 0) $fatal(1, "tb_xbar: %0d errors", errors);
    $display("TEST xbar PASSED");
    $finish;
  end

endmodule
