// Allocator accept of one input
module iw_alloc_accept
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int NUM_OUTS  = NUM_PORTS + 1
) (
    input logic [NUM_OUTS-1:0]             i_grant,
    input logic [NUM_OUTS-1:0][LANE_W-1:0] i_lane,
    input logic [NUM_OUTS-1:0][RANK_W-1:0] i_rank,
    input logic [         2:0]             i_lane_ptr,

    output logic [ NUM_OUTS-1:0] o_accept,
    output logic [NUM_LANES-1:0] o_lane
);

  localparam int NUM_DATA_LANES = NUM_LANES - 1;
  localparam int NUM_RANKS = 2 ** RANK_W;

  logic [      NUM_OUTS-1:0][NUM_LANES-1:0] lane_hot;
  logic [     NUM_LANES-1:0]                granted;
  logic [NUM_DATA_LANES-1:0]                data_pick;
  logic [      NUM_OUTS-1:0]                sel;
  logic [     NUM_RANKS-1:0]                rank_any;
  logic [     NUM_RANKS-1:0]                rank_pick;

  // Find the lanes with grants
  always_comb begin
    granted = '0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_hot[o][l] = i_grant[o] && (i_lane[o] == LANE_W'(l));
      end
      granted = granted | lane_hot[o];
    end
  end

  // Take the management lane, then the lane the pointer favours
  iw_alloc_pick #(
      .N(NUM_DATA_LANES)
  ) u_lane_pick (
      .i_req  (granted[NUM_DATA_LANES-1:0]),
      .i_ptr  (i_lane_ptr),
      .o_grant(data_pick)
  );

  assign o_lane = granted[MGMT_LANE] ? NUM_LANES'(1) << MGMT_LANE : {1'b0, data_pick};

  // Among that packet's grants, take the best ranked candidate
  always_comb begin
    rank_any = '0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      sel[o] = (lane_hot[o] & o_lane) != '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_any[r] = rank_any[r] || (sel[o] && (i_rank[o] == RANK_W'(r)));
      end
    end
    rank_pick = rank_any & ~(rank_any << 1) & ~(rank_any << 2) & ~(rank_any << 3);
    for (int o = 0; o < NUM_OUTS; o++) begin
      o_accept[o] = sel[o] && rank_pick[i_rank[o]];
    end
  end

  // Output checks
  always_comb begin
    a_accept_granted :
    assert final ($isunknown(
        {i_grant, i_lane, i_rank, i_lane_ptr}
    ) || ($onehot0(
        o_accept
    ) && ((o_accept & ~i_grant) == '0) && $onehot0(
        o_lane
    )))
    else $error("accept %b is not a single grant of %b", o_accept, i_grant);

    a_accept_when_granted :
    assert final ($isunknown(
        {i_grant, i_lane, i_rank, i_lane_ptr}
    ) || (i_grant == '0) || (o_accept != '0))
    else $error("grants %b but no accept", i_grant);
  end

endmodule
