// Input buffer held packet count
module iw_ibuf_held
  import iw_pkg::*;
#(
    localparam int COUNT_W   = CELL_W + 1,
    localparam int PENDING_W = COUNT_W + 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_port_rst,
    input logic [PORT_W-1:0] i_port,

    // Packets taken in
    input logic              i_accept,
    input logic [CELL_W-1:0] i_accept_head,

    // Lookup results that drop a packet, stored or not
    input logic               i_discard,
    input logic  [CELL_W-1:0] i_discard_head,
    input logic               i_drop_count,
    input disc_e              i_drop_reason,

    // Packets dropped at their verdicts: never queued and counted at once, never
    // queued and counted at their verdicts, or removed from their lanes
    input logic              i_drop_now,
    input logic              i_drop_now_seq,
    input logic              i_drop_later,
    input logic              i_drop_vrd,
    input logic              i_drop_vrd_seq,
    input logic              i_remove,
    input logic [CELL_W-1:0] i_remove_head,
    input logic              i_remove_retired,
    input logic              i_remove_seq,

    // The window counts a discard in the cycle of each free
    input logic i_window_count,

    // Packets freed, started or retired
    input logic              i_window_free,
    input logic [CELL_W-1:0] i_window_head,
    input logic              i_start_valid,
    input logic [CELL_W-1:0] i_start_head,
    input logic              i_dead_take,
    input logic [CELL_W-1:0] i_dead_head,
    input logic              i_retire_valid,
    input logic [  CELL_W:0] i_retire_count,

    // Starts cancelled by the port reset, in its first cycle
    input logic [2:0] i_cancel_count,

    // Retired group reports and discard events
    output logic                o_strand_valid,
    output logic [    CELL_W:0] o_strand_count,
    output logic [NUM_DISC-1:0] o_disc_evt
);

  logic clear;
  logic run_rst_n;

  assign clear     = !i_rst_n || i_port_rst;
  assign run_rst_n = !clear;

  // Retired group reports
  logic                 strand_valid_r;
  logic [     CELL_W:0] strand_count_r;

  // Count packets held, to discard them on a port reset
  // Each packet is counted once: at its lookup if dropped on arrival, or when a
  // port reset finds it queued or cancels its start.
  logic [  COUNT_W-1:0] live_r;
  logic [  COUNT_W-1:0] live_nxt;
  logic [PENDING_W-1:0] reset_pend_r;
  logic [PENDING_W-1:0] reset_add;
  logic                 port_rst_r;
  logic                 reset_entry;

  // A retired group leaves the count in the cycle after it retires, from the
  // registered report, and a port reset in that cycle leaves it out.
  logic [  COUNT_W-1:0] retired_now;

  assign retired_now = strand_valid_r ? strand_count_r[COUNT_W-1:0] : '0;

  always_comb begin
    live_nxt = live_r + COUNT_W'(i_accept) - COUNT_W'(i_discard) - COUNT_W'(i_window_free)
        - COUNT_W'(i_start_valid) - retired_now - COUNT_W'(i_remove && !i_remove_retired);
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  assign reset_entry = i_rst_n && i_port_rst && !port_rst_r;
  assign reset_add   = (reset_entry ? PENDING_W'(live_r - retired_now) : '0)
      + PENDING_W'(i_drop_count && (i_drop_reason == DISC_RESET)) + PENDING_W'(i_cancel_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rst_r   <= 1'b0;
      reset_pend_r <= '0;
    end else begin
      port_rst_r   <= i_port_rst;
      reset_pend_r <= reset_pend_r - PENDING_W'(reset_pend_r != '0) + reset_add;
    end
  end

  // Count packets never queued whose verdicts are still to come
  // A port reset cuts off their verdicts, and they count as DISC_SEQ, because
  // only a rewind drops a packet before its verdict.
  logic [COUNT_W-1:0] later_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      later_r <= '0;
    end else begin
      later_r <= later_r + COUNT_W'(i_drop_later) - COUNT_W'(i_drop_vrd);
    end
  end

  // Hold the counts of dropped packets until a cycle without a window discard
  // The window raises DISC_BAD_PKT and DISC_SEQ too, and the counter takes one
  // event of a reason a cycle, so these wait while the window frees.
  logic [PENDING_W-1:0] bad_owed_r;
  logic [PENDING_W-1:0] seq_owed_r;
  logic [          1:0] bad_add;
  logic [          1:0] seq_add;
  logic                 bad_pass;
  logic                 seq_pass;

  always_comb begin
    bad_add = 2'(i_drop_now && !i_drop_now_seq) + 2'(i_drop_vrd && !i_drop_vrd_seq)
        + 2'(i_remove && !i_remove_retired && !i_remove_seq);
    seq_add = 2'(i_drop_now && i_drop_now_seq) + 2'(i_drop_vrd && i_drop_vrd_seq)
        + 2'(i_remove && !i_remove_retired && i_remove_seq);
  end

  assign bad_pass = (bad_owed_r != '0) && !i_window_count;
  assign seq_pass = (seq_owed_r != '0) && !i_window_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_owed_r <= '0;
      seq_owed_r <= '0;
    end else begin
      bad_owed_r <= bad_owed_r + PENDING_W'(bad_add) - PENDING_W'(bad_pass);
      seq_owed_r <= seq_owed_r + PENDING_W'(seq_add) - PENDING_W'(seq_pass)
          + (reset_entry ? PENDING_W'(later_r) : '0);
    end
  end

  // Discard events
  logic [NUM_DISC-1:0] disc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_r <= '0;
    end else begin
      disc_r <= '0;
      disc_r[DISC_NO_CREDIT] <= i_drop_count && (i_drop_reason == DISC_NO_CREDIT);
      disc_r[DISC_MGMT_FULL] <= i_drop_count && (i_drop_reason == DISC_MGMT_FULL);
      disc_r[DISC_RESET] <= reset_pend_r != '0;
    end
  end

  // Report a retired group with its count
  // The report survives a port reset that starts in the next cycle, because the
  // packets it counts no longer count as held.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strand_valid_r <= 1'b0;
      strand_count_r <= '0;
    end else begin
      strand_valid_r <= i_retire_valid && run_rst_n;
      strand_count_r <= i_retire_valid ? i_retire_count : '0;
    end
  end

  assign o_strand_valid = strand_valid_r;
  assign o_strand_count = strand_count_r;
  always_comb begin
    o_disc_evt               = disc_r;
    o_disc_evt[DISC_BAD_PKT] = bad_pass;
    o_disc_evt[DISC_SEQ]     = seq_pass;
  end

  // Assertions
`ifndef SYNTHESIS
  // Every head freed, dropped or started names a packet held once
  logic [NUM_CELLS-1:0] live_head_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      live_head_r <= '0;
    end else begin
      if (i_accept) begin
        live_head_r[i_accept_head] <= 1'b1;
      end
      if (i_discard) begin
        live_head_r[i_discard_head] <= 1'b0;
      end
      if (i_window_free) begin
        live_head_r[i_window_head] <= 1'b0;
      end
      if (i_dead_take) begin
        live_head_r[i_dead_head] <= 1'b0;
      end
      if (i_start_valid) begin
        live_head_r[i_start_head] <= 1'b0;
      end
      if (i_remove) begin
        live_head_r[i_remove_head] <= 1'b0;
      end
    end
  end

  a_free_live :
  assert property (@(posedge i_clk) disable iff (clear) i_window_free |-> live_head_r[i_window_head])
  else $error("port %0d: window frees head %0d, which holds no packet", i_port, i_window_head);

  a_start_live :
  assert property (@(posedge i_clk) disable iff (clear) i_start_valid |-> live_head_r[i_start_head])
  else $error("port %0d: start of head %0d, which holds no packet", i_port, i_start_head);

  // Retired packets hold their heads until freed but no longer count as held
  logic [COUNT_W-1:0] retired_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      retired_r <= '0;
    end else begin
      retired_r <= retired_r + retired_now - COUNT_W'(i_dead_take)
          - COUNT_W'(i_remove && i_remove_retired);
    end
  end

  a_live_count :
  assert property (@(posedge i_clk) disable iff (clear) live_r + retired_r == COUNT_W'($countones(
      live_head_r
  )))
  else
    $error(
        "port %0d: live count %0d and %0d retired do not match the held heads",
        i_port,
        live_r,
        retired_r
    );

  a_remove_live :
  assert property (@(posedge i_clk) disable iff (clear) i_remove |-> live_head_r[i_remove_head])
  else $error("port %0d: removed head %0d holds no packet", i_port, i_remove_head);

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bad_owed_r <= PENDING_W'(NUM_CELLS)) && (seq_owed_r <= PENDING_W'(NUM_CELLS)))
  else
    $error(
        "port %0d: %0d bad and %0d sequence drops wait to be counted",
        i_port,
        bad_owed_r,
        seq_owed_r
    );

  a_later_known :
  assert property (@(posedge i_clk) disable iff (clear) i_drop_vrd |-> later_r != '0)
  else $error("port %0d: verdict of a packet never queued that was not waiting", i_port);

  a_dead_live :
  assert property (@(posedge i_clk) disable iff (clear) i_dead_take |-> live_head_r[i_dead_head])
  else $error("port %0d: retired head %0d holds no packet", i_port, i_dead_head);
`endif

endmodule
