// Commit queues, starts and column turns
module iw_alloc_queues
  import iw_pkg::*;
  import iw_alloc_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    parameter  int IN_DEPTH  = 2,
    parameter  int OUT_DEPTH = 12,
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
    input logic [NUM_PORTS-1:0] i_in_rst_r,
    input logic [ NUM_OUTS-1:0] i_out_down,

    // Beats entering the crossbar, and packets its flushed columns discarded
    input logic [NUM_PORTS-1:0]             i_row_valid,
    input logic [NUM_PORTS-1:0][PORT_W-1:0] i_row_dest,
    input logic [NUM_PORTS-1:0]             i_col_discard,

    // Starts and flushes to the input buffers
    output start_t [NUM_PORTS-1:0]             o_start,
    output logic   [NUM_PORTS-1:0]             o_drop_valid,
    output logic   [NUM_PORTS-1:0][CELL_W-1:0] o_drop_head,
    output logic   [NUM_PORTS-1:0]             o_disc_flush,

    // Column owners, seen from each input
    output logic [NUM_PORTS-1:0][NUM_OUTS-1:0] o_col_turn,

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
  localparam int ST_IDX_W = $clog2(RD_STARTS);
  localparam int ST_CNT_W = $clog2(RD_STARTS + 1);

  // Input entries in commit order, and where each sits in its output queue
  in_entry_t  [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_mem_r;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0][OUT_IDX_W-1:0] in_oslot_r;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_valid_r;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0]                in_valid_nxt;
  logic       [NUM_PORTS-1:0][ IN_DEPTH-1:0][ IN_DEPTH-1:0] in_older_r;
  logic       [NUM_PORTS-1:0][ IN_CNT_W-1:0]                in_cnt_r;
  logic       [NUM_PORTS-1:0][ IN_CNT_W-1:0]                in_cnt_nxt;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                in_free_idx;

  // Output entries in commit order: fields, input slot, cancel, started and sent marks
  out_entry_t [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_mem_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0][ IN_IDX_W-1:0] out_islot_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_valid_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_valid_nxt;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_cancel_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                out_started_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0][OUT_DEPTH-1:0] older_r;
  logic       [ NUM_OUTS-1:0][OUT_CNT_W-1:0]                out_cnt_r;
  logic       [ NUM_OUTS-1:0][OUT_CNT_W-1:0]                out_cnt_nxt;
  logic       [ NUM_OUTS-1:0][OUT_IDX_W-1:0]                out_free_idx;

  // Started packets of each input in start order
  logic       [NUM_PORTS-1:0][RD_STARTS-1:0][   PORT_W-1:0] st_out_r;
  logic       [NUM_PORTS-1:0][RD_STARTS-1:0][OUT_IDX_W-1:0] st_slot_r;
  logic       [NUM_PORTS-1:0][ ST_IDX_W-1:0]                st_rd_r;
  logic       [NUM_PORTS-1:0][ ST_IDX_W-1:0]                st_wr_r;
  logic       [NUM_PORTS-1:0][ ST_CNT_W-1:0]                st_cnt_r;

  // Oldest entry of each output and its input, which owns the column
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                head_r;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                head_nxt;
  logic       [ NUM_OUTS-1:0][NUM_PORTS-1:0]                owner_r;
  logic       [ NUM_OUTS-1:0][NUM_PORTS-1:0]                owner_nxt;

  // Flush of downed outputs
  logic       [ NUM_OUTS-1:0]                               hold_r;
  logic       [ NUM_OUTS-1:0]                               flush;

  // Starts, acceptance by the buffer and dones
  logic       [NUM_PORTS-1:0]                               start;
  logic       [NUM_PORTS-1:0][ IN_IDX_W-1:0]                start_islot;
  logic       [NUM_PORTS-1:0]                               accept;
  logic       [NUM_PORTS-1:0]                               done;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]                done_out;
  logic       [NUM_PORTS-1:0][OUT_IDX_W-1:0]                done_slot;
  logic       [NUM_PORTS-1:0]                               done_quiet;
  logic       [NUM_PORTS-1:0]                               start_valid_r;
  logic       [NUM_PORTS-1:0][   CELL_W-1:0]                start_head_r;
  logic       [NUM_PORTS-1:0][  BEATS_W-1:0]                start_beats_r;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]                start_port_r;
  logic       [NUM_PORTS-1:0][     VL_W-1:0]                start_vl_r;
  logic       [NUM_PORTS-1:0][OUT_IDX_W-1:0]                start_oslot_r;

  // Entry events at the outputs
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                starting;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                mark_started;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                retire;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                unstart;
  logic       [ NUM_OUTS-1:0][OUT_DEPTH-1:0]                src_rst;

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

  // Registered outputs, and flushed packets still to count per input
  localparam int FLUSH_W = 4;
  logic    [NUM_PORTS-1:0][FLUSH_W-1:0] flush_cnt_r;
  logic    [NUM_PORTS-1:0]              flush_evt_r;
  logic    [NUM_PORTS-1:0]              drop_r;
  logic    [NUM_PORTS-1:0][ CELL_W-1:0] drop_head_r;
  charge_t [NUM_PORTS-1:0]              refund_r;

  // Lowest free slot of each queue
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

  // Find the inputs in reset that own each output entry
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      for (int e = 0; e < OUT_DEPTH; e++) begin
        src_rst[o][e] = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (out_mem_r[o][e].src == PORT_W'(i)) begin
            src_rst[o][e] = i_in_rst[i];
          end
        end
      end
    end
  end

  // Start the oldest entry of each input whose output is not flushing
  // The buffer takes a start while fewer than RD_STARTS of the input's packets are
  // unfinished, counting the start registered last cycle and a done in this one.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [IN_DEPTH-1:0] can;
      logic [IN_DEPTH-1:0] pick;
      logic [  ST_CNT_W:0] open;
      for (int e = 0; e < IN_DEPTH; e++) begin
        can[e] = in_valid_r[i][e];
        for (int o = 0; o < NUM_OUTS; o++) begin
          if (in_mem_r[i][e].out == PORT_W'(o)) begin
            can[e] = in_valid_r[i][e] && !flush[o];
          end
        end
      end
      for (int e = 0; e < IN_DEPTH; e++) begin
        pick[e] = can[e];
        for (int f = 0; f < IN_DEPTH; f++) begin
          if (can[f] && in_older_r[i][f][e]) begin
            pick[e] = 1'b0;
          end
        end
      end
      start_islot[i] = '0;
      for (int e = 0; e < IN_DEPTH; e++) begin
        if (pick[e]) begin
          start_islot[i] = IN_IDX_W'(e);
        end
      end
      open = (ST_CNT_W + 1)'(st_cnt_r[i]) + (ST_CNT_W + 1)'(start_valid_r[i]) -
          (ST_CNT_W + 1)'(done[i]);
      start[i] = (can != '0) && !i_in_rst[i] && (open < (ST_CNT_W + 1)'(RD_STARTS));
    end
  end

  // Take a registered start as accepted unless the input went into reset as it arrived
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      accept[i] = start_valid_r[i] && !i_in_rst[i];
    end
  end

  // Match each done with the input's oldest started packet
  // A done without a beat closes a packet that never fed its column, so the entry goes
  // back to the cancelled ones and its credit is refunded.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      done[i]       = i_rd_done[i] && (st_cnt_r[i] != '0);
      done_quiet[i] = !i_row_valid[i];
      done_out[i]   = '0;
      done_slot[i]  = '0;
      for (int k = 0; k < RD_STARTS; k++) begin
        if (st_rd_r[i] == ST_IDX_W'(k)) begin
          done_out[i]  = st_out_r[i][k];
          done_slot[i] = st_slot_r[i][k];
        end
      end
    end
  end

  // Turn starts and dones into marks on the output entries
  // Drops and cancels pass over an entry whose start is on its way to the buffer, even
  // one the buffer ignores, to keep the reset off this path.
  always_comb begin
    starting     = '0;
    mark_started = '0;
    retire       = '0;
    unstart      = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (start_valid_r[i] && (start_port_r[i] == PORT_W'(o)) &&
              (start_oslot_r[i] == OUT_IDX_W'(e))) begin
            starting[o][e]     = 1'b1;
            mark_started[o][e] = accept[i];
          end
          if (done[i] && (done_out[i] == PORT_W'(o)) && (done_slot[i] == OUT_IDX_W'(e))) begin
            if (done_quiet[i]) begin
              unstart[o][e] = 1'b1;
            end else begin
              retire[o][e] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Drop the oldest unstarted entry of a flushing output; each input takes one drop a cycle
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic [OUT_DEPTH-1:0] can;
      can = out_valid_r[o] & ~out_cancel_r[o] & ~out_started_r[o] & ~starting[o] &
          {OUT_DEPTH{flush[o]}};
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
    // Skip an input in reset, including the first cycle before its entries are marked
    // cancelled, because the reset discards them and a drop would count them twice.
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        drop_offer[i][o] = drop_any[o] && (drop_src[o] == PORT_W'(i)) && !i_in_rst[i] &&
            !i_in_rst_r[i];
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

  // Remove one cancelled entry of each output a cycle, if no read engine holds it
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic [OUT_DEPTH-1:0] can;
      can = out_valid_r[o] & out_cancel_r[o] & ~out_started_r[o] & ~starting[o];
      cancel_pick[o] = '0;
      for (int e = OUT_DEPTH - 1; e >= 0; e--) begin
        if (can[e]) begin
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
        in_valid_nxt[i][start_islot[i]] = 1'b0;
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
      out_valid_nxt[o] = out_valid_r[o] & ~retire[o] & ~cancel_pick[o];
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

  // Pass each column to the source of its oldest entry after this cycle
  // A new entry is younger than every other, so it heads the queue only if the queue
  // is otherwise empty.
  always_comb begin
    for (int o = 0; o < NUM_OUTS; o++) begin
      logic [OUT_DEPTH-1:0] stay;
      stay = out_valid_r[o] & out_valid_nxt[o];
      for (int e = 0; e < OUT_DEPTH; e++) begin
        head_nxt[o][e] = stay[e];
        for (int f = 0; f < OUT_DEPTH; f++) begin
          if (stay[f] && older_r[o][f][e]) begin
            head_nxt[o][e] = 1'b0;
          end
        end
      end
      owner_nxt[o] = '0;
      for (int e = 0; e < OUT_DEPTH; e++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (head_nxt[o][e] && (out_mem_r[o][e].src == PORT_W'(i))) begin
            owner_nxt[o][i] = 1'b1;
          end
        end
      end
      if ((stay == '0) && i_out_push[o]) begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          head_nxt[o][e] = out_free_idx[o] == OUT_IDX_W'(e);
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          owner_nxt[o][i] = i_out_entry[o].src == PORT_W'(i);
        end
      end
    end
  end

  // Update the input queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_cnt_r   <= '0;
      in_older_r <= '0;
    end else begin
      in_valid_r <= in_valid_nxt;
      in_cnt_r   <= in_cnt_nxt;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (i_in_push[i]) begin
          for (int f = 0; f < IN_DEPTH; f++) begin
            in_older_r[i][f][in_free_idx[i]] <= in_valid_r[i][f] && (f != int'(in_free_idx[i]));
            in_older_r[i][in_free_idx[i]][f] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (i_in_push[i]) begin
        in_mem_r[i][in_free_idx[i]] <= i_in_entry[i];
        for (int o = 0; o < NUM_OUTS; o++) begin
          if (i_in_entry[i].out == PORT_W'(o)) begin
            in_oslot_r[i][in_free_idx[i]] <= out_free_idx[o];
          end
        end
      end
    end
  end

  // Update the output queues, marking the entries of inputs in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= '0;
      out_cancel_r  <= '0;
      out_started_r <= '0;
      out_cnt_r     <= '0;
      older_r       <= '0;
      head_r        <= '0;
      owner_r       <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_cnt_r   <= out_cnt_nxt;
      head_r      <= head_nxt;
      owner_r     <= owner_nxt;
      for (int o = 0; o < NUM_OUTS; o++) begin
        for (int e = 0; e < OUT_DEPTH; e++) begin
          if (src_rst[o][e]) begin
            out_cancel_r[o][e] <= 1'b1;
          end
          if (mark_started[o][e]) begin
            out_started_r[o][e] <= 1'b1;
          end
          if (unstart[o][e]) begin
            out_started_r[o][e] <= 1'b0;
          end
        end
        if (i_out_push[o]) begin
          out_cancel_r[o][out_free_idx[o]]  <= 1'b0;
          out_started_r[o][out_free_idx[o]] <= 1'b0;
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
        out_mem_r[o][out_free_idx[o]] <= i_out_entry[o];
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (i_out_entry[o].src == PORT_W'(i)) begin
            out_islot_r[o][out_free_idx[o]] <= in_free_idx[i];
          end
        end
      end
    end
  end

  // Keep the started packets of each input in start order
  // A reset does not clear them, because the buffer reports a done for every start it took.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_rd_r  <= '0;
      st_wr_r  <= '0;
      st_cnt_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (accept[i]) begin
          st_wr_r[i] <= (st_wr_r[i] == ST_IDX_W'(RD_STARTS - 1)) ? '0 : st_wr_r[i] + ST_IDX_W'(1);
        end
        if (done[i]) begin
          st_rd_r[i] <= (st_rd_r[i] == ST_IDX_W'(RD_STARTS - 1)) ? '0 : st_rd_r[i] + ST_IDX_W'(1);
        end
        st_cnt_r[i] <= st_cnt_r[i] + ST_CNT_W'(accept[i]) - ST_CNT_W'(done[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < RD_STARTS; k++) begin
        if (accept[i] && (st_wr_r[i] == ST_IDX_W'(k))) begin
          st_out_r[i][k]  <= start_port_r[i];
          st_slot_r[i][k] <= start_oslot_r[i];
        end
      end
    end
  end

  // Flush state and drop pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= '0;
      drop_ptr_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int o = 0; o < NUM_OUTS; o++) begin
          if (drop_take[i][o]) begin
            drop_ptr_r[i] <= (o == NUM_OUTS - 1) ? '0 : OUT_W'(o + 1);
          end
        end
      end
      for (int o = 0; o < NUM_OUTS; o++) begin
        hold_r[o] <= flush[o] && (out_cnt_nxt[o] != '0);
      end
    end
  end

  // Register the starts, drops and refunds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= '0;
      drop_r        <= '0;
      refund_r      <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        start_valid_r[i] <= start[i];
        drop_r[i]        <= drop[i];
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
      for (int e = 0; e < IN_DEPTH; e++) begin
        if (start[i] && (start_islot[i] == IN_IDX_W'(e))) begin
          start_head_r[i]  <= in_mem_r[i][e].head;
          start_beats_r[i] <= in_mem_r[i][e].beats;
          start_port_r[i]  <= in_mem_r[i][e].out;
          start_vl_r[i]    <= in_mem_r[i][e].vl;
          start_oslot_r[i] <= in_oslot_r[i][e];
        end
        if (drop[i] && (drop_islot[i] == IN_IDX_W'(e))) begin
          drop_head_r[i] <= in_mem_r[i][e].head;
        end
      end
    end
  end

  // Count drops and discards at their inputs, one event a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_cnt_r <= '0;
      flush_evt_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [FLUSH_W-1:0] sum;
        sum = flush_cnt_r[i] + FLUSH_W'(drop[i]) + FLUSH_W'(i_col_discard[i]);
        flush_evt_r[i] <= sum != '0;
        flush_cnt_r[i] <= (sum != '0) ? sum - FLUSH_W'(1) : '0;
      end
    end
  end

  // Give each input the columns it owns
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_OUTS; o++) begin
        o_col_turn[i][o] = owner_r[o][i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      o_start[i] = '{
          valid: start_valid_r[i],
          head: start_head_r[i],
          beats: start_beats_r[i],
          port: start_port_r[i],
          vl: start_vl_r[i]
      };
    end
  end

  assign o_drop_valid = drop_r;
  assign o_drop_head  = drop_head_r;
  assign o_disc_flush = flush_evt_r;
  assign o_refund     = refund_r;
  assign o_in_count   = in_cnt_r;
  assign o_out_count  = out_cnt_r;
  assign o_out_flush  = flush;

  // Assertions
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_checks
    a_in_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_in_push[i] |-> in_cnt_r[i] < IN_CNT_W'(IN_DEPTH))
    else $error("input %0d: commit into a full queue", i);

    a_done_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_rd_done[i] |-> st_cnt_r[i] != '0)
    else $error("input %0d: read done without a started packet", i);

    a_started_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> st_cnt_r[i] <= ST_CNT_W'(RD_STARTS))
    else $error("input %0d: %0d packets started", i, st_cnt_r[i]);

    a_flush_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> flush_cnt_r[i] != '1)
    else $error("input %0d: flush count saturated", i);

    a_start_drop_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && start[i] && drop[i] |-> start_islot[i] != drop_islot[i])
    else $error("input %0d: start and drop of one entry", i);

    logic owns;
    always_comb begin
      owns = 1'b0;
      for (int o = 0; o < NUM_OUTS; o++) begin
        if (i_row_dest[i] == PORT_W'(o)) begin
          owns = owner_r[o][i];
        end
      end
    end

    a_beat_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_row_valid[i] |-> owns)
    else $error("input %0d: beat to column %0d it does not own", i, i_row_dest[i]);
  end

  for (genvar o = 0; o < NUM_OUTS; o++) begin : g_out_checks
    logic [OUT_DEPTH-1:0] done_marks;
    always_comb begin
      done_marks = retire[o] | unstart[o];
    end

    a_out_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_out_push[o] |-> out_cnt_r[o] < OUT_CNT_W'(OUT_DEPTH))
    else $error("output %0d: commit into a full queue", o);

    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(
        owner_r[o]
    ) && ((owner_r[o] == '0) == (out_valid_r[o] == '0)))
    else $error("output %0d: owners %b for entries %b", o, owner_r[o], out_valid_r[o]);

    a_head_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> $onehot0(
        head_r[o]
    ) && ((head_r[o] & ~out_valid_r[o]) == '0))
    else $error("output %0d: head %b of entries %b", o, head_r[o], out_valid_r[o]);

    a_done_started_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> (done_marks & ~(out_valid_r[o] & out_started_r[o])) == '0)
    else $error("output %0d: done of entries %b not started", o, done_marks);

    a_retire_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> (retire[o] & ~head_r[o]) == '0)
    else $error("output %0d: packet %b finished ahead of its turn", o, retire[o]);

    a_marks_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> (mark_started[o] & ~(out_valid_r[o] & ~out_started_r[o])) == '0 &&
        (cancel_pick[o] & done_marks) == '0 && (drop_pick[o] & {OUT_DEPTH{out_dropped[o]}} & done_marks) == '0)
    else $error("output %0d: entry marked twice in one cycle", o);

    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> out_cnt_r[o] == OUT_CNT_W'($countones(
        out_valid_r[o]
    )))
    else $error("output %0d: count %0d does not match its entries", o, out_cnt_r[o]);
  end

endmodule
