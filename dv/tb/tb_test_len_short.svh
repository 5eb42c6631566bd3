// Packets of at most 4,160 bytes one beat longer than their LEN
class tb_test_len_short extends tb_failure_test;
  localparam int INPUT = 0;
  localparam int OUT = 2;
  localparam int DELIVER_LIMIT = 4000;
  localparam int SETTLE = 200;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task read_errors(int p, output int counts[NUM_RX_ERR]);
    bit [31:0] data;
    for (int c = 0; c < NUM_RX_ERR; c++) begin
      env.apb.read(port_reg(p, PREG_ERR_COUNT + 20'(4 * c)), data);
      counts[c] = int'(data);
    end
  endtask

  // Send one packet whose bytes exceed its LEN by a beat, alone, with a good packet behind it
  task one_packet(int sent_bytes);
    int counts_before[NUM_RX_ERR];
    int counts_after[NUM_RX_ERR];
    tb_packet bad = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), 1, 1, sent_bytes - BEAT_BYTES);
    tb_packet next = tb_traffic::make(INPUT, lid_of(INPUT), lid_of(OUT), 1, 1, MIN_PKT_BYTES);
    read_errors(INPUT, counts_before);
    bad.fault = FAULT_LEN_BEAT;
    env.host[INPUT].enqueue(bad);
    env.host[INPUT].enqueue(next);
    for (int waited = 0; waited < DELIVER_LIMIT && next.rx_cycle < 0; waited += 10) env.wait_cycles(10);
    env.wait_cycles(SETTLE);
    read_errors(INPUT, counts_after);
    tb_report::note($sformatf("%s: %0d bytes with LEN %0d words: LEN +%0d, GIANT +%0d, CRC +%0d, RUNT +%0d, FRAMING +%0d%s",
                              name, sent_bytes, bad.hdr.len, counts_after[ERR_LEN] - counts_before[ERR_LEN],
                              counts_after[ERR_GIANT] - counts_before[ERR_GIANT], counts_after[ERR_CRC] - counts_before[ERR_CRC],
                              counts_after[ERR_RUNT] - counts_before[ERR_RUNT], counts_after[ERR_FRAMING] - counts_before[ERR_FRAMING],
                              bad.stomped ? ", forwarded stomped" : ""));
    if (next.rx_cycle < 0) tb_report::fail($sformatf("%s behind it never left", next.describe()));
    for (int c = 0; c < NUM_RX_ERR; c++) begin
      int want = (c == ERR_LEN) ? 1 : 0;
      err_index_e index = err_index_e'(c);
      if (counts_after[c] - counts_before[c] != want)
        tb_report::fail($sformatf("a %0d-byte packet with LEN %0d words moved ERR_COUNT[%s] of port %0d by %0d, expected %0d",
                                  sent_bytes, bad.hdr.len, index.name(), INPUT, counts_after[c] - counts_before[c], want));
    end
  endtask

  virtual task run();
    int sizes[] = '{400, MAX_PKT_BYTES, 256};
    tb_report::cycle_limit = 100000;
    start(0);
    foreach (sizes[i]) one_packet(sizes[i]);
    finish();
  endtask
endclass
