// Forwarding-table copy
module iw_fwd_table
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup read
    input  logic                       i_rd_en,
    input  logic       [FWD_ROW_W-1:0] i_rd_row,
    output fwd_entry_t [FWD_BANKS-1:0] o_rd_entry,
    output logic       [FWD_BANKS-1:0] o_rd_single,
    output logic       [FWD_BANKS-1:0] o_rd_double,

    // Write broadcast
    input logic                         i_wr_en,
    input logic       [FWD_INDEX_W-1:0] i_wr_index,
    input fwd_entry_t                   i_wr_entry,

    // Software read of this copy
    input  logic                         i_cpu_rd_req,
    input  logic       [FWD_INDEX_W-1:0] i_cpu_rd_index,
    output logic                         o_cpu_rd_ack,
    output fwd_entry_t                   o_cpu_rd_entry,
    output logic                         o_cpu_rd_single,
    output logic                         o_cpu_rd_double,

    // Status and events
    output logic o_init_done,
    output logic o_ecc_single,
    output logic o_ecc_double
);

  localparam int TABLE_BANK_W = $clog2(FWD_BANKS);
  localparam logic [FWD_ROW_W-1:0] LAST_ROW = FWD_ROW_W'(FWD_ROWS - 1);

  // Initialization sweep
  logic                                                       init_done_r;
  logic                                                       init_done_nxt;
  logic       [ FWD_ROW_W-1:0]                                sweep_row_r;
  logic       [ FWD_ROW_W-1:0]                                sweep_row_nxt;

  // Write port
  fwd_entry_t                                                 enc_entry;
  logic       [FWD_CODE_W-1:0]                                wr_code;
  (* dont_touch *)
  logic       [ FWD_BANKS-1:0][               FWD_ROW_W-1:0]  wr_row;
  logic       [ FWD_BANKS-1:0]                                wr_bank_en;

  // Read port
  logic                                                       cpu_issue;
  logic                                                       lkp_issue;
  logic       [ FWD_BANKS-1:0]                                rd_bank_en;
  (* dont_touch *)
  logic       [ FWD_BANKS-1:0][               FWD_ROW_W-1:0]  rd_row;
  logic       [ FWD_BANKS-1:0][               FWD_CODE_W-1:0] rd_code;
  fwd_entry_t [ FWD_BANKS-1:0]                                dec_entry;
  logic       [ FWD_BANKS-1:0]                                dec_single;
  logic       [ FWD_BANKS-1:0]                                dec_double;
  logic       [ FWD_BANKS-1:0][secded_par_w(FWD_ENTRY_W)-1:0] dec_syndrome;
  logic                                                       unused_syndrome;

  // Read pipeline
  logic                                                       rd_lkp_r;
  logic                                                       rd_cpu_r;
  logic       [    TABLE_BANK_W-1:0]                                rd_cpu_bank_r;
  logic       [    TABLE_BANK_W-1:0]                                cpu_bank;
  logic                                                       cpu_busy_r;
  logic                                                       cpu_busy_nxt;

  // Outputs
  fwd_entry_t [ FWD_BANKS-1:0]                                rd_entry_r;
  logic       [ FWD_BANKS-1:0]                                rd_single_r;
  logic       [ FWD_BANKS-1:0]                                rd_double_r;
  logic                                                       ecc_single_r;
  logic                                                       ecc_double_r;
  logic                                                       cpu_ack_r;
  fwd_entry_t                                                 cpu_entry_r;
  logic                                                       cpu_single_r;
  logic                                                       cpu_double_r;

  // Step the sweep one row a cycle
  always_comb begin
    init_done_nxt = init_done_r;
    sweep_row_nxt = sweep_row_r;
    if (!init_done_r) begin
      sweep_row_nxt = sweep_row_r + FWD_ROW_W'(1);
      if (sweep_row_r == LAST_ROW) begin
        init_done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_row_r <= '0;
    end else begin
      init_done_r <= init_done_nxt;
      sweep_row_r <= sweep_row_nxt;
    end
  end

  // Encode the write, or an invalid entry during the sweep
  assign enc_entry = init_done_r ? i_wr_entry : '0;

  iw_secded_enc #(
      .DATA_W(FWD_ENTRY_W)
  ) u_enc (
      .i_data(enc_entry),
      .o_code(wr_code)
  );

  // Steer the write to its bank, or to every bank during the sweep
  // Each bank takes its own copy of the row, because one driver of all 32
  // address pins took over 1,100 ps before layout buffers it.
  always_comb begin
    for (int k = 0; k < FWD_BANKS; k++) begin
      wr_row[k]     = init_done_r ? i_wr_index[FWD_INDEX_W-1:TABLE_BANK_W] : sweep_row_r;
      wr_bank_en[k] = !init_done_r || (i_wr_en && (i_wr_index[TABLE_BANK_W-1:0] == TABLE_BANK_W'(k)));
    end
  end

  // Give a software read the port in a cycle without a lookup
  assign lkp_issue = i_rd_en && init_done_r;
  assign cpu_issue = i_cpu_rd_req && !cpu_busy_r && !i_rd_en && init_done_r;
  assign cpu_bank  = i_cpu_rd_index[TABLE_BANK_W-1:0];

  // Copy the read row for each bank, as for the write
  always_comb begin
    for (int k = 0; k < FWD_BANKS; k++) begin
      rd_row[k]     = i_rd_en ? i_rd_row : i_cpu_rd_index[FWD_INDEX_W-1:TABLE_BANK_W];
      rd_bank_en[k] = lkp_issue || (cpu_issue && (cpu_bank == TABLE_BANK_W'(k)));
    end
  end

  // Block a second read until the request drops after its acknowledge
  assign cpu_busy_nxt = cpu_issue || (cpu_busy_r && i_cpu_rd_req);

  // Banks
  for (genvar k = 0; k < FWD_BANKS; k++) begin : g_bank
    iw_ram_1r1w #(
        .DEPTH(FWD_ROWS),
        .WIDTH(FWD_CODE_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_bank_en[k]),
        .i_wr_addr(wr_row[k]),
        .i_wr_data(wr_code),
        .i_rd_en  (rd_bank_en[k]),
        .i_rd_addr(rd_row[k]),
        .o_rd_data(rd_code[k])
    );

    iw_secded_dec #(
        .DATA_W(FWD_ENTRY_W)
    ) u_dec (
        .i_code    (rd_code[k]),
        .o_data    (dec_entry[k]),
        .o_single  (dec_single[k]),
        .o_double  (dec_double[k]),
        .o_syndrome(dec_syndrome[k])
    );
  end

  // Syndromes are not logged per entry
  assign unused_syndrome = ^dec_syndrome;

  // Track what each read was for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lkp_r      <= 1'b0;
      rd_cpu_r      <= 1'b0;
      rd_cpu_bank_r <= '0;
      cpu_busy_r    <= 1'b0;
    end else begin
      rd_lkp_r      <= i_rd_en;
      rd_cpu_r      <= cpu_issue;
      rd_cpu_bank_r <= cpu_bank;
      cpu_busy_r    <= cpu_busy_nxt;
    end
  end

  // Register lookup results
  // A lookup issued during the sweep reads as invalid entries without errors.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_entry_r   <= '0;
      rd_single_r  <= '0;
      rd_double_r  <= '0;
      ecc_single_r <= 1'b0;
      ecc_double_r <= 1'b0;
    end else begin
      for (int k = 0; k < FWD_BANKS; k++) begin
        rd_entry_r[k]  <= (rd_lkp_r && init_done_r) ? dec_entry[k] : '0;
        rd_single_r[k] <= rd_lkp_r && init_done_r && dec_single[k];
        rd_double_r[k] <= rd_lkp_r && init_done_r && dec_double[k];
      end
      ecc_single_r <= rd_lkp_r && init_done_r && (|dec_single);
      ecc_double_r <= rd_lkp_r && init_done_r && (|dec_double);
    end
  end

  // Register software read results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpu_ack_r    <= 1'b0;
      cpu_entry_r  <= '0;
      cpu_single_r <= 1'b0;
      cpu_double_r <= 1'b0;
    end else begin
      cpu_ack_r <= rd_cpu_r;
      if (rd_cpu_r) begin
        cpu_entry_r  <= dec_entry[rd_cpu_bank_r];
        cpu_single_r <= dec_single[rd_cpu_bank_r];
        cpu_double_r <= dec_double[rd_cpu_bank_r];
      end
    end
  end

  assign o_rd_entry      = rd_entry_r;
  assign o_rd_single     = rd_single_r;
  assign o_rd_double     = rd_double_r;
  assign o_cpu_rd_ack    = cpu_ack_r;
  assign o_cpu_rd_entry  = cpu_entry_r;
  assign o_cpu_rd_single = cpu_single_r;
  assign o_cpu_rd_double = cpu_double_r;
  assign o_init_done     = init_done_r;
  assign o_ecc_single    = ecc_single_r;
  assign o_ecc_double    = ecc_double_r;

  // Assertions
  a_write_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> init_done_r)
  else $error("table write during the initialization sweep");

  a_cpu_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_cpu_r || cpu_ack_r |-> i_cpu_rd_req)
  else $error("software read request dropped before its acknowledge");

  a_one_read_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lkp_issue && cpu_issue))
  else $error("lookup and software read in one cycle");

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpu_ack_r |=> !cpu_ack_r)
  else $error("software read acknowledge longer than one cycle");

  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_single_r & rd_double_r) == '0)
  else $error("single and double error on one entry");

endmodule
