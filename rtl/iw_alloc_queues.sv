// Commit queues and elastic starts
module iw_alloc_queues
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    parameter  int IN_DEPTH  = 6,
    parameter  int OUT_DEPTH = 6,
    localparam int NUM_OUTS  = NUM_PORTS + 1,
    localparam int IN_CNT_W  = $clog2(IN_DEPTH + 1),
    localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commits
    input logic       [NUM_PORTS-1:0] i_in_push,
    input in_entry_t  [NUM_PORTS-1:0] i_in_entry,
    input logic       [ NUM_OUTS-1:0] i_out_push,
    input out_entry_t [ NUM_OUTS-1:0] i_out_entry,

    // Read engines, resets and downed outputs
    // An input stops starting packets in the first cycle of its reset, because its buffer
    // ignores a start from then on.
    input logic [NUM_PORTS-1:0] i_rd_done,
    input logic [NUM_PORTS-1:0] i_in_rst,
    input logic [ NUM_OUTS-1:0] i_out_down,

    // Starts and flushes to the input buffers
    output start_t [NUM_PORTS-1:0]             o_start,
    output logic   [NUM_PORTS-1:0]             o_drop_valid,
    output logic   [NUM_PORTS-1:0][CELL_W-1:0] o_drop_head,
    output logic   [NUM_PORTS-1:0]             o_disc_flush,

    // Returns of cancelled commits to the transmit links
    output charge_t [NUM_PORTS-1:0] o_refund,

    // Queue state
    output logic [NUM_PORTS-1:0][ IN_CNT_W-1:0] o_in_count,
    output logic [ NUM_OUTS-1:0][OUT_CNT_W-1:0] o_out_count,
    output logic [ NUM_OUTS-1:0]                o_out_flush
);

  localparam int IN_IDX_W = (IN_DEPTH > 1) ? $clog2(IN_DEPTH) : 1;
  localparam int OUT_IDX_W = (OUT_DEPTH > 1) ? $clog2(OUT_DEPTH) : 1;
  localparam int OUT_W = $clog2(NUM_OUTS);

  // Input entries: the packet fields, and where the packet sits in its output queue
  in_entry_t  [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_mem_r;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_valid_r;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_valid_nxt;
  logic       [NUM_PORTS-1:0][ IN_CNT_W-1:0]                in_cnt_r;
  logic       [NUM_PORTS-1:0][ IN_CNT_W-1:0]                in_cnt_nxt;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                in_free_idx;

  // Input resets and free slots widened to every source number, so that any
  // source field indexes inside the array
  logic       [2**PORT_W-1:0]                               in_rst_wide;
  logic       [2**PORT_W-1:0][ IN_IDX_W-1:0]                in_free_wide;

  // Output entries: source, slot at the input, charge fields, and age order
  out_entry_t [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_mem_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0][ IN_IDX_W-1:0] out_islot_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_valid_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_valid_nxt;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_cancel_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0][OUT_DEPTH-1:0] older_r;
  logic       [ NUM_OUTS-1:0][OUT_CNT_W-1:0]                out_cnt_r;
  logic       [ NUM_OUTS-1:0][OUT_CNT_W-1:0]                out_cnt_nxt;
  logic       [ NUM_OUTS-1:0][OUT_IDX_W-1:0]                out_free_idx;

  // Read engines and their expected cycles to the last beat
  logic       [NUM_PORTS-1:0]                               busy_in_r;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]                cur_out_r;
  logic       [ NUM_OUTS-1:0]                               busy_out_r;
  logic       [NUM_PORTS-1:0][  BEATS_W-1:0]                exp_in_r;
  logic       [ NUM_OUTS-1:0][  BEATS_W-1:0]                exp_out_r;
  logic       [NUM_PORTS-1:0]                               in_free;
  logic       [ NUM_OUTS-1:0]                               out_done;
  logic       [ NUM_OUTS-1:0]                               out_freed;

  // Flush of downed outputs
  logic       [ NUM_OUTS-1:0]                               hold_r;
  logic       [ NUM_OUTS-1:0]                               flush;

  // Pairs to start in this cycle (now) and in the next (soon), per input
  logic       [NUM_PORTS-1:0]                               now_valid_r;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]                now_out_r;
  logic       [NUM_PORTS-1:0][OUT_IDX_W-1:0]                now_oslot_r;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                now_islot_r;
  logic       [NUM_PORTS-1:0]                               now_one_r;
  logic       [NUM_PORTS-1:0]                               now_two_r;
  logic       [NUM_PORTS-1:0]                               soon_valid_r;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]                soon_out_r;
  logic       [NUM_PORTS-1:0][OUT_IDX_W-1:0]                soon_oslot_r;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                soon_islot_r;
  logic       [NUM_PORTS-1:0]                               soon_one_r;
  logic       [NUM_PORTS-1:0]                               soon_two_r;
  logic       [NUM_PORTS-1:0][    OUT_W-1:0]                late_ptr_r;
  logic       [NUM_PORTS-1:0][    OUT_W-1:0]                early_ptr_r;

  // Pairing state seen from the outputs
  logic       [ NUM_OUTS-1:0]                               now_at_out;
  logic       [ NUM_OUTS-1:0]                               now_one_out;
  logic       [ NUM_OUTS-1:0]                               now_two_out;
  logic       [ NUM_OUTS-1:0]                               soon_at_out;
  logic       [ NUM_OUTS-1:0]                               soon_one_out;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                locked;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                first_of_src;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                next_of_src;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0][   PORT_W-1:0] entry_src;

  // Predictions: free in the next cycle, and in the one after
  logic       [NUM_PORTS-1:0]                               in_free1;
  logic       [ NUM_OUTS-1:0]                               out_free1;
  logic       [NUM_PORTS-1:0]                               in_free2;
  logic       [ NUM_OUTS-1:0]                               out_free2;

  // Late pairing: second chance for the next cycle; early pairing: first chance for the one after
  logic       [NUM_PORTS-1:0][ NUM_OUTS-1:0]                late_take;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                late_entry;
  logic       [ NUM_OUTS-1:0]                               late_out;
  logic       [NUM_PORTS-1:0][ NUM_OUTS-1:0]                early_take;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                early_entry;
  logic       [ NUM_OUTS-1:0]                               unused_early_out;
  logic       [NUM_PORTS-1:0]                               late_in;
  logic       [NUM_PORTS-1:0]                               early_keep;

  // Starts from the pairs of this cycle
  logic       [NUM_PORTS-1:0]                               start;
  logic       [ NUM_OUTS-1:0]                               out_started;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                start_entry;

  // Drops of flushing outputs, and cancelled entries
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                drop_pick;
  logic       [ NUM_OUTS-1:0]                               drop_any;
  logic       [ NUM_OUTS-1:0][   PORT_W-1:0]                drop_src;
  logic       [ NUM_OUTS-1:0][ IN_IDX_W-1:0]                drop_pick_islot;
  logic       [NUM_PORTS-1:0][ NUM_OUTS-1:0]                drop_offer;
  logic       [NUM_PORTS-1:0][ NUM_OUTS-1:0]                drop_take;
  logic       [NUM_PORTS-1:0][    OUT_W-1:0]                drop_ptr_r;
  logic       [NUM_PORTS-1:0]                               drop;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                drop_islot;
  logic       [ NUM_OUTS-1:0]                               out_dropped;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                cancel_pick;

  // Registered outputs
  start_t     [NUM_PORTS-1:0]                               start_r;
  logic       [NUM_PORTS-1:0]                               drop_r;
  logic       [NUM_PORTS-1:0][   CELL_W-1:0]                drop_head_r;
  charge_t    [NUM_PORTS-1:0]                               refund_r;

  // Lowest free slot of each queue
  assign in_rst_wide  = (2 ** PORT_W)'(i_in_rst);
  assign in_free_wide = (2 ** PORT_W * IN_IDX_W)'(in_free_idx);

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free_idx[i] = '0;
      for (int e = IN_DEPTH - 1; e >= 0; e--) begin
        if (!in_valid_r[i][e]) begin
          in_free_idx[i] = IN_IDX_W'(e);
        end
      end
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_free_idx[o] = '0;
      for (int e = OUT_DEPTH - 1; e >= 0; e--) begin
        if (!out_valid_r[o][e]) begin
          out_free_idx[o] = OUT_IDX_W'(e);
        end
      end
    end
  end

  // Flush an output while it is down and until its queue is empty
  assign flush = i_out_down | hold_r;

  // Find the engines and columns that finish issuing now
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free[i] = (!busy_in_r[i] || i_rd_done[i]) && !i_in_rst[i];
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_done[o]  = 1'b0;
      out_freed[o] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (busy_in_r[i] && (cur_out_r[i] == PORT_W'(o))) begin
          out_done[o]  = out_done[o] || i_rd_done[i];
          out_freed[o] = out_freed[o] || i_in_rst[i];
        end
      end
    end
  end

  // Start the pairs of this cycle whose input and output are both free
  // The pairs were chosen from predicted free times, so this check is all that waits on
  // the read engines in the cycle. A pair also waits while an older packet of its input to
  // its output remains, because an earlier pair of the two may not have started.
  always_comb begin
    out_started = '0;
    start_entry = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic out_ok;
      out_ok = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (now_out_r[i] == PORT_W'(o)) begin
          out_ok = (!busy_out_r[o] || out_done[o]) && !flush[o] && first_of_src[o][now_oslot_r[i]];
        end
      end
      start[i] = now_valid_r[i] && in_free[i] && out_ok;
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (start[i] && (now_out_r[i] == PORT_W'(o))) begin
          out_started[o] = 1'b1;
          start_entry[o][now_oslot_r[i]] = 1'b1;
        end
      end
    end
  end

  // See the pairs from the outputs, and lock their entries
  always_comb begin
    now_at_out   = '0;
    now_one_out  = '0;
    now_two_out  = '0;
    soon_at_out  = '0;
    soon_one_out = '0;
    locked       = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (now_valid_r[i] && (now_out_r[i] == PORT_W'(o))) begin
          now_at_out[o] = 1'b1;
          now_one_out[o] = now_one_r[i];
          now_two_out[o] = now_two_r[i];
          locked[o][now_oslot_r[i]] = 1'b1;
        end
        if (soon_valid_r[i] && (soon_out_r[i] == PORT_W'(o))) begin
          soon_at_out[o] = 1'b1;
          soon_one_out[o] = soon_one_r[i];
          locked[o][soon_oslot_r[i]] = 1'b1;
        end
      end
    end
  end

  // Find the entries that head their input's packets at each output, and those that come
  // next once the paired ones have started
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int e = 0; e < OUT_DEPTH; e++) begin
        entry_src[o][e]    = out_mem_r[o][e].src;
        first_of_src[o][e] = out_valid_r[o][e] && !out_cancel_r[o][e];
        next_of_src[o][e]  = out_valid_r[o][e] && !out_cancel_r[o][e] && !locked[o][e];
        for (int f = 0; f < OUT_DEPTH; f++) begin
          if (out_valid_r[o][f] && !out_cancel_r[o][f] && older_r[o][f][e] &&
              (out_mem_r[o][f].src == out_mem_r[o][e].src)) begin
            first_of_src[o][e] = 1'b0;
            if (!locked[o][f]) begin
              next_of_src[o][e] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Predict which ports are free in the next cycle and in the one after, taking the
  // pairs already chosen for those cycles as started
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free1[i] = !i_in_rst[i] && !soon_valid_r[i] &&
          (now_valid_r[i] ? now_one_r[i] : (!busy_in_r[i] || (exp_in_r[i] <= BEATS_W'(1))));
      in_free2[i] = !i_in_rst[i] && (soon_valid_r[i] ? soon_one_r[i] :
          now_valid_r[i] ? now_two_r[i] : (!busy_in_r[i] || (exp_in_r[i] <= BEATS_W'(2))));
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_free1[o] = !flush[o] && !soon_at_out[o] &&
          (now_at_out[o] ? now_one_out[o] : (!busy_out_r[o] || (exp_out_r[o] <= BEATS_W'(1))));
      out_free2[o] = !flush[o] && (soon_at_out[o] ? soon_one_out[o] :
          now_at_out[o] ? now_two_out[o] : (!busy_out_r[o] || (exp_out_r[o] <= BEATS_W'(2))));
    end
  end

  // Pair for the next cycle those left out of the pairs already chosen for it
  iw_alloc_pair #(
      .NUM_PORTS(NUM_PORTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_late (
      .i_out_ok   (out_free1),
      .i_in_ok    (in_free1),
      .i_entry_ok (next_of_src),
      .i_entry_src(entry_src),
      .i_older    (older_r),
      .i_in_ptr   (late_ptr_r),
      .o_take     (late_take),
      .o_entry    (late_entry),
      .o_out_taken(late_out)
  );

  // Pair for the cycle after, then drop what the late pairs took
  iw_alloc_pair #(
      .NUM_PORTS(NUM_PORTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_early (
      .i_out_ok   (out_free2),
      .i_in_ok    (in_free2),
      .i_entry_ok (next_of_src),
      .i_entry_src(entry_src),
      .i_older    (older_r),
      .i_in_ptr   (early_ptr_r),
      .o_take     (early_take),
      .o_entry    (early_entry),
      .o_out_taken(unused_early_out)
  );

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      late_in[i]    = late_take[i] != '0;
      early_keep[i] = (early_take[i] != '0) && !late_in[i] && ((early_take[i] & late_out) == '0);
    end
  end

  // Drop the oldest free entry of a flushing output; each input takes one drop a cycle
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic [OUT_DEPTH-1:0] can;
      can = out_valid_r[o] & ~out_cancel_r[o] & ~locked[o] & {OUT_DEPTH{flush[o]}};
      for (int e = 0; e < OUT_DEPTH; e++) begin
        drop_pick[o][e] = can[e];
        for (int f = 0; f < OUT_DEPTH; f++) begin
          if (can[f] && older_r[o][f][e]) begin
            drop_pick[o][e] = 1'b0;
          end
        end
      end
      drop_any[o]        = drop_pick[o] != '0;
      drop_src[o]        = '0;
      drop_pick_islot[o] = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        if (drop_pick[o][e]) begin
          drop_src[o]        = out_mem_r[o][e].src;
          drop_pick_islot[o] = out_islot_r[o][e];
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        drop_offer[i][o] = drop_any[o] && (drop_src[o] == PORT_W'(i)) && !i_in_rst[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_drop
    iw_alloc_pick #(
        .N(NUM_OUTS)
    ) u_pick (
        .i_req  (drop_offer[i]),
        .i_ptr  (drop_ptr_r[i]),
        .o_grant(drop_take[i])
    );
  end

  always_comb begin
    out_dropped = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      drop[i]       = drop_take[i] != '0;
      drop_islot[i] = '0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (drop_take[i][o]) begin
          drop_islot[i] = drop_pick_islot[o];
        end
      end
      out_dropped = out_dropped | drop_take[i];
    end
  end

  // Remove one cancelled entry of each output a cycle
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      cancel_pick[o] = '0;
      for (int e = OUT_DEPTH - 1; e >= 0; e--) begin
        if (out_valid_r[o][e] && out_cancel_r[o][e]) begin
          cancel_pick[o]    = '0;
          cancel_pick[o][e] = 1'b1;
        end
      end
    end
  end

  // Next valid bits and counts
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_valid_nxt[i] = in_valid_r[i];
      if (start[i]) begin
        in_valid_nxt[i][now_islot_r[i]] = 1'b0;
      end
      if (drop[i]) begin
        in_valid_nxt[i][drop_islot[i]] = 1'b0;
      end
      if (i_in_push[i]) begin
        in_valid_nxt[i][in_free_idx[i]] = 1'b1;
      end
      if (i_in_rst[i]) begin
        in_valid_nxt[i] = '0;
      end
      in_cnt_nxt[i] = '0;
      for (int e = 0; e < IN_DEPTH; e++) begin
        in_cnt_nxt[i] = in_cnt_nxt[i] + IN_CNT_W'(in_valid_nxt[i][e]);
      end
    end
    for (int o = 0; o < NUM_OUTS; o++) begin
      out_valid_nxt[o] = out_valid_r[o] & ~start_entry[o] & ~cancel_pick[o];
      if (out_dropped[o]) begin
        out_valid_nxt[o] = out_valid_nxt[o] & ~drop_pick[o];
      end
      if (i_out_push[o]) begin
        out_valid_nxt[o][out_free_idx[o]] = 1'b1;
      end
      out_cnt_nxt[o] = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        out_cnt_nxt[o] = out_cnt_nxt[o] + OUT_CNT_W'(out_valid_nxt[o][e]);
      end
    end
  end

  // Update the input queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_cnt_r   <= '0;
    end else begin
      in_valid_r <= in_valid_nxt;
      in_cnt_r   <= in_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (i_in_push[i]) begin
        in_mem_r[i][in_free_idx[i]] <= i_in_entry[i];
      end
    end
  end

  // Update the output queues, marking the entries of inputs in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= '0;
      out_cancel_r <= '0;
      out_cnt_r    <= '0;
      older_r      <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_cnt_r   <= out_cnt_nxt;
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (in_rst_wide[out_mem_r[o][e].src]) begin
            out_cancel_r[o][e] <= 1'b1;
          end
        end
        if (i_out_push[o]) begin
          out_cancel_r[o][out_free_idx[o]] <= 1'b0;
          for (int f = 0; f < OUT_DEPTH; f++) begin
            older_r[o][f][out_free_idx[o]] <= out_valid_r[o][f] && (f != int'(out_free_idx[o]));
            older_r[o][out_free_idx[o]][f] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      if (i_out_push[o]) begin
        out_mem_r[o][out_free_idx[o]]   <= i_out_entry[o];
        out_islot_r[o][out_free_idx[o]] <= in_free_wide[i_out_entry[o].src];
      end
    end
  end

  // Track the packet each read engine and each output is busy with
  // The expected count assumes a beat a cycle from the start; once it runs out, the port
  // counts as about to finish until its last beat really issues.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_in_r  <= '0;
      busy_out_r <= '0;
      exp_in_r   <= '0;
      exp_out_r  <= '0;
      hold_r     <= '0;
      drop_ptr_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        busy_in_r[i] <= !i_in_rst[i] && (start[i] || (busy_in_r[i] && !i_rd_done[i]));
        if (start[i]) begin
          exp_in_r[i] <= in_mem_r[i][now_islot_r[i]].beats - BEATS_W'(1);
        end else if (exp_in_r[i] != '0) begin
          exp_in_r[i] <= exp_in_r[i] - BEATS_W'(1);
        end
        for (int o = 0; o < NUM_OUTS; o++) begin
          if (drop_take[i][o]) begin
            drop_ptr_r[i] <= (o == NUM_OUTS - 1) ? '0 : OUT_W'(o + 1);
          end
        end
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        busy_out_r[o] <= out_started[o] || (busy_out_r[o] && !out_done[o] && !out_freed[o]);
        if (out_started[o]) begin
          exp_out_r[o] <= '0;
          for (int e = 0; e < OUT_DEPTH; e++) begin
            if (start_entry[o][e]) begin
              exp_out_r[o] <= out_mem_r[o][e].beats - BEATS_W'(1);
            end
          end
        end else if (exp_out_r[o] != '0) begin
          exp_out_r[o] <= exp_out_r[o] - BEATS_W'(1);
        end
        hold_r[o] <= flush[o] && (out_cnt_nxt[o] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (start[i]) begin
        cur_out_r[i] <= now_out_r[i];
      end
    end
  end

  // Register the pairs: the late ones and those chosen early last cycle start next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_valid_r  <= '0;
      soon_valid_r <= '0;
      late_ptr_r   <= '0;
      early_ptr_r  <= '0;
    end else begin
      now_valid_r  <= soon_valid_r | late_in;
      soon_valid_r <= early_keep;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int o = 0; o < NUM_OUTS; o++) begin
          if (late_take[i][o]) begin
            late_ptr_r[i] <= (o == NUM_OUTS - 1) ? '0 : OUT_W'(o + 1);
          end
          if (early_keep[i] && early_take[i][o]) begin
            early_ptr_r[i] <= (o == NUM_OUTS - 1) ? '0 : OUT_W'(o + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (soon_valid_r[i]) begin
        now_out_r[i]   <= soon_out_r[i];
        now_oslot_r[i] <= soon_oslot_r[i];
        now_islot_r[i] <= soon_islot_r[i];
        now_one_r[i]   <= soon_one_r[i];
        now_two_r[i]   <= soon_two_r[i];
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (late_take[i][o] && late_entry[o][e]) begin
            now_out_r[i]   <= PORT_W'(o);
            now_oslot_r[i] <= OUT_IDX_W'(e);
            now_islot_r[i] <= out_islot_r[o][e];
            now_one_r[i]   <= out_mem_r[o][e].beats <= BEATS_W'(1);
            now_two_r[i]   <= out_mem_r[o][e].beats <= BEATS_W'(2);
          end
          if (early_take[i][o] && early_entry[o][e]) begin
            soon_out_r[i]   <= PORT_W'(o);
            soon_oslot_r[i] <= OUT_IDX_W'(e);
            soon_islot_r[i] <= out_islot_r[o][e];
            soon_one_r[i]   <= out_mem_r[o][e].beats <= BEATS_W'(1);
            soon_two_r[i]   <= out_mem_r[o][e].beats <= BEATS_W'(2);
          end
        end
      end
    end
  end

  // Register the starts, drops and refunds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r  <= '0;
      drop_r   <= '0;
      refund_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        start_r[i] <= '{
            valid: start[i],
            head: in_mem_r[i][now_islot_r[i]].head,
            beats: in_mem_r[i][now_islot_r[i]].beats,
            port: now_out_r[i],
            vl: in_mem_r[i][now_islot_r[i]].vl
        };
        drop_r[i] <= drop[i];
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        refund_r[o] <= '0;
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (cancel_pick[o][e] && !flush[o]) begin
            refund_r[o] <= '{
                valid: 1'b1,
                vl: out_mem_r[o][e].vl,
                credits: (out_mem_r[o][e].vl == MGMT_VL) ? '0 : out_mem_r[o][e].credits,
                beats: out_mem_r[o][e].beats
            };
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (drop[i]) begin
        drop_head_r[i] <= in_mem_r[i][drop_islot[i]].head;
      end
    end
  end

  assign o_start      = start_r;
  assign o_drop_valid = drop_r;
  assign o_drop_head  = drop_head_r;
  assign o_disc_flush = drop_r;
  assign o_refund     = refund_r;
  assign o_in_count   = in_cnt_r;
  assign o_out_count  = out_cnt_r;
  assign o_out_flush  = flush;

  // Assertions
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    logic [IN_DEPTH-1:0] start_slot_hot;
    logic [IN_DEPTH-1:0] drop_slot_hot;
    always_comb begin
      for (int e = 0; e < IN_DEPTH; e++) begin
        start_slot_hot[e] = start[i] && (now_islot_r[i] == IN_IDX_W'(e));
        drop_slot_hot[e]  = drop[i] && (drop_islot[i] == IN_IDX_W'(e));
      end
    end

    a_in_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_in_push[i] |-> in_cnt_r[i] < IN_CNT_W'(IN_DEPTH))
    else $error("input %0d: commit into a full queue", i);

    a_rd_done_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_rd_done[i] && !i_in_rst[i] |-> busy_in_r[i])
    else $error("input %0d: read done without a started packet", i);

    a_one_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && start[i] |-> in_free[i])
    else $error("input %0d: start while its read engine is busy", i);

    a_start_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> ((start_slot_hot | drop_slot_hot) & ~in_valid_r[i]) == '0 &&
        !(start[i] && drop[i] && (now_islot_r[i] == drop_islot[i])))
    else $error("input %0d: start or drop of an empty queue entry", i);

    a_start_route :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && start[i] |-> in_mem_r[i][now_islot_r[i]].out == now_out_r[i])
    else $error("input %0d: queue entries of input and output disagree", i);
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    logic [NUM_PORTS-1:0] feeders;
    logic [NUM_PORTS-1:0] takers;
    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        feeders[i] = busy_in_r[i] && (cur_out_r[i] == PORT_W'(o));
        takers[i]  = (start[i] && (now_out_r[i] == PORT_W'(o))) || drop_take[i][o];
      end
    end

    a_out_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_out_push[o] |-> out_cnt_r[o] < OUT_CNT_W'(OUT_DEPTH))
    else $error("output %0d: commit into a full queue", o);

    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && out_started[o] |-> !busy_out_r[o] || out_done[o] || out_freed[o])
    else $error("output %0d: start while another input feeds its column", o);

    a_one_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(takers))
    else $error("output %0d: taken by inputs %b in one cycle", o, takers);

    a_column_one_input :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(feeders))
    else $error("output %0d: column fed by inputs %b at once", o, feeders);

    a_column_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> (feeders == '0) || busy_out_r[o])
    else $error("output %0d: fed while not marked busy", o);

    a_pairs_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(
        late_entry[o]
    ) && $onehot0(
        early_entry[o]
    ) && $onehot0(
        drop_pick[o]
    ))
    else $error("output %0d: pairs take several entries", o);

    a_pair_locked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> ((late_entry[o] | early_entry[o]) & locked[o]) == '0)
    else $error("output %0d: an entry paired twice", o);

    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> out_cnt_r[o] == OUT_CNT_W'($countones(
        out_valid_r[o]
    )))
    else $error("output %0d: count %0d does not match its entries", o, out_cnt_r[o]);
  end

endmodule
