// Replay beat store with SECDED and prefetch
module iw_tx_replay_store
  import iw_pkg::*;
#(
    parameter int PREFETCH = 3
) (
    input logic i_clk,
    input logic [PORT_W-1:0] i_port,
    input logic i_clear,
    input logic i_rp_flush,

    // Beats of first transmissions
    input logic                            i_wr_valid,
    input logic [$clog2(REPLAY_BEATS)-1:0] i_wr_addr,
    input logic                            i_wr_start,
    input logic                            i_wr_last,
    input logic                            i_wr_stomp,
    input logic [             BYTES_W-1:0] i_wr_bytes,
    input logic [              BEAT_W-1:0] i_wr_data,

    // Replay reads, each answered in the next cycle
    input logic                            i_rd_go,
    input logic [$clog2(REPLAY_BEATS)-1:0] i_rd_addr,
    input logic                            i_rd_wait,

    // Prefetched beats for the sender
    input  logic                            i_pop,
    output logic                            o_empty,
    output logic [$clog2(PREFETCH + 1)-1:0] o_count,
    output logic                            o_head_fault,
    output logic                            o_head_start,
    output logic                            o_head_last,
    output logic                            o_head_stomp,
    output logic [             BYTES_W-1:0] o_head_bytes,
    output logic [              BEAT_W-1:0] o_head_data,

    // Events
    output logic o_ecc_single,
    output logic o_ecc_double,
    output logic o_fault
);

  localparam int NUM_WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam int DATA_CODE_W = NUM_WORDS * WORD_CODE_W;
  localparam int CODE_BYTES_W = 5;
  localparam int SIDE_W = 3 + CODE_BYTES_W;
  localparam int SIDE_CODE_W = SIDE_W + secded_par_w(SIDE_W);
  localparam int RAM_W = DATA_CODE_W + SIDE_CODE_W;

  // Beat stored in the replay buffer
  typedef struct packed {
    logic                    start;
    logic                    last;
    logic                    stomp;
    logic [CODE_BYTES_W-1:0] bytes_code;
  } side_t;

  // Replayed beat waiting for the sender
  typedef struct packed {
    logic               fault;
    logic               start;
    logic               last;
    logic               stomp;
    logic [BYTES_W-1:0] bytes;
    logic [BEAT_W-1:0]  data;
  } rp_t;

  // Check the code layout
  if (NUM_WORDS * ECC_WORD_W != BEAT_W) begin : g_code_check
    $error("iw_tx_replay_store: %0d words of %0d bits do not fill a beat", NUM_WORDS, ECC_WORD_W);
  end

  // Encode beats of first transmissions
  side_t             wr_side;
  logic  [RAM_W-1:0] wr_code;
  logic  [RAM_W-1:0] rd_code;

  always_comb begin
    wr_side.start      = i_wr_start;
    wr_side.last       = i_wr_last;
    wr_side.stomp      = i_wr_stomp;
    wr_side.bytes_code = CODE_BYTES_W'((i_wr_bytes >> 2) - BYTES_W'(1));
  end

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .i_data(i_wr_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(wr_code[w*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  iw_secded_enc #(
      .DATA_W(SIDE_W)
  ) u_side_enc (
      .i_data(wr_side),
      .o_code(wr_code[DATA_CODE_W+:SIDE_CODE_W])
  );

  // Hold the beats in a one-port RAM
  iw_ram_1rw #(
      .DEPTH(REPLAY_BEATS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_wr_valid || i_rd_go),
      .i_we   (i_wr_valid),
      .i_addr (i_wr_valid ? i_wr_addr : i_rd_addr),
      .i_wdata(wr_code),
      .o_rdata(rd_code)
  );

  // Correct the beat read
  // A double-bit error in the sideband or in the header word of a first beat
  // leaves the packet without framing, LSN or LEN, so the port restarts its
  // link. Any other double-bit error stomps the packet.
  logic  [NUM_WORDS-1:0] word_single;
  logic  [NUM_WORDS-1:0] word_double;
  logic  [   BEAT_W-1:0] rd_data;
  side_t                 rd_side;
  logic                  side_single;
  logic                  side_double;
  logic                  rd_fault;
  logic                  rd_bad;
  logic                  bad_acc_r;
  logic                  rd_push;
  rp_t                   rd_entry;
  rp_t                   head;

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_dec
    logic [ECC_PAR_W-1:0] unused_syndrome;

    iw_secded_dec #(
        .DATA_W(ECC_WORD_W)
    ) u_dec (
        .i_code    (rd_code[w*WORD_CODE_W+:WORD_CODE_W]),
        .o_data    (rd_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_single  (word_single[w]),
        .o_double  (word_double[w]),
        .o_syndrome(unused_syndrome)
    );
  end

  logic [SIDE_CODE_W-SIDE_W-1:0] unused_side_syndrome;

  iw_secded_dec #(
      .DATA_W(SIDE_W)
  ) u_side_dec (
      .i_code    (rd_code[DATA_CODE_W+:SIDE_CODE_W]),
      .o_data    (rd_side),
      .o_single  (side_single),
      .o_double  (side_double),
      .o_syndrome(unused_side_syndrome)
  );

  assign rd_push  = i_rd_wait && !i_rp_flush;
  assign rd_fault = side_double || (rd_side.start && word_double[0]);
  assign rd_bad   = word_double != '0;

  always_comb begin
    rd_entry       = '0;
    rd_entry.fault = rd_fault;
    rd_entry.start = rd_side.start;
    rd_entry.last  = rd_side.last;
    rd_entry.stomp = rd_side.stomp || rd_bad || (bad_acc_r && !rd_side.start);
    rd_entry.bytes = BYTES_W'({rd_side.bytes_code, 2'b00}) + BYTES_W'(4);
    rd_entry.data  = rd_data;
  end

  // Carry a double-bit error of an earlier beat to the packet's last beat
  always_ff @(posedge i_clk) begin
    if (i_clear || i_rp_flush) begin
      bad_acc_r <= 1'b0;
    end else if (rd_push) begin
      bad_acc_r <= rd_entry.stomp && !rd_side.last;
    end
  end

  // Queue prefetched beats for the sender
  logic fifo_rst_n;
  logic fifo_full;
  assign fifo_rst_n = !(i_clear || i_rp_flush);

  iw_fifo #(
      .DEPTH(PREFETCH),
      .WIDTH($bits(rp_t))
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_push (rd_push),
      .i_wdata(rd_entry),
      .i_pop  (i_pop),
      .o_rdata(head),
      .o_empty(o_empty),
      .o_full (fifo_full),
      .o_count(o_count)
  );

  assign o_head_fault = head.fault;
  assign o_head_start = head.start;
  assign o_head_last  = head.last;
  assign o_head_stomp = head.stomp;
  assign o_head_bytes = head.bytes;
  assign o_head_data  = head.data;

  // Report ECC events and faults
  logic ecc_single_r;
  logic ecc_double_r;
  logic fault_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      ecc_single_r <= 1'b0;
      ecc_double_r <= 1'b0;
      fault_r      <= 1'b0;
    end else begin
      ecc_single_r <= rd_push && ((word_single != '0) || side_single);
      ecc_double_r <= rd_push && (rd_bad || side_double);
      fault_r      <= rd_push && rd_fault;
    end
  end

  assign o_ecc_single = ecc_single_r;
  assign o_ecc_double = ecc_double_r;
  assign o_fault      = fault_r;

  logic unused_full;
  assign unused_full = fifo_full;

  // Assertions
`ifndef SYNTHESIS
  logic check_on;
  assign check_on = !i_clear;

  a_one_port :
  assert property (@(posedge i_clk) disable iff (!check_on) !(i_wr_valid && i_rd_go))
  else $error("port %0d: replay buffer written and read in one cycle", i_port);

  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!check_on) rd_push |-> !fifo_full || i_pop)
  else $error("port %0d: replay prefetch overflow", i_port);
`endif

endmodule
