// Input buffer stranded packet groups
module iw_ibuf_strand
  import iw_pkg::*;
#(
    parameter  int NUM_PORTS     = 32,
    parameter  int SHARED_GROUPS = 8,
    localparam int NUM_GROUPS    = NUM_PORTS + SHARED_GROUPS,
    localparam int GROUP_W       = $clog2(NUM_GROUPS),
    localparam int TAG_W         = GROUP_W + 2,
    localparam int COUNT_W       = CELL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Packet queued, and the group tag it is stored with
    input  logic                 i_push,
    input  cand_t [NUM_CAND-1:0] i_push_cand,
    output logic  [   TAG_W-1:0] o_push_tag,

    // Head taken by the window, and head of a retired group freed
    input logic             i_pop,
    input logic [TAG_W-1:0] i_pop_tag,
    input logic             i_dead,
    input logic [TAG_W-1:0] i_dead_tag,

    // Current epoch of each group; a queued tag of another epoch is retired
    output logic [NUM_GROUPS-1:0] o_epoch,

    // Drain state of each output
    input logic [NUM_PORTS-1:0] i_drain,

    // Group retired in this cycle
    output logic               o_retire_valid,
    output logic [COUNT_W-1:0] o_retire_count
);

  // Groups 0 to NUM_PORTS-1 hold packets for one output; the rest are shared by
  // packets with one set of candidate outputs
  typedef struct packed {
    logic               valid;
    logic               epoch;
    logic [GROUP_W-1:0] group;
  } tag_t;

  localparam int SHARED_W = $clog2(SHARED_GROUPS);

  logic [   NUM_GROUPS-1:0][  COUNT_W-1:0] count_r;
  logic [   NUM_GROUPS-1:0][  COUNT_W-1:0] count_nxt;
  logic [   NUM_GROUPS-1:0][  COUNT_W-1:0] dead_r;
  logic [   NUM_GROUPS-1:0][  COUNT_W-1:0] dead_nxt;
  logic [   NUM_GROUPS-1:0]                epoch_r;
  logic [SHARED_GROUPS-1:0]                used_r;
  logic [SHARED_GROUPS-1:0]                used_nxt;
  logic [SHARED_GROUPS-1:0][NUM_PORTS-1:0] mask_r;
  tag_t                                    pop_tag;
  tag_t                                    dead_tag;
  tag_t                                    push_tag;

  assign pop_tag  = tag_t'(i_pop_tag);
  assign dead_tag = tag_t'(i_dead_tag);

  // Collect the candidate outputs
  logic [NUM_PORTS-1:0] push_mask;
  logic                 push_local;
  logic                 push_single;
  logic                 first_found;
  logic [   PORT_W-1:0] first_port;

  always_comb begin
    push_mask   = '0;
    push_local  = 1'b0;
    push_single = 1'b1;
    first_found = 1'b0;
    first_port  = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (i_push_cand[k].valid) begin
        if (i_push_cand[k].port < PORT_W'(NUM_PORTS)) begin
          push_mask = push_mask | (NUM_PORTS'(1) << i_push_cand[k].port);
        end else begin
          push_local = 1'b1;
        end
        if (!first_found) begin
          first_port = i_push_cand[k].port;
        end else if (i_push_cand[k].port != first_port) begin
          push_single = 1'b0;
        end
        first_found = 1'b1;
      end
    end
  end

  // Find the shared group of the mask, or a free one
  logic [SHARED_GROUPS-1:0] match;
  logic [     SHARED_W-1:0] match_idx;
  logic [     SHARED_W-1:0] free_idx;
  logic                     free_found;

  always_comb begin
    match_idx  = '0;
    free_idx   = '0;
    free_found = 1'b0;
    for (int s = 0; s < SHARED_GROUPS; s++) begin
      match[s] = used_r[s] && (mask_r[s] == push_mask);
    end
    for (int s = SHARED_GROUPS - 1; s >= 0; s--) begin
      if (match[s]) begin
        match_idx = SHARED_W'(s);
      end
      if (!used_r[s]) begin
        free_idx   = SHARED_W'(s);
        free_found = 1'b1;
      end
    end
  end

  // Choose one group to retire: every output of its mask drains
  logic [NUM_GROUPS-1:0] eligible;
  logic                  retire;
  logic [   GROUP_W-1:0] retire_group;
  logic [   COUNT_W-1:0] retire_count;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic covered;
      if (g < NUM_PORTS) begin
        covered = i_drain[g];
      end else begin
        covered = used_r[g-NUM_PORTS] && ((mask_r[g-NUM_PORTS] & ~i_drain) == '0);
      end
      eligible[g] = covered && (count_r[g] != '0) && (dead_r[g] == '0);
    end
    retire_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (eligible[g]) begin
        retire_group = GROUP_W'(g);
      end
    end
    retire = eligible != '0;
    retire_count = count_r[retire_group]
        - COUNT_W'(i_pop && pop_tag.valid && (pop_tag.group == retire_group));
  end

  // Tag the pushed packet; one pushed into a retiring group takes the new epoch
  // The epochs are read through a copy padded to every value of a group field.
  logic [   2**GROUP_W-1:0] epoch_all;
  logic                     alloc;
  logic [SHARED_GROUPS-1:0] alloc_at;

  assign epoch_all = (2 ** GROUP_W)'(epoch_r);

  always_comb begin
    push_tag = '0;
    alloc    = 1'b0;
    alloc_at = '0;
    if (i_push && (push_mask != '0) && !push_local) begin
      if (push_single) begin
        push_tag.valid = 1'b1;
        push_tag.group = GROUP_W'(first_port);
      end else if (match != '0) begin
        push_tag.valid = 1'b1;
        push_tag.group = GROUP_W'(NUM_PORTS) + GROUP_W'(match_idx);
      end else if (free_found) begin
        push_tag.valid = 1'b1;
        push_tag.group = GROUP_W'(NUM_PORTS) + GROUP_W'(free_idx);
        alloc = 1'b1;
        alloc_at[free_idx] = 1'b1;
      end
    end
    push_tag.epoch = epoch_all[push_tag.group] ^ (retire && (retire_group == push_tag.group));
  end

  assign o_push_tag = push_tag;

  // Count queued and retired packets of each group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic push_here;
      logic pop_here;
      logic dead_here;
      push_here = push_tag.valid && (push_tag.group == GROUP_W'(g));
      pop_here = i_pop && pop_tag.valid && (pop_tag.group == GROUP_W'(g));
      dead_here = i_dead && dead_tag.valid && (dead_tag.group == GROUP_W'(g));
      count_nxt[g] = count_r[g] + COUNT_W'(push_here) - COUNT_W'(pop_here);
      dead_nxt[g] = dead_r[g] - COUNT_W'(dead_here);
      if (retire && (retire_group == GROUP_W'(g))) begin
        count_nxt[g] = COUNT_W'(push_here);
        dead_nxt[g]  = retire_count;
      end
    end
    for (int s = 0; s < SHARED_GROUPS; s++) begin
      used_nxt[s] = alloc_at[s]
          || (used_r[s] && ((count_nxt[NUM_PORTS+s] != '0) || (dead_nxt[NUM_PORTS+s] != '0)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      dead_r  <= '0;
      epoch_r <= '0;
      used_r  <= '0;
    end else begin
      count_r <= count_nxt;
      dead_r  <= dead_nxt;
      used_r  <= used_nxt;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (retire && (retire_group == GROUP_W'(g))) begin
          epoch_r[g] <= !epoch_r[g];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      mask_r[free_idx] <= push_mask;
    end
  end

  assign o_epoch        = epoch_r;
  assign o_retire_valid = retire;
  assign o_retire_count = retire_count;

  // Assertions
`ifndef SYNTHESIS
  a_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && pop_tag.valid |-> (pop_tag.epoch == epoch_r[pop_tag.group]) && (count_r[pop_tag.group] != '0))
  else $error("pop of group %0d with no live packet", pop_tag.group);

  a_dead_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dead |-> dead_tag.valid && (dead_tag.epoch != epoch_r[dead_tag.group]) && (dead_r[dead_tag.group] != '0))
  else $error("retired head of group %0d that holds none", dead_tag.group);

  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pop && pop_tag.valid |-> 32'(pop_tag.group) < NUM_GROUPS)
    and (push_tag.valid |-> 32'(push_tag.group) < NUM_GROUPS))
  else $error("group tag out of range");
`endif

endmodule
