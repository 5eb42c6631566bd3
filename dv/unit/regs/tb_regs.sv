// Register and error monitor unit testbench
module tb_regs;
  import iw_pkg::*;

  import "DPI-C" function int unsigned tb_regs_const(input string name);
  import "DPI-C" function int unsigned tb_regs_addr(
    input string name,
    input int unsigned port,
    input int unsigned index
  );
  import "DPI-C" function int unsigned tb_regs_field(
    input string name,
    input int unsigned a,
    input int unsigned b
  );

  parameter int NUM_PORTS = 32;
  parameter bit ADAPTIVE_EN = 1;
  parameter bit RETRY_EN = 1;

  localparam int CLOCK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int ERROR_LIMIT = 100;
  localparam int APB_TIMEOUT = 5000;
  localparam int NUM_ERR = 10;
  localparam int MRX_SLOTS = 8;
  localparam int MGMT_WORDS = 64;
  localparam int HISTORY = 64;
  localparam int unsigned HEADER_MISS = 32'hDEAD_BEEF;

  // Register kinds, as the specification describes them
  typedef enum int {
    K_UNMAPPED,
    K_RW,
    K_CONST,
    K_STATUS,
    K_LINK,
    K_DRAIN,
    K_FATAL,
    K_IRQ_STATUS,
    K_ECC_LOG,
    K_CRC_LOG,
    K_FT_DATA,
    K_MRX_STATUS,
    K_MRX_POP,
    K_MTX_CTRL,
    K_MTX_DATA,
    K_MRX_DATA,
    K_DISC,
    K_ERR,
    K_RX,
    K_TX,
    K_CREDIT
  } kind_e;

  typedef struct {
    kind_e       kind;
    int unsigned port;
    int unsigned index;
    int unsigned value;
  } reg_info_t;

  // Counter read being watched
  typedef struct {
    kind_e          kind;
    int unsigned    port;
    int unsigned    index;
    longint access;
    int unsigned    low;
    int unsigned    high;
    bit             low_set;
    bit             high_set;
  } watch_t;

  // Management packet
  typedef struct {
    logic [1:0][BEAT_W-1:0] data;
    int unsigned            length;
    int unsigned            source;
    bit                     stomp;
    bit                     accepted;
  } packet_t;

  typedef struct {
    int unsigned id;
    int unsigned beat;
  } col_beat_t;

  typedef struct {
    longint      cycle;
    int unsigned id;
  } mrx_event_t;

  typedef struct {
    longint      cycle;
    int unsigned port;
  } drop_t;

  typedef struct {
    int unsigned port;
    int unsigned index;
    fwd_entry_t  entry;
    bit          single;
    bit          double_bit;
  } ft_resp_t;

  typedef struct {
    int unsigned index;
    fwd_entry_t  entry;
  } ft_write_t;

  // Forced events, one count each but a flush, which counts its index
  typedef enum int {
    EV_DISC,
    EV_FLUSH,
    EV_UNDERRUN,
    EV_STAGE,
    EV_RX_ERR,
    EV_ECC,
    EV_RX_PKT,
    EV_TX_PKT
  } event_e;

  typedef struct {
    event_e      kind;
    int unsigned port;
    int unsigned index;
    longint      at;
  } force_t;

  // Clock, reset and cycle count
  logic                                                           clk;
  logic                                                           rst_n;
  longint                                                         cyc;
  int unsigned                                                    seed;
  int unsigned                                                    errors;
  int unsigned                                                    checks;

  // APB
  logic                                                           psel;
  logic                                                           penable;
  logic                                                           pwrite;
  logic        [           19:0]                                  paddr;
  logic        [           31:0]                                  pwdata;
  logic        [           31:0]                                  prdata;
  logic                                                           pready;
  logic                                                           pslverr;

  // Configuration and status
  cfg_t                                                           cfg;
  port_cfg_t   [  NUM_PORTS-1:0]                                  port_cfg;
  logic        [  NUM_PORTS-1:0]                                  port_rst;
  logic                                                           init_done;
  link_state_e [  NUM_PORTS-1:0]                                  link_state;
  logic        [  NUM_PORTS-1:0][ NUM_DATA_VLS-1:0][CREDIT_W-1:0] credit;

  // Table access
  logic                                                           ft_wr_en;
  logic        [FWD_INDEX_W-1:0]                                  ft_wr_index;
  fwd_entry_t                                                     ft_wr_entry;
  logic        [  NUM_PORTS-1:0]                                  ft_rd_req;
  logic        [FWD_INDEX_W-1:0]                                  ft_rd_index;
  logic        [  NUM_PORTS-1:0]                                  ft_rd_ack;
  fwd_entry_t  [  NUM_PORTS-1:0]                                  ft_rd_entry;
  logic        [  NUM_PORTS-1:0]                                  ft_rd_single;
  logic        [  NUM_PORTS-1:0]                                  ft_rd_double;

  // Events
  logic        [  NUM_PORTS-1:0]                                  rx_pkt;
  logic        [  NUM_PORTS-1:0][       LANE_W-1:0]               rx_pkt_lane;
  logic        [  NUM_PORTS-1:0]                                  tx_pkt;
  logic        [  NUM_PORTS-1:0][       LANE_W-1:0]               tx_pkt_lane;
  logic        [  NUM_PORTS-1:0][     NUM_DISC-1:0]               disc_evt;
  logic        [  NUM_PORTS-1:0]                                  rd_underrun;
  logic        [    NUM_PORTS:0]                                  stage_single;
  logic        [    NUM_PORTS:0]                                  stage_double;
  logic        [  NUM_PORTS-1:0]                                  strand_valid;
  logic        [  NUM_PORTS-1:0][         CELL_W:0]               strand_count;
  rx_err_t     [  NUM_PORTS-1:0]                                  rx_err;
  ecc_evt_t    [  NUM_PORTS-1:0]                                  ecc;
  logic        [  NUM_PORTS-1:0]                                  link_up;

  // DISC_FLUSH counts of the transmit links
  logic        [  NUM_PORTS-1:0][FLUSH_COUNT_W-1:0]               flush_count;
  logic        [  NUM_PORTS-1:0][FLUSH_COUNT_W-1:0]               cur_flush_count;

  // Management queues
  logic                                                           mrx_valid;
  logic        [     BEAT_W-1:0]                                  mrx_data;
  beat_sb_t                                                       mrx_sb;
  logic                                                           mrx_pop;
  logic                                                           mrx_drop;
  logic        [     PORT_W-1:0]                                  mrx_drop_port;
  logic                                                           mrx_nonempty;
  logic        [  NUM_PORTS-1:0]                                  mtx_valid;
  logic        [            1:0][       BEAT_W-1:0]               mtx_data;
  logic        [            8:0]                                  mtx_bytes;
  logic        [  NUM_PORTS-1:0]                                  mtx_done;
  logic                                                           mtx_done_evt;

  // Monitor bus and monitor outputs
  logic                                                           mon_req;
  logic                                                           mon_write;
  logic        [           19:0]                                  mon_addr;
  logic        [           31:0]                                  mon_wdata;
  logic                                                           mon_ack;
  logic        [           31:0]                                  mon_rdata;
  logic                                                           mon_err;
  logic        [     TIME_W-1:0]                                  time_now;
  logic        [  NUM_PORTS-1:0]                                  drain;
  logic        [  NUM_PORTS-1:0]                                  fatal;
  logic                                                           irq;

  iw_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_regs (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_cfg          (cfg),
      .o_port_cfg     (port_cfg),
      .o_port_rst     (port_rst),
      .i_init_done    (init_done),
      .i_link_state   (link_state),
      .i_credit       (credit),
      .o_ft_wr_en     (ft_wr_en),
      .o_ft_wr_index  (ft_wr_index),
      .o_ft_wr_entry  (ft_wr_entry),
      .o_ft_rd_req    (ft_rd_req),
      .o_ft_rd_index  (ft_rd_index),
      .i_ft_rd_ack    (ft_rd_ack),
      .i_ft_rd_entry  (ft_rd_entry),
      .i_ft_rd_single (ft_rd_single),
      .i_ft_rd_double (ft_rd_double),
      .i_rx_pkt       (rx_pkt),
      .i_rx_pkt_lane  (rx_pkt_lane),
      .i_tx_pkt       (tx_pkt),
      .i_tx_pkt_lane  (tx_pkt_lane),
      .i_mrx_valid    (mrx_valid),
      .i_mrx_data     (mrx_data),
      .i_mrx_sb       (mrx_sb),
      .o_mrx_pop      (mrx_pop),
      .o_mrx_drop     (mrx_drop),
      .o_mrx_drop_port(mrx_drop_port),
      .o_mrx_nonempty (mrx_nonempty),
      .o_mtx_valid    (mtx_valid),
      .o_mtx_data     (mtx_data),
      .o_mtx_bytes    (mtx_bytes),
      .i_mtx_done     (mtx_done),
      .o_mtx_done_evt (mtx_done_evt),
      .o_mon_req      (mon_req),
      .o_mon_write    (mon_write),
      .o_mon_addr     (mon_addr),
      .o_mon_wdata    (mon_wdata),
      .i_mon_ack      (mon_ack),
      .i_mon_rdata    (mon_rdata),
      .i_mon_err      (mon_err)
  );

  iw_err_mon #(
      .NUM_PORTS(NUM_PORTS)
  ) u_err_mon (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_link_up      (link_up),
      .i_port_rst     (port_rst),
      .i_disc_evt     (disc_evt),
      .i_flush_count  (flush_count),
      .i_strand_valid (strand_valid),
      .i_strand_count (strand_count),
      .i_mrx_drop     (mrx_drop),
      .i_mrx_drop_port(mrx_drop_port),
      .i_rx_err       (rx_err),
      .i_ecc          (ecc),
      .i_stage_single (stage_single),
      .i_stage_double (stage_double),
      .i_rd_underrun  (rd_underrun),
      .i_mrx_nonempty (mrx_nonempty),
      .i_mtx_done     (mtx_done_evt),
      .o_time         (time_now),
      .o_drain        (drain),
      .o_fatal        (fatal),
      .i_reg_req      (mon_req),
      .i_reg_write    (mon_write),
      .i_reg_addr     (mon_addr),
      .i_reg_wdata    (mon_wdata),
      .o_reg_ack      (mon_ack),
      .o_reg_rdata    (mon_rdata),
      .o_reg_err      (mon_err),
      .o_irq          (irq)
  );

  // Addresses and fields from the register header
  int unsigned                                 a_id;
  int unsigned                                 a_build;
  int unsigned                                 a_status;
  int unsigned                                 a_cfg;
  int unsigned                                 a_prescale;
  int unsigned                                 a_hoq;
  int unsigned                                 a_lifetime;
  int unsigned                                 a_ctl_interval;
  int unsigned                                 a_ctl_threshold;
  int unsigned                                 a_replay_timeout;
  int unsigned                                 a_link_quiet;
  int unsigned                                 a_irq_status;
  int unsigned                                 a_irq_enable;
  int unsigned                                 a_port_reset;
  int unsigned                                 a_link_lo;
  int unsigned                                 a_link_hi;
  int unsigned                                 a_drain;
  int unsigned                                 a_fatal;
  int unsigned                                 a_ft_index;
  int unsigned                                 a_ft_data;
  int unsigned                                 a_ecc_log;
  int unsigned                                 a_crc_log;
  int unsigned                                 a_mrx_status;
  int unsigned                                 a_mrx_pop;
  int unsigned                                 a_mtx_ctrl;
  int unsigned                                 a_mrx_data0;
  int unsigned                                 a_mtx_data0;
  int unsigned                                 a_port0;
  int unsigned                                 a_port_stride;
  int unsigned                                 id_value;
  int unsigned                                 irq_bit              [         8];
  int unsigned                                 ft_valid_bit;
  int unsigned                                 ft_corrected_bit;
  int unsigned                                 ft_uncorrectable_bit;
  int unsigned                                 log_valid_bit;
  int unsigned                                 log_double_bit;
  int unsigned                                 mtx_go_bit;
  int unsigned                                 mtx_cancel_bit;
  int unsigned                                 mtx_cancelled_bit;
  int unsigned                                 disc_flush;
  int unsigned                                 disc_stranded;
  int unsigned                                 disc_local_full;
  int unsigned                                 err_ecc_single;
  int unsigned                                 err_ecc_double;
  int unsigned                                 err_rd_underrun;

  // Per-port offsets from the header, keyed by offset
  reg_info_t                                   port_map             [int unsigned];
  reg_info_t                                   global_map           [int unsigned];

  // Register model
  int unsigned                                 rw_value             [int unsigned];
  int unsigned                                 rw_mask              [int unsigned];
  int unsigned                                 rw_reset             [int unsigned];
  int unsigned                                 mtx_words            [MGMT_WORDS];
  int unsigned                                 mtx_port;
  int unsigned                                 mtx_length;
  bit                                          mtx_go;
  int unsigned                                 mtx_sent;
  int unsigned                                 mtx_done_events;
  fwd_entry_t                                  ft_model             [int unsigned];
  fwd_entry_t                                  ft_copy              [ NUM_PORTS]   [int unsigned];
  ft_write_t                                   ft_expected          [         $];
  ft_resp_t                                    ft_answers           [         $];
  int unsigned                                 ft_writes_seen;

  // Counter model
  int unsigned                                 disc_count           [ NUM_PORTS]   [ NUM_DISC];
  int unsigned                                 err_count            [ NUM_PORTS]   [  NUM_ERR];
  int unsigned                                 rx_count             [ NUM_PORTS]   [NUM_LANES];
  int unsigned                                 tx_count             [ NUM_PORTS]   [NUM_LANES];
  watch_t                                      watches              [         $];
  longint                                      counter_events;

  // Event generator controls
  bit                                          gen_on;
  int unsigned                                 gen_percent;
  bit                                          hot_on;
  int unsigned                                 hot_port;
  int unsigned                                 hot_reason;
  int unsigned                                 hot_lane;
  force_t                                      forced               [         $];
  logic        [  NUM_PORTS-1:0][NUM_DISC-1:0] cur_disc;
  logic        [  NUM_PORTS-1:0]               cur_underrun;
  logic        [    NUM_PORTS:0]               cur_stage_single;
  logic        [    NUM_PORTS:0]               cur_stage_double;
  logic        [  NUM_PORTS-1:0]               cur_strand;
  logic        [  NUM_PORTS-1:0][    CELL_W:0] cur_strand_count;
  rx_err_t     [  NUM_PORTS-1:0]               cur_rx_err;
  ecc_evt_t    [  NUM_PORTS-1:0]               cur_ecc;
  logic        [  NUM_PORTS-1:0]               cur_rx_pkt;
  logic        [  NUM_PORTS-1:0][  LANE_W-1:0] cur_rx_lane;
  logic        [  NUM_PORTS-1:0]               cur_tx_pkt;
  logic        [  NUM_PORTS-1:0][  LANE_W-1:0] cur_tx_lane;

  // Link, status and drain model
  logic        [  NUM_PORTS-1:0]               link_drive;
  logic        [  NUM_PORTS-1:0]               cur_link;
  bit                                          init_drive;
  longint                                      init_rise;
  bit                                          drain_check_on;
  int unsigned                                 drain_prescale;
  int unsigned                                 drain_limit;
  logic        [  NUM_PORTS-1:0]               was_down;
  logic        [  NUM_PORTS-1:0]               was_drain;
  longint                                      down_since           [ NUM_PORTS];
  longint                                      up_since             [ NUM_PORTS];
  int unsigned                                 drains_seen;
  bit                                          time_check_on;
  longint                                      last_tick;
  logic        [     TIME_W-1:0]               last_time;
  int unsigned                                 ticks_seen;

  // Table and transmit responders
  bit                                          ft_busy              [ NUM_PORTS];
  int unsigned                                 ft_delay             [ NUM_PORTS];
  logic        [FWD_INDEX_W-1:0]               ft_index_seen        [ NUM_PORTS];
  logic        [  NUM_PORTS-1:0]               ft_ack_cur;
  logic        [  NUM_PORTS-1:0]               ft_drop_due;
  int unsigned                                 ft_long_percent;
  bit                                          mtx_busy             [ NUM_PORTS];
  int unsigned                                 mtx_delay            [ NUM_PORTS];
  logic        [  NUM_PORTS-1:0]               mtx_done_cur;
  logic        [  NUM_PORTS-1:0]               mtx_valid_prev;
  bit                                          mtx_evt_due;
  bit                                          mtx_hold;
  longint                                      mtx_clear_cycle;

  // Transmit cancel model
  bit                                          mtx_cancelled;
  bit                                          mtx_cancel_open;
  bit                                          mtx_taken;
  bit                                          mtx_withdrawn;
  longint                                      mtx_active_cycle;

  // Management receive model
  packet_t                                     packets              [         $];
  col_beat_t                                   column               [         $];
  bit                                          col_cur_valid;
  int unsigned                                 col_percent;
  mrx_event_t                                  pops                 [         $];
  mrx_event_t                                  decisions            [         $];
  mrx_event_t                                  commits              [         $];
  drop_t                                       drops_due            [         $];
  int unsigned                                 mrx_queue            [         $];
  int unsigned                                 mrx_count_at         [   HISTORY];
  int unsigned                                 drops_seen;
  int unsigned                                 delivered;
  bit                                          mon_seeded;
  logic        [  NUM_PORTS-1:0]               local_full_cur;
  longint                                      last_access;
  longint                                      last_done;
  longint                                      init_release_at;

  // Clock
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  // Count cycles; every process reads the count of the cycle that just ended
  initial cyc = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
    if (errors >= ERROR_LIMIT) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  function automatic void check_equal(input string what, input longint unsigned got,
                                      input longint unsigned expected);
    checks++;
    if (got != expected) begin
      fail($sformatf("%s: got %0h, expected %0h", what, got, expected));
    end
  endfunction

  // Read the register header
  function automatic int unsigned header_const(input string name);
    int unsigned value;
    value = tb_regs_const(name);
    if (value == HEADER_MISS) begin
      $fatal(1, "register header has no %s", name);
    end
    return value;
  endfunction

  function automatic int unsigned header_addr(input string name, input int unsigned port,
                                              input int unsigned index);
    int unsigned value;
    value = tb_regs_addr(name, port, index);
    if (value == HEADER_MISS) begin
      $fatal(1, "register header has no %s", name);
    end
    return value;
  endfunction

  function automatic int unsigned bit_index(input int unsigned mask);
    for (int b = 0; b < 32; b++) begin
      if (mask == (32'd1 << b)) begin
        return b;
      end
    end
    $fatal(1, "mask %0h is not a single bit", mask);
    return 0;
  endfunction

  // Add a read-write register to the model
  function automatic void add_rw(input int unsigned addr, input int unsigned mask,
                                 input int unsigned reset_value);
    rw_mask[addr]  = mask;
    rw_reset[addr] = reset_value;
    rw_value[addr] = reset_value;
  endfunction

  function automatic void add_port_reg(input string name, input int unsigned index,
                                       input kind_e kind);
    int unsigned offset;
    reg_info_t   info;
    offset           = header_addr(name, 0, index) - a_port0;
    info.kind        = kind;
    info.port        = 0;
    info.index       = index;
    info.value       = 0;
    port_map[offset] = info;
  endfunction

  function automatic void add_global(input int unsigned addr, input kind_e kind,
                                     input int unsigned index);
    reg_info_t info;
    info.kind        = kind;
    info.port        = 0;
    info.index       = index;
    info.value       = 0;
    global_map[addr] = info;
  endfunction

  // Build the map of the specification from the header's addresses
  function automatic void load_map();
    int unsigned port_mask;
    a_id                 = header_const("IW_ID");
    a_build              = header_const("IW_BUILD");
    a_status             = header_const("IW_STATUS");
    a_cfg                = header_const("IW_CFG");
    a_prescale           = header_const("IW_TIME_PRESCALE");
    a_hoq                = header_const("IW_HOQ_LIMIT");
    a_lifetime           = header_const("IW_LIFETIME");
    a_ctl_interval       = header_const("IW_CTL_INTERVAL");
    a_ctl_threshold      = header_const("IW_CTL_THRESHOLD");
    a_replay_timeout     = header_const("IW_REPLAY_TIMEOUT");
    a_link_quiet         = header_const("IW_LINK_QUIET");
    a_irq_status         = header_const("IW_IRQ_STATUS");
    a_irq_enable         = header_const("IW_IRQ_ENABLE");
    a_port_reset         = header_const("IW_PORT_RESET");
    a_link_lo            = header_const("IW_LINK_STATE_LO");
    a_link_hi            = header_const("IW_LINK_STATE_HI");
    a_drain              = header_const("IW_DRAIN");
    a_fatal              = header_const("IW_FATAL");
    a_ft_index           = header_const("IW_FT_INDEX");
    a_ft_data            = header_const("IW_FT_DATA");
    a_ecc_log            = header_const("IW_ECC_LOG");
    a_crc_log            = header_const("IW_CRC_LOG");
    a_mrx_status         = header_const("IW_MRX_STATUS");
    a_mrx_pop            = header_const("IW_MRX_POP");
    a_mtx_ctrl           = header_const("IW_MTX_CTRL");
    a_mrx_data0          = header_addr("MRX_DATA", 0, 0);
    a_mtx_data0          = header_addr("MTX_DATA", 0, 0);
    a_port0              = header_addr("PORT_BASE", 0, 0);
    a_port_stride        = header_addr("PORT_BASE", 1, 0) - a_port0;
    id_value             = header_const("IW_ID_VALUE");
    irq_bit[0]           = bit_index(header_const("IW_IRQ_ECC_SINGLE"));
    irq_bit[1]           = bit_index(header_const("IW_IRQ_ECC_DOUBLE"));
    irq_bit[2]           = bit_index(header_const("IW_IRQ_FATAL"));
    irq_bit[3]           = bit_index(header_const("IW_IRQ_CRC"));
    irq_bit[4]           = bit_index(header_const("IW_IRQ_LINK_DOWN"));
    irq_bit[5]           = bit_index(header_const("IW_IRQ_MRX"));
    irq_bit[6]           = bit_index(header_const("IW_IRQ_MTX_DONE"));
    irq_bit[7]           = bit_index(header_const("IW_IRQ_DISCARD"));
    ft_valid_bit         = bit_index(header_const("IW_FT_VALID"));
    ft_corrected_bit     = bit_index(header_const("IW_FT_CORRECTED"));
    ft_uncorrectable_bit = bit_index(header_const("IW_FT_UNCORRECTABLE"));
    log_valid_bit        = bit_index(header_const("IW_LOG_VALID"));
    log_double_bit       = bit_index(header_const("IW_LOG_DOUBLE"));
    mtx_go_bit           = bit_index(header_const("IW_MTX_GO"));
    mtx_cancel_bit       = bit_index(header_const("IW_MTX_CANCEL"));
    mtx_cancelled_bit    = bit_index(header_const("IW_MTX_CANCELLED"));
    disc_flush           = header_const("IW_DISC_FLUSH");
    disc_stranded        = header_const("IW_DISC_STRANDED");
    disc_local_full      = header_const("IW_DISC_LOCAL_FULL");
    err_ecc_single       = header_const("IW_ERR_ECC_SINGLE");
    err_ecc_double       = header_const("IW_ERR_ECC_DOUBLE");
    err_rd_underrun      = header_const("IW_ERR_RD_UNDERRUN");

    // Global registers: kinds, masks and reset values of the specification
    port_mask            = (NUM_PORTS == 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_PORTS) - 1);
    add_global(a_id, K_CONST, 0);
    add_global(a_build, K_CONST, 1);
    add_global(a_status, K_STATUS, 0);
    add_global(a_cfg, K_RW, 0);
    add_global(a_prescale, K_RW, 0);
    add_global(a_hoq, K_RW, 0);
    add_global(a_lifetime, K_RW, 0);
    add_global(a_ctl_interval, K_RW, 0);
    add_global(a_ctl_threshold, K_RW, 0);
    add_global(a_replay_timeout, K_RW, 0);
    add_global(a_link_quiet, K_RW, 0);
    add_global(a_irq_status, K_IRQ_STATUS, 0);
    add_global(a_irq_enable, K_RW, 0);
    add_global(a_port_reset, K_RW, 0);
    add_global(a_link_lo, K_LINK, 0);
    add_global(a_link_hi, K_LINK, 1);
    add_global(a_drain, K_DRAIN, 0);
    add_global(a_fatal, K_FATAL, 0);
    add_global(a_ft_index, K_RW, 0);
    add_global(a_ft_data, K_FT_DATA, 0);
    add_global(a_ecc_log, K_ECC_LOG, 0);
    add_global(a_crc_log, K_CRC_LOG, 0);
    add_global(a_mrx_status, K_MRX_STATUS, 0);
    add_global(a_mrx_pop, K_MRX_POP, 0);
    add_global(a_mtx_ctrl, K_MTX_CTRL, 0);
    for (int w = 0; w < MGMT_WORDS; w++) begin
      add_global(header_addr("MRX_DATA", 0, w), K_MRX_DATA, w);
      add_global(header_addr("MTX_DATA", 0, w), K_MTX_DATA, w);
    end
    add_rw(a_cfg, 32'h3, 0);
    add_rw(a_prescale, 32'hFFFF, 0);
    add_rw(a_hoq, 32'hF_FFFF, 0);
    add_rw(a_lifetime, 32'hF_FFFF, 0);
    add_rw(a_ctl_interval, 32'hFFFF, 256);
    add_rw(a_ctl_threshold, 32'hFFF, 8);
    add_rw(a_replay_timeout, 32'hFFFF, 4096);
    add_rw(a_link_quiet, 32'hFFFF, 64);
    add_rw(a_irq_enable, 32'hFF, 0);
    add_rw(a_port_reset, port_mask, 0);
    add_rw(a_ft_index, tb_regs_field("FT_INDEX_VAL", 32'hFFFF_FFFF, 32'hFFFF_FFFF), 0);

    // Per-port registers
    add_port_reg("SL2VL_LO", 0, K_RW);
    add_port_reg("SL2VL_HI", 0, K_RW);
    add_port_reg("VL_ENABLE", 0, K_RW);
    add_port_reg("HIGH_LIMIT", 0, K_RW);
    add_port_reg("MGMT_CELLS", 0, K_RW);
    for (int e = 0; e < 16; e++) begin
      add_port_reg("ARB_HIGH", e, K_RW);
      add_port_reg("ARB_LOW", e, K_RW);
      add_port_reg("DISC_COUNT", e, K_DISC);
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      add_port_reg("RESERVED", v, K_RW);
      add_port_reg("SHARED_MAX", v, K_RW);
      add_port_reg("CREDIT", v, K_CREDIT);
    end
    for (int i = 0; i < NUM_ERR; i++) begin
      add_port_reg("ERR_COUNT", i, K_ERR);
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      add_port_reg("RX_PKTS", l, K_RX);
      add_port_reg("TX_PKTS", l, K_TX);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      add_rw(header_addr("SL2VL_LO", p, 0), 32'hFFFF_FFFF, 32'h7654_3210);
      add_rw(header_addr("SL2VL_HI", p, 0), 32'hFFFF_FFFF, 32'h7654_3210);
      add_rw(header_addr("VL_ENABLE", p, 0), 32'hFF, 32'hFF);
      add_rw(header_addr("HIGH_LIMIT", p, 0), 32'hFF, 0);
      add_rw(header_addr("MGMT_CELLS", p, 0), 32'h3FF, 16);
      for (int e = 0; e < 16; e++) begin
        add_rw(header_addr("ARB_HIGH", p, e), tb_regs_field("ARB_ENTRY", 32'hF, 32'hFF), 0);
        add_rw(header_addr("ARB_LOW", p, e), tb_regs_field("ARB_ENTRY", 32'hF, 32'hFF),
               (e < 8) ? tb_regs_field("ARB_ENTRY", e, 4) : 0);
      end
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        add_rw(header_addr("RESERVED", p, v), 32'h3FF, 80);
        add_rw(header_addr("SHARED_MAX", p, v), 32'h3FF, 128);
      end
    end
  endfunction

  // Say what the specification puts at an address
  function automatic reg_info_t classify(input int unsigned addr);
    reg_info_t   info;
    int unsigned aligned;
    int unsigned port;
    int unsigned offset;
    aligned    = addr & ~32'h3;
    info.kind  = K_UNMAPPED;
    info.port  = 0;
    info.index = 0;
    info.value = 0;
    if (global_map.exists(aligned)) begin
      info = global_map[aligned];
    end else if (aligned >= a_port0 && aligned < a_port0 + NUM_PORTS * a_port_stride) begin
      port   = (aligned - a_port0) / a_port_stride;
      offset = (aligned - a_port0) % a_port_stride;
      if (port_map.exists(offset)) begin
        info      = port_map[offset];
        info.port = port;
      end
    end
    return info;
  endfunction

  // Expected configuration outputs from the register model
  function automatic cfg_t expected_cfg();
    cfg_t        c;
    int unsigned a;
    c = '0;
    a = rw_value[a_cfg];
    c.adaptive_bits = !ADAPTIVE_EN ? 2'd0 : (a == 3) ? 2'd2 : 2'(a);
    c.hoq_limit = TIME_W'(rw_value[a_hoq]);
    c.lifetime = TIME_W'(rw_value[a_lifetime]);
    c.time_prescale = 16'(rw_value[a_prescale]);
    c.ctl_interval = (rw_value[a_ctl_interval] < 16) ? 16'd16 : 16'(rw_value[a_ctl_interval]);
    c.ctl_threshold = CREDIT_W'(rw_value[a_ctl_threshold]);
    c.replay_timeout = 16'(rw_value[a_replay_timeout]);
    c.link_quiet = 16'(rw_value[a_link_quiet]);
    return c;
  endfunction

  function automatic port_cfg_t expected_port_cfg(input int unsigned p);
    port_cfg_t   c;
    int unsigned lo;
    int unsigned hi;
    int unsigned entry;
    c  = '0;
    lo = rw_value[header_addr("SL2VL_LO", p, 0)];
    hi = rw_value[header_addr("SL2VL_HI", p, 0)];
    for (int s = 0; s < 8; s++) begin
      c.sl2vl[s]   = VL_W'(lo >> (4 * s));
      c.sl2vl[s+8] = VL_W'(hi >> (4 * s));
    end
    c.vl_enable  = NUM_DATA_VLS'(rw_value[header_addr("VL_ENABLE", p, 0)]);
    c.high_limit = 8'(rw_value[header_addr("HIGH_LIMIT", p, 0)]);
    c.mgmt_cells = CELL_W'(rw_value[header_addr("MGMT_CELLS", p, 0)]);
    for (int e = 0; e < 16; e++) begin
      entry                = rw_value[header_addr("ARB_HIGH", p, e)];
      c.arb_high[e].vl     = VL_W'(entry);
      c.arb_high[e].weight = 8'(entry >> 8);
      entry                = rw_value[header_addr("ARB_LOW", p, e)];
      c.arb_low[e].vl      = VL_W'(entry);
      c.arb_low[e].weight  = 8'(entry >> 8);
    end
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      c.reserved[v]   = CELL_W'(rw_value[header_addr("RESERVED", p, v)]);
      c.shared_max[v] = CELL_W'(rw_value[header_addr("SHARED_MAX", p, v)]);
    end
    return c;
  endfunction

  function automatic void check_outputs();
    port_cfg_t expected;
    checks++;
    if (cfg !== expected_cfg()) begin
      fail($sformatf("o_cfg %h, expected %h", cfg, expected_cfg()));
    end
    check_equal("o_port_rst", 64'(port_rst), 64'(rw_value[a_port_reset]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected = expected_port_cfg(p);
      checks++;
      if (port_cfg[p] !== expected) begin
        fail($sformatf("o_port_cfg[%0d] differs from the register model", p));
      end
    end
  endfunction

  // Model value of a counter
  function automatic int unsigned counter_value(input kind_e kind, input int unsigned port,
                                                input int unsigned index);
    case (kind)
      K_DISC:  return disc_count[port][index];
      K_ERR:   return err_count[port][index];
      K_RX:    return rx_count[port][index];
      default: return tx_count[port][index];
    endcase
  endfunction

  function automatic void clear_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < NUM_DISC; r++) disc_count[p][r] = 0;
      for (int i = 0; i < NUM_ERR; i++) err_count[p][i] = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        rx_count[p][l] = 0;
        tx_count[p][l] = 0;
      end
    end
  endfunction

  // Count the events of the cycle that just ended
  function automatic void count_events();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 1; r < NUM_DISC; r++) begin
        if (cur_disc[p][r]) begin
          disc_count[p][r]++;
          counter_events++;
        end
      end
      if (cur_flush_count[p] != 0) begin
        disc_count[p][disc_flush] += cur_flush_count[p];
        counter_events++;
      end
      if (cur_underrun[p]) begin
        err_count[p][err_rd_underrun]++;
        counter_events++;
      end
      if (cur_strand[p]) begin
        disc_count[p][disc_stranded] += cur_strand_count[p];
        counter_events++;
      end
      if (local_full_cur[p]) begin
        disc_count[p][disc_local_full]++;
        counter_events++;
      end
      for (int i = 0; i < 7; i++) begin
        if (cur_rx_err[p][i]) begin
          err_count[p][i]++;
          counter_events++;
        end
      end
      err_count[p][err_ecc_single] += 32'(cur_ecc[p].table_single) + 32'(cur_ecc[p].buf_single)
          + 32'(cur_ecc[p].replay_single) + 32'(cur_stage_single[p]);
      err_count[p][err_ecc_double] += 32'(cur_ecc[p].table_double) + 32'(cur_ecc[p].buf_double)
          + 32'(cur_ecc[p].replay_double) + 32'(cur_ecc[p].fatal) + 32'(cur_stage_double[p]);
      if (cur_rx_pkt[p]) begin
        rx_count[p][cur_rx_lane[p]]++;
        counter_events++;
      end
      if (cur_tx_pkt[p]) begin
        tx_count[p][cur_tx_lane[p]]++;
        counter_events++;
      end
    end
  endfunction

  // Record the bounds of watched counter reads
  function automatic void update_watches();
    for (int w = 0; w < watches.size(); w++) begin
      if (watches[w].access - 1 == cyc) begin
        watches[w].low     = counter_value(watches[w].kind, watches[w].port, watches[w].index);
        watches[w].low_set = 1'b1;
      end
      if (watches[w].access == cyc) begin
        watches[w].high     = counter_value(watches[w].kind, watches[w].port, watches[w].index);
        watches[w].high_set = 1'b1;
      end
    end
  endfunction

  // Choose the events of the next cycle
  function automatic void choose_events();
    force_t f;
    cur_disc         = '0;
    cur_flush_count  = '0;
    cur_underrun     = '0;
    cur_stage_single = '0;
    cur_stage_double = '0;
    cur_strand       = '0;
    cur_strand_count = '0;
    cur_rx_err       = '0;
    cur_ecc          = '0;
    cur_rx_pkt       = '0;
    cur_rx_lane      = '0;
    cur_tx_pkt       = '0;
    cur_tx_lane      = '0;
    if (gen_on) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 1; r < NUM_DISC; r++) begin
          cur_disc[p][r] = ($urandom_range(999) < gen_percent * 3);
        end
        if ($urandom_range(999) < gen_percent) begin
          cur_flush_count[p] = FLUSH_COUNT_W'($urandom_range(REPLAY_BEATS + 1, 1));
        end
        cur_underrun[p] = ($urandom_range(999) < gen_percent * 5);
        cur_strand[p] = ($urandom_range(999) < gen_percent);
        cur_strand_count[p] = (CELL_W + 1)'($urandom_range(1024));
        cur_rx_err[p] = rx_err_t'(($urandom_range(999) < gen_percent * 3) ? $urandom() : 0);
        cur_ecc[p] = ecc_evt_t'(($urandom_range(999) < gen_percent * 3) ? ($urandom() & 7'h3F) : 0);
        cur_rx_pkt[p] = ($urandom_range(99) < gen_percent * 3);
        cur_rx_lane[p] = LANE_W'($urandom_range(NUM_LANES - 1));
        cur_tx_pkt[p] = ($urandom_range(99) < gen_percent * 3);
        cur_tx_lane[p] = LANE_W'($urandom_range(NUM_LANES - 1));
      end
      for (int c = 0; c <= NUM_PORTS; c++) begin
        if ($urandom_range(999) < gen_percent * 3) begin
          cur_stage_single[c] = $urandom_range(1);
          cur_stage_double[c] = !cur_stage_single[c];
        end
      end
    end
    if (hot_on) begin
      cur_disc[hot_port][hot_reason] = 1'b1;
      cur_underrun[hot_port]         = 1'b1;
      cur_stage_single[hot_port]     = 1'b1;
      cur_disc[hot_port][disc_flush] = 1'b1;
      cur_flush_count[hot_port]      = FLUSH_COUNT_W'($urandom_range(REPLAY_BEATS + 1, 2));
      cur_rx_pkt[hot_port]           = 1'b1;
      cur_rx_lane[hot_port]          = LANE_W'(hot_lane);
      cur_tx_pkt[hot_port]           = 1'b1;
      cur_tx_lane[hot_port]          = LANE_W'(hot_lane);
      cur_rx_err[hot_port].crc_err   = 1'b1;
      cur_ecc[hot_port].table_single = 1'b1;
      cur_ecc[hot_port].buf_single   = 1'b1;
    end
    for (int k = forced.size() - 1; k >= 0; k--) begin
      if (forced[k].at > cyc + 1) continue;
      f = forced[k];
      forced.delete(k);
      case (f.kind)
        EV_DISC:   cur_disc[f.port][f.index] = 1'b1;
        EV_FLUSH:  cur_flush_count[f.port] = FLUSH_COUNT_W'(f.index);
        EV_UNDERRUN: cur_underrun[f.port] = 1'b1;
        EV_STAGE: begin
          if (f.index == 0) cur_stage_single[f.port] = 1'b1;
          else cur_stage_double[f.port] = 1'b1;
        end
        EV_RX_ERR: cur_rx_err[f.port][f.index] = 1'b1;
        EV_ECC:    cur_ecc[f.port][f.index] = 1'b1;
        EV_RX_PKT: begin
          cur_rx_pkt[f.port]  = 1'b1;
          cur_rx_lane[f.port] = LANE_W'(f.index);
        end
        default: begin
          cur_tx_pkt[f.port]  = 1'b1;
          cur_tx_lane[f.port] = LANE_W'(f.index);
        end
      endcase
    end
  endfunction

  // Answer table reads from each copy after a random number of lookup cycles
  task automatic table_responder();
    ft_resp_t                   answer;
    logic       [NUM_PORTS-1:0] ack_next;
    fwd_entry_t [NUM_PORTS-1:0] entry_next;
    logic       [NUM_PORTS-1:0] single_next;
    logic       [NUM_PORTS-1:0] double_next;
    ack_next = '0;
    for (int p = 0; p < NUM_PORTS; p++) entry_next[p] = fwd_entry_t'($urandom());
    single_next = '0;
    double_next = '0;
    checks++;
    if (!$onehot0(ft_rd_req)) begin
      fail($sformatf("table read request %0h is not one-hot", ft_rd_req));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ft_drop_due[p] && ft_rd_req[p]) begin
        fail($sformatf("table read request of copy %0d held after its acknowledge", p));
      end
      ft_drop_due[p] = ft_ack_cur[p];
      if (ft_ack_cur[p]) begin
        ft_busy[p] = 1'b0;
      end else if (!ft_rd_req[p]) begin
        if (ft_busy[p]) begin
          fail($sformatf("table read request of copy %0d dropped before its acknowledge", p));
          ft_busy[p] = 1'b0;
        end
      end else begin
        if (!ft_busy[p]) begin
          ft_busy[p] = 1'b1;
          ft_index_seen[p] = ft_rd_index;
          ft_delay[p] = ($urandom_range(99) < ft_long_percent) ? $urandom_range(60, 20) :
              $urandom_range(4);
          if (init_done !== 1'b1) begin
            fail("table read request before initialization");
          end
        end else if (ft_rd_index != ft_index_seen[p]) begin
          fail("table read index changed while requested");
        end
        if (ft_delay[p] == 0) begin
          answer.port       = p;
          answer.index      = ft_rd_index;
          answer.entry      = ft_copy[p].exists(ft_rd_index) ? ft_copy[p][ft_rd_index] : '0;
          answer.single     = ($urandom_range(99) < 20);
          answer.double_bit = !answer.single && ($urandom_range(99) < 15);
          if (answer.double_bit) begin
            answer.entry = fwd_entry_t'($urandom());
          end
          ft_answers.push_back(answer);
          ack_next[p]    = 1'b1;
          entry_next[p]  = answer.entry;
          single_next[p] = answer.single;
          double_next[p] = answer.double_bit;
        end else begin
          ft_delay[p]--;
        end
      end
    end
    ft_ack_cur = ack_next;
    ft_rd_ack    <= ack_next;
    ft_rd_entry  <= entry_next;
    ft_rd_single <= single_next;
    ft_rd_double <= double_next;
  endtask

  // Check each table write against the register writes
  function automatic void table_writes();
    ft_write_t expected;
    if (ft_wr_en !== 1'b1) begin
      return;
    end
    ft_writes_seen++;
    if (init_done !== 1'b1) begin
      fail("table write before initialization");
    end
    if (ft_expected.size() == 0) begin
      fail("table write without a register write");
      return;
    end
    expected = ft_expected.pop_front();
    check_equal("table write index", ft_wr_index, expected.index);
    check_equal("table write entry", 64'(ft_wr_entry), 64'(expected.entry));
    for (int p = 0; p < NUM_PORTS; p++) begin
      ft_copy[p][ft_wr_index] = ft_wr_entry;
    end
  endfunction

  // Take the management packet offered to a port after a random delay
  task automatic transmit_responder();
    logic [NUM_PORTS-1:0] done_next;
    logic [1:0][BEAT_W-1:0] words;
    done_next = '0;
    checks++;
    if (!$onehot0(mtx_valid)) begin
      fail($sformatf("management packet offered to ports %0h", mtx_valid));
    end
    if (mtx_evt_due != (mtx_done_evt === 1'b1)) begin
      fail($sformatf("transmit done event %0b, expected %0b", mtx_done_evt, mtx_evt_due));
    end
    if (mtx_done_evt === 1'b1) begin
      mtx_done_events++;
    end
    mtx_evt_due = 1'b0;
    for (int w = 0; w < MGMT_WORDS; w++) begin
      words[w/32][(w%32)*32+:32] = mtx_words[w];
    end
    // Note the first cycle the target port is ACTIVE under the offer
    if (mtx_go && mtx_active_cycle < 0 && link_state[mtx_port] == LINK_ACTIVE) begin
      mtx_active_cycle = cyc;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mtx_done_cur[p]) begin
        mtx_busy[p]     = 1'b0;
        mtx_evt_due     = 1'b1;
        mtx_go          = 1'b0;
        mtx_clear_cycle = cyc;
        mtx_cancel_open = 1'b0;
        mtx_sent++;
      end else if (mtx_busy[p]) begin
        // A port that has begun a packet finishes it, as the transmit link does
        transmit_offer(p, words, done_next);
      end else if (mtx_valid_prev[p] && !mtx_valid[p]) begin
        if (!mtx_cancel_open) begin
          fail($sformatf("management packet to port %0d withdrawn before done", p));
        end
        mtx_withdrawn = 1'b1;
      end else if (mtx_valid[p]) begin
        transmit_offer(p, words, done_next);
      end
    end
    mtx_valid_prev = mtx_valid & ~mtx_done_cur;
    mtx_done_cur   = done_next;
    mtx_done <= done_next;
  endtask

  // Check one offered packet and time its done
  function automatic void transmit_offer(input int p, input logic [1:0][BEAT_W-1:0] words,
                                         inout logic [NUM_PORTS-1:0] done_next);
    if (!mtx_go || p != mtx_port) begin
      fail($sformatf("management packet offered to port %0d without GO", p));
    end
    checks++;
    if (mtx_data !== words || mtx_bytes != 9'(mtx_length)) begin
      fail($sformatf(
           "management packet to port %0d: %0d bytes, expected %0d, data %s",
           p,
           mtx_bytes,
           mtx_length,
           (mtx_data === words) ? "equal" : "differs"
           ));
    end
    // The port takes the packet only while ACTIVE
    if (!mtx_busy[p]) begin
      if (link_state[p] != LINK_ACTIVE) return;
      mtx_busy[p]  = 1'b1;
      mtx_taken    = 1'b1;
      mtx_delay[p] = $urandom_range(12);
    end
    if (mtx_delay[p] == 0 && !mtx_hold) begin
      done_next[p] = 1'b1;
    end else if (mtx_delay[p] > 0) begin
      mtx_delay[p]--;
    end
  endfunction

  // Feed the management column, one beat a cycle at most, and record what each beat decides
  task automatic column_driver();
    col_beat_t  head;
    mrx_event_t event_entry;
    beat_sb_t   sb;
    if (col_cur_valid) begin
      checks++;
      if (mrx_pop !== 1'b1) begin
        fail("management column head not taken");
      end else begin
        head              = column.pop_front();
        event_entry.cycle = cyc + 1;
        event_entry.id    = head.id;
        if (head.beat == 0) begin
          decisions.push_back(event_entry);
        end
        if (head.beat == 1 || packets[head.id].length <= BEAT_BYTES) begin
          commits.push_back(event_entry);
        end
      end
    end
    col_cur_valid = (column.size() > 0) && ($urandom_range(99) < col_percent);
    mrx_valid <= col_cur_valid;
    if (col_cur_valid) begin
      head = column[0];
      sb = '0;
      sb.start = (head.beat == 0);
      sb.last = (head.beat == 1) || (packets[head.id].length <= BEAT_BYTES);
      sb.bytes = BYTES_W'((head.beat == 1) ? packets[head.id].length - BEAT_BYTES :
                          (packets[head.id].length > BEAT_BYTES) ? BEAT_BYTES :
                          packets[head.id].length);
      sb.vl = MGMT_VL;
      sb.stomp = packets[head.id].stomp && sb.last;
      sb.src = PORT_W'(packets[head.id].source);
      mrx_sb   <= sb;
      mrx_data <= packets[head.id].data[head.beat];
    end else begin
      mrx_sb   <= beat_sb_t'($urandom());
      mrx_data <= '0;
    end
  endtask

  // Settle the management queue model up to the cycle before this one
  // Pops go first, then start decisions, then commits, as in one cycle of the queue.
  function automatic void mrx_resolve();
    drop_t  drop;
    longint c;
    c = cyc - 1;
    begin
      while (pops.size() > 0 && pops[0].cycle <= c) begin
        void'(pops.pop_front());
        if (mrx_queue.size() > 0) begin
          void'(mrx_queue.pop_front());
        end
      end
      while (decisions.size() > 0 && decisions[0].cycle <= c) begin
        if (mrx_queue.size() == MRX_SLOTS) begin
          drop.cycle = decisions[0].cycle + 1;
          drop.port  = packets[decisions[0].id].source;
          drops_due.push_back(drop);
        end else begin
          packets[decisions[0].id].accepted = 1'b1;
        end
        void'(decisions.pop_front());
      end
      while (commits.size() > 0 && commits[0].cycle <= c) begin
        if (packets[commits[0].id].accepted) begin
          mrx_queue.push_back(commits[0].id);
          delivered++;
        end
        void'(commits.pop_front());
      end
    end
    mrx_count_at[cyc%HISTORY] = mrx_queue.size();
  endfunction

  // Compare the drop pulses with the model
  function automatic void check_drops();
    local_full_cur = '0;
    if (drops_due.size() > 0 && drops_due[0].cycle < cyc) begin
      fail($sformatf("no drop pulse for a packet from port %0d", drops_due[0].port));
      void'(drops_due.pop_front());
    end
    if (mrx_drop === 1'b1) begin
      drops_seen++;
      if (drops_due.size() == 0 || drops_due[0].cycle != cyc) begin
        fail($sformatf("drop pulse for port %0d with room in the queue", mrx_drop_port));
      end else begin
        check_equal("dropped packet port", mrx_drop_port, drops_due[0].port);
        local_full_cur[drops_due[0].port] = 1'b1;
        void'(drops_due.pop_front());
      end
    end
  endfunction

  // Check the drain state against the time base, with two cycles of pipeline
  function automatic void check_drain();
    logic   [NUM_PORTS-1:0] down_now;
    longint                 earliest;
    longint                 latest;
    down_now = ~cur_link | port_rst;
    earliest = longint'(drain_limit - 1) * (drain_prescale + 1) + 1;
    latest   = longint'(drain_limit) * (drain_prescale + 1) + 2;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (down_now[p] && !was_down[p]) begin
        down_since[p] = cyc;
      end
      if (!down_now[p] && was_down[p]) begin
        up_since[p] = cyc;
      end
      if (drain_check_on) begin
        if (drain_limit == 0) begin
          if (drain[p]) fail($sformatf("port %0d drained with no limit", p));
        end else if (drain[p] && !was_drain[p]) begin
          drains_seen++;
          checks++;
          // The drain state follows the link input through two registers
          if (!(down_now[p] || cyc - up_since[p] <= 1) || cyc - down_since[p] < earliest
              || cyc - down_since[p] > latest) begin
            fail($sformatf(
                 "port %0d drained %0d cycles after going down, expected %0d to %0d",
                 p,
                 cyc - down_since[p],
                 earliest,
                 latest
                 ));
          end
        end else if (!drain[p] && down_now[p] && cyc - down_since[p] > latest) begin
          fail($sformatf("port %0d not drained %0d cycles after going down", p, cyc - down_since[p]
               ));
        end
        if (drain[p] && !down_now[p] && cyc - up_since[p] >= 2) begin
          fail($sformatf("port %0d still drained %0d cycles after coming up", p, cyc - up_since[p]
               ));
        end
      end
    end
    was_down  = down_now;
    was_drain = drain;

    // Check the tick spacing of the time base
    if (rst_n !== 1'b1) begin
      last_time = time_now;
      last_tick = -1;
    end else if (time_now != last_time) begin
      if (time_now != last_time + 1'b1) begin
        fail($sformatf("time base stepped from %0d to %0d", last_time, time_now));
      end
      if (time_check_on && last_tick >= 0) begin
        check_equal("cycles between ticks", cyc - last_tick, drain_prescale + 1);
        ticks_seen++;
      end
      last_tick = cyc;
    end
    last_time = time_now;
  endfunction

  // Monitor every cycle in a fixed order
  always @(posedge clk) begin
    if (!mon_seeded) begin
      void'($urandom(seed ^ 32'h5EED_0001));
      mon_seeded = 1'b1;
    end
    if (rst_n !== 1'b1) begin
      clear_counters();
      watches.delete();
      column.delete();
      pops.delete();
      decisions.delete();
      commits.delete();
      drops_due.delete();
      mrx_queue.delete();
      ft_answers.delete();
      ft_expected.delete();
      col_cur_valid = 1'b0;
      ft_ack_cur    = '0;
      ft_drop_due   = '0;
      mtx_done_cur  = '0;
      mtx_valid_prev = '0;
      mtx_evt_due   = 1'b0;
      local_full_cur = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ft_busy[p]  = 1'b0;
        mtx_busy[p] = 1'b0;
      end
      mtx_go = 1'b0;
      mtx_cancelled = 1'b0;
      mtx_cancel_open = 1'b0;
      for (int h = 0; h < HISTORY; h++) mrx_count_at[h] = 0;
      mrx_valid <= 1'b0;
      ft_rd_ack <= '0;
      mtx_done  <= '0;
      choose_events();
    end else begin
      mrx_resolve();
      check_drops();
      count_events();
      update_watches();
      table_writes();
      table_responder();
      transmit_responder();
      column_driver();
      choose_events();
    end
    check_drain();
    if (init_release_at > 0 && cyc + 1 >= init_release_at && !init_drive) begin
      init_drive = 1'b1;
      init_rise  = cyc + 1;
    end
    cur_link = link_drive;
    link_up      <= link_drive;
    init_done    <= init_drive;
    disc_evt     <= cur_disc;
    flush_count  <= cur_flush_count;
    rd_underrun  <= cur_underrun;
    stage_single <= cur_stage_single;
    stage_double <= cur_stage_double;
    strand_valid <= cur_strand;
    strand_count <= cur_strand_count;
    rx_err       <= cur_rx_err;
    ecc          <= cur_ecc;
    rx_pkt       <= cur_rx_pkt;
    rx_pkt_lane  <= cur_rx_lane;
    tx_pkt       <= cur_tx_pkt;
    tx_pkt_lane  <= cur_tx_lane;
  end

  // One APB access, its setup phase in the cycle after the current edge
  // The APB inputs change one time unit after an edge, by blocking assignment, so the end of
  // one access and the setup of the next never meet as two nonblocking assignments.
  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     output int unsigned rdata, output bit err, output int unsigned waits);
    reg_info_t info;
    watch_t    watch;
    longint    access;
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 20'(addr);
    pwdata  = wdata;
    access  = cyc + 1;
    info   = classify(addr);
    if (!write && info.kind inside {K_DISC, K_ERR, K_RX, K_TX}) begin
      watch.kind     = info.kind;
      watch.port     = info.port;
      watch.index    = info.index;
      watch.access   = access;
      watch.low      = 0;
      watch.high     = 0;
      watch.low_set  = 1'b0;
      watch.high_set = 1'b0;
      watches.push_back(watch);
    end
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) begin
        break;
      end
      if (pslverr === 1'b1) begin
        fail("pslverr without pready");
      end
      waits++;
      if (waits > APB_TIMEOUT) begin
        $fatal(1, "APB access to %05h not answered in %0d cycles (psel %b penable %b)", addr,
               waits, psel, penable);
      end
    end
    rdata       = prdata;
    err         = (pslverr === 1'b1);
    last_access = access;
    last_done   = cyc;
    if ($isunknown(prdata) && !write) begin
      fail($sformatf("read data of %05h is unknown", addr));
    end
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom());
    paddr   = 20'($urandom());
    pwdata  = $urandom();
  endtask

  // Bounds of the counter read that just completed
  function automatic watch_t take_watch(input longint access);
    watch_t found;
    found.low_set  = 1'b0;
    found.high_set = 1'b0;
    for (int w = 0; w < watches.size(); w++) begin
      if (watches[w].access == access) begin
        found = watches[w];
        watches.delete(w);
        break;
      end
    end
    if (!found.low_set || !found.high_set) begin
      $fatal(1, "counter read at cycle %0d has no model bounds", access);
    end
    return found;
  endfunction

  // Head packet word from the model
  function automatic int unsigned mrx_word(input int unsigned id, input int unsigned w);
    if (4 * w >= packets[id].length) begin
      return 0;
    end
    return packets[id].data[w/32][(w%32)*32+:32];
  endfunction

  function automatic int unsigned count_low(input longint access);
    int unsigned low;
    low = mrx_count_at[(access-1)%HISTORY];
    for (longint c = access; c <= access + 1; c++) begin
      if (mrx_count_at[c%HISTORY] < low) low = mrx_count_at[c%HISTORY];
    end
    return low;
  endfunction

  function automatic int unsigned count_high(input longint access);
    int unsigned high;
    high = mrx_count_at[(access-1)%HISTORY];
    for (longint c = access; c <= access + 1; c++) begin
      if (mrx_count_at[c%HISTORY] > high) high = mrx_count_at[c%HISTORY];
    end
    return high;
  endfunction

  // Read a register and check it against the model
  task automatic check_read(input int unsigned addr, output int unsigned data);
    reg_info_t   info;
    bit          err;
    int unsigned waits;
    int unsigned expected;
    bit          expect_err;
    bit          known;
    watch_t      watch;
    ft_resp_t    answer;
    int unsigned count;
    info       = classify(addr);
    expect_err = 1'b0;
    known      = 1'b1;
    expected   = 0;
    apb(1'b0, addr, $urandom(), data, err, waits);
    case (info.kind)
      K_UNMAPPED, K_MRX_POP: expect_err = 1'b1;
      K_RW: expected = rw_value[addr&~32'h3];
      K_CONST: begin
        if (info.index == 0) begin
          expected = id_value;
        end else begin
          expected = tb_regs_field("BUILD_PORTS", NUM_PORTS, 0) |
              (ADAPTIVE_EN ? header_const("IW_BUILD_ADAPTIVE") : 0) |
              (RETRY_EN ? header_const("IW_BUILD_RETRY") : 0);
          check_equal("BUILD ports", tb_regs_field("BUILD_PORTS", data, 0), NUM_PORTS);
        end
      end
      K_STATUS: begin
        expected = init_drive ? header_const("IW_STATUS_INIT_DONE") : 0;
        known    = (init_rise < 0) || (last_access > init_rise + 3);
      end
      K_LINK: begin
        expected = 0;
        for (int p = 0; p < 16; p++) begin
          if (16 * info.index + p < NUM_PORTS) begin
            expected |= 32'(link_state[16*info.index+p]) << (2 * p);
          end
        end
        for (int p = 0; p < 16 && 16 * info.index + p < NUM_PORTS; p++) begin
          check_equal("LINK_STATE field", tb_regs_field("LINK_STATE", data, p),
                      32'(link_state[16*info.index+p]));
        end
      end
      K_CREDIT: expected = 32'(credit[info.port][info.index]);
      K_DISC, K_ERR, K_RX, K_TX: begin
        watch = take_watch(last_access);
        known = 1'b0;
        checks++;
        // Take the events of the access cycle whole or not at all
        if (data != watch.low && data != watch.high) begin
          fail($sformatf(
               "counter %s[%0d] of port %0d reads %0d, expected %0d or %0d",
               info.kind.name(),
               info.index,
               info.port,
               data,
               watch.low,
               watch.high
               ));
        end
      end
      K_FT_DATA: begin
        expect_err = (((rw_value[a_ft_index] >> 16) & 32'h3F) >= NUM_PORTS);
        if (!expect_err) begin
          if (ft_answers.size() != 1) begin
            fail($sformatf("%0d table answers for one read", ft_answers.size()));
            known = 1'b0;
          end else begin
            answer = ft_answers.pop_front();
            check_equal("table read copy", answer.port, (rw_value[a_ft_index] >> 16) & 32'h3F);
            check_equal("table read index", answer.index, rw_value[a_ft_index] & 32'h3FFF);
            expected = (32'(answer.entry.valid) << ft_valid_bit) | tb_regs_field(
                "FT_PORT", 32'(answer.entry.port), 0) | (32'(answer.single) << ft_corrected_bit) |
                (32'(answer.double_bit) << ft_uncorrectable_bit);
            if (!answer.double_bit && !answer.single) begin
              check_equal("table entry against the register writes", 64'(answer.entry),
                          64'(ft_model.exists(answer.index) ? ft_model[answer.index] : '0));
            end
          end
        end
      end
      K_MRX_STATUS: begin
        known = 1'b0;
        count = tb_regs_field("MRX_COUNT", data, 0);
        checks++;
        if (count < count_low(last_access) || count > count_high(last_access)) begin
          fail($sformatf(
               "MRX_STATUS count %0d, model %0d to %0d",
               count,
               count_low(
                   last_access
               ),
               count_high(
                   last_access
               )
               ));
        end
        if (count > 0 && mrx_queue.size() > 0) begin
          check_equal("MRX_STATUS length", tb_regs_field("MRX_LENGTH", data, 0),
                      packets[mrx_queue[0]].length);
          check_equal("MRX_STATUS port", tb_regs_field("MRX_PORT", data, 0),
                      packets[mrx_queue[0]].source);
          check_equal("MRX_STATUS stomped", tb_regs_field("MRX_STOMPED", data, 0),
                      32'(packets[mrx_queue[0]].stomp));
        end else begin
          check_equal("MRX_STATUS of an empty queue", data, 0);
        end
      end
      K_MRX_DATA: begin
        expected = (mrx_queue.size() > 0) ? mrx_word(mrx_queue[0], info.index) : 0;
      end
      K_MTX_CTRL: begin
        // GO may still read 1 if the port finished during the access
        expected = (mtx_port & 32'h3F) | ((mtx_length & 32'h1FF) << 16)
            | (32'(mtx_go) << mtx_go_bit) | (32'(mtx_cancelled) << mtx_cancelled_bit);
        if (!mtx_go && data[mtx_go_bit] && mtx_clear_cycle >= last_access) begin
          expected |= 1 << mtx_go_bit;
        end

        // The outcome of a cancel is judged by the test that made it
        if (mtx_cancel_open) known = 1'b0;
      end
      K_MTX_DATA: expected = mtx_words[info.index];
      K_IRQ_STATUS, K_DRAIN, K_FATAL, K_ECC_LOG, K_CRC_LOG: known = 1'b0;
      default: known = 1'b0;
    endcase
    checks++;
    if (err != expect_err) begin
      fail($sformatf(
           "read of %05h (%s): pslverr %0b, expected %0b", addr, info.kind.name(), err, expect_err
           ));
    end
    if (expect_err) begin
      check_equal($sformatf("read data of failed read at %05h", addr), data, 0);
    end else if (known) begin
      check_equal($sformatf("read of %05h (%s)", addr, info.kind.name()), data, expected);
    end
  endtask

  // Write a register, predict its outcome and update the model
  task automatic check_write(input int unsigned addr, input int unsigned data, output bit err);
    reg_info_t   info;
    int unsigned rdata;
    int unsigned waits;
    bit          expect_err;
    int unsigned aligned;
    ft_write_t   ft_write;
    mrx_event_t  pop;
    int unsigned length;
    int unsigned port;
    info       = classify(addr);
    aligned    = addr & ~32'h3;
    expect_err = 1'b0;
    case (info.kind)
      K_RW, K_IRQ_STATUS, K_ECC_LOG, K_CRC_LOG, K_MRX_POP: expect_err = 1'b0;
      K_FT_DATA: begin
        expect_err = data[ft_valid_bit] && (tb_regs_field("FT_PORT", data, 0) > NUM_PORTS);
        if (!expect_err) begin
          ft_write.index       = rw_value[a_ft_index] & 32'h3FFF;
          ft_write.entry.valid = data[ft_valid_bit];
          ft_write.entry.port  = PORT_W'(tb_regs_field("FT_PORT", data, 0));
          ft_expected.push_back(ft_write);
        end
      end
      K_MTX_CTRL: begin
        port = data & 32'h3F;
        length = (data >> 16) & 32'h1FF;
        expect_err = !data[mtx_cancel_bit] && (mtx_go || (data[mtx_go_bit] && (port >= NUM_PORTS
            || length < 64 || length > 256 || length % 4 != 0)));
      end
      K_MTX_DATA:                                          expect_err = mtx_go;
      default:                                             expect_err = 1'b1;
    endcase
    apb(1'b1, addr, data, rdata, err, waits);
    checks++;
    if (err != expect_err) begin
      fail($sformatf(
           "write of %08h to %05h (%s): pslverr %0b, expected %0b",
           data,
           addr,
           info.kind.name(),
           err,
           expect_err
           ));
    end
    if (!expect_err) begin
      case (info.kind)
        K_RW:       rw_value[aligned] = data & rw_mask[aligned];
        K_FT_DATA:  ft_model[ft_write.index] = ft_write.entry;
        K_MTX_CTRL: begin
          if (data[mtx_cancel_bit]) begin
            mtx_cancel_open = mtx_go;
          end else begin
            mtx_port         = port;
            mtx_length       = length;
            mtx_go           = data[mtx_go_bit];
            mtx_cancelled    = 1'b0;
            mtx_taken        = 1'b0;
            mtx_withdrawn    = 1'b0;
            mtx_active_cycle = -1;
          end
        end
        K_MTX_DATA: mtx_words[info.index] = data;
        K_MRX_POP: begin
          pop.cycle = last_done;
          pop.id    = 0;
          pops.push_back(pop);
        end
        default:    ;
      endcase
    end
    @(posedge clk);
    check_outputs();
    if (info.kind == K_FT_DATA && ft_expected.size() != 0) begin
      fail("table write not seen by the cycle after its access");
      ft_expected.delete();
    end
  endtask

  task automatic write_ok(input int unsigned addr, input int unsigned data);
    bit err;
    check_write(addr, data, err);
  endtask

  task automatic read_value(input int unsigned addr, output int unsigned data);
    check_read(addr, data);
  endtask

  task automatic expect_read(input string what, input int unsigned addr,
                             input int unsigned expected);
    int unsigned data;
    check_read(addr, data);
    check_equal(what, data, expected);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Reset with a chance of traffic running
  task automatic apply_reset(input int unsigned cycles, input int unsigned init_after);
    rst_n <= 1'b0;
    init_release_at = 0;
    init_drive = 1'b0;
    init_rise = -1;
    idle(cycles);
    rst_n <= 1'b1;
    foreach (rw_value[a]) rw_value[a] = rw_reset[a];
    for (int w = 0; w < MGMT_WORDS; w++) mtx_words[w] = 0;
    mtx_port   = 0;
    mtx_length = 0;
    mtx_go     = 1'b0;
    ft_model.delete();
    for (int p = 0; p < NUM_PORTS; p++) ft_copy[p].delete();
    init_release_at = cyc + 1 + init_after;
  endtask

  // Access in the first cycle after reset
  task automatic first_cycle_access(input int unsigned addr, input int unsigned expected);
    int unsigned data;
    bit          err;
    int unsigned waits;
    longint      first;
    first = cyc + 1;
    apb(1'b0, addr, 0, data, err, waits);
    check_equal("setup phase in the first cycle after reset", last_access - 1, first);
    check_equal("first-cycle read error", err, 0);
    check_equal("first-cycle read data", data, expected);
    $display("tb_regs: access in the first cycle after reset answered in %0d wait states", waits);
  endtask

  // Addresses for the reset sweep
  task automatic sweep_reset_values();
    int unsigned data;
    int unsigned reads;
    reads = 0;
    for (int unsigned o = 0; o < 32'h800; o += 4) begin
      check_read(o, data);
      if (classify(o).kind inside {K_IRQ_STATUS, K_DRAIN, K_FATAL, K_ECC_LOG, K_CRC_LOG}) begin
        check_equal($sformatf("reset value of %05h", o), data, 0);
      end
      reads++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == 0 || p == NUM_PORTS - 1) begin
        for (int unsigned o = 0; o < a_port_stride; o += 4) begin
          check_read(a_port0 + p * a_port_stride + o, data);
          reads++;
        end
      end else begin
        foreach (port_map[o]) begin
          check_read(a_port0 + p * a_port_stride + o, data);
          reads++;
        end
      end
    end
    for (int k = 0; k < 64; k++) begin
      check_read(((2 + $urandom_range(13)) << 16) | ($urandom() & 32'hFFFC), data);
      reads++;
    end
    $display("tb_regs: reset sweep read %0d addresses", reads);
  endtask

  // Random reads and writes of the read-write registers, with some illegal ones
  task automatic random_rw(input int unsigned ops);
    int unsigned rw_addrs    [$];
    int unsigned addr;
    int unsigned data;
    bit          err;
    int unsigned global_addrs[$];
    foreach (rw_value[a]) begin
      if (a == a_port_reset || a == a_irq_enable) begin
        continue;
      end else if (a < a_port0) begin
        global_addrs.push_back(a);
      end else begin
        rw_addrs.push_back(a);
      end
    end

    // Corner values of the fields that the outputs convert
    for (int unsigned v = 0; v < 4; v++) begin
      check_write(a_cfg, v, err);
    end
    foreach (global_addrs[k]) begin
      check_write(global_addrs[k], 32'hFFFF_FFFF, err);
      check_read(global_addrs[k], data);
    end
    for (int unsigned v = 14; v < 18; v++) begin
      check_write(a_ctl_interval, v, err);
    end
    check_write(a_ctl_interval, 0, err);

    for (int unsigned k = 0; k < ops; k++) begin
      if ($urandom_range(2) == 0) begin
        addr = global_addrs[$urandom_range(global_addrs.size()-1)];
      end else begin
        addr = rw_addrs[$urandom_range(rw_addrs.size()-1)];
      end
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: check_write(addr, $urandom(), err);
        4, 5, 6: check_read(addr, data);
        7: check_write(random_unwritable(), $urandom(), err);
        8: check_read(random_unmapped(), data);
        default: begin
          check_write(addr, $urandom(), err);
          check_read(addr, data);
        end
      endcase
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
  endtask

  function automatic int unsigned random_unmapped();
    int unsigned addr;
    reg_info_t   info;
    do begin
      case ($urandom_range(
          3
      ))
        0: addr = $urandom() & 32'h7FC;
        1:
        addr = a_port0 + $urandom_range(NUM_PORTS - 1) * a_port_stride +
            ($urandom() & (a_port_stride - 4));
        2: addr = ($urandom() & 32'hFFFFC) | 32'h20000;
        default: addr = ($urandom() & 32'h0FFFC);
      endcase
      info = classify(addr);
    end while (info.kind != K_UNMAPPED);
    return addr;
  endfunction

  function automatic int unsigned random_unwritable();
    int unsigned addr;
    reg_info_t   info;
    do begin
      if ($urandom_range(1)) begin
        addr = $urandom() & 32'h7FC;
      end else begin
        addr = a_port0 + $urandom_range(NUM_PORTS - 1) * a_port_stride + ($urandom() & 32'h3FC);
      end
      info = classify(addr);
    end while (info.kind inside {K_RW, K_IRQ_STATUS, K_ECC_LOG, K_CRC_LOG, K_MRX_POP, K_FT_DATA,
                                 K_MTX_CTRL, K_MTX_DATA});
    return addr;
  endfunction

  // Table writes and per-copy reads
  task automatic table_test(input int unsigned ops);
    int unsigned data;
    int unsigned index;
    int unsigned copy;
    int unsigned port;
    int unsigned indices[8];
    bit          err;
    for (int k = 0; k < 8; k++) indices[k] = $urandom_range(16383);
    indices[0] = 0;
    indices[1] = 16383;
    for (int unsigned k = 0; k < ops; k++) begin
      index = indices[$urandom_range(7)];
      copy = ($urandom_range(19) == 0) ? $urandom_range(63, NUM_PORTS) :
          $urandom_range(NUM_PORTS - 1);
      check_write(a_ft_index, tb_regs_field("FT_INDEX_VAL", index, copy
                  ) | ($urandom() & ~tb_regs_field("FT_INDEX_VAL", 32'hFFFF_FFFF, 32'hFFFF_FFFF)),
                  err);
      case ($urandom_range(
          2
      ))
        0: begin
          port = ($urandom_range(9) == 0) ? $urandom_range(63, NUM_PORTS + 1) :
              $urandom_range(NUM_PORTS);
          check_write(a_ft_data, ($urandom_range(1) << ft_valid_bit) | tb_regs_field(
                      "FT_PORT", port, 0) | ($urandom() & 32'h7FFF_FFC0), err);
        end
        default: check_read(a_ft_data, data);
      endcase
    end
  endtask

  // Counter reads while events arrive
  task automatic counter_reads(input int unsigned reads);
    int unsigned data;
    int unsigned port;
    for (int unsigned k = 0; k < reads; k++) begin
      port = $urandom_range(NUM_PORTS - 1);
      case ($urandom_range(
          3
      ))
        0: check_read(header_addr("DISC_COUNT", port, $urandom_range(15)), data);
        1: check_read(header_addr("ERR_COUNT", port, $urandom_range(NUM_ERR - 1)), data);
        2: check_read(header_addr("RX_PKTS", port, $urandom_range(NUM_LANES - 1)), data);
        default: check_read(header_addr("TX_PKTS", port, $urandom_range(NUM_LANES - 1)), data);
      endcase
      if ($urandom_range(1)) idle($urandom_range(5));
    end
  endtask

  // Read every counter of every port
  task automatic read_all_counters();
    int unsigned data;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < NUM_DISC; r++) check_read(header_addr("DISC_COUNT", p, r), data);
      for (int i = 0; i < NUM_ERR; i++) check_read(header_addr("ERR_COUNT", p, i), data);
      for (int l = 0; l < NUM_LANES; l++) begin
        check_read(header_addr("RX_PKTS", p, l), data);
        check_read(header_addr("TX_PKTS", p, l), data);
      end
    end
  endtask

  // Counters under random events, one counter every cycle, then exact totals
  task automatic counter_test();
    int unsigned data;
    longint      events_before;
    events_before = counter_events;
    gen_percent   = 2;
    gen_on        = 1'b1;
    counter_reads(300);
    gen_percent = 8;
    counter_reads(200);
    gen_on     = 1'b0;
    hot_port   = $urandom_range(NUM_PORTS - 1);
    hot_reason = $urandom_range(15, 1);
    hot_lane   = $urandom_range(NUM_LANES - 1);
    hot_on     = 1'b1;
    for (int k = 0; k < 40; k++) begin
      check_read(header_addr("DISC_COUNT", hot_port, hot_reason), data);
      check_read(header_addr("DISC_COUNT", hot_port, disc_flush), data);
      check_read(header_addr("RX_PKTS", hot_port, hot_lane), data);
      check_read(header_addr("TX_PKTS", hot_port, hot_lane), data);
      check_read(header_addr("ERR_COUNT", hot_port, 0), data);
      check_read(header_addr("ERR_COUNT", hot_port, err_ecc_single), data);
      check_read(header_addr("ERR_COUNT", hot_port, err_rd_underrun), data);
    end
    gen_on = 1'b1;
    counter_reads(100);
    hot_on = 1'b0;
    gen_on = 1'b0;
    idle(8);
    read_all_counters();
    $display("tb_regs: counters checked after %0d events", counter_events - events_before);
  endtask

  // Build a management packet and queue its beats on the column
  // A stomp_next of 0 or 1 sets the stomp of the packets sent, -1 draws it.
  int stomp_next = -1;

  task automatic send_packet(input int unsigned length, input int unsigned source);
    packet_t   packet;
    col_beat_t beat;
    for (int w = 0; w < 64; w++) begin
      packet.data[w/32][(w%32)*32+:32] = $urandom();
    end
    packet.length   = length;
    packet.source   = source;
    packet.stomp    = (stomp_next >= 0) ? bit'(stomp_next) : ($urandom_range(9) == 0);
    packet.accepted = 1'b0;
    packets.push_back(packet);
    beat.id   = packets.size() - 1;
    beat.beat = 0;
    column.push_back(beat);
    if (length > BEAT_BYTES) begin
      beat.beat = 1;
      column.push_back(beat);
    end
  endtask

  task automatic wait_column();
    int unsigned waited;
    waited = 0;
    while (column.size() > 0) begin
      idle(1);
      waited++;
      if (waited > 2000) $fatal(1, "management column not drained in %0d cycles", waited);
    end
    idle(4);
  endtask

  function automatic int unsigned random_length();
    return 4 * $urandom_range(64, 16);
  endfunction

  // Read the head packet over APB and pop it
  task automatic receive_head(input bit all_words);
    int unsigned data;
    int unsigned length;
    bit          err;
    check_read(a_mrx_status, data);
    if (tb_regs_field("MRX_COUNT", data, 0) == 0) begin
      return;
    end
    length = tb_regs_field("MRX_LENGTH", data, 0);
    for (int w = 0; w < MGMT_WORDS; w++) begin
      if (all_words || 4 * w < length + 8 && $urandom_range(3) == 0) begin
        check_read(header_addr("MRX_DATA", 0, w), data);
      end
    end
    check_write(a_mrx_pop, $urandom(), err);
  endtask

  // Fill the receive queue, drop on full, then read and pop
  task automatic mrx_test();
    int unsigned data;
    int unsigned drops_before;
    int unsigned sources      [$];
    bit          err;
    drops_before = drops_seen;
    col_percent  = 100;
    for (int k = 0; k < MRX_SLOTS + 3; k++) begin
      sources.push_back($urandom_range(NUM_PORTS - 1));
      stomp_next = (k == 0) ? 0 : (k <= 2) ? 1 : -1;
      send_packet(
          (k == 0) ? 64 : (k == 1) ? 256 : (k == 2) ? 128 : (k == 3) ? 132 : random_length(),
          sources[k]);
    end
    stomp_next = -1;
    wait_column();
    check_equal("packets dropped on a full queue", drops_seen - drops_before, 3);
    expect_read("MRX_STATUS count when full", a_mrx_status, tb_regs_field("MRX_COUNT", 8, 0
                ) | (sources[0] << 10) | (64 << 16));
    check_read(a_mrx_status, data);
    check_equal("MRX_STATUS count field", tb_regs_field("MRX_COUNT", data, 0), MRX_SLOTS);
    check_read(a_irq_status, data);
    check_equal("receive queue interrupt cause", (data >> irq_bit[5]) & 1, 1);
    for (int k = 0; k < MRX_SLOTS; k++) begin
      if (k == 1) begin
        check_read(a_mrx_status, data);
        check_equal("stomped flag of a stomped two-beat packet", tb_regs_field(
                    "MRX_STOMPED", data, 0), 1);
      end
      receive_head(1'b1);
    end
    expect_read("MRX_STATUS when empty", a_mrx_status, 0);
    check_write(a_mrx_pop, 0, err);
    idle(2);
    expect_read("MRX_STATUS after a pop of an empty queue", a_mrx_status, 0);
    expect_read("MRX_DATA of an empty queue", header_addr("MRX_DATA", 0, 0), 0);

    // Arrivals and pops together
    col_percent = 60;
    for (int k = 0; k < 120; k++) begin
      if ($urandom_range(2) != 0) send_packet(random_length(), $urandom_range(NUM_PORTS - 1));
      if ($urandom_range(1)) receive_head(1'b0);
      idle($urandom_range(30));
    end
    wait_column();
    while (mrx_queue.size() > 0) receive_head(1'b0);
    col_percent = 100;
    $display("tb_regs: management receive queue delivered %0d packets, dropped %0d", delivered,
             drops_seen);
  endtask

  // Send management packets and check GO, errors and the done event
  task automatic mtx_test();
    int unsigned data;
    int unsigned port;
    int unsigned length;
    int unsigned sent_before;
    int unsigned polls;
    bit          err;
    sent_before = mtx_sent;
    for (int k = 0; k < 12; k++) begin
      for (int w = 0; w < MGMT_WORDS; w++) begin
        if ($urandom_range(1)) check_write(header_addr("MTX_DATA", 0, w), $urandom(), err);
      end
      port = $urandom_range(NUM_PORTS - 1);
      set_link_state(port, LINK_ACTIVE);
      length   = (k == 0) ? 64 : (k == 1) ? 256 : random_length();
      mtx_hold = (k % 3 == 0);
      check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, length), err);
      check_read(a_mtx_ctrl, data);
      if (k % 3 == 0) begin
        check_equal("GO while the packet waits", (data >> mtx_go_bit) & 1, 1);
        check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, length), err);
        check_write(header_addr("MTX_DATA", 0, $urandom_range(63)), $urandom(), err);
        check_write(a_mtx_ctrl, 0, err);
        idle(20);
        mtx_hold = 1'b0;
      end
      polls = 0;
      do begin
        check_read(a_mtx_ctrl, data);
        polls++;
        if (polls > 100) $fatal(1, "GO never cleared");
      end while ((data >> mtx_go_bit) & 1);
    end
    check_equal("management packets sent", mtx_sent - sent_before, 12);

    // Refuse bad requests
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", 0, 60), err);
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", 0, 260), err);
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", 0, 66), err);
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", 63, 64), err);
    if (NUM_PORTS < 32) begin
      check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", NUM_PORTS, 64), err);
    end
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", 5, 100) & ~(1 << mtx_go_bit), err);
    expect_read("MTX_CTRL without GO", a_mtx_ctrl, (5 | (100 << 16)));
    idle(20);
    check_equal("management packets sent", mtx_sent - sent_before, 12);
  endtask

  // Drive one port's link state between accesses
  task automatic set_link_state(input int unsigned port, input link_state_e state);
    @(posedge clk);
    link_state[port] <= state;
  endtask

  // Wait until GO reads 0
  task automatic wait_go_clear(output int unsigned data);
    int unsigned polls;
    polls = 0;
    do begin
      read_value(a_mtx_ctrl, data);
      polls++;
      if (polls > 200) $fatal(1, "GO never cleared");
    end while ((data >> mtx_go_bit) & 1);
  endtask

  int unsigned cancels_taken = 0;
  int unsigned cancels_refused = 0;

  // Judge a cancel against the model: a packet is withdrawn exactly when its
  // port was never ACTIVE under the offer, up to the cancel. Two cycles either
  // side of that edge are left to the design, because the model's samples and
  // the registered link state differ in phase there.
  task automatic judge_cancel(input string what, input longint cancel_cycle,
                              input int unsigned sent_before);
    int unsigned data;
    bit          withdrawn;
    wait_go_clear(data);
    withdrawn = (data >> mtx_cancelled_bit) & 1;
    checks++;
    if (withdrawn) begin
      if (!mtx_withdrawn) fail($sformatf("%s: cancelled with the offer never withdrawn", what));
      if (mtx_taken) fail($sformatf("%s: packet withdrawn after its port had begun it", what));
      if (mtx_sent != sent_before) fail($sformatf("%s: packet withdrawn and sent", what));
      if (mtx_active_cycle >= 0 && mtx_active_cycle + 2 < cancel_cycle) begin
        fail($sformatf(
             "%s: withdrawn though the port was ACTIVE at cycle %0d, cancel at %0d",
             what,
             mtx_active_cycle,
             cancel_cycle
             ));
      end
      mtx_go        = 1'b0;
      mtx_cancelled = 1'b1;
      cancels_taken++;
    end else begin
      if (mtx_sent != sent_before + 1) fail($sformatf("%s: cancel refused and nothing sent", what));
      if (mtx_active_cycle < 0 || mtx_active_cycle > cancel_cycle + 2) begin
        fail($sformatf("%s: cancel refused with the port never ACTIVE before it", what));
      end
      cancels_refused++;
    end
    mtx_cancel_open = 1'b0;
  endtask

  // Cancel management packets for ports that are not ACTIVE, or become ACTIVE around the cancel
  task automatic mtx_cancel_test();
    int unsigned data;
    int unsigned port;
    int unsigned length;
    int unsigned sent_before;
    int unsigned events_before;
    longint      cancel_cycle;
    bit          err;

    // A port that stays down: the packet waits, then the cancel withdraws it
    port = $urandom_range(NUM_PORTS - 1);
    set_link_state(port, LINK_DOWN);
    sent_before   = mtx_sent;
    events_before = mtx_done_events;
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, 200), err);
    idle(40);
    expect_read("GO while the port is down", a_mtx_ctrl, (port | (200 << 16) | (1 << mtx_go_bit)));
    check_write(a_mtx_ctrl, 1 << mtx_cancel_bit, err);
    cancel_cycle = last_done;
    judge_cancel("cancel on a down port", cancel_cycle, sent_before);
    check_equal("cancel on a down port withdrawn", mtx_cancelled, 1);
    expect_read("MTX_CTRL after a cancel", a_mtx_ctrl,
                (port | (200 << 16) | (1 << mtx_cancelled_bit)));
    idle(20);
    check_equal("done events after a withdrawn packet", mtx_done_events - events_before, 0);

    // The transmit registers are free again
    check_write(header_addr("MTX_DATA", 0, 3), $urandom(), err);
    check_equal("MTX_DATA write after a cancel refused", err, 0);

    // A port that has taken the packet: the cancel is refused and the packet sent
    port = $urandom_range(NUM_PORTS - 1);
    set_link_state(port, LINK_ACTIVE);
    sent_before = mtx_sent;
    mtx_hold = 1'b1;
    check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, 128), err);
    idle(6);
    check_write(a_mtx_ctrl, 1 << mtx_cancel_bit, err);
    cancel_cycle = last_done;
    idle(4);
    mtx_hold = 1'b0;
    judge_cancel("cancel on an active port", cancel_cycle, sent_before);
    check_equal("cancel on an active port refused", mtx_cancelled, 0);

    // A cancel with no packet waiting changes nothing
    check_write(a_mtx_ctrl, (1 << mtx_cancel_bit) | tb_regs_field("MTX_CTRL_VAL", 3, 64), err);
    check_equal("cancel with no packet waiting refused", err, 0);
    idle(10);
    check_equal("packets sent after an idle cancel", mtx_sent, sent_before + 1);

    // The port comes up around the cancel
    for (int k = 0; k < 40; k++) begin
      int unsigned up_after;
      port = $urandom_range(NUM_PORTS - 1);
      set_link_state(port, LINK_INIT);
      sent_before = mtx_sent;
      length = random_length();
      check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, length), err);
      up_after = $urandom_range(12);
      fork
        begin
          idle(up_after);
          link_state[port] <= LINK_ACTIVE;
        end
        begin
          idle($urandom_range(8));
          check_write(a_mtx_ctrl, 1 << mtx_cancel_bit, err);
          cancel_cycle = last_done;
        end
      join
      judge_cancel($sformatf("cancel %0d", k), cancel_cycle, sent_before);
      set_link_state(port, LINK_DOWN);
    end
    $display("tb_regs: %0d cancels withdrew their packet, %0d were refused and sent",
             cancels_taken, cancels_refused);
    check_equal("some cancels withdrew their packet", cancels_taken > 2, 1);
    check_equal("some cancels were refused", cancels_refused > 2, 1);
  endtask

  // Clear interrupt causes and check that they stay clear
  task automatic clear_irq();
    int unsigned data;
    bit          err;
    check_write(a_irq_status, 32'hFF, err);
    expect_read("IRQ_STATUS after clearing", a_irq_status, 0);
  endtask

  function automatic void force_event(input event_e kind, input int unsigned port,
                                      input int unsigned index);
    force_t f;
    f.kind  = kind;
    f.port  = port;
    f.index = index;
    f.at    = 0;
    forced.push_back(f);
  endfunction

  function automatic void force_event_at(input event_e kind, input int unsigned port,
                                         input int unsigned index, input longint at);
    force_t f;
    f.kind  = kind;
    f.port  = port;
    f.index = index;
    f.at    = at;
    forced.push_back(f);
  endfunction

  // A cause raised in the first cycle of a clearing access or later is kept
  // Every other trial raises it with a flush of several packets.
  task automatic irq_clear_race_test();
    int unsigned data;
    int          offset;
    longint      access;
    bit          err;
    for (int trial = 0; trial < 20; trial++) begin
      clear_irq();
      @(posedge clk);
      offset = (trial % 5 == 4) ? -4 : trial % 5;
      access = cyc + 2;
      if (trial % 2 == 0) begin
        force_event_at(EV_DISC, $urandom_range(NUM_PORTS - 1), $urandom_range(15, 1),
                       access + offset);
      end else begin
        force_event_at(EV_FLUSH, $urandom_range(NUM_PORTS - 1), $urandom_range(REPLAY_BEATS + 1, 2),
                       access + offset);
      end
      check_write(a_irq_status, 1 << irq_bit[7], err);
      idle(6);
      check_read(a_irq_status, data);
      check_equal($sformatf("discard cause raised %0d cycles after the clearing access", offset),
                  (data >> irq_bit[7]) & 1, (offset >= 0) ? 1 : 0);
    end
    clear_irq();
  endtask

  // Raise each interrupt cause alone and check status, enable and o_irq
  task automatic irq_test();
    int unsigned data;
    int unsigned enable;
    int unsigned expected;
    int unsigned port;
    bit          err;
    for (int cause = 0; cause < 8; cause++) begin
      for (int pass = 0; pass < 2; pass++) begin
        enable = (1 << irq_bit[cause]);
        if (pass == 1) begin
          enable = $urandom() & 32'hFF & ~enable;
        end
        check_write(a_irq_enable, enable, err);
        clear_irq();
        idle(2);
        checks++;
        if (irq !== 1'b0) fail("o_irq with no cause");
        port     = $urandom_range(NUM_PORTS - 1);
        expected = 1 << irq_bit[cause];
        case (cause)
          0: begin
            if (pass == 0) force_event(EV_ECC, port, 2 * $urandom_range(2));
            else force_event(EV_STAGE, $urandom_range(NUM_PORTS), 0);
          end
          1: begin
            if (pass == 0) force_event(EV_ECC, port, 2 * $urandom_range(2) + 1);
            else force_event(EV_STAGE, $urandom_range(NUM_PORTS), 1);
          end
          2: begin
            force_event(EV_ECC, port, 6);
            expected |= 1 << irq_bit[1];
          end
          3: force_event(EV_RX_ERR, port, 0);
          4: link_drive[port] = 1'b0;
          5: send_packet(random_length(), port);
          6: begin
            set_link_state(port, LINK_ACTIVE);
            check_write(a_mtx_ctrl, tb_regs_field("MTX_CTRL_VAL", port, 64), err);
          end
          default: begin
            if (pass == 0) force_event(EV_DISC, port, $urandom_range(15, 1));
            else force_event(EV_FLUSH, port, $urandom_range(REPLAY_BEATS + 1, 2));
          end
        endcase
        idle(30);
        check_read(a_irq_status, data);
        check_equal($sformatf("IRQ_STATUS for cause %0d", cause), data, expected);
        idle(1);
        check_equal($sformatf("o_irq for cause %0d with enable %02h", cause, enable), irq,
                    (expected & enable) != 0);
        if (cause == 4) begin
          link_drive[port] = 1'b1;
          idle(4);
        end
        if (cause == 5) begin
          receive_head(1'b0);
        end
        if (cause == 2) begin
          expect_read("FATAL after a fatal error", a_fatal, 1 << port);
          check_equal("o_fatal", fatal, 64'(1) << port);
          write_ok(a_port_reset, 1 << port);
          idle(3);
          expect_read("FATAL during the port reset", a_fatal, 0);
          write_ok(a_port_reset, 0);
          idle(3);
          expect_read("FATAL after the port reset", a_fatal, 0);
        end
        check_write(a_irq_status, ~expected & 32'hFF, err);
        check_read(a_irq_status, data);
        if (cause != 4 && cause != 2) begin
          check_equal("IRQ_STATUS after clearing other causes", data, expected);
        end
        check_write(a_irq_status, expected, err);
        expect_read("IRQ_STATUS after clearing", a_irq_status, 0);
        idle(1);
        checks++;
        if (irq !== 1'b0) fail("o_irq after clearing");
      end
    end
    check_write(a_irq_enable, 0, err);
  endtask

  // First-error logs with several errors in one cycle
  task automatic log_test();
    int unsigned data;
    int unsigned expected;
    bit          err;
    int unsigned low_port;
    int unsigned high_port;
    low_port  = $urandom_range(NUM_PORTS / 2 - 1);
    high_port = $urandom_range(NUM_PORTS - 1, NUM_PORTS / 2);
    write_ok(a_ecc_log, 1 << log_valid_bit);
    write_ok(a_crc_log, 1 << log_valid_bit);
    expect_read("ECC_LOG cleared", a_ecc_log, 0);
    expect_read("CRC_LOG cleared", a_crc_log, 0);

    // Lowest port first, a double before a single, table before buffer before replay
    force_event(EV_ECC, high_port, 1);
    force_event(EV_ECC, low_port, 2);
    force_event(EV_ECC, low_port, 5);
    force_event(EV_RX_ERR, high_port, 0);
    force_event(EV_RX_ERR, low_port, 0);
    idle(4);
    expected = (1 << log_valid_bit) | (1 << log_double_bit) | (2 << 16) | low_port;
    expect_read("ECC_LOG first error", a_ecc_log, expected);
    check_read(a_ecc_log, data);
    check_equal("ECC_LOG source field", tb_regs_field("LOG_SOURCE", data, 0), 2);
    check_equal("ECC_LOG port field", tb_regs_field("LOG_PORT", data, 0), low_port);
    expect_read("CRC_LOG first error", a_crc_log, (1 << log_valid_bit) | low_port);

    // Later errors leave the log alone
    force_event(EV_ECC, 0, 0);
    force_event(EV_RX_ERR, 0, 0);
    idle(4);
    expect_read("ECC_LOG kept", a_ecc_log, expected);
    write_ok(a_ecc_log, 32'h7FFF_FFFF);
    expect_read("ECC_LOG kept after a write of 0 to VALID", a_ecc_log, expected);
    write_ok(a_ecc_log, 1 << log_valid_bit);
    write_ok(a_crc_log, 1 << log_valid_bit);
    expect_read("ECC_LOG cleared", a_ecc_log, 0);
    expect_read("CRC_LOG cleared", a_crc_log, 0);

    // Each source alone
    for (int source = 0; source < 4; source++) begin
      force_event(EV_ECC, high_port, (source == 3) ? 6 : 2 * source);
      idle(4);
      expect_read(
          "ECC_LOG of one source", a_ecc_log,
          (1 << log_valid_bit) | ((source == 3) << log_double_bit) | (source << 16) | high_port);
      write_ok(a_ecc_log, 1 << log_valid_bit);
      if (source == 3) begin
        write_ok(a_port_reset, 1 << high_port);
        write_ok(a_port_reset, 0);
      end
    end

    // Staging FIFOs, after replay, and the management column after every port
    force_event(EV_STAGE, high_port, 0);
    idle(4);
    expect_read("ECC_LOG of a staging FIFO", a_ecc_log,
                (1 << log_valid_bit) | (4 << 16) | high_port);
    write_ok(a_ecc_log, 1 << log_valid_bit);
    force_event(EV_STAGE, high_port, 1);
    force_event(EV_ECC, high_port, 4);
    idle(4);
    expect_read("ECC_LOG of a staging double beside a replay single", a_ecc_log,
                (1 << log_valid_bit) | (1 << log_double_bit) | (4 << 16) | high_port);
    write_ok(a_ecc_log, 1 << log_valid_bit);
    force_event(EV_STAGE, NUM_PORTS, 1);
    idle(4);
    expect_read("ECC_LOG of the management column", a_ecc_log,
                (1 << log_valid_bit) | (1 << log_double_bit) | (4 << 16) | NUM_PORTS);
    write_ok(a_ecc_log, 1 << log_valid_bit);
    force_event(EV_STAGE, NUM_PORTS, 1);
    force_event(EV_STAGE, high_port, 0);
    idle(4);
    expect_read("ECC_LOG of a port beside the management column", a_ecc_log,
                (1 << log_valid_bit) | (4 << 16) | high_port);
    write_ok(a_ecc_log, 1 << log_valid_bit);

    force_event(EV_RX_ERR, high_port, 0);
    idle(4);
    expect_read("CRC_LOG of one port", a_crc_log, (1 << log_valid_bit) | high_port);
    write_ok(a_crc_log, 1 << log_valid_bit);
    clear_irq();
  endtask

  // Drain timing for one prescale and limit
  task automatic drain_case(input int unsigned prescale, input int unsigned limit);
    int unsigned data;
    int unsigned expected;
    longint      latest;
    int unsigned port;
    bit          err;
    drain_check_on = 1'b0;
    time_check_on  = 1'b0;
    link_drive     = '1;
    idle(4);
    write_ok(a_prescale, prescale);
    write_ok(a_hoq, limit);
    drain_prescale = prescale;
    drain_limit    = limit;
    idle(prescale + 4);
    last_tick      = -1;
    time_check_on  = 1'b1;
    drain_check_on = 1'b1;
    latest         = longint'(limit) * (prescale + 1) + 2;
    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 4; k++) begin
        port = $urandom_range(NUM_PORTS - 1);
        link_drive[port] = 1'b0;
        idle($urandom_range(prescale + 1));
      end
      if (round == 2) begin
        port = $urandom_range(NUM_PORTS - 1);
        write_ok(a_port_reset, 1 << port);
      end
      idle($urandom_range(latest + 10));
      if (round % 2 == 0) begin
        link_drive[$urandom_range(NUM_PORTS-1)] = 1'b1;
      end
      idle(latest + 4);
      expected = 0;
      if (limit != 0) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!link_drive[p] || rw_value[a_port_reset][p]) expected |= 1 << p;
        end
      end
      expect_read("DRAIN", a_drain, expected);
      if (round == 2) write_ok(a_port_reset, 0);
      link_drive = '1;
      idle(4);
      expect_read("DRAIN with every link up", a_drain, 0);
    end
    idle(3 * (prescale + 1));
    drain_check_on = 1'b0;
    time_check_on  = 1'b0;
  endtask

  // Table access held while the tables initialize
  task automatic init_hold_test(input bit write);
    int unsigned data;
    int unsigned waits;
    bit          err;
    longint      start;
    start = cyc;
    if (init_drive) begin
      fail("tables already initialized when the hold test started");
    end
    if (write) begin
      check_write(a_ft_data, (1 << ft_valid_bit) | 1, err);
    end else begin
      check_read(a_ft_data, data);
    end
    checks++;
    if (init_rise < 0 || last_done <= init_rise) begin
      fail($sformatf(
           "table access completed at cycle %0d before initialization at %0d", last_done, init_rise
           ));
    end
    if (write) begin
      $display("tb_regs: table write held %0d cycles until initialization", last_done - start);
    end else begin
      $display("tb_regs: table read held %0d cycles until initialization", last_done - start);
    end
  endtask

  // Main sequence
  initial begin
    int unsigned data;
    bit          err;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_regs: seed %0d, %0d ports", seed, NUM_PORTS);
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_regs.fst");
      $dumpvars(0, tb_regs);
    end
    errors          = 0;
    checks          = 0;
    mon_seeded      = 1'b0;
    gen_on          = 1'b0;
    hot_on          = 1'b0;
    gen_percent     = 0;
    col_percent     = 100;
    ft_long_percent = 20;
    mtx_hold        = 1'b0;
    drain_check_on  = 1'b0;
    time_check_on   = 1'b0;
    drain_prescale  = 0;
    drain_limit     = 0;
    last_tick       = -1;
    last_time       = '0;
    init_release_at = 0;
    init_rise       = -1;
    mtx_clear_cycle = -1;
    init_drive      = 1'b0;
    link_drive      = '1;
    cur_link        = '1;
    was_down        = '0;
    was_drain       = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      down_since[p] = 0;
      up_since[p]   = 0;
      link_state[p] = link_state_e'($urandom_range(2));
      for (int v = 0; v < NUM_DATA_VLS; v++) credit[p][v] = CREDIT_W'($urandom());
    end
    load_map();
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;

    // Reset, then an access in the first cycle after it
    idle(1);
    apply_reset(4, 300);
    first_cycle_access(a_ctl_interval, 256);
    expect_read("STATUS during initialization", a_status, 0);
    expect_read("ID during initialization", a_id, id_value);
    init_hold_test(1'b1);
    expect_read("STATUS after initialization", a_status, header_const("IW_STATUS_INIT_DONE"));

    $display("tb_regs: reset values");
    sweep_reset_values();
    check_outputs();

    $display("tb_regs: read-write registers and pslverr");
    random_rw(1500);

    $display("tb_regs: forwarding-table access");
    table_test(300);

    $display("tb_regs: counters");
    counter_test();

    $display("tb_regs: management receive queue");
    mrx_test();

    $display("tb_regs: management transmit");
    mtx_test();
    mtx_cancel_test();

    $display("tb_regs: interrupts");
    irq_test();

    $display("tb_regs: error logs");
    log_test();
    irq_clear_race_test();

    $display("tb_regs: drain timing");
    drain_case(0, 1);
    drain_case(3, 2);
    drain_case($urandom_range(6, 1), $urandom_range(5, 1));
    drain_case(2, 0);
    check_equal("drain checks ran", drains_seen > 20, 1);

    $display("tb_regs: reset under traffic");
    gen_percent = 5;
    gen_on      = 1'b1;
    col_percent = 70;
    for (int k = 0; k < 6; k++) send_packet(random_length(), $urandom_range(NUM_PORTS - 1));
    write_ok(a_ctl_interval, 1000);
    write_ok(header_addr("VL_ENABLE", NUM_PORTS - 1, 0), 3);
    idle(5);
    apply_reset(3, 200);
    gen_on = 1'b0;
    first_cycle_access(header_addr("VL_ENABLE", NUM_PORTS - 1, 0), 32'hFF);
    init_hold_test(1'b0);
    expect_read("CTL_INTERVAL after reset", a_ctl_interval, 256);
    check_outputs();
    idle(8);
    read_all_counters();
    expect_read("MRX_STATUS after reset", a_mrx_status, 0);

    // Summary
    idle(10);
    if (ft_expected.size() != 0) fail("table writes expected and not seen");
    if (drops_due.size() != 0) fail("drops expected and not seen");
    $display("tb_regs: %0d checks, %0d table writes, %0d management packets received, %0d sent",
             checks, ft_writes_seen, delivered, mtx_sent);
    if (errors != 0) begin
      $fatal(1, "tb_regs: %0d errors", errors);
    end
    $display("TEST regs PASSED");
    $finish;
  end

endmodule
