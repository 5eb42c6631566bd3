// Input buffer free cell maps
module iw_ibuf_free
  import iw_pkg::*;
#(
    parameter  int NUM_FREES  = 4,
    localparam int BANK_IDX_W = CELL_W - BANK_W,
    localparam int COUNT_W    = BANK_IDX_W + 1,
    localparam int TOTAL_W    = CELL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation of a bank's candidate cell
    input  logic [NUM_BANKS-1:0]              i_alloc,
    output logic [NUM_BANKS-1:0][ CELL_W-1:0] o_cand,
    output logic [NUM_BANKS-1:0]              o_cand_valid,
    output logic [NUM_BANKS-1:0][COUNT_W-1:0] o_count_vis,
    output logic [        TOTAL_W-1:0]        o_free_vis,

    // Cells returned
    input logic [NUM_FREES-1:0]             i_free,
    input logic [NUM_FREES-1:0][CELL_W-1:0] i_free_cell
);

  typedef logic [BANK_CELLS-1:0] map_t;

  // Find the lowest set bit with a binary tree
  function automatic logic [BANK_IDX_W:0] lowest_set(input map_t bits);
    map_t                                  found;
    logic [BANK_CELLS-1:0][BANK_IDX_W-1:0] index;
    found = bits;
    for (int node = 0; node < BANK_CELLS; node++) begin
      index[node] = BANK_IDX_W'(node);
    end
    for (int level = 0; level < BANK_IDX_W; level++) begin
      for (int node = 0; node < (BANK_CELLS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  map_t [NUM_BANKS-1:0]                 map_r;
  map_t [NUM_BANKS-1:0]                 map_nxt;
  map_t [NUM_BANKS-1:0]                 free_mask;
  map_t [NUM_BANKS-1:0]                 cand_mask;
  logic [NUM_BANKS-1:0][BANK_IDX_W-1:0] cand_r;
  logic [NUM_BANKS-1:0][BANK_IDX_W-1:0] cand_nxt;
  logic [NUM_BANKS-1:0]                 cand_valid_r;
  logic [NUM_BANKS-1:0]                 cand_valid_nxt;
  logic [NUM_BANKS-1:0][   COUNT_W-1:0] count_r;
  logic [NUM_BANKS-1:0][   COUNT_W-1:0] count_nxt;
  logic [NUM_BANKS-1:0][   COUNT_W-1:0] count_vis_r;
  logic [NUM_BANKS-1:0][   COUNT_W-1:0] count_vis_nxt;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_IDX_W:0] search;
      logic [ COUNT_W-1:0] returned;

      // Collect the returned cells of this bank
      free_mask[b] = '0;
      returned = '0;
      for (int f = 0; f < NUM_FREES; f++) begin
        if (i_free[f] && (i_free_cell[f][CELL_W-1-:BANK_W] == BANK_W'(b))) begin
          free_mask[b][i_free_cell[f][BANK_IDX_W-1:0]] = 1'b1;
          returned = returned + COUNT_W'(1);
        end
      end

      // Take the candidate out of the map
      cand_mask[b] = '0;
      cand_mask[b][cand_r[b]] = cand_valid_r[b];
      map_nxt[b] = (map_r[b] & ~(cand_mask[b] &{BANK_CELLS{i_alloc[b]}})) | free_mask[b];

      // Pick the next candidate
      // Cells returned in this cycle join the search one cycle later.
      search = lowest_set(map_r[b] & ~cand_mask[b]);
      if (i_alloc[b] || !cand_valid_r[b]) begin
        cand_nxt[b]       = search[BANK_IDX_W-1:0];
        cand_valid_nxt[b] = search[BANK_IDX_W];
      end else begin
        cand_nxt[b]       = cand_r[b];
        cand_valid_nxt[b] = 1'b1;
      end

      // Count the free cells, and those the candidate search sees
      count_vis_nxt[b] = count_r[b] - COUNT_W'(i_alloc[b]);
      count_nxt[b] = count_vis_nxt[b] + returned;
    end
  end

  // Sum the counts that the search sees over the banks
  // The sum is taken from the counts before this cycle's allocation, which
  // takes one cell at most, so the late allocation only picks one of two sums.
  logic [TOTAL_W-1:0] free_all;
  logic [TOTAL_W-1:0] free_vis_r;
  logic [TOTAL_W-1:0] free_vis_nxt;

  always_comb begin
    free_all = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_all = free_all + TOTAL_W'(count_r[b]);
    end
    free_vis_nxt = (i_alloc != '0) ? free_all - TOTAL_W'(1) : free_all;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r        <= '1;
      cand_r       <= '0;
      cand_valid_r <= '1;
      count_r      <= {NUM_BANKS{COUNT_W'(BANK_CELLS)}};
      count_vis_r  <= {NUM_BANKS{COUNT_W'(BANK_CELLS)}};
      free_vis_r   <= TOTAL_W'(NUM_BANKS * BANK_CELLS);
    end else begin
      map_r        <= map_nxt;
      cand_r       <= cand_nxt;
      cand_valid_r <= cand_valid_nxt;
      count_r      <= count_nxt;
      count_vis_r  <= count_vis_nxt;
      free_vis_r   <= free_vis_nxt;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_cand[b] = {BANK_W'(b), cand_r[b]};
    end
  end

  assign o_cand_valid = cand_valid_r;
  assign o_count_vis  = count_vis_r;
  assign o_free_vis   = free_vis_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_alloc_free_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc[b] |-> cand_valid_r[b] && map_r[b][cand_r[b]])
    else $error("bank %0d: cell %0d allocated while not free", b, cand_r[b]);

    a_cand_matches_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r[b] == (count_vis_r[b] != '0))
    else
      $error(
          "bank %0d: candidate valid %0b with %0d free cells seen",
          b,
          cand_valid_r[b],
          count_vis_r[b]
      );

    a_count_matches_map :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[b] == COUNT_W'($countones(
        map_r[b]
    )))
    else $error("bank %0d: free count %0d does not match the map", b, count_r[b]);
  end

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_alloc))
  else $error("%0d cells allocated in one cycle", $countones(i_alloc));

  logic [TOTAL_W-1:0] vis_sum;

  always_comb begin
    vis_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      vis_sum = vis_sum + TOTAL_W'(count_vis_r[b]);
    end
  end

  a_free_vis_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_vis_r == vis_sum)
  else $error("%0d free cells seen, not the sum %0d of the banks' counts", free_vis_r, vis_sum);

  for (genvar f = 0; f < NUM_FREES; f++) begin : g_free_checks
    a_free_of_used_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free[f] |-> !map_r[i_free_cell[f][CELL_W-1-:BANK_W]][i_free_cell[f][BANK_IDX_W-1:0]])
    else $error("cell %0d freed while free", i_free_cell[f]);

    for (genvar g = f + 1; g < NUM_FREES; g++) begin : g_pair
      a_free_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free[f] && i_free[g] |-> i_free_cell[f] != i_free_cell[g])
      else $error("cell %0d freed twice in one cycle", i_free_cell[f]);
    end
  end
`endif

endmodule
