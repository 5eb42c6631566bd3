// Global registers
module iw_regs_global
  import iw_pkg::*;
  import iw_regs_pkg::*;
#(
    parameter int NUM_PORTS = 32,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access in its write or first read step
    input  logic              i_write,
    input  logic              i_read,
    input  logic [WORD_W-1:0] i_word,
    input  logic [      31:0] i_wdata,
    output logic [      31:0] o_rdata,

    // Management queue words
    input logic [31:0] i_mrx_rdata,
    input logic [31:0] i_mrx_status,
    input logic [31:0] i_mtx_rdata,
    input logic [31:0] i_mtx_ctrl,

    // Status in
    input logic                        i_init_done,
    input link_state_e [NUM_PORTS-1:0] i_link_state,

    // Configuration and registered status out
    output cfg_t                          o_cfg,
    output logic        [  NUM_PORTS-1:0] o_port_rst,
    output logic        [FWD_INDEX_W-1:0] o_ft_index,
    output logic        [     PORT_W-1:0] o_ft_copy,
    output logic                          o_init_done,
    output link_state_e [  NUM_PORTS-1:0] o_link_state
);

  logic        [            1:0] adaptive_r;
  logic        [     TIME_W-1:0] hoq_limit_r;
  logic        [     TIME_W-1:0] lifetime_r;
  logic        [           15:0] time_prescale_r;
  logic        [           15:0] ctl_interval_r;
  logic        [   CREDIT_W-1:0] ctl_threshold_r;
  logic        [           15:0] replay_timeout_r;
  logic        [           15:0] link_quiet_r;
  logic        [  NUM_PORTS-1:0] port_reset_r;
  logic        [FWD_INDEX_W-1:0] ft_index_r;
  logic        [     PORT_W-1:0] ft_copy_r;
  logic                          init_done_r;
  link_state_e [  NUM_PORTS-1:0] link_state_r;
  logic        [           31:0] link_lo;
  logic        [           31:0] link_hi;
  logic        [           31:0] rdata_nxt;
  logic        [           31:0] rdata_r;

  // Write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adaptive_r       <= '0;
      hoq_limit_r      <= '0;
      lifetime_r       <= '0;
      time_prescale_r  <= '0;
      ctl_interval_r   <= 16'(CTL_INTERVAL_RESET);
      ctl_threshold_r  <= CREDIT_W'(CTL_THRESHOLD_RESET);
      replay_timeout_r <= 16'(REPLAY_TIMEOUT_RESET);
      link_quiet_r     <= 16'(LINK_QUIET_RESET);
      port_reset_r     <= '0;
      ft_index_r       <= '0;
      ft_copy_r        <= '0;
    end else if (i_write) begin
      case (i_word)
        word_of(OFFSET_CFG):            adaptive_r <= i_wdata[1:0];
        word_of(OFFSET_TIME_PRESCALE):  time_prescale_r <= i_wdata[15:0];
        word_of(OFFSET_HOQ_LIMIT):      hoq_limit_r <= i_wdata[TIME_W-1:0];
        word_of(OFFSET_LIFETIME):       lifetime_r <= i_wdata[TIME_W-1:0];
        word_of(OFFSET_CTL_INTERVAL):   ctl_interval_r <= i_wdata[15:0];
        word_of(OFFSET_CTL_THRESHOLD):  ctl_threshold_r <= i_wdata[CREDIT_W-1:0];
        word_of(OFFSET_REPLAY_TIMEOUT): replay_timeout_r <= i_wdata[15:0];
        word_of(OFFSET_LINK_QUIET):     link_quiet_r <= i_wdata[15:0];
        word_of(OFFSET_PORT_RESET):     port_reset_r <= i_wdata[NUM_PORTS-1:0];
        default:                        ;
      endcase
      if (i_word == word_of(OFFSET_FT_INDEX)) begin
        ft_index_r <= i_wdata[FWD_INDEX_W-1:0];
        ft_copy_r  <= i_wdata[FT_COPY_LSB+:PORT_W];
      end
    end
  end

  // Drive the configuration
  // ADAPTIVE of 3 is taken as 2, and an interval below the minimum as the minimum.
  always_comb begin
    o_cfg = '0;
    if (ADAPTIVE_EN) begin
      o_cfg.adaptive_bits = (adaptive_r == 2'd3) ? 2'd2 : adaptive_r;
    end
    o_cfg.hoq_limit = hoq_limit_r;
    o_cfg.lifetime = lifetime_r;
    o_cfg.time_prescale = time_prescale_r;
    o_cfg.ctl_interval   = (ctl_interval_r < 16'(CTL_INTERVAL_MIN)) ?
        16'(CTL_INTERVAL_MIN) : ctl_interval_r;
    o_cfg.ctl_threshold = ctl_threshold_r;
    o_cfg.replay_timeout = replay_timeout_r;
    o_cfg.link_quiet = link_quiet_r;
  end

  assign o_port_rst = port_reset_r;
  assign o_ft_index = ft_index_r;
  assign o_ft_copy  = ft_copy_r;

  // Register the status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      link_state_r <= {NUM_PORTS{LINK_DOWN}};
    end else begin
      init_done_r  <= i_init_done;
      link_state_r <= i_link_state;
    end
  end

  assign o_init_done  = init_done_r;
  assign o_link_state = link_state_r;

  always_comb begin
    link_lo = '0;
    link_hi = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p < 16) begin
        link_lo[2*p+:2] = link_state_r[p];
      end else begin
        link_hi[2*(p-16)+:2] = link_state_r[p];
      end
    end
  end

  // Select a word in the first read step
  always_comb begin
    rdata_nxt = '0;
    if (in_array(i_word, OFFSET_MRX_DATA, MGMT_WORDS)) begin
      rdata_nxt = i_mrx_rdata;
    end else if (in_array(i_word, OFFSET_MTX_DATA, MGMT_WORDS)) begin
      rdata_nxt = i_mtx_rdata;
    end else begin
      case (i_word)
        word_of(OFFSET_ID): rdata_nxt = ID_VALUE;
        word_of(OFFSET_BUILD): rdata_nxt = {22'b0, RETRY_EN, ADAPTIVE_EN, 8'(NUM_PORTS)};
        word_of(OFFSET_STATUS): rdata_nxt = {31'b0, init_done_r};
        word_of(OFFSET_CFG): rdata_nxt = {30'b0, adaptive_r};
        word_of(OFFSET_TIME_PRESCALE): rdata_nxt = {16'b0, time_prescale_r};
        word_of(OFFSET_HOQ_LIMIT): rdata_nxt = 32'(hoq_limit_r);
        word_of(OFFSET_LIFETIME): rdata_nxt = 32'(lifetime_r);
        word_of(OFFSET_CTL_INTERVAL): rdata_nxt = {16'b0, ctl_interval_r};
        word_of(OFFSET_CTL_THRESHOLD): rdata_nxt = 32'(ctl_threshold_r);
        word_of(OFFSET_REPLAY_TIMEOUT): rdata_nxt = {16'b0, replay_timeout_r};
        word_of(OFFSET_LINK_QUIET): rdata_nxt = {16'b0, link_quiet_r};
        word_of(OFFSET_PORT_RESET): rdata_nxt = 32'(port_reset_r);
        word_of(OFFSET_LINK_STATE_LO): rdata_nxt = link_lo;
        word_of(OFFSET_LINK_STATE_HI): rdata_nxt = link_hi;
        word_of(OFFSET_FT_INDEX): rdata_nxt = {10'b0, ft_copy_r, 2'b0, ft_index_r};
        word_of(OFFSET_MRX_STATUS): rdata_nxt = i_mrx_status;
        word_of(OFFSET_MTX_CTRL): rdata_nxt = i_mtx_ctrl;
        default: rdata_nxt = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_read) begin
      rdata_r <= rdata_nxt;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
`ifndef SYNTHESIS
  a_interval_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg.ctl_interval >= 16'(CTL_INTERVAL_MIN))
  else $error("control interval %0d below its minimum", o_cfg.ctl_interval);

  a_adaptive_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.adaptive_bits != 2'd3)
  else $error("adaptive block of 2^3 entries");
`endif

endmodule
