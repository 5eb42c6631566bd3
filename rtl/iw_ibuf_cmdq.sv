// Input buffer free command queue
module iw_ibuf_cmdq
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Two heads may be queued each cycle, port 0 first
    input logic [1:0]             i_push,
    input logic [1:0][CELL_W-1:0] i_push_head,

    // Oldest head
    output logic              o_valid,
    output logic [CELL_W-1:0] o_head,
    input  logic              i_pop,

    // Check bit events
    output logic o_ecc_single,
    output logic o_ecc_double
);

  // Slots alternate between two RAMs, so both pushes of a cycle find a write port.
  // A queued head names a packet that holds cells, so NUM_CELLS slots are enough.
  localparam int NUM_RAMS = 2;
  localparam int QUEUE_SLOTS = NUM_CELLS;
  localparam int QUEUE_SLOT_W = $clog2(QUEUE_SLOTS);
  localparam int RAM_DEPTH = QUEUE_SLOTS / NUM_RAMS;
  localparam int RAM_ADDR_W = QUEUE_SLOT_W - 1;
  localparam int COUNT_W = QUEUE_SLOT_W + 1;
  localparam int CODE_W = CELL_W + secded_par_w(CELL_W);
  // Three entries let a fetch start from registered counts and still keep up
  // with a pop every cycle.
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic [QUEUE_SLOT_W-1:0]             wr_slot_r;
  logic [QUEUE_SLOT_W-1:0]             rd_slot_r;
  logic [     COUNT_W-1:0]             count_r;
  logic [     COUNT_W-1:0]             count_nxt;
  logic                                fetch;
  logic                                fetch_valid_r;
  logic                                fetch_ram_r;

  // Encode both heads ahead of the slot order
  // The push flags arrive late, so they only select among finished codes.
  logic [             1:0][CODE_W-1:0] push_code;

  for (genvar p = 0; p < 2; p++) begin : g_enc
    iw_secded_enc #(
        .DATA_W(CELL_W)
    ) u_enc (
        .i_data(i_push_head[p]),
        .o_code(push_code[p])
    );
  end

  // Order the pushes into consecutive slots
  logic [1:0]             slot_used;
  logic [1:0][CODE_W-1:0] slot_code;
  logic [1:0]             push_count;

  always_comb begin
    slot_used = '0;
    slot_code = push_code;
    if (i_push[0]) begin
      slot_used[0] = 1'b1;
      slot_used[1] = i_push[1];
    end else if (i_push[1]) begin
      slot_used[0] = 1'b1;
      slot_code[0] = push_code[1];
    end
    push_count = 2'(i_push[0]) + 2'(i_push[1]);
  end

  // Write each slot to the RAM its lowest bit names
  logic [NUM_RAMS-1:0]                 ram_wr_en;
  logic [NUM_RAMS-1:0][RAM_ADDR_W-1:0] ram_wr_addr;
  logic [NUM_RAMS-1:0][    CODE_W-1:0] ram_wr_code;
  logic [NUM_RAMS-1:0][    CODE_W-1:0] ram_rd_code;
  logic [NUM_RAMS-1:0]                 wr_en_r;
  logic [NUM_RAMS-1:0][RAM_ADDR_W-1:0] wr_addr_r;
  logic [NUM_RAMS-1:0][    CODE_W-1:0] wr_code_r;

  always_comb begin
    ram_wr_en   = '0;
    ram_wr_addr = '0;
    ram_wr_code = '0;
    for (int s = 0; s < 2; s++) begin
      logic [QUEUE_SLOT_W-1:0] slot;
      slot = wr_slot_r + QUEUE_SLOT_W'(s);
      if (slot_used[s]) begin
        ram_wr_en[slot[0]]   = 1'b1;
        ram_wr_addr[slot[0]] = slot[QUEUE_SLOT_W-1:1];
        ram_wr_code[slot[0]] = slot_code[s];
      end
    end
  end

  // Register the writes ahead of the RAMs
  // The push flags settle late and the macros' write pins are a heavy load, so
  // each slot is written in the cycle after its push. A fetch in that cycle
  // takes the slot from the write register, because the RAM still returns the
  // old word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= ram_wr_en;
    end
    wr_addr_r <= ram_wr_addr;
    wr_code_r <= ram_wr_code;
  end

  // Fetch the oldest slot into the output FIFO
  logic [  OUT_COUNT_W-1:0] out_count;
  logic                     out_empty;
  logic                     out_full;
  logic                     fetch_ram;
  logic [   RAM_ADDR_W-1:0] fetch_addr;
  logic                     fetch_hit;
  logic                     hit_r;
  logic [       CODE_W-1:0] hit_code_r;
  logic [       CODE_W-1:0] fetch_code;
  logic [       CELL_W-1:0] fetch_head;
  logic                     fetch_single;
  logic                     fetch_double;
  logic [CODE_W-CELL_W-1:0] fetch_syndrome;
  logic                     unused_syndrome;

  // Syndromes are not logged here
  assign unused_syndrome = ^fetch_syndrome;

  assign fetch = (count_r != '0)
      && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(fetch_valid_r)
          < (OUT_COUNT_W + 1)'(OUT_DEPTH));

  assign fetch_ram = rd_slot_r[0];
  assign fetch_addr = rd_slot_r[QUEUE_SLOT_W-1:1];
  assign fetch_hit = wr_en_r[fetch_ram] && (wr_addr_r[fetch_ram] == fetch_addr);

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    iw_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r[r]),
        .i_wr_addr(wr_addr_r[r]),
        .i_wr_data(wr_code_r[r]),
        .i_rd_en  (fetch && (fetch_ram == 1'(r))),
        .i_rd_addr(fetch_addr),
        .o_rd_data(ram_rd_code[r])
    );
  end

  // Keep the fetched slot's code when its write is still in the register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else if (fetch) begin
      hit_r <= fetch_hit;
    end
    if (fetch) begin
      hit_code_r <= wr_code_r[fetch_ram];
    end
  end

  assign fetch_code = hit_r ? hit_code_r : ram_rd_code[fetch_ram_r];

  iw_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .i_code    (fetch_code),
      .o_data    (fetch_head),
      .o_single  (fetch_single),
      .o_double  (fetch_double),
      .o_syndrome(fetch_syndrome)
  );

  assign o_ecc_single = fetch_valid_r && fetch_single;
  assign o_ecc_double = fetch_valid_r && fetch_double;

  assign count_nxt = count_r + COUNT_W'(push_count) - COUNT_W'(fetch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r     <= '0;
      rd_slot_r     <= '0;
      count_r       <= '0;
      fetch_valid_r <= 1'b0;
      fetch_ram_r   <= 1'b0;
    end else begin
      wr_slot_r     <= wr_slot_r + QUEUE_SLOT_W'(push_count);
      rd_slot_r     <= rd_slot_r + QUEUE_SLOT_W'(fetch);
      count_r       <= count_nxt;
      fetch_valid_r <= fetch;
      fetch_ram_r   <= rd_slot_r[0];
    end
  end

  iw_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(CELL_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fetch_valid_r),
      .i_wdata(fetch_head),
      .i_pop  (i_pop),
      .o_rdata(o_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign o_valid = !out_empty;

  // Assertions
`ifndef SYNTHESIS
  a_slots_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= COUNT_W'(QUEUE_SLOTS))
  else $error("free command queue overflows");

  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_valid_r |-> !out_full || i_pop)
  else $error("fetched head finds the output FIFO full");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop of an empty free command queue");
`endif

endmodule
