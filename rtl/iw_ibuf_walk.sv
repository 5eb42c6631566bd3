// Input buffer cell links and freer
module iw_ibuf_walk
  import iw_pkg::*;
#(
    parameter  int REST_DEPTH = 8,
    localparam int REST_CNT_W = $clog2(REST_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Halted after an uncorrectable pointer or descriptor
    input logic i_halt,

    // Link writes from the writer
    input logic               i_link_we,
    input logic [ CELL_W-1:0] i_link_addr,
    input logic [ CELL_W-1:0] i_link_next,
    input logic               i_link_last,
    input logic [BYTES_W-1:0] i_link_bytes,
    input logic [ LANE_W-1:0] i_link_lane,

    // Packet whose links are still being written
    input logic               i_open_valid,
    input logic [ CELL_W-1:0] i_open_head,
    input logic [BEATS_W-1:0] i_open_count,

    // Read engine's link port, answered in the next cycle
    input  logic               i_rd_en,
    input  logic [ CELL_W-1:0] i_rd_cell,
    input  logic [ CELL_W-1:0] i_rd_head,
    input  logic [BEATS_W-1:0] i_rd_index,
    output logic               o_rd_ready,
    output logic [ CELL_W-1:0] o_rd_next,
    output logic               o_rd_last,
    output logic [BYTES_W-1:0] o_rd_bytes,
    output logic [ LANE_W-1:0] o_rd_lane,
    output logic               o_rd_single,
    output logic               o_rd_double,

    // Packet to free
    input  logic              i_cmd_valid,
    input  logic [CELL_W-1:0] i_cmd_head,
    output logic              o_cmd_pop,

    // Unread rest of a packet that the read engine ended early
    input logic               i_rest_valid,
    input logic [ CELL_W-1:0] i_rest_cell,
    input logic [ CELL_W-1:0] i_rest_head,
    input logic [BEATS_W-1:0] i_rest_index,

    // Verdict still to come for the packet being freed
    output logic [CELL_W-1:0] o_free_head,
    input  logic              i_free_pend,

    // Cells returned by the freer: the walked cell and the head
    output logic [1:0]             o_free,
    output logic [1:0][CELL_W-1:0] o_free_cell,
    output logic [1:0][LANE_W-1:0] o_free_lane,
    output logic                   o_free_idle,

    // Check bit events
    output logic o_ecc_single,
    output logic o_ecc_double
);

  typedef struct packed {
    logic [LANE_W-1:0]  lane;
    logic               last;
    logic [BYTES_W-1:0] bytes;
    logic [CELL_W-1:0]  next;
  } link_t;

  typedef struct packed {
    logic [CELL_W-1:0]  cell_id;
    logic [CELL_W-1:0]  head;
    logic [BEATS_W-1:0] index;
  } rest_t;

  localparam int LINK_W = $bits(link_t);
  localparam int LINK_CODE_W = LINK_W + secded_par_w(LINK_W);
  localparam int REST_W = $bits(rest_t);

  // A link is readable once the next beat of its packet, or the tail, has been written
  function automatic logic open_ready(input logic open_valid, input logic [CELL_W-1:0] open_head,
                                      input logic [BEATS_W-1:0] open_count,
                                      input logic [CELL_W-1:0] head,
                                      input logic [BEATS_W-1:0] index);
    return !(open_valid && (open_head == head))
        || ((BEATS_W + 1)'(index) + (BEATS_W + 1)'(1) < (BEATS_W + 1)'(open_count));
  endfunction

  // Links reach the RAM a cycle after the writer gives them, so the open
  // packet of the last cycle must allow the read as well as the current one.
  logic               open_valid_r;
  logic [ CELL_W-1:0] open_head_r;
  logic [BEATS_W-1:0] open_count_r;

  function automatic logic readable(input logic [CELL_W-1:0] head, input logic [BEATS_W-1:0] index);
    return open_ready(i_open_valid, i_open_head, i_open_count, head, index) &&
        open_ready(open_valid_r, open_head_r, open_count_r, head, index);
  endfunction

  // Encode the link
  link_t                   wr_link;
  logic  [LINK_CODE_W-1:0] wr_code;

  always_comb begin
    wr_link.lane  = i_link_lane;
    wr_link.last  = i_link_last;
    wr_link.bytes = i_link_bytes;
    wr_link.next  = i_link_next;
  end

  iw_secded_enc #(
      .DATA_W(LINK_W)
  ) u_enc (
      .i_data(wr_link),
      .o_code(wr_code)
  );

  // Register the encoded link and write it in the next cycle
  // The writer's tail flag selects every field of a link write, and the
  // encoder's outputs each drive several macros, so the two are kept in
  // separate cycles.
  logic                   link_we_r;
  logic [     CELL_W-1:0] link_addr_r;
  logic [LINK_CODE_W-1:0] link_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_we_r    <= 1'b0;
      open_valid_r <= 1'b0;
    end else begin
      link_we_r    <= i_link_we;
      open_valid_r <= i_open_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    link_addr_r  <= i_link_addr;
    link_code_r  <= wr_code;
    open_head_r  <= i_open_head;
    open_count_r <= i_open_count;
  end

  // Link RAMs, one for the read engine and one for the freer
  // The read engine reads a link every cycle of a booked packet and never
  // waits, so the freer gets a copy of its own.
  logic                           fr_read;
  logic  [            CELL_W-1:0] fr_addr;
  logic  [       LINK_CODE_W-1:0] rd_code;
  logic  [       LINK_CODE_W-1:0] fr_code;
  logic  [            LINK_W-1:0] rd_bits;
  logic  [            LINK_W-1:0] fr_bits;
  link_t                          rd_link;
  link_t                          link;
  logic                           rd_single;
  logic                           rd_double;
  logic                           link_single;
  logic                           link_double;
  logic  [LINK_CODE_W-LINK_W-1:0] rd_syndrome;
  logic  [LINK_CODE_W-LINK_W-1:0] link_syndrome;
  logic                           unused_syndrome;

  // Syndromes are not logged here, and the freer needs no byte counts
  assign unused_syndrome = ^{rd_syndrome, link_syndrome, link.bytes};

  iw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_rd_link_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_we_r),
      .i_wr_addr(link_addr_r),
      .i_wr_data(link_code_r),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_cell),
      .o_rd_data(rd_code)
  );

  iw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_we_r),
      .i_wr_addr(link_addr_r),
      .i_wr_data(link_code_r),
      .i_rd_en  (fr_read),
      .i_rd_addr(fr_addr),
      .o_rd_data(fr_code)
  );

  iw_secded_dec #(
      .DATA_W(LINK_W)
  ) u_rd_dec (
      .i_code    (rd_code),
      .o_data    (rd_bits),
      .o_single  (rd_single),
      .o_double  (rd_double),
      .o_syndrome(rd_syndrome)
  );

  iw_secded_dec #(
      .DATA_W(LINK_W)
  ) u_dec (
      .i_code    (fr_code),
      .o_data    (fr_bits),
      .o_single  (link_single),
      .o_double  (link_double),
      .o_syndrome(link_syndrome)
  );

  assign rd_link = link_t'(rd_bits);
  assign link    = link_t'(fr_bits);

  // Answer the read engine
  logic rd_inflight_r;
  logic rd_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= i_rd_en;
    end
    rd_ready_r <= readable(i_rd_head, i_rd_index);
  end

  assign o_rd_ready  = rd_ready_r;
  assign o_rd_next   = rd_link.next;
  assign o_rd_last   = rd_link.last;
  assign o_rd_bytes  = rd_link.bytes;
  assign o_rd_lane   = rd_link.lane;
  assign o_rd_single = rd_inflight_r && rd_ready_r && rd_single;
  assign o_rd_double = rd_inflight_r && rd_ready_r && rd_double;

  // Hold the rests of packets ended early
  rest_t                  rest_in;
  rest_t                  rest_out;
  logic                   rest_empty;
  logic                   rest_full;
  logic                   rest_take;
  logic  [REST_CNT_W-1:0] rest_count;

  always_comb begin
    rest_in.cell_id = i_rest_cell;
    rest_in.head    = i_rest_head;
    rest_in.index   = i_rest_index;
  end

  iw_fifo #(
      .DEPTH(REST_DEPTH),
      .WIDTH(REST_W)
  ) u_rests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rest_valid),
      .i_wdata(rest_in),
      .i_pop  (rest_take),
      .o_rdata(rest_out),
      .o_empty(rest_empty),
      .o_full (rest_full),
      .o_count(rest_count)
  );

  // Freer
  // It frees the head last, once the verdict is in, so that a late verdict
  // never lands on a reused head. A rest goes ahead of queued heads, because
  // its packet is already on its way out.
  logic               fr_busy_r;
  logic               fr_inflight_r;
  logic               fr_wait_r;
  logic [ CELL_W-1:0] fr_cell_r;
  logic [ CELL_W-1:0] fr_head_r;
  logic [BEATS_W-1:0] fr_index_r;
  logic [ LANE_W-1:0] fr_lane_r;
  logic               fr_busy;
  logic               fr_wait;
  logic [ CELL_W-1:0] fr_cell;
  logic [ CELL_W-1:0] fr_head;
  logic [BEATS_W-1:0] fr_index;
  logic [ LANE_W-1:0] fr_lane;

  // Prepare the next packet and the read checks from registers
  // The decoded tail flag of the link arrives late in the cycle, so it only
  // gates a take whose packet and readability are already known.
  logic               next_valid;
  logic               next_rest;
  logic [ CELL_W-1:0] next_cell;
  logic [ CELL_W-1:0] next_head;
  logic [BEATS_W-1:0] next_index;
  logic               next_readable;
  logic               step_readable;
  logic               retry_readable;

  assign next_rest      = !rest_empty;
  assign next_valid     = (!rest_empty || i_cmd_valid) && !i_halt;
  assign next_cell      = next_rest ? rest_out.cell_id : i_cmd_head;
  assign next_head      = next_rest ? rest_out.head : i_cmd_head;
  assign next_index     = next_rest ? rest_out.index : '0;
  assign next_readable  = readable(next_head, next_index);
  assign step_readable  = readable(fr_head_r, fr_index_r + BEATS_W'(1));
  assign retry_readable = readable(fr_head_r, fr_index_r);

  // Free the walked cell, and the head once its verdict is in
  // A pointer read with an uncorrectable error is never followed.
  logic link_lost;
  logic link_end;
  logic head_done;

  assign link_lost = link_double || i_halt;
  assign link_end  = fr_inflight_r && !link_lost && link.last;
  assign head_done = (link_end || (fr_wait_r && !i_halt)) && !i_free_pend;

  always_comb begin
    o_free      = '0;
    o_free_cell = '0;
    o_free_lane = '0;
    if (fr_inflight_r && !link_lost && (fr_index_r != '0)) begin
      o_free[0]      = 1'b1;
      o_free_cell[0] = fr_cell_r;
      o_free_lane[0] = link.lane;
    end
    if (head_done) begin
      o_free[1]      = 1'b1;
      o_free_cell[1] = fr_head_r;
      o_free_lane[1] = link_end ? link.lane : fr_lane_r;
    end
  end

  // Take the next packet as the one in hand lets go of its head
  logic take;

  assign take      = next_valid && (!fr_busy_r || head_done);
  assign rest_take = take && next_rest;
  assign o_cmd_pop = take && !next_rest;

  // Follow the links of the packet in hand
  always_comb begin
    fr_busy  = fr_busy_r;
    fr_wait  = fr_wait_r;
    fr_cell  = fr_cell_r;
    fr_head  = fr_head_r;
    fr_index = fr_index_r;
    fr_lane  = fr_lane_r;
    fr_read  = 1'b0;
    if (take) begin
      fr_busy  = 1'b1;
      fr_wait  = 1'b0;
      fr_cell  = next_cell;
      fr_head  = next_head;
      fr_index = next_index;
      fr_read  = next_readable;
    end else if (fr_inflight_r && !link_lost) begin
      fr_lane = link.lane;
      if (link.last) begin
        fr_busy = i_free_pend;
        fr_wait = i_free_pend;
      end else begin
        fr_cell  = link.next;
        fr_index = fr_index_r + BEATS_W'(1);
        fr_read  = step_readable;
      end
    end else if (fr_wait_r) begin
      fr_busy = !head_done;
      fr_wait = !head_done;
    end else if (!fr_inflight_r) begin
      fr_read = fr_busy_r && retry_readable && !i_halt;
    end
    fr_addr = fr_cell;
  end

  assign o_free_head = fr_head_r;
  assign o_free_idle = !fr_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_busy_r     <= 1'b0;
      fr_inflight_r <= 1'b0;
      fr_wait_r     <= 1'b0;
    end else begin
      fr_busy_r     <= fr_busy;
      fr_inflight_r <= fr_read;
      fr_wait_r     <= fr_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    fr_cell_r  <= fr_cell;
    fr_head_r  <= fr_head;
    fr_index_r <= fr_index;
    fr_lane_r  <= fr_lane;
  end

  assign o_ecc_single = fr_inflight_r && link_single && !i_halt;
  assign o_ecc_double = fr_inflight_r && link_double && !i_halt;

  logic unused_count;
  assign unused_count = ^rest_count;

  // Assertions
`ifndef SYNTHESIS
  a_rest_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rest_valid |-> !rest_full)
  else $error("rest of head %0d finds the rest queue full", i_rest_head);

  a_cmd_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_pop |-> i_cmd_valid)
  else $error("pop of an empty free command stream");

  a_take_new_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && fr_busy_r |-> next_head != fr_head_r)
  else $error("head %0d taken again while it is being freed", next_head);

  // Free each taken head once
  logic head_freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) begin
      head_freed_r <= 1'b0;
    end else if (head_done) begin
      head_freed_r <= 1'b1;
    end
  end

  a_head_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_done |-> fr_busy_r && !head_freed_r)
  else $error("head %0d freed twice", fr_head_r);

  a_ram_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fr_inflight_r && !i_halt |-> !$isunknown(
      fr_code
  ))
  else $error("link read of a cell never written");

  a_rd_ram_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_inflight_r && rd_ready_r && !i_halt |-> !$isunknown(
      rd_code
  ))
  else $error("read engine's link read of a cell never written");
`endif

endmodule
