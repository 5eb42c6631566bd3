// Receive link sequence testbench
module tb_rx_retry;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  localparam int GAP = 16;
  localparam int WATCHDOG_CYCLES = 200_000;

  // Wire beat
  typedef struct {
    bit          start;
    bit          last;
    int          bytes;
    bit [1023:0] data;
  } wbeat_t;

  // Counts at a checkpoint, from the specification's rules
  typedef struct {
    int e;
    int starts;
    int verdicts;
    int rx_pkt;
    int bad_hdr;
    int seq;
    int crc_err;
    int len_err;
    int runt;
    int giant;
    int framing;
    int stomp;
    int ctl_bad;
    int ctl_taken;
    int naks;
    bit [NUM_DATA_VLS-1:0][CREDIT_W-1:0] blocks;
  } counts_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_link_up = 1'b0;
  logic i_rx_valid = 1'b0;
  logic i_rx_start = 1'b0;
  logic i_rx_end = 1'b0;
  logic [BYTES_W-1:0] i_rx_bytes = '0;
  logic [BEAT_W-1:0] i_rx_data = '0;
  cfg_t i_cfg = '0;
  link_state_e i_link_state = LINK_ACTIVE;

  logic o_wr_valid;
  logic o_wr_start;
  logic o_wr_last;
  logic [BYTES_W-1:0] o_wr_bytes;
  logic [BEAT_W-1:0] o_wr_data;
  logic [LANE_W-1:0] o_wr_lane;
  logic [PKT_CREDITS_W-1:0] o_wr_credits;
  logic [RX_IDLE_W-1:0] o_wr_idle;
  logic o_hdr_valid;
  hdr_t o_hdr;
  logic o_vrd_valid;
  verdict_e o_vrd;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_blocks_rcvd;
  logic o_ctl_valid;
  ctl_t o_ctl;
  logic [LSN_W-1:0] o_ack_lsn;
  logic o_nak_req;
  logic [LSN_W-1:0] o_nak_lsn;
  rx_err_t o_rx_err;
  logic [NUM_DISC-1:0] o_disc_evt;
  logic o_rx_pkt;
  logic [LANE_W-1:0] o_rx_pkt_lane;

  iw_rx_link #(
      .RETRY_EN(1'b1)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (1'b0),
      .i_link_up        (i_link_up),
      .i_port           (PORT_W'(5)),
      .i_rx_valid       (i_rx_valid),
      .i_rx_start       (i_rx_start),
      .i_rx_end         (i_rx_end),
      .i_rx_bytes       (i_rx_bytes),
      .i_rx_data        (i_rx_data),
      .i_cfg            (i_cfg),
      .i_link_state     (i_link_state),
      .i_link_confirm   (1'b0),
      .i_link_active_nxt(i_link_state == LINK_ACTIVE),
      .i_link_restart   (1'b0),
      .o_wr_valid       (o_wr_valid),
      .o_wr_start       (o_wr_start),
      .o_wr_last        (o_wr_last),
      .o_wr_bytes       (o_wr_bytes),
      .o_wr_data        (o_wr_data),
      .o_wr_lane        (o_wr_lane),
      .o_wr_credits     (o_wr_credits),
      .o_wr_idle        (o_wr_idle),
      .i_wr_refused     (1'b0),
      .o_hdr_valid      (o_hdr_valid),
      .o_hdr            (o_hdr),
      .o_vrd_valid      (o_vrd_valid),
      .o_vrd            (o_vrd),
      .o_blocks_rcvd    (o_blocks_rcvd),
      .o_ctl_valid      (o_ctl_valid),
      .o_ctl            (o_ctl),
      .o_ack_lsn        (o_ack_lsn),
      .o_nak_req        (o_nak_req),
      .o_nak_lsn        (o_nak_lsn),
      .o_rx_err         (o_rx_err),
      .o_disc_evt       (o_disc_evt),
      .o_rx_pkt         (o_rx_pkt),
      .o_rx_pkt_lane    (o_rx_pkt_lane)
  );

  always #5 i_clk = !i_clk;

  int      cycle = 0;
  int      errors = 0;
  int      checks = 0;
  counts_t seen;
  counts_t want;
  int      nak_lsns   [$];

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic bit [63:0] make_hdr(bit kind, int vl, int len, int lsn);
    bit [63:0] h;
    h        = '0;
    h[0]     = kind;
    h[4:1]   = 4'(vl);
    h[19:9]  = 11'(len);
    h[31:20] = 12'(lsn);
    h[47:32] = 16'($urandom_range(1, 999));
    h[63:48] = 16'($urandom_range(1, 999));
    return h;
  endfunction

  // Beats of a packet of wire_bytes with a header and a good, bad or stomped CRC
  function automatic void build(ref wbeat_t pkt[$], input int wire_bytes, input bit [63:0] hdr,
                                input int crc_kind = 0);
    int n = (wire_bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    int unsigned crc = 0;
    pkt.delete();
    for (int i = 0; i < n; i++) begin
      wbeat_t b;
      b.start = (i == 0);
      b.last  = (i == n - 1);
      b.bytes = (i == n - 1) ? wire_bytes - BEAT_BYTES * (n - 1) : BEAT_BYTES;
      for (int w = 0; w < 32; w++) b.data[w*32+:32] = $urandom();
      pkt.push_back(b);
    end
    pkt[0].data[63:0] = hdr;
    for (int i = 0; i < n; i++) begin
      crc = iw_dpi_crc32(crc, pkt[i].data, (i < n - 1) ? BEAT_BYTES : pkt[i].bytes - 4);
    end
    if (crc_kind == 1) crc = crc ^ 32'h0000_0100;
    if (crc_kind == 2) crc = crc ^ CRC_STOMP;
    for (int k = 0; k < 4; k++) pkt[n-1].data[8*(pkt[n-1].bytes-4+k)+:8] = crc[8*k+:8];
  endfunction

  task automatic idle(int n);
    repeat (n) begin
      @(negedge i_clk);
      i_rx_valid = 1'b0;
    end
  endtask

  task automatic send(wbeat_t pkt[$]);
    foreach (pkt[i]) begin
      @(negedge i_clk);
      i_rx_valid = 1'b1;
      i_rx_start = pkt[i].start;
      i_rx_end   = pkt[i].last;
      i_rx_bytes = BYTES_W'(pkt[i].bytes);
      i_rx_data  = pkt[i].data;
    end
    idle(GAP);
  endtask

  // A data packet, and what the specification makes of it
  task automatic data(int vl, int len_words, int wire_bytes, int lsn, int crc_kind = 0);
    wbeat_t pkt[$];
    build(pkt, wire_bytes, make_hdr(1'b0, vl, len_words, lsn), crc_kind);
    send(pkt);
  endtask

  // A good one that passes the header checks, in sequence, and its credit
  task automatic good(int vl, int bytes);
    data(vl, bytes / 4, bytes, want.e);
    want.e++;
    want.starts++;
    want.verdicts++;
    want.rx_pkt++;
    if (vl < NUM_DATA_VLS) want.blocks[vl] += CREDIT_W'((bytes + BLOCK_BYTES - 1) / BLOCK_BYTES);
  endtask

  task automatic control(bit init, bit init_ack, int tag, int sent_base);
    wbeat_t pkt[$];
    wbeat_t b;
    ctl_t body;
    int unsigned crc;
    body = '0;
    body.flags.init = init;
    body.flags.init_ack = init_ack;
    body.flags.limit_vld = 1'b1;
    body.flags.resync_vld = 1'b1;
    body.resync_tag = LSN_W'(tag);
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      body.sent[v]  = CREDIT_W'(sent_base + v);
      body.limit[v] = CREDIT_W'(sent_base + 500);
    end
    b.start = 1'b1;
    b.last = 1'b1;
    b.bytes = CTL_BYTES;
    b.data = '0;
    b.data[0] = 1'b1;
    b.data[19:9] = 11'(CTL_BYTES / 4);
    b.data[307:64] = body;
    crc = iw_dpi_crc32(0, b.data, CTL_BYTES - 4);
    for (int k = 0; k < 4; k++) b.data[8*(CTL_BYTES-4+k)+:8] = crc[8*k+:8];
    pkt.push_back(b);
    send(pkt);
  endtask

  // Monitor
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n) begin
      if (o_wr_valid && o_wr_start) begin
        seen.starts++;
        if (!((o_hdr.vl < NUM_DATA_VLS) || (o_hdr.vl == MGMT_VL)) || (o_hdr.len < 16)
            || (o_hdr.len > 1040) || ((o_hdr.vl == MGMT_VL) && (o_hdr.len > 64)))
          fail($sformatf("packet LSN %0d with a bad header written", o_hdr.lsn));
      end
      if (o_vrd_valid) seen.verdicts++;
      if (o_rx_pkt) seen.rx_pkt++;
      if (o_ctl_valid) begin
        seen.ctl_taken++;
        if (!o_ctl.flags.init && !o_ctl.flags.init_ack)
          fail("control beat with neither INIT nor INIT_ACK passed on");
      end
      if (o_nak_req) begin
        seen.naks++;
        nak_lsns.push_back(int'(o_nak_lsn));
      end
      seen.bad_hdr += int'(o_disc_evt[DISC_BAD_HDR]);
      seen.seq += int'(o_disc_evt[DISC_SEQ]);
      seen.crc_err += int'(o_rx_err.crc_err);
      seen.len_err += int'(o_rx_err.len_err);
      seen.runt += int'(o_rx_err.runt);
      seen.giant += int'(o_rx_err.giant);
      seen.framing += int'(o_rx_err.framing);
      seen.ctl_bad += int'(o_rx_err.ctl_bad);
      seen.stomp += int'(o_rx_err.stomp_rcvd);
    end
  end

  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Compare every count with the expected one
  task automatic check(string label);
    string diff = "";
    idle(GAP);
    seen.e = int'(o_ack_lsn);
    seen.blocks = o_blocks_rcvd;
    if (seen.e != want.e) diff = {diff, $sformatf(" E %0d/%0d", seen.e, want.e)};
    if (seen.starts != want.starts)
      diff = {diff, $sformatf(" written %0d/%0d", seen.starts, want.starts)};
    if (seen.verdicts != want.verdicts)
      diff = {diff, $sformatf(" verdicts %0d/%0d", seen.verdicts, want.verdicts)};
    if (seen.rx_pkt != want.rx_pkt)
      diff = {diff, $sformatf(" rx_pkt %0d/%0d", seen.rx_pkt, want.rx_pkt)};
    if (seen.bad_hdr != want.bad_hdr)
      diff = {diff, $sformatf(" DISC_BAD_HDR %0d/%0d", seen.bad_hdr, want.bad_hdr)};
    if (seen.seq != want.seq) diff = {diff, $sformatf(" DISC_SEQ %0d/%0d", seen.seq, want.seq)};
    if (seen.crc_err != want.crc_err)
      diff = {diff, $sformatf(" CRC %0d/%0d", seen.crc_err, want.crc_err)};
    if (seen.len_err != want.len_err)
      diff = {diff, $sformatf(" LEN %0d/%0d", seen.len_err, want.len_err)};
    if (seen.runt != want.runt) diff = {diff, $sformatf(" RUNT %0d/%0d", seen.runt, want.runt)};
    if (seen.giant != want.giant)
      diff = {diff, $sformatf(" GIANT %0d/%0d", seen.giant, want.giant)};
    if (seen.framing != want.framing)
      diff = {diff, $sformatf(" FRAMING %0d/%0d", seen.framing, want.framing)};
    if (seen.stomp != want.stomp)
      diff = {diff, $sformatf(" STOMP_RCVD %0d/%0d", seen.stomp, want.stomp)};
    if (seen.ctl_bad != want.ctl_bad)
      diff = {diff, $sformatf(" CTL_BAD %0d/%0d", seen.ctl_bad, want.ctl_bad)};
    if (seen.ctl_taken != want.ctl_taken)
      diff = {diff, $sformatf(" control beats %0d/%0d", seen.ctl_taken, want.ctl_taken)};
    if (seen.naks != want.naks) diff = {diff, $sformatf(" NAKs %0d/%0d", seen.naks, want.naks)};
    if (seen.blocks != want.blocks) diff = {diff, " blocks received"};
    checks++;
    if (diff != "") fail($sformatf("%s: seen/expected%s", label, diff));
    else $display("[%0d] %s: E %0d, as expected", cycle, label, seen.e);
  endtask

  // A NAK was sent for this LSN since the last look
  task automatic expect_nak(int lsn);
    want.naks++;
    if (nak_lsns.size() == 0) return;
    if (nak_lsns[$] != lsn) fail($sformatf("NAK for LSN %0d, expected %0d", nak_lsns[$], lsn));
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_rx_retry: seed %0d", seed);
    want = '{default: '0};
    seen = '{default: '0};
    i_cfg.ctl_interval = 16'd64;

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);
    i_link_up = 1'b1;
    idle(4);

    // Packets that fail the header checks with a good CRC, each accepted in sequence
    good(1, 384);
    data(9, 16, 64, want.e);
    want.e++;
    want.bad_hdr++;
    good(0, 128);
    data(15, 100, 400, want.e);
    want.e++;
    want.bad_hdr++;
    data(2, 0, 128, want.e);
    want.e++;
    want.bad_hdr++;
    data(3, 2000, 256, want.e);
    want.e++;
    want.bad_hdr++;
    good(2, 4160);
    good(15, 256);
    check("bad headers with good CRCs");

    // A bad CRC is NAKed, and the replayed copy is accepted
    data(9, 16, 64, want.e, 1);
    want.bad_hdr++;
    want.crc_err++;
    expect_nak(want.e);
    data(9, 16, 64, want.e);
    want.e++;
    want.bad_hdr++;
    good(4, 192);
    check("bad header and bad CRC, then its replay");

    // Ahead of E: dropped, NAKed, and counted once as a bad header
    data(9, 32, 128, want.e + 3);
    want.bad_hdr++;
    expect_nak(want.e);
    good(5, 64);
    check("bad header ahead of E");

    // Runt, giant and stomped copies of a packet with a bad header
    data(10, 16, 32, want.e);
    want.bad_hdr++;
    want.runt++;
    expect_nak(want.e);
    data(10, 16, 40 * BEAT_BYTES, want.e);
    want.bad_hdr++;
    want.giant++;
    expect_nak(want.e);
    data(10, 16, 64, want.e, 2);
    want.e++;
    want.bad_hdr++;
    want.stomp++;
    check("runt, giant and stomped copies with a bad header");

    // A LEN a whole beat short is a length error within 4,160 bytes and a giant past them
    data(0, (400 - BEAT_BYTES) / 4, 400, want.e);
    want.starts++;
    want.verdicts++;
    want.len_err++;
    expect_nak(want.e);
    data(0, (MAX_PKT_BYTES - BEAT_BYTES) / 4, MAX_PKT_BYTES, want.e);
    want.starts++;
    want.verdicts++;
    want.len_err++;
    expect_nak(want.e);
    data(0, MAX_PKT_BYTES / 4, MAX_PKT_BYTES + BEAT_BYTES, want.e);
    want.starts++;
    want.verdicts++;
    want.giant++;
    expect_nak(want.e);
    good(0, 400);
    check("LEN a whole beat short");

    // A control beat with neither flag is ignored, its RESYNC included
    control(1'b0, 1'b0, want.e, 100);
    want.ctl_bad++;
    check("control beat with neither flag");
    control(1'b0, 1'b1, want.e, 100);
    want.ctl_taken++;
    for (int v = 0; v < NUM_DATA_VLS; v++) want.blocks[v] = CREDIT_W'(100 + v);
    good(3, 256);
    check("control beat with INIT_ACK");

    // Outside ACTIVE a packet with a bad header stays out of the sequence
    @(negedge i_clk);
    i_link_state = LINK_INIT;
    idle(GAP);
    data(9, 16, 64, want.e);
    want.bad_hdr++;
    @(negedge i_clk);
    i_link_state = LINK_ACTIVE;
    idle(GAP);
    good(6, 64);
    check("bad header outside ACTIVE");

    if (nak_lsns.size() != want.naks)
      fail($sformatf("%0d NAKs, expected %0d", nak_lsns.size(), want.naks));
    $display("%0d cycles, %0d checks, %0d NAKs", cycle, checks, nak_lsns.size());
    if (errors == 0) begin
      $display("TEST rx_retry PASSED");
    end else begin
      $display("TEST rx_retry FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
