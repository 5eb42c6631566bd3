// Input buffer cell links and walkers
module iw_ibuf_walk
  import iw_pkg::*;
#(
    parameter  int ITEM_DEPTH = 4,
    localparam int ITEM_CNT_W = $clog2(ITEM_DEPTH + 1)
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

    // Packet to read
    input  start_t i_start,
    output logic   o_idle,

    // Cells to read, in order
    output logic               o_item_valid,
    output logic [ CELL_W-1:0] o_item_cell,
    output logic               o_item_first,
    output logic               o_item_last,
    output logic [BYTES_W-1:0] o_item_bytes,
    output logic [ LANE_W-1:0] o_item_lane,
    output logic [ CELL_W-1:0] o_item_head,
    output logic [   VL_W-1:0] o_item_vl,
    output logic [ PORT_W-1:0] o_item_dest,
    input  logic               i_item_pop,

    // Packet to free
    input  logic              i_cmd_valid,
    input  logic [CELL_W-1:0] i_cmd_head,
    output logic              o_cmd_pop,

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
    logic               first;
    logic               last;
    logic [BYTES_W-1:0] bytes;
    logic [LANE_W-1:0]  lane;
    logic [CELL_W-1:0]  head;
    logic [VL_W-1:0]    vl;
    logic [PORT_W-1:0]  dest;
  } item_t;

  localparam int LINK_W = $bits(link_t);
  localparam int LINK_CODE_W = LINK_W + secded_par_w(LINK_W);
  localparam int ITEM_W = $bits(item_t);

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

  // Link RAM
  link_t                          wr_link;
  logic  [       LINK_CODE_W-1:0] wr_code;
  logic  [       LINK_CODE_W-1:0] rd_code;
  logic  [            LINK_W-1:0] rd_bits;
  link_t                          link;
  logic                           link_single;
  logic                           link_double;
  logic  [LINK_CODE_W-LINK_W-1:0] link_syndrome;
  logic                           unused_syndrome;

  // Syndromes are not logged here
  assign unused_syndrome = ^link_syndrome;
  logic              rd_en;
  logic [CELL_W-1:0] rd_addr;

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

  iw_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_we_r),
      .i_wr_addr(link_addr_r),
      .i_wr_data(link_code_r),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_code)
  );

  iw_secded_dec #(
      .DATA_W(LINK_W)
  ) u_dec (
      .i_code    (rd_code),
      .o_data    (rd_bits),
      .o_single  (link_single),
      .o_double  (link_double),
      .o_syndrome(link_syndrome)
  );

  assign link = link_t'(rd_bits);

  // Reader walker
  // The link read in one cycle names the cell to read in the next, so a packet
  // is walked at one cell a cycle.
  logic                   rw_busy_r;
  logic                   rw_inflight_r;
  logic  [    CELL_W-1:0] rw_cell_r;
  logic  [    CELL_W-1:0] rw_head_r;
  logic  [   BEATS_W-1:0] rw_index_r;
  logic  [   BEATS_W-1:0] rw_beats_r;
  logic  [      VL_W-1:0] rw_vl_r;
  logic  [    PORT_W-1:0] rw_dest_r;
  logic                   rw_done;
  logic                   rw_active;
  logic  [    CELL_W-1:0] rw_cell;
  logic  [    CELL_W-1:0] rw_head;
  logic  [   BEATS_W-1:0] rw_index;
  logic                   rw_want;
  logic                   rw_read;
  logic  [ITEM_CNT_W-1:0] item_count;
  logic                   item_room;
  item_t                  item_in;
  item_t                  item_out;
  logic                   item_empty;
  logic                   item_full;

  // A pointer read with an uncorrectable error is never followed
  logic                   link_lost;

  assign link_lost = link_double || i_halt;
  assign rw_done = rw_inflight_r && link.last;
  assign o_idle = !rw_busy_r || rw_done;
  assign item_room = (ITEM_CNT_W + 1)'(item_count) + (ITEM_CNT_W + 1)'(rw_inflight_r)
      < (ITEM_CNT_W + 1)'(ITEM_DEPTH);

  always_comb begin
    rw_cell   = rw_cell_r;
    rw_head   = rw_head_r;
    rw_index  = rw_index_r;
    rw_active = rw_busy_r;
    if (i_start.valid) begin
      rw_cell   = i_start.head;
      rw_head   = i_start.head;
      rw_index  = '0;
      rw_active = 1'b1;
    end else if (rw_inflight_r) begin
      rw_cell   = link.next;
      rw_index  = rw_index_r + BEATS_W'(1);
      rw_active = !link.last && !link_lost;
    end
    rw_want = rw_active && item_room && readable(rw_head, rw_index) && !i_halt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_busy_r     <= 1'b0;
      rw_inflight_r <= 1'b0;
    end else begin
      rw_busy_r     <= i_start.valid || (rw_busy_r && !rw_done);
      rw_inflight_r <= rw_read;
    end
  end

  always_ff @(posedge i_clk) begin
    rw_cell_r  <= rw_cell;
    rw_head_r  <= rw_head;
    rw_index_r <= rw_index;
    if (i_start.valid) begin
      rw_beats_r <= i_start.beats;
      rw_vl_r    <= i_start.vl;
      rw_dest_r  <= i_start.port;
    end
  end

  // Queue each walked cell for the data read
  always_comb begin
    item_in.cell_id = rw_cell_r;
    item_in.first = rw_index_r == '0;
    item_in.last  = link.last;
    item_in.bytes = link.bytes;
    item_in.lane  = link.lane;
    item_in.head  = rw_head_r;
    item_in.vl    = rw_vl_r;
    item_in.dest  = rw_dest_r;
  end

  iw_fifo #(
      .DEPTH(ITEM_DEPTH),
      .WIDTH(ITEM_W)
  ) u_items (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rw_inflight_r),
      .i_wdata(item_in),
      .i_pop  (i_item_pop),
      .o_rdata(item_out),
      .o_empty(item_empty),
      .o_full (item_full),
      .o_count(item_count)
  );

  assign o_item_valid = !item_empty;
  assign o_item_cell  = item_out.cell_id;
  assign o_item_first = item_out.first;
  assign o_item_last  = item_out.last;
  assign o_item_bytes = item_out.bytes;
  assign o_item_lane  = item_out.lane;
  assign o_item_head  = item_out.head;
  assign o_item_vl    = item_out.vl;
  assign o_item_dest  = item_out.dest;

  // Freer
  // It takes the link port in cycles the reader leaves, and frees the head last,
  // once the verdict is in, so that a late verdict never lands on a reused head.
  logic               fr_busy_r;
  logic               fr_inflight_r;
  logic               fr_wait_r;
  logic [ CELL_W-1:0] fr_cell_r;
  logic [ CELL_W-1:0] fr_head_r;
  logic [BEATS_W-1:0] fr_index_r;
  logic [ LANE_W-1:0] fr_lane_r;
  logic               fr_take;
  logic               fr_active;
  logic               fr_done;
  logic               fr_wait;
  logic [ CELL_W-1:0] fr_cell;
  logic [ CELL_W-1:0] fr_head;
  logic [BEATS_W-1:0] fr_index;
  logic [ LANE_W-1:0] fr_lane;
  logic               fr_want;
  logic               fr_read;

  assign fr_take = !fr_busy_r && i_cmd_valid && !i_halt;

  always_comb begin
    fr_cell     = fr_cell_r;
    fr_head     = fr_head_r;
    fr_index    = fr_index_r;
    fr_lane     = fr_lane_r;
    fr_active   = fr_busy_r && !fr_wait_r;
    fr_wait     = fr_wait_r;
    fr_done     = 1'b0;
    o_free      = '0;
    o_free_cell = '0;
    o_free_lane = '0;
    if (fr_take) begin
      fr_cell   = i_cmd_head;
      fr_head   = i_cmd_head;
      fr_index  = '0;
      fr_active = 1'b1;
    end else if (fr_inflight_r && link_lost) begin
      fr_active = 1'b0;
    end else if (fr_inflight_r) begin
      if (fr_index_r == '0) begin
        fr_lane = link.lane;
      end
      o_free[0]      = fr_index_r != '0;
      o_free_cell[0] = fr_cell_r;
      o_free_lane[0] = fr_lane;
      if (link.last) begin
        fr_active = 1'b0;
        fr_wait   = i_free_pend;
        fr_done   = !i_free_pend;
      end else begin
        fr_cell  = link.next;
        fr_index = fr_index_r + BEATS_W'(1);
      end
    end else if (fr_wait_r && !i_free_pend && !i_halt) begin
      fr_wait = 1'b0;
      fr_done = 1'b1;
    end
    if (fr_done) begin
      o_free[1]      = 1'b1;
      o_free_cell[1] = fr_head_r;
      o_free_lane[1] = fr_lane;
    end
    fr_want = fr_active && readable(fr_head, fr_index) && !i_halt;
  end

  assign o_cmd_pop   = fr_take;
  assign o_free_head = fr_head_r;
  assign o_free_idle = !fr_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_busy_r     <= 1'b0;
      fr_inflight_r <= 1'b0;
      fr_wait_r     <= 1'b0;
    end else begin
      fr_busy_r     <= fr_take || (fr_busy_r && !fr_done);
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

  // Share the link read port
  // The reader wins unless the freer was refused in the previous cycle. A
  // freer that only took idle cycles could fall far behind a busy reader and
  // hold its cells, and their credit, for long. A turn bit kept across idle
  // time would instead let a freer delay the first read of an idle start.
  logic fr_denied_r;

  assign rw_read = rw_want && !(fr_want && fr_denied_r);
  assign fr_read = fr_want && !rw_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_denied_r <= 1'b0;
    end else begin
      fr_denied_r <= fr_want && !fr_read;
    end
  end

  assign rd_en = rw_read || fr_read;
  assign rd_addr = rw_read ? rw_cell : fr_cell;

  assign o_ecc_single = (rw_inflight_r || fr_inflight_r) && link_single && !i_halt;
  assign o_ecc_double = (rw_inflight_r || fr_inflight_r) && link_double && !i_halt;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start.valid |-> o_idle)
  else $error("start of head %0d while the walker is busy", i_start.head);

  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rw_inflight_r && fr_inflight_r))
  else $error("link read port used twice");

  a_walk_within_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rw_inflight_r && !link_lost |-> rw_index_r < rw_beats_r && (link.last || rw_index_r + 1 < rw_beats_r))
  else $error("packet at head %0d walks past its %0d beats", rw_head_r, rw_beats_r);

  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rw_inflight_r |-> !item_full || i_item_pop)
  else $error("walked cell finds the item FIFO full");

  a_walkers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rw_busy_r && fr_busy_r |-> rw_head_r != fr_head_r)
  else $error("head %0d read and freed at once", rw_head_r);

  a_freer_refused_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fr_denied_r && fr_want |-> fr_read)
  else $error("freer refused the link port twice in a row");

  a_ram_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rw_inflight_r || fr_inflight_r) && !i_halt |-> !$isunknown(
      rd_code
  ))
  else $error("link read of a cell never written");
`endif

endmodule
