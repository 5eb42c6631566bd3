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

    // Group of the head taken by the window, and head of a retired group freed
    input logic [NUM_GROUPS-1:0] i_pop_group,
    input logic                  i_dead,
    input logic [TAG_W-1:0] i_dead_tag,

    // Descriptor removed after its bad verdict
    input logic             i_remove,
    input logic [TAG_W-1:0] i_remove_tag,

    // Current epoch of each group; a queued tag of another epoch is retired
    output logic [NUM_GROUPS-1:0] o_epoch,

    // Drain state of each output
    input logic [NUM_PORTS-1:0] i_drain,

    // Group retired in this cycle
    output logic               o_retire_valid,
    output logic [COUNT_W-1:0] o_retire_count
);

  // Groups 0 to NUM_PORTS-1 hold packets for one output; the rest are shared by
  // packets whose candidate outputs all lie in the group's mask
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
  tag_t                                    dead_tag;
  tag_t                                    push_tag;
  tag_t                                    remove_tag;
  logic                                    remove_live;
  logic                                    remove_dead;

  assign dead_tag = tag_t'(i_dead_tag);
  assign remove_tag = tag_t'(i_remove_tag);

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

  // Find the shared group of the mask, a free one, or one whose mask covers it
  // With every group in use, a mask that no group covers widens the last group.
  // A group retires only when every output of its mask drains, so a packet is
  // never counted before its own outputs drain, though it may be counted later.
  localparam int MERGE_IDX = SHARED_GROUPS - 1;

  logic [SHARED_GROUPS-1:0] match;
  logic [SHARED_GROUPS-1:0] covers;
  logic [SHARED_GROUPS-1:0] covers_first;
  logic [     SHARED_W-1:0] free_idx;
  logic                     free_found;

  always_comb begin
    free_idx    = '0;
    free_found  = 1'b0;
    covers_first = '0;
    for (int s = 0; s < SHARED_GROUPS; s++) begin
      match[s]  = used_r[s] && (mask_r[s] == push_mask);
      covers[s] = used_r[s] && ((mask_r[s] & push_mask) == push_mask);
    end
    for (int s = SHARED_GROUPS - 1; s >= 0; s--) begin
      if (covers[s]) begin
        covers_first    = '0;
        covers_first[s] = 1'b1;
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
  logic [   COUNT_W-1:0] retire_kept;
  logic [NUM_GROUPS-1:0] retire_pick;
  logic                  retire_popped;
  logic                  retire_left;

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
    retire_kept = count_r[retire_group]
        - COUNT_W'(remove_live && (remove_tag.group == retire_group));
    retire_pick = '0;
    retire_pick[retire_group] = 1'b1;
    retire_popped = (i_pop_group & retire_pick) != '0;
    retire_count = retire_popped ? retire_kept - COUNT_W'(1) : retire_kept;
    retire_left = retire_popped ? (retire_kept != COUNT_W'(1)) : (retire_kept != '0);
  end

  // Tag the pushed packet; one pushed into a retiring group takes the new epoch
  // The group is chosen as a one-hot vector and its epoch is read in parallel
  // from the single output and the shared groups, so that the late candidate
  // fields pass no encoder and no wide multiplexer on their way to the counts and
  // the lane queue tags. A free group never retires.
  logic [   2**GROUP_W-1:0] epoch_all;
  logic [   NUM_GROUPS-1:0] retire_at;
  logic [    2**PORT_W-1:0] single_at;
  logic                     push_tagged;
  logic                     push_shared;
  logic                     push_alloc;
  logic                     push_cover;
  logic                     push_widen;
  logic [SHARED_GROUPS-1:0] shared_at;
  logic [     SHARED_W-1:0] shared_idx;
  logic [   NUM_GROUPS-1:0] push_at;
  logic                     flip_single;
  logic                     epoch_single;
  logic                     epoch_shared;
  logic [SHARED_GROUPS-1:0] alloc_at;

  assign epoch_all = (2 ** GROUP_W)'(epoch_r);

  // Take a removed descriptor out as a pop, or as a retired head once its group retired
  assign remove_live = i_remove && remove_tag.valid && (remove_tag.epoch == epoch_all[remove_tag.group]);
  assign remove_dead = i_remove && remove_tag.valid && (remove_tag.epoch != epoch_all[remove_tag.group]);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      retire_at[g] = retire && (retire_group == GROUP_W'(g));
    end
    single_at = '0;
    single_at[first_port] = 1'b1;
    push_tagged = i_push && (push_mask != '0) && !push_local;
    push_shared = push_tagged && !push_single;
    push_alloc = push_shared && (match == '0) && free_found;
    push_cover = push_shared && (match == '0) && !free_found && (covers != '0);
    push_widen = push_shared && (match == '0) && !free_found && (covers == '0);
    alloc_at = '0;
    alloc_at[free_idx] = push_alloc;
    shared_at = ({SHARED_GROUPS{push_shared}} & match) | alloc_at
        | ({SHARED_GROUPS{push_cover}} & covers_first);
    shared_at[MERGE_IDX] = shared_at[MERGE_IDX] || push_widen;
    shared_idx = '0;
    for (int k = 0; k < SHARED_GROUPS; k++) begin
      shared_idx = shared_idx | (shared_at[k] ? SHARED_W'(k) : '0);
    end
    for (int g = 0; g < NUM_PORTS; g++) begin
      push_at[g] = push_tagged && push_single && single_at[g];
    end
    for (int k = 0; k < SHARED_GROUPS; k++) begin
      push_at[NUM_PORTS+k] = shared_at[k];
    end
    flip_single = ((2 ** PORT_W)'(retire_at[NUM_PORTS-1:0]) & single_at) != '0;
    epoch_single = epoch_all[first_port[GROUP_W-1:0]] ^ flip_single;
    epoch_shared = (shared_at & (epoch_r[NUM_GROUPS-1:NUM_PORTS]
        ^ retire_at[NUM_GROUPS-1:NUM_PORTS])) != '0;
  end

  always_comb begin
    push_tag = '0;
    if (push_tagged && push_single) begin
      push_tag.valid = 1'b1;
      push_tag.group = GROUP_W'(first_port);
      push_tag.epoch = epoch_single;
    end else if (push_shared) begin
      push_tag.valid = 1'b1;
      push_tag.group = GROUP_W'(NUM_PORTS) + GROUP_W'(shared_idx);
      push_tag.epoch = epoch_shared;
    end
  end

  assign o_push_tag = push_tag;

  // Count queued and retired packets of each group
  // The pop comes last, from the window's commit, so each group forms its next
  // counts with and without a pop, and the group's pop bit picks one.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic               dead_here;
      logic               removed_here;
      logic               removed_dead_here;
      logic [COUNT_W-1:0] count_base;
      logic [COUNT_W-1:0] kept_if_stay;
      logic [COUNT_W-1:0] kept_if_pop;
      logic [COUNT_W-1:0] next_if_stay;
      logic [COUNT_W-1:0] next_if_pop;
      logic               held_if_stay;
      logic               held_if_pop;
      logic [COUNT_W-1:0] dead_kept;
      logic               dead_left;
      dead_here = i_dead && dead_tag.valid && (dead_tag.group == GROUP_W'(g));
      removed_here = remove_live && (remove_tag.group == GROUP_W'(g));
      removed_dead_here = remove_dead && (remove_tag.group == GROUP_W'(g));
      count_base = count_r[g] - COUNT_W'(removed_here);
      kept_if_stay = retire_at[g] ? '0 : count_base;
      kept_if_pop = retire_at[g] ? '0 : count_base - COUNT_W'(1);
      next_if_stay = push_at[g] ? kept_if_stay + COUNT_W'(1) : kept_if_stay;
      next_if_pop = push_at[g] ? kept_if_pop + COUNT_W'(1) : kept_if_pop;
      count_nxt[g] = i_pop_group[g] ? next_if_pop : next_if_stay;
      dead_kept = dead_r[g] - COUNT_W'(dead_here) - COUNT_W'(removed_dead_here);
      dead_nxt[g] = retire_at[g] ? retire_count : dead_kept;
      if (g >= NUM_PORTS) begin
        held_if_stay = push_at[g] || (kept_if_stay != '0);
        held_if_pop = push_at[g] || (kept_if_pop != '0);
        dead_left = retire_at[g] ? retire_left : (dead_kept != '0);
        used_nxt[g-NUM_PORTS] = alloc_at[g-NUM_PORTS] || (used_r[g-NUM_PORTS]
            && ((i_pop_group[g] ? held_if_pop : held_if_stay) || dead_left));
      end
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
      epoch_r <= epoch_r ^ retire_at;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_alloc) begin
      mask_r[free_idx] <= push_mask;
    end
    if (push_widen) begin
      mask_r[MERGE_IDX] <= mask_r[MERGE_IDX] | push_mask;
    end
  end

  assign o_epoch        = epoch_r;
  assign o_retire_valid = retire;
  assign o_retire_count = retire_count;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_GROUPS-1:0] count_held;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      count_held[g] = count_r[g] != '0;
    end
  end

  a_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_pop_group) && ((i_pop_group & ~count_held) == '0))
  else $error("pop of group %b with no live packet", i_pop_group);

  a_dead_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dead |-> dead_tag.valid && (dead_tag.epoch != epoch_r[dead_tag.group]) && (dead_r[dead_tag.group] != '0))
  else $error("retired head of group %0d that holds none", dead_tag.group);

  a_remove_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (remove_live |-> count_r[remove_tag.group] != '0)
    and (remove_dead |-> dead_r[remove_tag.group] != '0)
    and (i_remove && remove_tag.valid |-> 32'(remove_tag.group) < NUM_GROUPS))
  else $error("removed descriptor of group %0d, which holds none", remove_tag.group);

  a_match_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("candidate mask held by more than one group");

  a_push_grouped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && (push_mask != '0) && !push_local |-> push_tag.valid && $onehot(
      push_at
  ))
  else $error("queued packet with candidates has no group");

  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_tag.valid |-> 32'(push_tag.group) < NUM_GROUPS)
  else $error("group tag out of range");
`endif

endmodule
