// CRC-32 unit testbench
module tb_crc32;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int CLOCK_HALF = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_PACKETS = 5000;
  localparam int LONG_BEATS = 33;
  localparam int WORD_BYTES = 4;
  localparam int LENGTHS = BEAT_BYTES / WORD_BYTES + 1;
  localparam int unsigned CHECK_VALUE = 32'hCBF4_3926;

  typedef enum int {
    FILL_RANDOM,
    FILL_ZEROS,
    FILL_ONES
  } fill_e;

  typedef struct {
    longint unsigned due;
    int unsigned crc;
    int unsigned beats;
    int unsigned last_bytes;
  } result_t;

  logic clk;
  logic rst_n;
  logic valid;
  logic start;
  logic last;
  logic [BYTES_W-1:0] bytes;
  logic [BEAT_W-1:0] data;
  logic out_valid;
  logic [CRC_W-1:0] out_crc;

  int unsigned seed;
  int unsigned errors;
  int unsigned sent;
  int unsigned checked;
  int unsigned cancelled;
  longint unsigned cycle;
  bit reset_seen;
  bit [LENGTHS-1:0] hit_single;
  bit [LENGTHS-1:0] hit_multi;
  bit [LENGTHS-1:0] hit_long;

  int unsigned running_crc;
  int unsigned running_beats;
  result_t pending[$];

  iw_crc32 dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_start(start),
      .i_end  (last),
      .i_bytes(bytes),
      .i_data (data),
      .o_valid(out_valid),
      .o_crc  (out_crc)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Fill a beat
  function automatic logic [BEAT_W-1:0] make_beat(input fill_e fill);
    logic [BEAT_W-1:0] beat;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      case (fill)
        FILL_ZEROS: beat[w*32+:32] = '0;
        FILL_ONES: beat[w*32+:32] = '1;
        default: beat[w*32+:32] = $urandom();
      endcase
    end
    return beat;
  endfunction

  // Monitor and scoreboard
  task automatic monitor_edge();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    // Check the result port
    // The outputs hold their power-up values until the first edge with reset low, so
    // nothing is checked before reset_seen is set.
    if (reset_seen && $isunknown(out_valid)) begin
      errors++;
      $error("cycle %0d: o_valid is unknown", cycle);
    end
    if (pending.size() > 0 && pending[0].due == cycle) begin
      if (out_valid !== 1'b1) begin
        errors++;
        $error("cycle %0d: missing result for a %0d-beat packet", cycle, pending[0].beats);
      end else if (out_crc !== pending[0].crc) begin
        errors++;
        $error("cycle %0d: %0d-beat packet, last beat %0d bytes: crc %08h, expected %08h", cycle,
               pending[0].beats, pending[0].last_bytes, out_crc, pending[0].crc);
      end else begin
        checked++;
        if (pending[0].beats == 1) begin
          hit_single[pending[0].last_bytes/WORD_BYTES] = 1'b1;
        end else begin
          hit_multi[pending[0].last_bytes/WORD_BYTES] = 1'b1;
        end
        if (pending[0].beats == LONG_BEATS) begin
          hit_long[pending[0].last_bytes/WORD_BYTES] = 1'b1;
        end
      end
      void'(pending.pop_front());
    end else if (reset_seen && out_valid === 1'b1) begin
      errors++;
      $error("cycle %0d: result with no packet due", cycle);
    end

    // Follow the beats
    if (rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      cancelled += pending.size();
      pending.delete();
      running_beats = 0;
    end else if (valid === 1'b1) begin
      if (start === 1'b1) begin
        running_crc   = 0;
        running_beats = 0;
      end
      running_crc = iw_dpi_crc32(running_crc, data, 32'(bytes));
      running_beats++;
      if (last === 1'b1) begin
        pending.push_back('{cycle + 64'(CRC_LAT), running_crc, running_beats, 32'(bytes)});
      end
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      monitor_edge();
    end
  end

  // Drive idle cycles with junk on the qualified inputs
  task automatic drive_idle(input int unsigned cycles);
    repeat (cycles) begin
      valid <= 1'b0;
      start <= 1'($urandom());
      last  <= 1'($urandom());
      bytes <= BYTES_W'($urandom());
      data  <= make_beat(FILL_RANDOM);
      @(posedge clk);
    end
  endtask

  // Drive one beat
  task automatic drive_beat(input bit first, input bit final_beat, input int unsigned nbytes,
                            input fill_e fill);
    if (nbytes > BEAT_BYTES) begin
      $fatal(1, "driver asked for a %0d-byte beat", nbytes);
    end
    valid <= 1'b1;
    start <= first;
    last  <= final_beat;
    bytes <= BYTES_W'(nbytes);
    data  <= make_beat(fill);
    @(posedge clk);
  endtask

  // Send one packet, with a chance of idle cycles between its beats
  task automatic send_packet(input int unsigned beats, input int unsigned last_bytes,
                             input int unsigned gap_percent, input fill_e fill);
    for (int unsigned b = 0; b < beats; b++) begin
      if (b > 0 && $urandom_range(99) < gap_percent) begin
        drive_idle($urandom_range(1, 3));
      end
      drive_beat(b == 0, b == beats - 1, (b == beats - 1) ? last_bytes : BEAT_BYTES, fill);
    end
    sent++;
  endtask

  // Hold reset for some cycles while beats keep arriving
  task automatic pulse_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      drive_beat(1'($urandom()), 1'($urandom()), BEAT_BYTES, FILL_RANDOM);
    end
    rst_n <= 1'b1;
  endtask

  // Wait for the pipeline to empty
  task automatic drain();
    drive_idle(CRC_LAT + 2);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d results still pending after the drain", pending.size());
    end
  endtask

  // Pick a random legal last-beat length
  function automatic int unsigned random_last_bytes();
    return WORD_BYTES * $urandom_range(LENGTHS - 1);
  endfunction

  // Pick a packet length in beats
  function automatic int unsigned random_beats();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 35) begin
      return 1;
    end else if (pick < 55) begin
      return $urandom_range(2, 4);
    end else if (pick < 80) begin
      return $urandom_range(5, LONG_BEATS - 1);
    end
    return LONG_BEATS;
  endfunction

  // Check the reference against the standard check value
  task automatic check_reference();
    logic [BEAT_W-1:0] text;
    int unsigned whole;
    int unsigned chained;
    text = '0;
    for (int k = 0; k < 9; k++) begin
      text[8*k+:8] = 8'(8'h31 + k);
    end
    whole   = iw_dpi_crc32(0, text, 9);
    chained = iw_dpi_crc32(iw_dpi_crc32(0, text, 4), text >> 32, 5);
    if (whole != CHECK_VALUE || chained != CHECK_VALUE) begin
      errors++;
      $error("reference crc of '123456789': %08h, chained %08h, expected %08h", whole, chained,
             CHECK_VALUE);
    end
  endtask

  // Stimulus
  initial begin
    int unsigned gap_percent;
    int unsigned packets_before;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    $display("tb_crc32: seed %0d", seed);

    cycle = 0;
    errors = 0;
    sent = 0;
    checked = 0;
    cancelled = 0;
    reset_seen = 1'b0;
    hit_single = '0;
    hit_multi = '0;
    hit_long = '0;
    running_crc = 0;
    running_beats = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    start = 1'b0;
    last = 1'b0;
    bytes = '0;
    data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    check_reference();
    $display("tb_crc32: reference check done");

    // Sweep every last-beat length back to back
    foreach (hit_single[n]) begin
      send_packet(1, WORD_BYTES * n, 0, FILL_RANDOM);
      send_packet(1, WORD_BYTES * n, 0, FILL_ONES);
      send_packet(2, WORD_BYTES * n, 0, FILL_RANDOM);
      send_packet(LONG_BEATS, WORD_BYTES * n, 0, FILL_RANDOM);
    end
    send_packet(3, BEAT_BYTES, 0, FILL_ZEROS);
    send_packet(3, BEAT_BYTES, 0, FILL_ONES);
    drain();
    $display("tb_crc32: length sweep back to back done, %0d packets checked", checked);

    // Sweep again with gaps inside and between packets
    foreach (hit_single[n]) begin
      send_packet(1, WORD_BYTES * n, 50, FILL_RANDOM);
      drive_idle($urandom_range(0, 3));
      send_packet(2, WORD_BYTES * n, 50, FILL_RANDOM);
      drive_idle($urandom_range(0, 3));
      send_packet(LONG_BEATS, WORD_BYTES * n, 20, FILL_RANDOM);
      drive_idle($urandom_range(0, 3));
    end
    drain();
    $display("tb_crc32: length sweep with gaps done, %0d packets checked", checked);

    // Reset inside a packet, then send in the first cycle after reset
    send_packet(1, 64, 0, FILL_RANDOM);
    drive_beat(1'b1, 1'b0, BEAT_BYTES, FILL_RANDOM);
    drive_beat(1'b0, 1'b0, BEAT_BYTES, FILL_RANDOM);
    pulse_reset(2);
    send_packet(2, 60, 0, FILL_RANDOM);
    drain();

    // Reset between the end beat and its result
    for (int unsigned delay = 0; delay <= CRC_LAT; delay++) begin
      send_packet($urandom_range(1, 3), random_last_bytes(), 0, FILL_RANDOM);
      drive_idle(delay);
      pulse_reset(1);
      send_packet(1, random_last_bytes(), 0, FILL_RANDOM);
      drain();
    end
    $display("tb_crc32: reset checks done, %0d packets checked, %0d cancelled by reset", checked,
             cancelled);

    // Random packets, gaps and resets
    for (int p = 0; p < RANDOM_PACKETS; p++) begin
      gap_percent = ($urandom_range(3) == 0) ? $urandom_range(60) : 0;
      if ($urandom_range(999) == 0) begin
        drive_beat(1'b1, 1'b0, BEAT_BYTES, FILL_RANDOM);
        pulse_reset($urandom_range(1, 3));
      end
      send_packet(random_beats(), random_last_bytes(), gap_percent, FILL_RANDOM);
      if ($urandom_range(1) == 0) begin
        drive_idle($urandom_range(1, 4));
      end
      if ((p + 1) % 1000 == 0) begin
        $display("tb_crc32: %0d random packets sent, %0d checked", p + 1, checked);
      end
    end
    packets_before = sent;
    drain();
    $display("tb_crc32: random phase done, %0d packets sent", packets_before);

    // Close out
    if (checked + cancelled != sent) begin
      errors++;
      $error("%0d packets sent, %0d checked, %0d cancelled by reset", sent, checked, cancelled);
    end
    if (!(&hit_single) || !(&hit_multi) || !(&hit_long)) begin
      errors++;
      $error("last-beat lengths not all checked: single %b multi %b long %b", hit_single,
             hit_multi, hit_long);
    end
    $display("tb_crc32: %0d packets checked, %0d cancelled by reset, %0d errors", checked,
             cancelled, errors);
    if (errors != 0) begin
      $fatal(1, "tb_crc32: %0d errors", errors);
    end
    $display("TEST crc32 PASSED");
    $finish;
  end

endmodule
