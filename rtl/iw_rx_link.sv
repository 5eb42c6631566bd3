// Receive link layer
module iw_rx_link
  import iw_pkg::*;
  import iw_rx_pkg::*;
#(
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst,
    input logic i_link_up,

    // Position of this port, for the checks
    input logic [PORT_W-1:0] i_port,

    // PCS receive
    input logic               i_rx_valid,
    input logic               i_rx_start,
    input logic               i_rx_end,
    input logic [BYTES_W-1:0] i_rx_bytes,
    input logic [ BEAT_W-1:0] i_rx_data,

    // Configuration and link state
    input cfg_t        i_cfg,
    input link_state_e i_link_state,
    input logic        i_link_confirm,
    input logic        i_link_active_nxt,
    input logic        i_link_restart,

    // Buffer write
    output logic                     o_wr_valid,
    output logic                     o_wr_start,
    output logic                     o_wr_last,
    output logic [      BYTES_W-1:0] o_wr_bytes,
    output logic [       BEAT_W-1:0] o_wr_data,
    output logic [  CELL_CODE_W-1:0] o_wr_code,
    output logic [       LANE_W-1:0] o_wr_lane,
    output logic [PKT_CREDITS_W-1:0] o_wr_credits,
    output logic [    RX_IDLE_W-1:0] o_wr_idle,
    input  logic                     i_wr_refused,

    // Header to lookup
    output logic o_hdr_valid,
    output hdr_t o_hdr,

    // Tail verdict, and a verdict that puts later packets out of sequence
    output logic     o_vrd_valid,
    output verdict_e o_vrd,
    output logic     o_vrd_rewind,

    // Credit
    output logic [NUM_DATA_VLS-1:0][CREDIT_W-1:0] o_blocks_rcvd,

    // Control beats and sequence state to the transmit link
    output logic             o_ctl_valid,
    output ctl_t             o_ctl,
    output logic [LSN_W-1:0] o_ack_lsn,
    output logic             o_nak_req,
    output logic [LSN_W-1:0] o_nak_lsn,

    // Events
    output rx_err_t                o_rx_err,
    output logic    [NUM_DISC-1:0] o_disc_evt,
    output logic                   o_rx_pkt,
    output logic    [  LANE_W-1:0] o_rx_pkt_lane
);

  // Framing and release
  logic                wr_valid;
  logic                chk_beat;
  logic                ctl_beat;
  logic                start;
  logic                last;
  logic  [BYTES_W-1:0] crc_bytes;
  logic  [ BEAT_W-1:0] data;
  logic  [ LANE_W-1:0] lane;
  logic                bad_hdr;
  item_t               item;
  logic                activating;
  logic                seq_cut;
  logic                seq_rewind;

  iw_rx_frame #(
      .RETRY_EN(RETRY_EN)
  ) u_frame (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_rst    (i_port_rst),
      .i_port        (i_port),
      .i_link_up     (i_link_up),
      .i_rx_valid    (i_rx_valid),
      .i_rx_start    (i_rx_start),
      .i_rx_end      (i_rx_end),
      .i_rx_bytes    (i_rx_bytes),
      .i_rx_data     (i_rx_data),
      .i_link_state  (i_link_state),
      .i_link_restart(i_link_restart),
      .i_activating  (activating),
      .i_seq_cut     (seq_cut),
      .i_seq_rewind  (seq_rewind),
      .i_e_lsn       (o_ack_lsn),
      .o_wr_valid    (wr_valid),
      .o_chk_beat    (chk_beat),
      .o_ctl_beat    (ctl_beat),
      .o_start       (start),
      .o_last        (last),
      .o_bytes       (o_wr_bytes),
      .o_crc_bytes   (crc_bytes),
      .o_data        (data),
      .o_code        (o_wr_code),
      .o_lane        (lane),
      .o_credits     (o_wr_credits),
      .o_idle        (o_wr_idle),
      .o_bad_hdr     (bad_hdr),
      .o_item        (item)
  );

  assign o_wr_valid  = wr_valid;
  assign o_wr_start  = start;
  assign o_wr_last   = last;
  assign o_wr_data   = data;
  assign o_wr_lane   = lane;
  assign o_hdr_valid = wr_valid && start;
  assign o_hdr       = hdr_t'(data[HDR_W-1:0]);

  // Verdict, sequence and credit
  iw_rx_verdict #(
      .RETRY_EN(RETRY_EN)
  ) u_verdict (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_rst       (i_port_rst),
      .i_port           (i_port),
      .i_cfg            (i_cfg),
      .i_link_state     (i_link_state),
      .i_link_confirm   (i_link_confirm),
      .i_link_active_nxt(i_link_active_nxt),
      .i_link_restart   (i_link_restart),
      .i_wr_valid       (wr_valid),
      .i_chk_beat       (chk_beat),
      .i_ctl_beat       (ctl_beat),
      .i_start          (start),
      .i_last           (last),
      .i_crc_bytes      (crc_bytes),
      .i_data           (data),
      .i_lane           (lane),
      .i_bad_hdr        (bad_hdr),
      .i_item           (item),
      .i_wr_refused     (i_wr_refused),
      .o_activating     (activating),
      .o_seq_cut        (seq_cut),
      .o_seq_rewind     (seq_rewind),
      .o_vrd_valid      (o_vrd_valid),
      .o_vrd            (o_vrd),
      .o_vrd_rewind     (o_vrd_rewind),
      .o_blocks_rcvd    (o_blocks_rcvd),
      .o_ctl_valid      (o_ctl_valid),
      .o_ctl            (o_ctl),
      .o_ack_lsn        (o_ack_lsn),
      .o_nak_req        (o_nak_req),
      .o_nak_lsn        (o_nak_lsn),
      .o_rx_err         (o_rx_err),
      .o_disc_evt       (o_disc_evt),
      .o_rx_pkt         (o_rx_pkt),
      .o_rx_pkt_lane    (o_rx_pkt_lane)
  );

  // Assertions
