// Management transmit queue
module iw_regs_mtx
  import iw_pkg::*;
  import iw_regs_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic                   i_data_wr,
    input  logic                   i_ctrl_wr,
    input  logic [MGMT_WORD_W-1:0] i_word,
    input  logic [           31:0] i_wdata,
    output logic [           31:0] o_data_rd,

    // Registered link state of each port, one cycle behind the port
    input link_state_e [NUM_PORTS-1:0] i_link_state,

    output logic [31:0] o_ctrl,
    output logic        o_busy,

    // Packet offered to one port
    output logic [ NUM_PORTS-1:0]             o_mtx_valid,
    output logic [           1:0][BEAT_W-1:0] o_mtx_data,
    output logic [MGMT_LEN_W-1:0]             o_mtx_bytes,
    input  logic [ NUM_PORTS-1:0]             i_mtx_done,
    output logic                              o_done_evt
);

  localparam int BEAT_WORDS = BEAT_W / 32;

  // Check that the words fill two beats
  if (BEAT_WORDS * 2 != MGMT_WORDS) begin : g_size_check
    $error("transmit words %0d do not fill two beats", MGMT_WORDS);
  end

  logic [MGMT_WORDS-1:0][31:0] data_r;
  logic [    PORT_W-1:0]       port_r;
  logic [MGMT_LEN_W-1:0]       length_r;
  logic                        go_r;
  logic [ NUM_PORTS-1:0]       valid_r;
  logic                        done;
  logic                        done_r;
  logic                        cancel_req;
  logic                        check_r;
  logic                        seen_active_r;
  logic                        cancelled_r;
  logic                        port_active;
  logic                        maybe_sent;

  // One-hot mask of a port
  function automatic logic [NUM_PORTS-1:0] port_mask(input logic [PORT_W-1:0] port);
    logic [NUM_PORTS-1:0] mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mask[p] = port == PORT_W'(p);
    end
    return mask;
  endfunction

  // Write the packet words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
    end else if (i_data_wr) begin
      data_r[i_word] <= i_wdata;
    end
  end

  assign o_data_rd  = data_r[i_word];
  assign o_mtx_data = data_r;

  // Offer the packet to its port until the port has sent it
  // A cancel withdraws the offer at once and is judged a cycle later, when the
  // registered link state shows the cycle of the withdrawal. A port can start a
  // packet only while ACTIVE, so one that was never ACTIVE during the offer has
  // sent none of it and the packet is dropped. Otherwise the port may have begun
  // it, and the offer is restored so the packet is sent whole. A done in the
  // cycle of the check still counts.
  always_comb begin
    port_active = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_r == PORT_W'(p)) begin
        port_active = i_link_state[p] == LINK_ACTIVE;
      end
    end
  end

  assign maybe_sent = seen_active_r || port_active;
  assign cancel_req = i_ctrl_wr && i_wdata[MTX_CANCEL] && go_r && !check_r;
  assign done = |(i_mtx_done & (valid_r | (check_r ? port_mask(port_r) : '0)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r   <= '0;
      length_r <= '0;
      go_r     <= 1'b0;
      valid_r  <= '0;
      done_r   <= 1'b0;
    end else begin
      done_r <= done;
      if (done) begin
        go_r    <= 1'b0;
        valid_r <= '0;
      end else if (check_r) begin
        go_r    <= maybe_sent;
        valid_r <= maybe_sent ? port_mask(port_r) : '0;
      end else if (cancel_req) begin
        valid_r <= '0;
      end else if (i_ctrl_wr && !i_wdata[MTX_CANCEL] && !go_r) begin
        port_r   <= i_wdata[PORT_W-1:0];
        length_r <= i_wdata[MGMT_LEN_LSB+:MGMT_LEN_W];
        go_r     <= i_wdata[MTX_GO];
        valid_r  <= i_wdata[MTX_GO] ? port_mask(i_wdata[PORT_W-1:0]) : '0;
      end
    end
  end

  // Follow the link state under the offer, and the outcome of a cancel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r       <= 1'b0;
      seen_active_r <= 1'b0;
      cancelled_r   <= 1'b0;
    end else begin
      check_r <= cancel_req && !done;
      if (i_ctrl_wr && !i_wdata[MTX_CANCEL] && !go_r) begin
        seen_active_r <= 1'b0;
        cancelled_r   <= 1'b0;
      end else begin
        seen_active_r <= seen_active_r || (go_r && port_active);
        cancelled_r   <= cancelled_r || (check_r && !done && !maybe_sent);
      end
    end
  end

  assign o_mtx_valid = valid_r;
  assign o_mtx_bytes = length_r;
  assign o_busy      = go_r;
  assign o_done_evt  = done_r;

  always_comb begin
    o_ctrl                           = '0;
    o_ctrl[PORT_W-1:0]               = port_r;
    o_ctrl[MGMT_LEN_LSB+:MGMT_LEN_W] = length_r;
    o_ctrl[MTX_GO]                   = go_r;
    o_ctrl[MTX_CANCELLED]            = cancelled_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_valid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(valid_r))
  else $error("management packet offered to several ports");

  a_valid_with_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_r |-> (valid_r != '0) == go_r)
  else $error("offer and GO disagree");

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_r && !done && !cancel_req && !check_r
    |=> $stable(
      valid_r
  ) && $stable(
      data_r
  ) && $stable(
      length_r
  ))
  else $error("management packet changed while offered");

  a_done_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mtx_done & ~(valid_r | (check_r ? port_mask(
      port_r
  ) : '0))) == '0)
  else $error("transmit done from a port without an offer");

  a_no_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go_r |-> !i_data_wr && !(i_ctrl_wr && !i_wdata[MTX_CANCEL]))
  else $error("management transmit register written while busy");

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_r |=> $stable(data_r))
  else $error("management packet words changed while GO is set");

  a_cancel_judged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_req && !done |=> check_r)
  else $error("cancel not judged in the next cycle");

  a_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go_r |-> length_r >= MGMT_LEN_W'(MTX_MIN_BYTES) && length_r <= MGMT_LEN_W'(MGMT_MAX_BYTES))
  else $error("management packet of %0d bytes offered", length_r);
`endif

endmodule
