// Management receive queue
module iw_regs_mrx
  import iw_pkg::*;
  import iw_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Crossbar column head
    input  logic                  i_valid,
    input  logic     [BEAT_W-1:0] i_data,
    input  beat_sb_t              i_sb,
    output logic                  o_pop,

    // Packets dropped for a full queue
    output logic              o_drop,
    output logic [PORT_W-1:0] o_drop_port,

    // Register access
    input  logic                   i_rd_issue,
    input  logic [MGMT_WORD_W-1:0] i_rd_word,
    output logic [           31:0] o_rd_data,
    input  logic                   i_pop,
    output logic [           31:0] o_status,
    output logic                   o_nonempty
);

  localparam int BEATS = 2;
  localparam int RAM_DEPTH = MRX_SLOTS * BEATS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BEAT_WORDS = BEAT_W / 32;

  // Arriving beat
  logic                                       take_r;
  logic                                       beat_valid_r;
  logic     [     BEAT_W-1:0]                 beat_data_r;
  beat_sb_t                                   beat_sb_r;

  // Queue state
  logic     [ MRX_SLOT_W-1:0]                 head_r;
  logic     [MRX_COUNT_W-1:0]                 count_r;
  logic     [MRX_COUNT_W-1:0]                 count_nxt;
  logic     [  MRX_SLOTS-1:0][MGMT_LEN_W-1:0] length_r;
  logic     [  MRX_SLOTS-1:0][    PORT_W-1:0] source_r;
  logic     [  MRX_SLOTS-1:0]                 stomped_r;

  // Packet being stored or dropped
  logic                                       filling_r;
  logic                                       dropping_r;
  logic     [ MRX_SLOT_W-1:0]                 fill_slot_r;
  logic                                       fill_beat_r;
  logic     [ MGMT_LEN_W-1:0]                 fill_bytes_r;
  logic     [     PORT_W-1:0]                 fill_source_r;
  logic                                       fill_stomp_r;
  logic                                       commit_stomp;
  logic     [ MRX_SLOT_W-1:0]                 tail;
  logic                                       full;
  logic                                       pop_req_r;
  logic                                       pop;
  logic                                       accept;
  logic                                       store;
  logic                                       commit;
  logic     [ MGMT_LEN_W-1:0]                 commit_bytes;
  logic     [ MGMT_LEN_W-1:0]                 beat_bytes;
  logic     [ MRX_SLOT_W-1:0]                 commit_slot;
  logic     [     PORT_W-1:0]                 commit_source;
  logic                                       drop_nxt;
  logic                                       drop_r;
  logic     [     PORT_W-1:0]                 drop_port_r;

  // Storage
  logic     [ RAM_ADDR_W-1:0]                 wr_addr;
  logic     [     BEAT_W-1:0]                 ram_rdata;

  // Read
  logic                                       rd_valid_r;
  logic     [MGMT_WORD_W-2:0]                 rd_word_r;
  logic     [ BEAT_WORDS-1:0][          31:0] ram_words;
  logic                                       unused_sb;

  // Take every beat at once, so the column never backs up
  // The pop is a register held high out of reset; the column qualifies it with its own valid,
  // which keeps the column's valid off a path through this unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r       <= 1'b0;
      beat_valid_r <= 1'b0;
      beat_sb_r    <= '0;
    end else begin
      take_r       <= 1'b1;
      beat_valid_r <= i_valid && take_r;
      if (i_valid) begin
        beat_sb_r <= i_sb;
      end
    end
  end

  assign o_pop = take_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      beat_data_r <= i_data;
    end
  end

  // The mapped VL is not kept
  assign unused_sb = ^beat_sb_r.vl;

  // Apply a pop in the cycle after its write
  // The register keeps the address decode off the paths into the slot registers and the
  // storage macros. The next access is decoded two cycles later at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_req_r <= 1'b0;
    end else begin
      pop_req_r <= i_pop;
    end
  end

  // Decide at a start beat whether the packet fits
  // A pop in the same cycle frees the slot, and the tail slot stays head plus count.
  assign pop        = pop_req_r && (count_r != '0);
  assign full       = (count_r == MRX_COUNT_W'(MRX_SLOTS)) && !pop;
  assign tail       = head_r + MRX_SLOT_W'(count_r);
  assign beat_bytes = MGMT_LEN_W'(beat_sb_r.bytes);
  assign accept     = beat_valid_r && beat_sb_r.start && !full;
  assign drop_nxt   = beat_valid_r && beat_sb_r.start && full;

  // Store the first two beats of an accepted packet
  assign store      = accept || (beat_valid_r && !beat_sb_r.start && filling_r && !fill_beat_r);
  assign wr_addr    = accept ? {tail, 1'b0} : {fill_slot_r, 1'b1};

  // Commit a packet at its last beat
  always_comb begin
    commit        = 1'b0;
    commit_slot   = fill_slot_r;
    commit_bytes  = fill_bytes_r + beat_bytes;
    commit_source = fill_source_r;
    commit_stomp  = fill_stomp_r || beat_sb_r.stomp;
    if (accept && beat_sb_r.last) begin
      commit        = 1'b1;
      commit_slot   = tail;
      commit_bytes  = beat_bytes;
      commit_source = beat_sb_r.src;
      commit_stomp  = beat_sb_r.stomp;
    end else if (beat_valid_r && !beat_sb_r.start && filling_r && beat_sb_r.last) begin
      commit = 1'b1;
    end
  end

  // Track the packet in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_r     <= 1'b0;
      dropping_r    <= 1'b0;
      fill_slot_r   <= '0;
      fill_beat_r   <= 1'b0;
      fill_bytes_r  <= '0;
      fill_source_r <= '0;
      fill_stomp_r  <= 1'b0;
    end else if (beat_valid_r) begin
      if (beat_sb_r.start) begin
        filling_r     <= accept && !beat_sb_r.last;
        dropping_r    <= drop_nxt && !beat_sb_r.last;
        fill_slot_r   <= tail;
        fill_beat_r   <= 1'b0;
        fill_bytes_r  <= beat_bytes;
        fill_source_r <= beat_sb_r.src;
        fill_stomp_r  <= beat_sb_r.stomp;
      end else begin
        if (beat_sb_r.last) begin
          filling_r  <= 1'b0;
          dropping_r <= 1'b0;
        end
        fill_beat_r  <= 1'b1;
        fill_bytes_r <= fill_bytes_r + beat_bytes;
        fill_stomp_r <= fill_stomp_r || beat_sb_r.stomp;
      end
    end
  end

  // Advance the queue
  assign count_nxt = count_r + MRX_COUNT_W'(commit) - MRX_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      count_r <= '0;
      length_r <= '0;
      source_r <= '0;
      stomped_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (pop) begin
        head_r <= head_r + MRX_SLOT_W'(1);
      end
      if (commit) begin
        length_r[commit_slot]  <= commit_bytes;
        source_r[commit_slot]  <= commit_source;
        stomped_r[commit_slot] <= commit_stomp;
      end
    end
  end

  // Report a dropped packet with its input port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r      <= 1'b0;
      drop_port_r <= '0;
    end else begin
      drop_r <= drop_nxt;
      if (drop_nxt) begin
        drop_port_r <= beat_sb_r.src;
      end
    end
  end

  assign o_drop      = drop_r;
  assign o_drop_port = drop_port_r;

  // Packet storage, two beats a slot
  iw_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (store),
      .i_wr_addr(wr_addr),
      .i_wr_data(beat_data_r),
      .i_rd_en  (i_rd_issue),
      .i_rd_addr({head_r, i_rd_word[MGMT_WORD_W-1]}),
      .o_rd_data(ram_rdata)
  );

  // Judge the read when it is issued
  // Words past the head packet, and every word of an empty queue, read as 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_word_r  <= '0;
    end else if (i_rd_issue) begin
      rd_valid_r <= (count_r != '0) && ({2'b00, i_rd_word, 2'b00} < {1'b0, length_r[head_r]});
      rd_word_r  <= i_rd_word[MGMT_WORD_W-2:0];
    end
  end

  assign ram_words = ram_rdata;
  assign o_rd_data = rd_valid_r ? ram_words[rd_word_r] : '0;

  // Status of the head packet
  always_comb begin
    o_status = '0;
    o_status[MRX_COUNT_W-1:0] = count_r;
    if (count_r != '0) begin
      o_status[MRX_PORT_LSB+:PORT_W]     = source_r[head_r];
      o_status[MGMT_LEN_LSB+:MGMT_LEN_W] = length_r[head_r];
      o_status[MRX_STOMPED]              = stomped_r[head_r];
    end
  end

  assign o_nonempty = (count_r != '0);

  // Assertions
`ifndef SYNTHESIS
  a_head_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_pop)
  else $error("column head not taken");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= MRX_COUNT_W'(MRX_SLOTS))
  else $error("queue count %0d past %0d slots", count_r, MRX_SLOTS);

  a_packet_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && !filling_r && !dropping_r |-> beat_sb_r.start)
  else $error("beat outside a packet on the management column");

  a_no_start_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && (filling_r || dropping_r) |-> !beat_sb_r.start)
  else $error("start beat inside a packet on the management column");

  a_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && filling_r && fill_beat_r |-> beat_sb_r.start)
  else $error("management packet longer than two beats");

  a_drop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_nxt |-> count_r == MRX_COUNT_W'(MRX_SLOTS))
  else $error("packet dropped with room in the queue");

  a_commit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> count_r < MRX_COUNT_W'(MRX_SLOTS) || pop)
  else $error("packet committed to a full queue");
`endif

endmodule
