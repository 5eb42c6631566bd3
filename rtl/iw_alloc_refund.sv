// Refunds of starts cancelled by an input reset
module iw_alloc_refund
  import iw_pkg::*;
#(
    parameter  int NUM_PORTS = 32,
    localparam int IN_W      = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port resets, registered once in the ports
    input logic [NUM_PORTS-1:0] i_port_rst,

    // Charge of every output's commit in this cycle and the input it came from
    input charge_t [NUM_PORTS-1:0]           i_charge,
    input logic    [NUM_PORTS-1:0][IN_W-1:0] i_src,

    output charge_t [NUM_PORTS-1:0] o_refund
);

  // Commits remembered per output, one a cycle, ages 1 to HIST
  // The oldest cancelled commit goes first, one an output a cycle. At most one commit an
  // output a cycle falls in the START_LAT + 1 cycles that one reset cancels, so a cancelled
  // commit is refunded by age START_LAT + 1, and two more ages cover the registers.
  localparam int HIST = START_LAT + 3;

  typedef struct packed {
    logic            cut;
    logic            cancel;
    logic [IN_W-1:0] src;
    charge_t         charge;
  } entry_t;

  logic    [NUM_PORTS-1:0]           rst_r;
  logic    [NUM_PORTS-1:0]           rise;
  entry_t  [NUM_PORTS-1:0][  HIST:0] line;
  entry_t  [NUM_PORTS-1:0][HIST-1:0] hist_r;
  logic    [NUM_PORTS-1:0][HIST-1:0] wait_hot;
  logic    [NUM_PORTS-1:0][HIST-1:0] serve;
  charge_t [NUM_PORTS-1:0]           refund_nxt;

  // Find the first cycle of each input's reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_r <= '0;
    end else begin
      rst_r <= i_port_rst;
    end
  end

  assign rise = i_port_rst & ~rst_r;

  // Line up this cycle's commit ahead of the remembered ones, and cancel the commits
  // whose start plus START_LAT reaches the first cycle of their input's reset
  // A commit is cancelled once, since a second reset can begin within START_LAT cycles.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      line[o][0] = '{cut: 1'b0, cancel: 1'b0, src: i_src[o], charge: i_charge[o]};
      for (int k = 0; k < HIST; k++) begin
        line[o][k+1] = hist_r[o][k];
      end
      for (int k = 0; k <= START_LAT; k++) begin
        if (line[o][k].charge.valid && !line[o][k].cut && rise[line[o][k].src]) begin
          line[o][k].cut    = 1'b1;
          line[o][k].cancel = 1'b1;
        end
      end
    end
  end

  // Refund the oldest cancelled commit of each output
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic older;
      older = 1'b0;
      refund_nxt[o] = '0;
      for (int k = HIST - 1; k >= 0; k--) begin
        wait_hot[o][k] = hist_r[o][k].cancel && hist_r[o][k].charge.valid;
        serve[o][k] = wait_hot[o][k] && !older;
        older = older || wait_hot[o][k];
        refund_nxt[o] = refund_nxt[o] | ({$bits(charge_t) {serve[o][k]}} & hist_r[o][k].charge);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r   <= '0;
      o_refund <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int k = 0; k < HIST; k++) begin
          hist_r[o][k] <= line[o][k];
          if ((k > 0) && serve[o][k-1]) begin
            hist_r[o][k].cancel <= 1'b0;
          end
        end
      end
      o_refund <= refund_nxt;
    end
  end

  // Assertions
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_checks
    a_refund_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> !(hist_r[o][HIST-1].cancel && hist_r[o][HIST-1].charge.valid &&
                      !serve[o][HIST-1]))
    else $error("output %0d: cancelled commit left without refund", o);
  end

endmodule
