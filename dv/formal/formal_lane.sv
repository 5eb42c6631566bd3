// Window lane proof harness
module formal_lane
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,

    input logic [3:0] i_drain,
    input logic [4:0] i_out_avail,

    input logic              i_slow_valid,
    input logic [CELL_W-1:0] i_slow_head,
    input logic              i_bad_valid,
    input logic              i_bad_seq,
    input logic [CELL_W-1:0] i_bad_head,

    input logic  i_fill,
    input desc_t i_fill_desc,

    input logic              i_commit,
    input logic [SLOT_W-1:0] i_commit_slot,
    input logic [CAND_W-1:0] i_commit_cand,

    input logic [SLOTS-1:0] i_disc,

    output req_t o_req
);

  localparam int NUM_PORTS = 4;

  logic                              has_free;
  logic  [SLOTS-1:0][   GEN_W-1:0]   slot_gen;
  logic  [SLOTS-1:0]                 slot_live;
  logic  [SLOTS-1:0]                 disc_req;
  logic  [SLOTS-1:0]                 disc_bad;
  disc_e [SLOTS-1:0]                 disc_reason;
  logic  [SLOTS-1:0][  CELL_W-1:0]   slot_head;

  // Lane at four ports with the time base and both age limits at zero
  // A zero limit turns the head-of-queue and lifetime discards off, so discards
  // here come from bad verdicts and drained outputs only.
  iw_order_lane #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(1)
  ) u_lane (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst   (i_port_rst),
      .i_port       ('0),
      .i_lane       ('0),
      .i_hoq_limit  ('0),
      .i_lifetime   ('0),
      .i_time       ('0),
      .i_drain      (i_drain),
      .i_out_avail  (i_out_avail),
      .i_slow_valid (i_slow_valid),
      .i_slow_head  (i_slow_head),
      .i_bad_valid  (i_bad_valid),
      .i_bad_seq    (i_bad_seq),
      .i_bad_head   (i_bad_head),
      .o_has_free   (has_free),
      .i_fill       (i_fill),
      .i_fill_desc  (i_fill_desc),
      .i_commit     (i_commit),
      .i_commit_slot(i_commit_slot),
      .i_commit_cand(i_commit_cand),
      .o_req        (o_req),
      .o_slot_gen   (slot_gen),
      .o_slot_live  (slot_live),
      .o_disc_req   (disc_req),
      .o_disc_bad   (disc_bad),
      .o_disc_reason(disc_reason),
      .o_slot_head  (slot_head),
      .i_disc       (i_disc)
  );

  // Mark the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Keep the requests of the last two cycles, the generations and the reset
  // The request two cycles back is the one whose outcome is due now.
  req_t                        req_prev_r;
  req_t                        req_due_r;
  logic [SLOTS-1:0][GEN_W-1:0] gen_prev_r;
  logic                        reset_prev_r;

  always_ff @(posedge i_clk) begin
    reset_prev_r <= !i_rst_n || i_port_rst;
    gen_prev_r   <= slot_gen;
    if (!i_rst_n || i_port_rst) begin
      req_prev_r <= '0;
      req_due_r  <= '0;
    end else begin
      req_prev_r <= o_req;
      req_due_r  <= req_prev_r;
    end
  end

  // Take the bid and urgency flags from inside the lane
  // The lane has no port that shows which slots can bid, so the checker reads
  // offer_ok and urgent_r by name and counts the passes itself.
  formal_lane_checks u_checks (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst   (i_port_rst),
      .i_first      (first_r),
      .i_lane       ('0),
      .i_fill       (i_fill),
      .i_fill_desc  (i_fill_desc),
      .i_has_free   (has_free),
      .i_commit     (i_commit),
      .i_commit_slot(i_commit_slot),
      .i_commit_cand(i_commit_cand),
      .i_disc       (i_disc),
      .i_disc_req   (disc_req),
      .i_req        (o_req),
      .i_req_due    (req_due_r),
      .i_slot_live  (slot_live),
      .i_slot_gen   (slot_gen),
      .i_gen_prev   (gen_prev_r),
      .i_reset_prev (reset_prev_r),
      .i_can_bid    (u_lane.offer_ok),
      .i_urgent     (u_lane.urgent_r)
  );

endmodule
