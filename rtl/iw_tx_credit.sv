// Transmit credit counters
module iw_tx_credit
  import iw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORT_W-1:0] i_port,
    input logic i_clear,
    input logic i_restart,
    input logic i_restart_beat,
    input logic i_active,

    // Limits taken from the partner's control beats
    input logic                                  i_limit_valid,
    input logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_limit,

    // Allocator charges and refunds
    input charge_t i_charge,
    input charge_t i_refund,

    // Data packets started on the link
    input logic                     i_sent_valid,
    input logic [         VL_W-1:0] i_sent_vl,
    input logic [PKT_CREDITS_W-1:0] i_sent_credits,

    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_credit,
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_sent
);

  localparam int VL_IDX_W = $clog2(NUM_DATA_VLS);

  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] charged_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] charged_nxt;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] sent_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit_r;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit_nxt;
  logic                                  seen_r;
  logic                                  seen_nxt;

  // Take new limits
  // A restart zeroes the counters, but a limit that arrives with it is kept.
  // The restart pulse is registered, so a partner's INIT that restarts an
  // ACTIVE port gave its limit a cycle earlier, and that limit is kept too.
  logic                                  limit_taken_r;
  logic                                  restart_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      limit_taken_r <= 1'b0;
    end else begin
      limit_taken_r <= i_limit_valid;
    end
  end

  assign restart_clear = i_restart && !limit_taken_r;
  assign seen_nxt      = i_limit_valid || (seen_r && !restart_clear);
  assign limit_nxt     = i_limit_valid ? i_limit : (restart_clear ? '0 : limit_r);

  // Charge at commit, return on refund
  // A charge outside ACTIVE belongs to a packet that is discarded when it
  // reaches the staging head, so it takes no credit.
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] charge_in;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] refund_in;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] limit_sel;
  logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit_calc;

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      charge_in[v] = '0;
      refund_in[v] = '0;
      if (i_active && i_charge.valid && (i_charge.vl == VL_W'(v))) begin
        charge_in[v] = CREDIT_W'(i_charge.credits);
      end
      if (i_active && i_refund.valid && (i_refund.vl == VL_W'(v))) begin
        refund_in[v] = CREDIT_W'(i_refund.credits);
      end
      charged_nxt[v] = i_restart ? '0 : charged_r[v] + charge_in[v] - refund_in[v];
    end
  end

  // Compute the credit from the registered charges in one sum
  // The partner's INIT that restarts the port zeroes the credit at once,
  // because the registered restart clears the old charges a cycle later.
  //
  // The charge arrives late from the allocator, so only its own seven bits
  // meet a subtraction. The upper bits are formed ahead, as they are and less
  // one, and the borrow of the lower bits picks between them. The kept sums
  // stop synthesis from folding this back into one carry chain from the charge.
  for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_calc
    (* keep *) logic [CREDIT_W-1:0] ahead;
    (* keep *) logic [CREDIT_W-1:0] ahead_less;
    logic [PKT_CREDITS_W:0] low;

    assign limit_sel[v] = i_limit_valid ? i_limit[v] : limit_r[v];
    assign ahead        = limit_sel[v] - charged_r[v] + refund_in[v];
    assign ahead_less   = limit_sel[v] - charged_r[v] + refund_in[v] - CREDIT_W'(2 ** PKT_CREDITS_W);
    assign low          = {1'b0, ahead[PKT_CREDITS_W-1:0]} - {1'b0, charge_in[v][PKT_CREDITS_W-1:0]};
    assign credit_calc[v] = {
      low[PKT_CREDITS_W] ? ahead_less[CREDIT_W-1:PKT_CREDITS_W] : ahead[CREDIT_W-1:PKT_CREDITS_W],
      low[PKT_CREDITS_W-1:0]
    };

    // The lower bits of the credit less one step are those of the credit
    logic unused_low;
    assign unused_low = ^ahead_less[PKT_CREDITS_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seen_r    <= 1'b0;
      limit_r   <= '0;
      charged_r <= '0;
      credit_r  <= '0;
    end else begin
      seen_r    <= seen_nxt;
      limit_r   <= limit_nxt;
      charged_r <= charged_nxt;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        if (!(seen_nxt && i_active) || i_restart_beat) begin
          credit_r[v] <= '0;
        end else begin
          credit_r[v] <= credit_calc[v];
        end
      end
    end
  end

  assign o_credit = credit_r;

  // Count blocks sent for resynchronization
  // The last packet's blocks wait a cycle in a register and are added to the
  // output, so the staging inputs reach no adder in the cycle they arrive.
  logic                     add_valid_r;
  logic [     VL_IDX_W-1:0] add_vl_r;
  logic [PKT_CREDITS_W-1:0] add_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_restart) begin
      add_valid_r <= 1'b0;
      sent_r      <= '0;
    end else begin
      add_valid_r <= i_sent_valid && (i_sent_vl < VL_W'(NUM_DATA_VLS));
      if (add_valid_r) begin
        sent_r[add_vl_r] <= sent_r[add_vl_r] + CREDIT_W'(add_credits_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    add_vl_r      <= i_sent_vl[VL_IDX_W-1:0];
    add_credits_r <= i_sent_credits;
  end

  always_comb begin
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      o_sent[v] = sent_r[v];
      if (add_valid_r && (add_vl_r == VL_IDX_W'(v))) begin
        o_sent[v] = sent_r[v] + CREDIT_W'(add_credits_r);
      end
    end
  end

  // Replay beats are charged with retry only
  logic unused_beats;
  assign unused_beats = ^{i_charge.beats, i_refund.beats};

  // Assertions
`ifndef SYNTHESIS
  logic                check_on;
  logic [VL_IDX_W-1:0] charge_idx;
  logic                charge_data;

  assign check_on    = i_rst_n && !i_clear;
  assign charge_idx  = i_charge.vl[VL_IDX_W-1:0];
  assign charge_data = i_active && i_charge.valid && (i_charge.vl < VL_W'(NUM_DATA_VLS));

  a_charge_within_credit :
  assert property (@(posedge i_clk) disable iff (!check_on)
    charge_data |-> CREDIT_W'(i_charge.credits) <= credit_r[charge_idx])
  else $error("port %0d: charge beyond credit on VL %0d", i_port, i_charge.vl);

  // Credit never goes below zero, which modulo 4,096 shows as a wrap
  for (genvar v = 0; v < NUM_DATA_VLS; v++) begin : g_credit_checks
    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!check_on)
      credit_r[v] < CREDIT_W'(1 << (CREDIT_W - 1)))
    else $error("port %0d: credit of VL %0d wrapped below zero (%0d)", i_port, v, credit_r[v]);
  end
`endif

endmodule
