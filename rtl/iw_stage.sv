// Output staging FIFO
module iw_stage
  import iw_pkg::*;
#(
    parameter int DEPTH = STAGE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beat from the crossbar, written in the next cycle
    input logic                  i_valid,
    input logic     [BEAT_W-1:0] i_data,
    input beat_sb_t              i_sb,

    // Head beat and its pop
    output logic                  o_valid,
    output logic     [BEAT_W-1:0] o_data,
    output beat_sb_t              o_sb,
    input  logic                  i_pop,

    output logic [STAGE_W-1:0] o_occ,
    output logic               o_ecc_single,
    output logic               o_ecc_double
);

  localparam int SB_W = $bits(beat_sb_t);
  localparam int LANE_BITS = BEAT_W + SB_W;
  localparam int WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam int DATA_CODE_W = WORDS * WORD_CODE_W;
  localparam int SB_CODE_W = SB_W + secded_par_w(SB_W);
  localparam int CODE_W = DATA_CODE_W + SB_CODE_W;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int HEAD_DEPTH = 3;
  localparam int HEAD_W = $clog2(HEAD_DEPTH + 1);

  typedef logic [LANE_BITS-1:0] lane_t;

  // Check the sizes
  if (DEPTH < 2 || DEPTH != 2 ** ADDR_W) begin : g_depth_check
    $error("iw_stage needs a DEPTH that is a power of two, not %0d", DEPTH);
  end
  if (DEPTH + HEAD_DEPTH >= 2 ** STAGE_W) begin : g_occ_check
    $error("iw_stage DEPTH %0d does not fit STAGE_W", DEPTH);
  end

  // Encode the beat
  logic [CODE_W-1:0] code;

  for (genvar w = 0; w < WORDS; w++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .i_data(i_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_code(code[w*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  iw_secded_enc #(
      .DATA_W(SB_W)
  ) u_sb_enc (
      .i_data(i_sb),
      .o_code(code[DATA_CODE_W+:SB_CODE_W])
  );

  // Write stage
  logic               wr_valid_r;
  logic  [CODE_W-1:0] wr_code_r;
  lane_t              wr_lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      wr_code_r <= code;
    end
  end

  always_comb begin
    wr_lane[LANE_BITS-1:BEAT_W] = wr_code_r[DATA_CODE_W+:SB_W];
    for (int w = 0; w < WORDS; w++) begin
      wr_lane[w*ECC_WORD_W+:ECC_WORD_W] = wr_code_r[w*WORD_CODE_W+:ECC_WORD_W];
    end
  end

  // Steer the beat past the RAM or into it, and refill the head
  // The head takes a beat past the RAM only when the RAM and its read are
  // empty, which keeps the order. The refill does not look at the pop, so the
  // pop reaches no RAM pin in its own cycle.
  logic [COUNT_W-1:0] ram_count_r;
  logic [ ADDR_W-1:0] wr_addr_r;
  logic [ ADDR_W-1:0] rd_addr_r;
  logic               rd_pending_r;
  logic [ HEAD_W-1:0] head_count;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;

  assign bypass = wr_valid_r && (ram_count_r == '0) && !rd_pending_r
      && (head_count < HEAD_W'(HEAD_DEPTH));
  assign ram_write = wr_valid_r && !bypass;
  assign ram_read = (ram_count_r != '0)
      && ((HEAD_W + 1)'(head_count) + (HEAD_W + 1)'(rd_pending_r) < (HEAD_W + 1)'(HEAD_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_count_r  <= '0;
      wr_addr_r    <= '0;
      rd_addr_r    <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      ram_count_r  <= ram_count_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      wr_addr_r    <= wr_addr_r + ADDR_W'(ram_write);
      rd_addr_r    <= rd_addr_r + ADDR_W'(ram_read);
      rd_pending_r <= ram_read;
    end
  end

  // Store
  logic [CODE_W-1:0] rd_code;

  iw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_code_r),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_code)
  );

  // Check and correct the read beat
  lane_t           rd_lane;
  logic  [WORDS:0] word_single;
  logic  [WORDS:0] word_double;
  logic            rd_single;
  logic            rd_double;

  for (genvar w = 0; w < WORDS; w++) begin : g_dec
    // The syndrome is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ECC_PAR_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    iw_secded_dec #(
        .DATA_W(ECC_WORD_W)
    ) u_dec (
        .i_code    (rd_code[w*WORD_CODE_W+:WORD_CODE_W]),
        .o_data    (rd_lane[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_single  (word_single[w]),
        .o_double  (word_double[w]),
        .o_syndrome(syndrome)
    );
  end

  // The syndrome is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SB_CODE_W-SB_W-1:0] sb_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  iw_secded_dec #(
      .DATA_W(SB_W)
  ) u_sb_dec (
      .i_code    (rd_code[DATA_CODE_W+:SB_CODE_W]),
      .o_data    (rd_lane[LANE_BITS-1:BEAT_W]),
      .o_single  (word_single[WORDS]),
      .o_double  (word_double[WORDS]),
      .o_syndrome(sb_syndrome)
  );

  assign rd_double = rd_pending_r && (|word_double);
  assign rd_single = rd_pending_r && (|word_single) && !(|word_double);

  // Close the packet at an uncorrectable error
  // A bad data word stomps the packet's last beat. A bad sideband word leaves
  // the framing unknown, so that beat ends the open packet, stomped, with the
  // packet's own VL and source, and the beats up to the next start are dropped.
  logic                  bad_r;
  logic                  in_packet_r;
  logic                  dropping_r;
  logic     [  VL_W-1:0] packet_vl_r;
  logic     [PORT_W-1:0] packet_src_r;
  logic                  arrive;
  logic                  sb_double;
  logic                  drop;
  logic                  head_push;
  lane_t                 arrive_lane;
  beat_sb_t              arrive_sb;
  beat_sb_t              push_sb;
  lane_t                 push_lane;

  assign arrive = bypass || rd_pending_r;
  assign sb_double = rd_pending_r && word_double[WORDS];
  assign arrive_lane = bypass ? wr_lane : rd_lane;
  assign arrive_sb = beat_sb_t'(arrive_lane[LANE_BITS-1:BEAT_W]);
  assign drop = arrive && dropping_r && (sb_double || !arrive_sb.start);
  assign head_push = arrive && !drop;

  always_comb begin
    push_sb = arrive_sb;
    if (sb_double) begin
      push_sb.start = !in_packet_r;
      push_sb.last  = 1'b1;
      push_sb.bytes = BYTES_W'(BEAT_BYTES);
      push_sb.stomp = 1'b1;
      if (in_packet_r) begin
        push_sb.vl  = packet_vl_r;
        push_sb.src = packet_src_r;
      end
    end else if (push_sb.last && (bad_r || rd_double)) begin
      push_sb.stomp = 1'b1;
    end
    push_lane = {push_sb, arrive_lane[BEAT_W-1:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r       <= 1'b0;
      in_packet_r <= 1'b0;
      dropping_r  <= 1'b0;
    end else begin
      if (head_push) begin
        bad_r       <= !push_sb.last && (bad_r || rd_double);
        in_packet_r <= !push_sb.last;
      end
      if (arrive) begin
        dropping_r <= sb_double || (dropping_r && !arrive_sb.start);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_push && push_sb.start) begin
      packet_vl_r  <= push_sb.vl;
      packet_src_r <= push_sb.src;
    end
  end

  // Report ECC events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_single <= 1'b0;
      o_ecc_double <= 1'b0;
    end else begin
      o_ecc_single <= rd_single;
      o_ecc_double <= rd_double;
    end
  end

  // Head beats in flops
  // The entries are written without regard to the pop, which comes late in
  // the cycle, because the refill never pushes into a full queue.
  localparam int HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam logic [HEAD_PTR_W-1:0] HEAD_LAST = HEAD_PTR_W'(HEAD_DEPTH - 1);

  lane_t                  head_r       [HEAD_DEPTH];
  logic  [HEAD_PTR_W-1:0] head_wr_r;
  logic  [HEAD_PTR_W-1:0] head_rd_r;
  logic  [    HEAD_W-1:0] head_count_r;
  lane_t                  head_lane;
  logic                   head_empty;
  logic                   head_full;
  logic                   pop;

  assign head_count = head_count_r;
  assign head_empty = (head_count_r == '0);
  assign head_full  = (head_count_r == HEAD_W'(HEAD_DEPTH));
  assign pop        = i_pop && !head_empty;

  always_ff @(posedge i_clk) begin
    if (head_push) begin
      head_r[head_wr_r] <= push_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wr_r    <= '0;
      head_rd_r    <= '0;
      head_count_r <= '0;
    end else begin
      if (head_push) begin
        head_wr_r <= (head_wr_r == HEAD_LAST) ? '0 : head_wr_r + HEAD_PTR_W'(1);
      end
      if (pop) begin
        head_rd_r <= (head_rd_r == HEAD_LAST) ? '0 : head_rd_r + HEAD_PTR_W'(1);
      end
      head_count_r <= head_count_r + HEAD_W'(head_push) - HEAD_W'(pop);
    end
  end

  // Pick the oldest entry by compare, because the depth is not a power of two
  always_comb begin
    head_lane = head_r[0];
    for (int e = 1; e < HEAD_DEPTH; e++) begin
      if (head_rd_r == HEAD_PTR_W'(e)) begin
        head_lane = head_r[e];
      end
    end
  end

  assign o_valid = !head_empty;
  assign o_data  = head_lane[BEAT_W-1:0];
  assign o_sb    = beat_sb_t'(head_lane[LANE_BITS-1:BEAT_W]);

  // Count a beat from its write cycle until the end of its pop or drop cycle
  logic [STAGE_W-1:0] occ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + STAGE_W'(i_valid) - STAGE_W'(pop) - STAGE_W'(drop);
    end
  end

  assign o_occ = occ_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= STAGE_W'(DEPTH))
  else $error("staging FIFO holds %0d beats, more than %0d", occ_r, DEPTH);

  a_occ_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(occ_r) == 32'(wr_valid_r) + 32'(ram_count_r) + 32'(rd_pending_r) + 32'(head_count))
  else $error("staging occupancy %0d does not match the beats held", occ_r);

  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> !head_full)
  else $error("staging head full at a push");

  a_head_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(head_count) + 32'(rd_pending_r) <= HEAD_DEPTH)
  else $error("staging head and read past %0d beats", HEAD_DEPTH);

  a_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= COUNT_W'(DEPTH))
  else $error("staging RAM past its depth");

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_pop))
  else $error("staging pop unknown");
`endif

endmodule
