// Input buffer read engine
module iw_ibuf_rd
  import iw_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_port_rst,
    input logic [PORT_W-1:0] i_port,

    // Halted after an uncorrectable pointer or descriptor
    input logic i_halt,

    // Packet start
    input start_t i_start,

    // Link port, answered in the next cycle
    output logic               o_link_en,
    output logic [ CELL_W-1:0] o_link_cell,
    output logic [ CELL_W-1:0] o_link_head,
    output logic [BEATS_W-1:0] o_link_index,
    input  logic               i_link_ready,
    input  logic [ CELL_W-1:0] i_link_next,
    input  logic               i_link_last,
    input  logic [BYTES_W-1:0] i_link_bytes,
    input  logic [ LANE_W-1:0] i_link_lane,
    input  logic               i_link_double,

    // Verdict of the packet being walked: still to come, or known bad, and a
    // packet past its LEN waiting for its verdict
    output logic [CELL_W-1:0] o_query_head,
    input  logic              i_pend,
    input  logic              i_head_bad,
    input  logic              i_cut,

    // Data read
    output logic                                  o_rd_en,
    output logic [   CELL_W-1:0]                  o_rd_cell,
    input  logic [NUM_BANKS-1:0][CELL_CODE_W-1:0] i_rdata,

    // Cells returned: the cell read and, with the last, the head
    output logic [1:0]             o_free,
    output logic [1:0][CELL_W-1:0] o_free_cell,
    output logic [1:0][LANE_W-1:0] o_free_lane,

    // Unread rest of a packet ended early
    output logic               o_rest_valid,
    output logic [ CELL_W-1:0] o_rest_cell,
    output logic [ CELL_W-1:0] o_rest_head,
    output logic [BEATS_W-1:0] o_rest_index,

    // Crossbar row
    output logic                   o_xb_valid,
    output logic     [ BEAT_W-1:0] o_xb_data,
    output beat_sb_t               o_xb_sb,
    output logic     [NUM_PORTS:0] o_xb_sel,

    // Events
    output logic              o_underrun,
    output logic [CELL_W-1:0] o_underrun_head,
    output logic [       2:0] o_cancel_count,
    output logic              o_ecc_single,
    output logic              o_ecc_double
);

  localparam int NUM_WORDS = BEAT_W / ECC_WORD_W;
  localparam int WORD_CODE_W = ECC_WORD_W + ECC_PAR_W;
  localparam logic [BYTES_W-1:0] CLOSE_BYTES = BYTES_W'(4);
  localparam int SEL_W = NUM_PORTS + 1;

  // Stages from the start to the row, each a cycle
  localparam int STAGES = 5;

  // One beat on its way to the row
  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               close;
    logic               stomp;
    logic               underrun;
    logic [BYTES_W-1:0] bytes;
    logic [BANK_W-1:0]  bank;
    logic [VL_W-1:0]    vl;
    logic [SEL_W-1:0]   sel;
  } slot_t;

  // Check the code layout and the pipeline depth
  if (NUM_WORDS * WORD_CODE_W != CELL_CODE_W) begin : g_code_check
    $error(
        "iw_ibuf_rd: %0d words of %0d bits do not fill a %0d-bit cell",
        NUM_WORDS,
        WORD_CODE_W,
        CELL_CODE_W
    );
  end

  if (START_LAT != STAGES) begin : g_lat_check
    $error("iw_ibuf_rd is built for START_LAT of %0d, not %0d", STAGES, START_LAT);
  end

  logic clear;

  assign clear = !i_rst_n || i_port_rst;

  // Link stage: take a start or follow the list
  logic               walk_on;
  logic               start_take;
  logic               l_valid;
  logic [ CELL_W-1:0] l_cell;
  logic [BEATS_W-1:0] l_index;
  logic               l_valid_r;
  logic               l_alone_r;
  logic [ CELL_W-1:0] l_cell_r;
  logic [BEATS_W-1:0] l_index_r;
  logic [ CELL_W-1:0] l_head_r;
  logic [BEATS_W-1:0] l_beats_r;
  logic [   VL_W-1:0] l_vl_r;
  logic [  SEL_W-1:0] l_sel_r;
  logic [  SEL_W-1:0] start_sel;

  assign start_take = i_start.valid && !clear;

  always_comb begin
    start_sel = '0;
    for (int c = 0; c < SEL_W; c++) begin
      start_sel[c] = i_start.port == PORT_W'(c);
    end
  end

  always_comb begin
    l_valid = start_take || walk_on;
    l_cell  = i_link_next;
    l_index = l_index_r + BEATS_W'(1);
    if (start_take) begin
      l_cell  = i_start.head;
      l_index = '0;
    end
  end

  assign o_link_en    = l_valid;
  assign o_link_cell  = l_cell;
  assign o_link_head  = start_take ? i_start.head : l_head_r;
  assign o_link_index = l_index;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      l_valid_r <= 1'b0;
    end else begin
      l_valid_r <= l_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (l_valid) begin
      l_cell_r  <= l_cell;
      l_index_r <= l_index;
    end
    if (start_take) begin
      l_alone_r <= i_halt;
      l_head_r  <= i_start.head;
      l_beats_r <= i_start.beats;
      l_vl_r    <= i_start.vl;
      l_sel_r   <= start_sel;
    end
  end

  // Decide the beat from its link
  // A beat whose link is not yet written, or a last beat whose verdict is
  // still to come, has underrun. Its packet ends there, and the freer takes
  // the cells from that one on. A packet past its LEN is stomped whatever its
  // verdict, so its last beat goes out, and the freer frees its head once the
  // verdict is in.
  slot_t slot;
  logic  last_booked;
  logic  underrun;

  assign last_booked = (BEATS_W + 1)'(l_index_r) + (BEATS_W + 1)'(1) >= (BEATS_W + 1)'(l_beats_r);
  assign underrun = !i_link_ready || (i_link_last && i_pend && !i_cut);
  assign o_query_head = l_head_r;

  always_comb begin
    slot           = '0;
    slot.valid     = l_valid_r;
    slot.first     = l_index_r == '0;
    slot.bytes     = i_link_bytes;
    slot.bank      = l_cell_r[CELL_W-1-:BANK_W];
    slot.vl        = l_vl_r;
    slot.sel       = l_sel_r;
    walk_on        = 1'b0;
    o_free         = '0;
    o_free_cell    = '0;
    o_free_lane    = '0;
    o_free_cell[0] = l_cell_r;
    o_free_lane[0] = i_link_lane;
    o_free_cell[1] = l_head_r;
    o_free_lane[1] = i_link_lane;
    o_rest_valid   = 1'b0;
    o_rest_cell    = l_cell_r;
    o_rest_head    = l_head_r;
    o_rest_index   = l_index_r;
    if (l_alone_r) begin
      slot.last  = 1'b1;
      slot.stomp = 1'b1;
      slot.bytes = BYTES_W'(BEAT_BYTES);
    end else if (i_halt || i_link_double) begin
      slot.last  = 1'b1;
      slot.close = !slot.first;
      slot.stomp = slot.first;
    end else if (underrun) begin
      slot.last     = 1'b1;
      slot.close    = !slot.first;
      slot.stomp    = slot.first;
      slot.underrun = 1'b1;
      o_rest_valid  = l_valid_r;
    end else if (i_link_last && i_pend) begin
      slot.last    = 1'b1;
      slot.stomp   = 1'b1;
      o_rest_valid = l_valid_r;
    end else begin
      o_free[0] = l_valid_r && (l_index_r != '0);
      if (i_link_last) begin
        slot.last  = 1'b1;
        slot.stomp = i_head_bad;
        o_free[1]  = l_valid_r;
      end else if (last_booked) begin
        // Cut a packet longer than its booking, and free the rest of it
        slot.last    = 1'b1;
        slot.stomp   = 1'b1;
        o_rest_valid = l_valid_r;
        o_rest_cell  = i_link_next;
        o_rest_index = l_index_r + BEATS_W'(1);
      end else begin
        walk_on = l_valid_r;
      end
    end
    if (slot.close) begin
      slot.bytes = CLOSE_BYTES;
    end

    // Send a head cell that cannot go on whole, so that its header leaves
    if (slot.first && slot.stomp && !l_alone_r && (i_halt || i_link_double || underrun)) begin
      slot.bytes = BYTES_W'(BEAT_BYTES);
    end
  end

  // Read the cell
  // The read goes ahead even for a closing beat, so that the write's bank
  // choice sees only registers.
  assign o_rd_en   = l_valid_r;
  assign o_rd_cell = l_cell_r;

  // Pick the bank's data
  slot_t                   slot_1_r;
  slot_t                   slot_2_r;
  logic  [CELL_CODE_W-1:0] code_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      slot_1_r.valid <= 1'b0;
      slot_2_r.valid <= 1'b0;
    end else begin
      slot_1_r <= slot;
      slot_2_r <= slot_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r <= i_rdata[slot_1_r.bank];
  end

  // Correct the beat
  logic [NUM_WORDS-1:0]                word_single;
  logic [NUM_WORDS-1:0]                word_double;
  logic [NUM_WORDS-1:0][ECC_PAR_W-1:0] word_syndrome;
  logic [   BEAT_W-1:0]                word_data;
  logic                                unused_syndromes;

  // Syndromes are not logged here
  assign unused_syndromes = ^word_syndrome;

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_dec
    iw_secded_dec #(
        .DATA_W(ECC_WORD_W)
    ) u_dec (
        .i_code    (code_r[w*WORD_CODE_W+:WORD_CODE_W]),
        .o_data    (word_data[w*ECC_WORD_W+:ECC_WORD_W]),
        .o_single  (word_single[w]),
        .o_double  (word_double[w]),
        .o_syndrome(word_syndrome[w])
    );
  end

  slot_t              slot_3_r;
  logic  [BEAT_W-1:0] data_r;
  logic               single_r;
  logic               double_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      slot_3_r.valid <= 1'b0;
      single_r       <= 1'b0;
      double_r       <= 1'b0;
    end else begin
      slot_3_r <= slot_2_r;
      single_r <= slot_2_r.valid && !slot_2_r.close && (|word_single);
      double_r <= slot_2_r.valid && !slot_2_r.close && (|word_double);
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= word_data;
  end

  logic unused_slot;
  assign unused_slot = ^{slot_3_r.bank, slot_3_r.underrun};

  // Stomp the last beat of a packet with an uncorrectable beat
  logic packet_double_r;
  logic packet_double;

  assign packet_double = double_r || (!slot_3_r.first && packet_double_r);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      packet_double_r <= 1'b0;
    end else if (slot_3_r.valid) begin
      packet_double_r <= packet_double;
    end
  end

  // Register the row
  logic                  xb_valid_r;
  logic     [BEAT_W-1:0] xb_data_r;
  beat_sb_t              xb_sb_r;
  logic     [ SEL_W-1:0] xb_sel_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      xb_valid_r <= 1'b0;
    end else begin
      xb_valid_r <= slot_3_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    xb_data_r     <= slot_3_r.close ? '0 : data_r;
    xb_sb_r.start <= slot_3_r.first;
    xb_sb_r.last  <= slot_3_r.last;
    xb_sb_r.bytes <= slot_3_r.bytes;
    xb_sb_r.vl    <= slot_3_r.vl;
    xb_sb_r.stomp <= slot_3_r.last && (slot_3_r.stomp || slot_3_r.close || packet_double);
    xb_sb_r.src   <= i_port;
    xb_sel_r      <= slot_3_r.sel;
  end

  // Close the packet under way in the first cycle of a port reset
  // The reset is seen only in that cycle, so the beat is replaced after its
  // register. A first beat due then belongs to a cancelled start and is not sent.
  always_comb begin
    o_xb_valid = xb_valid_r;
    o_xb_data  = xb_data_r;
    o_xb_sb    = xb_sb_r;
    o_xb_sel   = xb_sel_r;
    if (i_port_rst) begin
      o_xb_valid    = xb_valid_r && !xb_sb_r.start;
      o_xb_data     = '0;
      o_xb_sb.last  = 1'b1;
      o_xb_sb.bytes = CLOSE_BYTES;
      o_xb_sb.stomp = 1'b1;
    end
  end

  // Report an underrun when it is decided
  assign o_underrun      = l_valid_r && slot.underrun && !clear;
  assign o_underrun_head = l_head_r;

  // Count the starts whose first beat is due in the first cycle of a reset or later
  logic [STAGES-1:0] start_hist_r;
  logic              port_rst_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      start_hist_r <= '0;
    end else begin
      start_hist_r <= {start_hist_r[STAGES-2:0], start_take};
    end
    if (!i_rst_n) begin
      port_rst_r <= 1'b0;
    end else begin
      port_rst_r <= i_port_rst;
    end
  end

  assign o_cancel_count = (i_port_rst && !port_rst_r) ? 3'($countones(start_hist_r)) : '0;

  assign o_ecc_single = single_r;
  assign o_ecc_double = double_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge i_clk) disable iff (clear) !(start_take && walk_on))
  else
    $error(
        "port %0d: start of head %0d while packet %0d is still read", i_port, i_start.head, l_head_r
    );

  a_start_beats :
  assert property (@(posedge i_clk) disable iff (clear) start_take |-> i_start.beats != '0)
  else $error("port %0d: start of head %0d with no beats", i_port, i_start.head);

  a_start_column :
  assert property (@(posedge i_clk) disable iff (clear)
    start_take |-> i_start.port <= PORT_W'(NUM_PORTS))
  else $error("port %0d: start for column %0d", i_port, i_start.port);

  a_no_start_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_rst && port_rst_r |-> !i_start.valid)
  else $error("port %0d: start during a port reset", i_port);

  a_row_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xb_valid |-> $onehot(o_xb_sel))
  else $error("port %0d: beat with column select %0h", i_port, o_xb_sel);
`endif

endmodule
