// Input buffer data read and crossbar row
module iw_ibuf_rd
  import iw_pkg::*;
#(
    parameter  int PORT      = 0,
    parameter  int NUM_PORTS = 32,
    parameter  int OUT_DEPTH = 4,
    localparam int NUM_BANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Cells to read, in order
    input  logic               i_item_valid,
    input  logic [ CELL_W-1:0] i_item_cell,
    input  logic               i_item_first,
    input  logic               i_item_last,
    input  logic [BYTES_W-1:0] i_item_bytes,
    input  logic [ LANE_W-1:0] i_item_lane,
    input  logic [ CELL_W-1:0] i_item_head,
    input  logic [   VL_W-1:0] i_item_vl,
    input  logic [ PORT_W-1:0] i_item_dest,
    output logic               o_item_pop,

    // Verdict of the item's packet: still to come, or known bad
    input logic i_pend,
    input logic i_head_bad,

    // Data read, refused in a cycle the write needs the bank
    output logic                                  o_rd_req,
    output logic [   CELL_W-1:0]                  o_rd_cell,
    input  logic                                  i_rd_go,
    input  logic [NUM_BANKS-1:0][CELL_CODE_W-1:0] i_rdata,

    // Cells returned: the cell read and, with the last, the head
    output logic [1:0]             o_free,
    output logic [1:0][CELL_W-1:0] o_free_cell,
    output logic [1:0][LANE_W-1:0] o_free_lane,

    // Packet started
    input logic i_start_valid,

    // Crossbar row
    output logic                   o_xb_valid,
    output logic     [ BEAT_W-1:0] o_xb_data,
    output beat_sb_t               o_xb_sb,
    output logic     [ PORT_W-1:0] o_xb_dest,
    input  logic     [NUM_PORTS:0] i_xb_ready,

    // Status and events
    output logic o_rd_done,
    output logic o_rd_quiet,
    output logic o_busy,
    output logic o_ecc_single,
    output logic o_ecc_double
);

  localparam int NUM_WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [BYTES_W-1:0] CLOSE_BYTES = BYTES_W'(4);
  localparam int MAX_STARTED = RD_STARTS;
  localparam int PEND_W = $clog2(MAX_STARTED + 1);

  typedef struct packed {
    logic [PORT_W-1:0] dest;
    beat_sb_t          sb;
    logic [BEAT_W-1:0] data;
  } out_t;

  localparam int OUT_W = $bits(out_t);

  // Check the code layout
  if (NUM_WORDS * WORD_CODE_W != CELL_CODE_W) begin : g_code_check
    $error(
        "iw_ibuf_rd: %0d words of %0d bits do not fill a %0d-bit cell",
        NUM_WORDS,
        WORD_CODE_W,
        CELL_CODE_W
    );
  end

  logic                   run_rst_n;
  logic                   out_empty;
  logic                   out_full;
  logic [OUT_COUNT_W-1:0] out_count;
  out_t                   out_head;
  out_t                   out_in;
  logic                   issue;
  logic                   beat_out;

  assign run_rst_n = i_rst_n && !i_flush;

  // Read a cell when its beat has room; the last waits for the verdict
  logic out_room;
  logic want;

  logic land_valid_r;
  logic land_first_r;
  logic land_last_r;
  logic land_bank_r;
  logic land_bad_r;
  logic [BYTES_W-1:0] land_bytes_r;
  logic [VL_W-1:0] land_vl_r;
  logic [PORT_W-1:0] land_dest_r;

  assign out_room = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(land_valid_r)
      < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign want = i_item_valid && out_room && (!i_item_last || !i_pend) && !i_flush;
  assign issue = want && i_rd_go;

  assign o_rd_req = want;
  assign o_rd_cell = i_item_cell;
  assign o_item_pop = issue;

  always_comb begin
    o_free         = '0;
    o_free_cell[0] = i_item_cell;
    o_free_lane[0] = i_item_lane;
    o_free_cell[1] = i_item_head;
    o_free_lane[1] = i_item_lane;
    o_free[0]      = issue && !i_item_first;
    o_free[1]      = issue && i_item_last;
  end

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      land_valid_r <= 1'b0;
    end else begin
      land_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      land_first_r <= i_item_first;
      land_last_r  <= i_item_last;
      land_bank_r  <= i_item_cell[CELL_W-1];
      land_bad_r   <= i_head_bad;
      land_bytes_r <= i_item_bytes;
      land_vl_r    <= i_item_vl;
      land_dest_r  <= i_item_dest;
    end
  end

  // Correct the beat
  logic [CELL_CODE_W-1:0]                land_code;
  logic [  NUM_WORDS-1:0]                word_single;
  logic [  NUM_WORDS-1:0]                word_double;
  logic [  NUM_WORDS-1:0][ECC_PAR_W-1:0] word_syndrome;
  logic                                  unused_syndromes;

  // Syndromes are not logged here
  assign unused_syndromes = ^word_syndrome;
  logic [BEAT_W-1:0] land_data;
  logic              beat_double;
  logic              packet_double_r;
  logic              stomp;

  assign land_code = i_rdata[land_bank_r];

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_dec
    iw_secded_dec #(
        .DATA_W(ECC_WORD_W)
    ) u_dec (
        .i_code    (land_code[w*WORD_CODE_W+:WORD_CODE_W]),
        .o_data    (land_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_single  (word_single[w]),
        .o_double  (word_double[w]),
        .o_syndrome(word_syndrome[w])
    );
  end

  assign beat_double = |word_double;
  assign o_ecc_single = land_valid_r && (|word_single);
  assign o_ecc_double = land_valid_r && beat_double;

  // Stomp the last beat of a bad packet or of one with an uncorrectable beat
  assign stomp = land_last_r && (land_bad_r || beat_double || (!land_first_r && packet_double_r));

  always_ff @(posedge i_clk) begin
    if (!run_rst_n) begin
      packet_double_r <= 1'b0;
    end else if (land_valid_r) begin
      packet_double_r <= beat_double || (!land_first_r && packet_double_r);
    end
  end

  always_comb begin
    out_in.dest     = land_dest_r;
    out_in.sb.start = land_first_r;
    out_in.sb.last  = land_last_r;
    out_in.sb.bytes = land_bytes_r;
    out_in.sb.vl    = land_vl_r;
    out_in.sb.stomp = stomp;
    out_in.sb.src   = PORT_W'(PORT);
    out_in.data     = land_data;
  end

  iw_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(run_rst_n),
      .i_push (land_valid_r),
      .i_wdata(out_in),
      .i_pop  (beat_out),
      .o_rdata(out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  // Issue a beat when its column has room
  // Columns are picked by comparison, so a destination past the last column reads no room.
  logic              dest_ready;
  logic              cur_ready;
  logic [PORT_W-1:0] cur_dest_r;

  always_comb begin
    dest_ready = 1'b0;
    cur_ready  = 1'b0;
    for (int c = 0; c <= NUM_PORTS; c++) begin
      if (out_head.dest == PORT_W'(c)) begin
        dest_ready = i_xb_ready[c];
      end
      if (cur_dest_r == PORT_W'(c)) begin
        cur_ready = i_xb_ready[c];
      end
    end
  end

  assign beat_out = !out_empty && dest_ready && !i_flush;

  // Close the packets cut by a port reset
  // The packet whose first beat went out ends with a short stomped beat, so its
  // column is released. Each started packet that sent nothing just reports done,
  // one a cycle and in start order, so the allocator's count stays exact.
  logic [PEND_W-1:0] pend_r;
  logic              in_packet_r;
  logic [  VL_W-1:0] cur_vl_r;
  logic              close_out;
  logic              close_quiet;

  assign close_out   = i_flush && in_packet_r && cur_ready;
  assign close_quiet = i_flush && (pend_r != '0) && !in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= '0;
      in_packet_r <= 1'b0;
    end else begin
      pend_r <= pend_r + PEND_W'(i_start_valid && !i_flush) - PEND_W'(o_rd_done);
      if (beat_out) begin
        in_packet_r <= !out_head.sb.last;
      end else if (close_out) begin
        in_packet_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_out) begin
      cur_dest_r <= out_head.dest;
      cur_vl_r   <= out_head.sb.vl;
    end
  end

  always_comb begin
    o_xb_valid = beat_out || close_out;
    o_xb_data  = out_head.data;
    o_xb_sb    = out_head.sb;
    o_xb_dest  = out_head.dest;
    if (i_flush) begin
      o_xb_data     = '0;
      o_xb_sb       = '0;
      o_xb_sb.last  = 1'b1;
      o_xb_sb.bytes = CLOSE_BYTES;
      o_xb_sb.vl    = cur_vl_r;
      o_xb_sb.stomp = 1'b1;
      o_xb_sb.src   = PORT_W'(PORT);
      o_xb_dest     = cur_dest_r;
    end
  end

  assign o_rd_done = (beat_out && out_head.sb.last) || close_out || close_quiet;
  assign o_rd_quiet = close_quiet;
  assign o_busy    = pend_r != '0;

  // Assertions
`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!run_rst_n) land_valid_r |-> !out_full || beat_out)
  else $error("port %0d: beat finds the output FIFO full", PORT);

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xb_valid |-> (i_flush ? cur_ready : dest_ready))
  else $error("port %0d: beat issued to column %0d without room", PORT, o_xb_dest);

  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!run_rst_n)
    !out_empty |-> out_head.dest <= PORT_W'(NUM_PORTS))
  else $error("port %0d: beat for column %0d", PORT, out_head.dest);

  a_start_then_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_out |-> (out_head.sb.start != in_packet_r))
  else $error("port %0d: start flag %0b inside packet %0b", PORT, out_head.sb.start, in_packet_r);

  a_start_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid && !i_flush |-> (pend_r < PEND_W'(MAX_STARTED)) || o_rd_done)
  else $error("port %0d: start with %0d packets outstanding", PORT, pend_r);

  a_done_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_done |-> pend_r != '0)
  else $error("port %0d: done with no packet started", PORT);

  a_beats_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_out |-> pend_r != '0)
  else $error("port %0d: beat outside a started packet", PORT);
`endif

endmodule
