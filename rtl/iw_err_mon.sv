// Error and lifetime monitor
module iw_err_mon
  import iw_pkg::*;
  import iw_regs_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_port_rst,

    // Events
    input logic     [NUM_PORTS-1:0][     NUM_DISC-1:0] i_disc_evt,
    input logic     [NUM_PORTS-1:0][FLUSH_COUNT_W-1:0] i_flush_count,
    input logic     [NUM_PORTS-1:0]                    i_strand_valid,
    input logic     [NUM_PORTS-1:0][         CELL_W:0] i_strand_count,
    input logic                                        i_mrx_drop,
    input logic     [   PORT_W-1:0]                    i_mrx_drop_port,
    input rx_err_t  [NUM_PORTS-1:0]                    i_rx_err,
    input ecc_evt_t [NUM_PORTS-1:0]                    i_ecc,
    input logic     [  NUM_PORTS:0]                    i_stage_single,
    input logic     [  NUM_PORTS:0]                    i_stage_double,
    input logic     [NUM_PORTS-1:0]                    i_rd_underrun,
    input logic                                        i_mrx_nonempty,
    input logic                                        i_mtx_done,

    // Time base and port conditions
    output logic [   TIME_W-1:0] o_time,
    output logic [NUM_PORTS-1:0] o_drain,
    output logic [NUM_PORTS-1:0] o_fatal,

    // Register access
    input  logic              i_reg_req,
    input  logic              i_reg_write,
    input  logic [ADDR_W-1:0] i_reg_addr,
    input  logic [      31:0] i_reg_wdata,
    output logic              o_reg_ack,
    output logic [      31:0] o_reg_rdata,
    output logic              o_reg_err,

    output logic o_irq
);

  localparam int PORT_SEL_W = 5;
  localparam logic [TIME_W-1:0] TICKS_MAX = '1;

  // Registers of the monitor
  typedef enum logic [2:0] {
    TARGET_NONE       = 3'd0,
    TARGET_IRQ_STATUS = 3'd1,
    TARGET_IRQ_ENABLE = 3'd2,
    TARGET_DRAIN      = 3'd3,
    TARGET_FATAL      = 3'd4,
    TARGET_ECC_LOG    = 3'd5,
    TARGET_CRC_LOG    = 3'd6,
    TARGET_COUNTER    = 3'd7
  } target_e;

  // First-error records
  typedef struct packed {
    logic                    valid;
    logic                    double_bit;
    logic [LOG_SOURCE_W-1:0] source;
    logic [PORT_W-1:0]       port;
  } ecc_log_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } crc_log_t;

  // Registered inputs
  logic     [      NUM_PORTS-1:0]                    link_up_r;
  logic     [      NUM_PORTS-1:0]                    port_rst_r;
  logic     [      NUM_PORTS-1:0][     NUM_DISC-1:0] disc_r;
  logic     [      NUM_PORTS-1:0][FLUSH_COUNT_W-1:0] flush_count_r;
  logic     [      NUM_PORTS-1:0]                    strand_valid_r;
  logic     [      NUM_PORTS-1:0][         CELL_W:0] strand_count_r;
  logic                                              mrx_drop_r;
  logic     [         PORT_W-1:0]                    mrx_drop_port_r;
  rx_err_t  [      NUM_PORTS-1:0]                    rx_err_r;
  ecc_evt_t [      NUM_PORTS-1:0]                    ecc_r;
  logic     [        NUM_PORTS:0]                    stage_single_r;
  logic     [        NUM_PORTS:0]                    stage_double_r;
  logic     [      NUM_PORTS-1:0]                    underrun_r;
  logic                                              mrx_nonempty_r;
  logic                                              mtx_done_r;

  // Time base and drain
  logic     [               15:0]                    prescale_limit_r;
  logic     [         TIME_W-1:0]                    hoq_limit_r;
  logic     [               15:0]                    prescale_r;
  logic                                              tick;
  logic     [         TIME_W-1:0]                    time_r;
  logic     [      NUM_PORTS-1:0]                    down;
  logic     [      NUM_PORTS-1:0][       TIME_W-1:0] ticks_r;
  logic     [      NUM_PORTS-1:0][       TIME_W-1:0] ticks_nxt;
  logic     [      NUM_PORTS-1:0]                    drain_r;
  logic     [      NUM_PORTS-1:0]                    fatal_r;
  logic     [      NUM_PORTS-1:0]                    up_r;

  // Interrupts and logs
  logic     [      NUM_PORTS-1:0]                    local_full;
  logic     [        NUM_IRQ-1:0]                    irq_set;
  logic     [        NUM_IRQ-1:0]                    irq_clear;
  logic     [        NUM_IRQ-1:0]                    status_r;
  logic     [        NUM_IRQ-1:0]                    enable_r;
  ecc_log_t                                          ecc_log_r;
  ecc_log_t                                          ecc_found;
  crc_log_t                                          crc_log_r;
  crc_log_t                                          crc_found;
  logic                                              ecc_clear;
  logic                                              crc_clear;
  logic     [      NUM_PORTS-1:0]                    ecc_double;
  logic     [      NUM_PORTS-1:0][ LOG_SOURCE_W-1:0] ecc_source;
  logic     [      NUM_PORTS-1:0]                    ecc_any;

  // Register access
  target_e                                           target;
  logic                                              target_err;
  logic     [         WORD_W-1:0]                    word;
  logic                                              global_hit;
  logic                                              port_hit;
  logic     [     PORT_SEL_W-1:0]                    port_sel;
  logic                                              dec_valid_r;
  logic                                              dec_write_r;
  target_e                                           dec_target_r;
  logic                                              dec_err_r;
  logic     [               31:0]                    dec_wdata_r;
  logic     [      NUM_PORTS-1:0]                    dec_port_r;
  logic     [COUNTER_INDEX_W-1:0]                    dec_index_r;
  logic                                              reg_wr;
  logic                                              rd_done_r;
  logic                                              rd_err_r;
  logic                                              rd_counter_r;
  logic     [               31:0]                    global_rdata_nxt;
  logic     [               31:0]                    global_rdata_r;
  logic     [      NUM_PORTS-1:0][             31:0] port_rdata;
  logic     [               31:0]                    rdata;
  logic                                              unused_inputs;

  // Only the time base and drain settings are used here
  assign unused_inputs = ^{i_cfg.adaptive_bits, i_cfg.lifetime, i_cfg.ctl_interval,
      i_cfg.ctl_threshold, i_cfg.replay_timeout, i_cfg.link_quiet, i_reg_addr[1:0]};

  // Register the events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r       <= '0;
      port_rst_r      <= '0;
      disc_r          <= '0;
      flush_count_r   <= '0;
      strand_valid_r  <= '0;
      strand_count_r  <= '0;
      mrx_drop_r      <= 1'b0;
      mrx_drop_port_r <= '0;
      rx_err_r        <= '0;
      ecc_r           <= '0;
      stage_single_r  <= '0;
      stage_double_r  <= '0;
      underrun_r      <= '0;
      mrx_nonempty_r  <= 1'b0;
      mtx_done_r      <= 1'b0;
    end else begin
      link_up_r       <= i_link_up;
      port_rst_r      <= i_port_rst;
      disc_r          <= i_disc_evt;
      flush_count_r   <= i_flush_count;
      strand_valid_r  <= i_strand_valid;
      strand_count_r  <= i_strand_count;
      mrx_drop_r      <= i_mrx_drop;
      mrx_drop_port_r <= i_mrx_drop_port;
      rx_err_r        <= i_rx_err;
      ecc_r           <= i_ecc;
      stage_single_r  <= i_stage_single;
      stage_double_r  <= i_stage_double;
      underrun_r      <= i_rd_underrun;
      mrx_nonempty_r  <= i_mrx_nonempty;
      mtx_done_r      <= i_mtx_done;
    end
  end

  // Register the time settings, which software changes rarely
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_limit_r <= '0;
      hoq_limit_r      <= '0;
    end else begin
      prescale_limit_r <= i_cfg.time_prescale;
      hoq_limit_r      <= i_cfg.hoq_limit;
    end
  end

  // Tick every TIME_PRESCALE + 1 cycles
  // A prescale lowered below the running count ends the tick at once.
  assign tick = (prescale_r >= prescale_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      time_r     <= '0;
    end else begin
      prescale_r <= tick ? '0 : prescale_r + 16'd1;
      time_r     <= time_r + TIME_W'(tick);
    end
  end

  assign o_time = time_r;

  // Count the ticks a port has been down, and drain it at the limit
  assign down   = ~link_up_r | port_rst_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ticks_nxt[p] = ticks_r[p];
      if (!down[p]) begin
        ticks_nxt[p] = '0;
      end else if (tick && ticks_r[p] != TICKS_MAX) begin
        ticks_nxt[p] = ticks_r[p] + TIME_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticks_r <= '0;
      drain_r <= '0;
    end else begin
      ticks_r <= ticks_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        drain_r[p] <= down[p] && (hoq_limit_r != '0) && (ticks_nxt[p] >= hoq_limit_r);
      end
    end
  end

  assign o_drain = drain_r;

  // Hold a fatal error until the port is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        fatal_r[p] <= !port_rst_r[p] && (fatal_r[p] || ecc_r[p].fatal);
      end
    end
  end

  assign o_fatal = fatal_r;

  // Count per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign local_full[p] = mrx_drop_r && (mrx_drop_port_r == PORT_W'(p));

    iw_err_mon_port u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_disc        (disc_r[p]),
        .i_flush_count (flush_count_r[p]),
        .i_strand_valid(strand_valid_r[p]),
        .i_strand_count(strand_count_r[p]),
        .i_local_full  (local_full[p]),
        .i_rx_err      (rx_err_r[p]),
        .i_ecc         (ecc_r[p]),
        .i_stage_single(stage_single_r[p]),
        .i_stage_double(stage_double_r[p]),
        .i_rd_underrun (underrun_r[p]),
        .i_rd_en       (dec_valid_r && !dec_write_r && rd_counter_r && dec_port_r[p]),
        .i_index       (dec_index_r),
        .o_rdata       (port_rdata[p])
    );
  end

  // Collect the interrupt causes
  always_comb begin
    irq_set = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      irq_set[IRQ_ECC_SINGLE] |= ecc_r[p].table_single | ecc_r[p].buf_single
          | ecc_r[p].replay_single | ecc_r[p].ptr_single;
      irq_set[IRQ_ECC_DOUBLE] |= ecc_r[p].table_double | ecc_r[p].buf_double
          | ecc_r[p].replay_double | ecc_r[p].fatal;
      irq_set[IRQ_FATAL] |= ecc_r[p].fatal;
      irq_set[IRQ_CRC] |= rx_err_r[p].crc_err;
      irq_set[IRQ_DISCARD] |= (|disc_r[p][NUM_DISC-1:1]) | (|flush_count_r[p]) | strand_valid_r[p];
    end
    irq_set[IRQ_ECC_SINGLE] |= |stage_single_r;
    irq_set[IRQ_ECC_DOUBLE] |= |stage_double_r;
    irq_set[IRQ_LINK_DOWN] = |(up_r & down);
    irq_set[IRQ_MRX]       = mrx_nonempty_r;
    irq_set[IRQ_MTX_DONE]  = mtx_done_r;
    irq_set[IRQ_DISCARD] |= mrx_drop_r;
  end

  // Clear on a write of one, and let a cause of the same cycle win
  assign irq_clear = (reg_wr && dec_target_r == TARGET_IRQ_STATUS) ? dec_wdata_r[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r     <= '0;
      status_r <= '0;
      enable_r <= '0;
    end else begin
      up_r     <= ~down;
      status_r <= (status_r & ~irq_clear) | irq_set;
      if (reg_wr && dec_target_r == TARGET_IRQ_ENABLE) begin
        enable_r <= dec_wdata_r[NUM_IRQ-1:0];
      end
    end
  end

  assign o_irq = |(status_r & enable_r);

  // Find the first ECC and CRC errors, lowest port first
  always_comb begin
    ecc_found = '0;
    crc_found = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ecc_double[p] = ecc_r[p].fatal | ecc_r[p].table_double | ecc_r[p].buf_double
          | ecc_r[p].replay_double | stage_double_r[p];
      ecc_any[p] = (ecc_r[p] != '0) || stage_single_r[p] || stage_double_r[p];
      if (ecc_r[p].fatal || (!ecc_double[p] && ecc_r[p].ptr_single)) begin
        ecc_source[p] = SOURCE_POINTER;
      end else if (ecc_r[p].table_double || (!ecc_double[p] && ecc_r[p].table_single)) begin
        ecc_source[p] = SOURCE_TABLE;
      end else if (ecc_r[p].buf_double || (!ecc_double[p] && ecc_r[p].buf_single)) begin
        ecc_source[p] = SOURCE_BUFFER;
      end else if (ecc_r[p].replay_double || (!ecc_double[p] && ecc_r[p].replay_single)) begin
        ecc_source[p] = SOURCE_REPLAY;
      end else begin
        ecc_source[p] = SOURCE_STAGING;
      end
    end
    if (stage_single_r[NUM_PORTS] || stage_double_r[NUM_PORTS]) begin
      ecc_found.valid = 1'b1;
      ecc_found.double_bit = stage_double_r[NUM_PORTS];
      ecc_found.source = SOURCE_STAGING;
      ecc_found.port = PORT_W'(NUM_PORTS);
    end
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (ecc_any[p]) begin
        ecc_found.valid = 1'b1;
        ecc_found.double_bit = ecc_double[p];
        ecc_found.source = ecc_source[p];
        ecc_found.port = PORT_W'(p);
      end
      if (rx_err_r[p].crc_err) begin
        crc_found.valid = 1'b1;
        crc_found.port  = PORT_W'(p);
      end
    end
  end

  // Keep the first error until software clears VALID
  assign ecc_clear = reg_wr && (dec_target_r == TARGET_ECC_LOG) && dec_wdata_r[LOG_VALID];
  assign crc_clear = reg_wr && (dec_target_r == TARGET_CRC_LOG) && dec_wdata_r[LOG_VALID];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_log_r <= '0;
      crc_log_r <= '0;
    end else begin
      if (!ecc_log_r.valid || ecc_clear) begin
        ecc_log_r <= ecc_found;
      end
      if (!crc_log_r.valid || crc_clear) begin
        crc_log_r <= crc_found;
      end
    end
  end

  // Decode a register access
  assign word       = i_reg_addr[OFFSET_W-1:2];
  assign port_sel   = i_reg_addr[15:OFFSET_W];
  assign global_hit = (i_reg_addr[ADDR_W-1:OFFSET_W] == '0);
  assign port_hit   = (i_reg_addr[ADDR_W-1:16] == 4'(PORT_REGION)) && (32'(port_sel) < NUM_PORTS);

  always_comb begin
    target = TARGET_NONE;
    if (global_hit) begin
      case (word)
        word_of(OFFSET_IRQ_STATUS): target = TARGET_IRQ_STATUS;
        word_of(OFFSET_IRQ_ENABLE): target = TARGET_IRQ_ENABLE;
        word_of(OFFSET_DRAIN):      target = TARGET_DRAIN;
        word_of(OFFSET_FATAL):      target = TARGET_FATAL;
        word_of(OFFSET_ECC_LOG):    target = TARGET_ECC_LOG;
        word_of(OFFSET_CRC_LOG):    target = TARGET_CRC_LOG;
        default:                    target = TARGET_NONE;
      endcase
    end else if (port_hit && in_array(word, OFFSET_DISC_COUNT, NUM_COUNTERS)) begin
      target = TARGET_COUNTER;
    end
    target_err = (target == TARGET_NONE) || (i_reg_write && (target == TARGET_DRAIN
        || target == TARGET_FATAL || target == TARGET_COUNTER));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r  <= 1'b0;
      dec_write_r  <= 1'b0;
      dec_target_r <= TARGET_NONE;
      dec_err_r    <= 1'b0;
      dec_wdata_r  <= '0;
      dec_port_r   <= '0;
      dec_index_r  <= '0;
      rd_counter_r <= 1'b0;
    end else begin
      dec_valid_r <= i_reg_req;
      if (i_reg_req) begin
        dec_write_r  <= i_reg_write;
        dec_target_r <= target;
        dec_err_r    <= target_err;
        dec_wdata_r  <= i_reg_wdata;
        dec_index_r  <= COUNTER_INDEX_W'(word - word_of(OFFSET_DISC_COUNT));
        rd_counter_r <= (target == TARGET_COUNTER);
        for (int p = 0; p < NUM_PORTS; p++) begin
          dec_port_r[p] <= port_hit && (port_sel == PORT_SEL_W'(p));
        end
      end
    end
  end

  // Write a cycle after the request and acknowledge at once
  assign reg_wr = dec_valid_r && dec_write_r && !dec_err_r;

  // Read in two stages, the first a cycle after the request
  // Events are registered at the input, so sampling the counters here, a cycle after the access
  // phase began, counts every event that arrived before it and none of its own cycle.
  always_comb begin
    case (dec_target_r)
      TARGET_IRQ_STATUS: global_rdata_nxt = 32'(status_r);
      TARGET_IRQ_ENABLE: global_rdata_nxt = 32'(enable_r);
      TARGET_DRAIN:      global_rdata_nxt = 32'(drain_r);
      TARGET_FATAL:      global_rdata_nxt = 32'(fatal_r);
      TARGET_ECC_LOG: begin
        global_rdata_nxt                               = '0;
        global_rdata_nxt[LOG_VALID]                    = ecc_log_r.valid;
        global_rdata_nxt[LOG_DOUBLE]                   = ecc_log_r.double_bit;
        global_rdata_nxt[LOG_SOURCE_LSB+:LOG_SOURCE_W] = ecc_log_r.source;
        global_rdata_nxt[PORT_W-1:0]                   = ecc_log_r.port;
      end
      TARGET_CRC_LOG: begin
        global_rdata_nxt             = '0;
        global_rdata_nxt[LOG_VALID]  = crc_log_r.valid;
        global_rdata_nxt[PORT_W-1:0] = crc_log_r.port;
      end
      default:           global_rdata_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_r      <= 1'b0;
      rd_err_r       <= 1'b0;
      global_rdata_r <= '0;
    end else begin
      rd_done_r <= dec_valid_r && !dec_write_r;
      if (dec_valid_r && !dec_write_r) begin
        rd_err_r       <= dec_err_r;
        global_rdata_r <= dec_err_r ? '0 : global_rdata_nxt;
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (rd_done_r && !rd_err_r) begin
      rdata = global_rdata_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rdata = rdata | (port_rdata[p] & {32{dec_port_r[p] && rd_counter_r}});
      end
    end
  end

  assign o_reg_ack   = (dec_valid_r && dec_write_r) || rd_done_r;
  assign o_reg_err   = (dec_valid_r && dec_write_r && dec_err_r) || (rd_done_r && rd_err_r);
  assign o_reg_rdata = rdata;

  // Assertions
`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |-> !dec_valid_r && !rd_done_r)
  else $error("register request while one is in progress");

  a_request_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |-> ##[1:2] o_reg_ack)
  else $error("register request not acknowledged");

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ack |=> !o_reg_ack)
  else $error("register acknowledge longer than one cycle");

  a_one_port_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dec_port_r))
  else $error("several ports selected for a counter read");

  a_no_drain_without_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hoq_limit_r == '0 |=> drain_r == '0)
  else $error("drain with no limit");

  a_log_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ecc_log_r.valid && !ecc_clear |=> ecc_log_r.valid)
  else $error("ECC log dropped while valid");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_drain_when_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !down[p] |=> !drain_r[p])
    else $error("drain of port %0d while it is up", p);

    a_fatal_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fatal_r[p] && !port_rst_r[p] |=> fatal_r[p])
    else $error("fatal state of port %0d cleared without a port reset", p);
  end

  for (genvar b = 0; b < NUM_IRQ; b++) begin : g_irq_check
    a_status_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_r[b] && !irq_clear[b] |=> status_r[b])
    else $error("interrupt cause %0d cleared without a write", b);
  end
`endif

endmodule