`ifndef SYNTHESIS
  logic               clear;
  logic               chk_open_r;
  logic [BEATS_W-1:0] chk_beats_r;
  logic [BEATS_W-1:0] chk_limit_r;

  assign clear = !i_rst_n || i_port_rst;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      chk_open_r <= 1'b0;
    end else if (o_wr_valid) begin
      chk_open_r <= !o_wr_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_valid) begin
      chk_beats_r <= o_wr_start ? BEATS_W'(1) : chk_beats_r + BEATS_W'(1);
      if (o_wr_start) begin
        chk_limit_r <= len_beats(o_hdr.len);
      end
    end
  end

  a_wr_start_closed :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && o_wr_start |-> !chk_open_r)
  else $error("port %0d: o_wr_start while the previous packet has no o_wr_last", i_port);

  a_wr_beat_open :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && !o_wr_start |-> chk_open_r)
  else $error("port %0d: o_wr beat outside a packet", i_port);

  a_wr_beats_in_len :
  assert property (@(posedge i_clk) disable iff (clear)
    o_wr_valid && !o_wr_start |-> chk_beats_r < chk_limit_r)
  else $error("port %0d: more beats written than LEN allows", i_port);

  a_wr_single_in_len :
  assert property (@(posedge i_clk) disable iff (clear) o_wr_valid && o_wr_start |-> len_beats(
      o_hdr.len
  ) >= BEATS_W'(1))
  else $error("port %0d: start beat with a LEN of no beats", i_port);

  a_vrd_latency :
  assert property (@(posedge i_clk) disable iff (clear)
    o_wr_valid && o_wr_last |-> ##VRD_LAT o_vrd_valid)
  else $error("port %0d: no verdict VRD_LAT cycles after o_wr_last", i_port);

  a_vrd_cause :
  assert property (@(posedge i_clk) disable iff (clear) o_vrd_valid |-> $past(
      o_wr_valid && o_wr_last, VRD_LAT
  ))
  else $error("port %0d: verdict without an o_wr_last VRD_LAT cycles before", i_port);

`endif

endmodule
