// APB registers and management queues
module iw_regs
  import iw_pkg::*;
  import iw_regs_pkg::*;
#(
    parameter int NUM_PORTS = 32,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB3
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [      31:0] i_pwdata,
    output logic [      31:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    // Configuration
    output cfg_t                      o_cfg,
    output port_cfg_t [NUM_PORTS-1:0] o_port_cfg,
    output logic      [NUM_PORTS-1:0] o_port_rst,

    // Status
    input logic                                                        i_init_done,
    input link_state_e [NUM_PORTS-1:0]                                 i_link_state,
    input logic        [NUM_PORTS-1:0][NUM_DATA_VLS-1:0][CREDIT_W-1:0] i_credit,

    // Forwarding-table access
    output logic                         o_ft_wr_en,
    output logic       [FWD_INDEX_W-1:0] o_ft_wr_index,
    output fwd_entry_t                   o_ft_wr_entry,
    output logic       [  NUM_PORTS-1:0] o_ft_rd_req,
    output logic       [FWD_INDEX_W-1:0] o_ft_rd_index,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_ack,
    input  fwd_entry_t [  NUM_PORTS-1:0] i_ft_rd_entry,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_single,
    input  logic       [  NUM_PORTS-1:0] i_ft_rd_double,

    // Lane packet events
    input logic [NUM_PORTS-1:0]             i_rx_pkt,
    input logic [NUM_PORTS-1:0][LANE_W-1:0] i_rx_pkt_lane,
    input logic [NUM_PORTS-1:0]             i_tx_pkt,
    input logic [NUM_PORTS-1:0][LANE_W-1:0] i_tx_pkt_lane,

    // Management receive queue
    input  logic                  i_mrx_valid,
    input  logic     [BEAT_W-1:0] i_mrx_data,
    input  beat_sb_t              i_mrx_sb,
    output logic                  o_mrx_pop,
    output logic                  o_mrx_drop,
    output logic     [PORT_W-1:0] o_mrx_drop_port,
    output logic                  o_mrx_nonempty,

    // Management transmit queue
    output logic [NUM_PORTS-1:0]             o_mtx_valid,
    output logic [          1:0][BEAT_W-1:0] o_mtx_data,
    output logic [          8:0]             o_mtx_bytes,
    input  logic [NUM_PORTS-1:0]             i_mtx_done,
    output logic                             o_mtx_done_evt,

    // Error monitor registers
    output logic              o_mon_req,
    output logic              o_mon_write,
    output logic [ADDR_W-1:0] o_mon_addr,
    output logic [      31:0] o_mon_wdata,
    input  logic              i_mon_ack,
    input  logic [      31:0] i_mon_rdata,
    input  logic              i_mon_err
);

  localparam int PORT_SEL_W = 5;
  localparam int ACCESS_W = 3;

  // Access steps
  typedef enum logic [2:0] {
    ACC_IDLE    = 3'd0,
    ACC_DECODE  = 3'd1,
    ACC_READ    = 3'd2,
    ACC_FT_WAIT = 3'd3,
    ACC_FT_READ = 3'd4,
    ACC_DONE    = 3'd5,
    ACC_MON     = 3'd6
  } acc_state_e;

  // Access outcomes
  typedef enum logic [ACCESS_W-1:0] {
    ACCESS_ERROR    = 3'd0,
    ACCESS_WRITE    = 3'd1,
    ACCESS_READ     = 3'd2,
    ACCESS_FT_WRITE = 3'd3,
    ACCESS_FT_READ  = 3'd4,
    ACCESS_MON      = 3'd5
  } access_e;

  // Access state
  acc_state_e                          state_r;
  acc_state_e                          state_nxt;
  access_e                             access_r;
  access_e                             access_nxt;
  logic        [     ADDR_W-1:0]       addr_r;
  logic                                write_r;
  logic        [           31:0]       wdata_r;
  logic                                mon_req_r;
  logic                                start;

  // Decoded address
  logic                                global_hit;
  logic                                port_hit;
  logic        [ PORT_SEL_W-1:0]       port_sel;
  logic        [     WORD_W-1:0]       word;
  logic        [  NUM_PORTS-1:0]       port_oh_r;
  logic                                global_r;
  logic                                write_done;

  // Global registers and status
  logic                                init_done;
  link_state_e [  NUM_PORTS-1:0]       link_state;
  logic        [FWD_INDEX_W-1:0]       ft_index;
  logic        [     PORT_W-1:0]       ft_copy;
  logic                                global_wr;
  logic                                global_rd;

  // Forwarding-table access
  logic                                ft_write;
  logic                                ft_read;
  logic                                ft_ack;
  logic        [           31:0]       ft_rdata;
  logic        [           31:0]       mon_rdata_r;

  // Read pipeline
  logic        [           31:0]       global_rdata;
  logic        [  NUM_PORTS-1:0][31:0] port_rdata;
  logic        [           31:0]       rdata;
  logic                                answer_global_r;
  logic        [  NUM_PORTS-1:0]       answer_port_r;
  logic                                answer_ft_r;
  logic                                answer_mon_r;

  // Per-port access
  logic        [  NUM_PORTS-1:0]       port_wr;
  logic        [  NUM_PORTS-1:0]       port_rd;

  // Management queues
  logic                                mrx_rd_issue;
  logic        [           31:0]       mrx_rdata;
  logic        [           31:0]       mrx_status;
  logic                                mrx_pop;
  logic                                mtx_data_wr;
  logic                                mtx_ctrl_wr;
  logic        [           31:0]       mtx_data_rd;
  logic        [           31:0]       mtx_ctrl;
  logic                                mtx_busy;
  logic                                mtx_cancel;
  logic        [     PORT_W-1:0]       mtx_port;
  logic        [ MGMT_LEN_W-1:0]       mtx_length;
  logic                                mtx_bad;

  // Error monitor address
  function automatic logic mon_address(input logic [ADDR_W-1:2] addr);
    logic [WORD_W-1:0] w;
    w = addr[OFFSET_W-1:2];
    if (addr[ADDR_W-1:OFFSET_W] == '0) begin
      return (w == word_of(OFFSET_IRQ_STATUS)) || (w == word_of(OFFSET_IRQ_ENABLE)) ||
          (w == word_of(OFFSET_DRAIN)) || (w == word_of(OFFSET_FATAL)) ||
          (w == word_of(OFFSET_ECC_LOG)) || (w == word_of(OFFSET_CRC_LOG));
    end
    if (addr[ADDR_W-1:16] == 4'(PORT_REGION) && 32'(addr[15:OFFSET_W]) < NUM_PORTS) begin
      return in_array(w, OFFSET_DISC_COUNT, NUM_COUNTERS);
    end
    return 1'b0;
  endfunction

  // Global registers that only read
  function automatic logic global_read_only(input logic [WORD_W-1:0] w);
    return (w == word_of(OFFSET_ID)) || (w == word_of(OFFSET_BUILD)) ||
        (w == word_of(OFFSET_STATUS)) || (w == word_of(OFFSET_LINK_STATE_LO)) ||
        (w == word_of(OFFSET_LINK_STATE_HI)) || (w == word_of(OFFSET_MRX_STATUS)) ||
        in_array(w, OFFSET_MRX_DATA, MGMT_WORDS);
  endfunction

  // Plain global read-write registers
  function automatic logic global_read_write(input logic [WORD_W-1:0] w);
    return (w == word_of(OFFSET_CFG)) || (w == word_of(OFFSET_TIME_PRESCALE)) ||
        (w == word_of(OFFSET_HOQ_LIMIT)) || (w == word_of(OFFSET_LIFETIME)) ||
        (w == word_of(OFFSET_CTL_INTERVAL)) || (w == word_of(OFFSET_CTL_THRESHOLD)) ||
        (w == word_of(OFFSET_REPLAY_TIMEOUT)) || (w == word_of(OFFSET_LINK_QUIET)) ||
        (w == word_of(OFFSET_PORT_RESET)) || (w == word_of(OFFSET_FT_INDEX));
  endfunction

  // Per-port configuration
  function automatic logic port_read_write(input logic [WORD_W-1:0] w);
    return (w == word_of(OFFSET_SL2VL_LO)) || (w == word_of(OFFSET_SL2VL_HI)) ||
        (w == word_of(OFFSET_VL_ENABLE)) || (w == word_of(OFFSET_HIGH_LIMIT)) ||
        in_array(w, OFFSET_ARB_HIGH, ARB_ENTRIES) || in_array(w, OFFSET_ARB_LOW, ARB_ENTRIES) ||
        in_array(w, OFFSET_RESERVED, NUM_DATA_VLS) ||
        in_array(w, OFFSET_SHARED_MAX, NUM_DATA_VLS) || (w == word_of(OFFSET_MGMT_CELLS));
  endfunction

  // Per-port counters and status
  function automatic logic port_read_only(input logic [WORD_W-1:0] w);
    return in_array(w, OFFSET_RX_PKTS, NUM_LANES) || in_array(w, OFFSET_TX_PKTS, NUM_LANES) ||
        in_array(w, OFFSET_CREDIT, NUM_DATA_VLS);
  endfunction

  // Capture the setup phase
  // An access also starts on an access phase seen without its setup, for example
  // one that began while the block was in reset.
  assign start = (state_r == ACC_IDLE) && i_psel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r    <= '0;
      write_r   <= 1'b0;
      wdata_r   <= '0;
      mon_req_r <= 1'b0;
    end else begin
      mon_req_r <= start && mon_address(i_paddr[ADDR_W-1:2]);
      if (start) begin
        addr_r  <= {i_paddr[ADDR_W-1:2], 2'b00};
        write_r <= i_pwrite;
        wdata_r <= i_pwdata;
      end
    end
  end

  assign o_mon_req = mon_req_r;
  assign o_mon_write = write_r;
  assign o_mon_addr = addr_r;
  assign o_mon_wdata = wdata_r;

  // Split the address
  assign word = addr_r[OFFSET_W-1:2];
  assign port_sel = addr_r[15:OFFSET_W];
  assign global_hit = (addr_r[ADDR_W-1:OFFSET_W] == '0);
  assign port_hit = (addr_r[ADDR_W-1:16] == 4'(PORT_REGION)) && (32'(port_sel) < NUM_PORTS);

  // Check a transmit request; a cancel is taken at any time and changes nothing else
  assign mtx_cancel = wdata_r[MTX_CANCEL];
  assign mtx_port = wdata_r[PORT_W-1:0];
  assign mtx_length = wdata_r[MGMT_LEN_LSB+:MGMT_LEN_W];
  assign mtx_bad    = wdata_r[MTX_GO] && ((32'(mtx_port) >= NUM_PORTS)
      || (mtx_length < MGMT_LEN_W'(MTX_MIN_BYTES)) || (mtx_length > MGMT_LEN_W'(MGMT_MAX_BYTES))
      || (mtx_length[1:0] != 2'b00));

  // Classify the access
  always_comb begin
    access_nxt = ACCESS_ERROR;
    if (global_hit) begin
      if (global_read_only(word)) begin
        access_nxt = write_r ? ACCESS_ERROR : ACCESS_READ;
      end else if (global_read_write(word)) begin
        access_nxt = write_r ? ACCESS_WRITE : ACCESS_READ;
      end else if (word == word_of(OFFSET_FT_DATA)) begin
        if (write_r) begin
          access_nxt = (wdata_r[FT_VALID] && 32'(wdata_r[PORT_W-1:0]) > NUM_PORTS) ?
              ACCESS_ERROR : ACCESS_FT_WRITE;
        end else begin
          access_nxt = (32'(ft_copy) >= NUM_PORTS) ? ACCESS_ERROR : ACCESS_FT_READ;
        end
      end else if (word == word_of(OFFSET_MRX_POP)) begin
        access_nxt = write_r ? ACCESS_WRITE : ACCESS_ERROR;
      end else if (word == word_of(OFFSET_MTX_CTRL)) begin
        if (write_r) begin
          access_nxt = (!mtx_cancel && (mtx_busy || mtx_bad)) ? ACCESS_ERROR : ACCESS_WRITE;
        end else begin
          access_nxt = ACCESS_READ;
        end
      end else if (in_array(word, OFFSET_MTX_DATA, MGMT_WORDS)) begin
        if (write_r) begin
          access_nxt = mtx_busy ? ACCESS_ERROR : ACCESS_WRITE;
        end else begin
          access_nxt = ACCESS_READ;
        end
      end
    end else if (port_hit) begin
      if (port_read_write(word)) begin
        access_nxt = write_r ? ACCESS_WRITE : ACCESS_READ;
      end else if (port_read_only(word)) begin
        access_nxt = write_r ? ACCESS_ERROR : ACCESS_READ;
      end
    end
  end

  // Step the access
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ACC_IDLE: begin
        if (start) begin
          state_nxt = mon_address(i_paddr[ADDR_W-1:2]) ? ACC_MON : ACC_DECODE;
        end
      end
      ACC_DECODE: begin
        case (access_nxt)
          ACCESS_READ:                     state_nxt = ACC_READ;
          ACCESS_FT_WRITE, ACCESS_FT_READ: state_nxt = ACC_FT_WAIT;
          default:                         state_nxt = ACC_DONE;
        endcase
      end
      ACC_READ: state_nxt = ACC_DONE;
      ACC_FT_WAIT: begin
        if (init_done) begin
          state_nxt = (access_r == ACCESS_FT_WRITE) ? ACC_DONE : ACC_FT_READ;
        end
      end
      ACC_FT_READ: begin
        if (ft_ack) begin
          state_nxt = ACC_DONE;
        end
      end
      ACC_MON: begin
        if (i_mon_ack) begin
          state_nxt = ACC_DONE;
        end
      end
      default:  state_nxt = ACC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ACC_IDLE;
      access_r  <= ACCESS_ERROR;
      port_oh_r <= '0;
      global_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ACC_MON && i_mon_ack) begin
        access_r <= i_mon_err ? ACCESS_ERROR : ACCESS_MON;
      end
      if (state_r == ACC_DECODE) begin
        access_r <= access_nxt;
        global_r <= global_hit;
        for (int p = 0; p < NUM_PORTS; p++) begin
          port_oh_r[p] <= port_hit && (port_sel == PORT_SEL_W'(p));
        end
      end
    end
  end

  // Write in the cycle that completes the access
  assign write_done = (state_r == ACC_DONE) && (access_r == ACCESS_WRITE);

  // Global registers
  assign global_wr  = write_done && global_r;
  assign global_rd  = (state_r == ACC_READ) && global_r;

  iw_regs_global #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) u_global (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (global_wr),
      .i_read      (global_rd),
      .i_word      (word),
      .i_wdata     (wdata_r),
      .o_rdata     (global_rdata),
      .i_mrx_rdata (mrx_rdata),
      .i_mrx_status(mrx_status),
      .i_mtx_rdata (mtx_data_rd),
      .i_mtx_ctrl  (mtx_ctrl),
      .i_init_done (i_init_done),
      .i_link_state(i_link_state),
      .o_cfg       (o_cfg),
      .o_port_rst  (o_port_rst),
      .o_ft_index  (ft_index),
      .o_ft_copy   (ft_copy),
      .o_init_done (init_done),
      .o_link_state(link_state)
  );

  // Forwarding-table access
  assign ft_write = (state_r == ACC_FT_WAIT) && init_done && (access_r == ACCESS_FT_WRITE);
  assign ft_read  = (state_r == ACC_FT_WAIT) && init_done && (access_r == ACCESS_FT_READ);

  iw_regs_ft #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (ft_write),
      .i_read        (ft_read),
      .i_copy        (ft_copy),
      .i_index       (ft_index),
      .i_wdata       (wdata_r),
      .o_ack         (ft_ack),
      .o_rdata       (ft_rdata),
      .o_ft_wr_en    (o_ft_wr_en),
      .o_ft_wr_index (o_ft_wr_index),
      .o_ft_wr_entry (o_ft_wr_entry),
      .o_ft_rd_req   (o_ft_rd_req),
      .o_ft_rd_index (o_ft_rd_index),
      .i_ft_rd_ack   (i_ft_rd_ack),
      .i_ft_rd_entry (i_ft_rd_entry),
      .i_ft_rd_single(i_ft_rd_single),
      .i_ft_rd_double(i_ft_rd_double)
  );

  // Keep the monitor's answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_rdata_r <= '0;
    end else if (state_r == ACC_MON && i_mon_ack) begin
      mon_rdata_r <= i_mon_err ? '0 : i_mon_rdata;
    end
  end

  // Per-port registers
  // The first read stage runs a cycle after decode, because the lane events are registered at
  // the input; every event before the access phase is then counted.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_wr[p] = write_done && port_oh_r[p];
    assign port_rd[p] = (state_r == ACC_READ) && port_oh_r[p];

    iw_regs_port u_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_en      (port_wr[p]),
        .i_rd_en      (port_rd[p]),
        .i_word       (word),
        .i_wdata      (wdata_r),
        .o_rdata      (port_rdata[p]),
        .o_port_cfg   (o_port_cfg[p]),
        .i_credit     (i_credit[p]),
        .i_rx_pkt     (i_rx_pkt[p]),
        .i_rx_pkt_lane(i_rx_pkt_lane[p]),
        .i_tx_pkt     (i_tx_pkt[p]),
        .i_tx_pkt_lane(i_tx_pkt_lane[p])
    );
  end

  // Management receive queue
  // The head word is read from storage in the decode step, a cycle ahead of the others.
  assign mrx_rd_issue = (state_r == ACC_DECODE) && global_hit && !write_r && in_array(
      word, OFFSET_MRX_DATA, MGMT_WORDS
  );
  assign mrx_pop = write_done && global_r && (word == word_of(OFFSET_MRX_POP));

  iw_regs_mrx u_mrx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_mrx_valid),
      .i_data     (i_mrx_data),
      .i_sb       (i_mrx_sb),
      .o_pop      (o_mrx_pop),
      .o_drop     (o_mrx_drop),
      .o_drop_port(o_mrx_drop_port),
      .i_rd_issue (mrx_rd_issue),
      .i_rd_word  (word[MGMT_WORD_W-1:0]),
      .o_rd_data  (mrx_rdata),
      .i_pop      (mrx_pop),
      .o_status   (mrx_status),
      .o_nonempty (o_mrx_nonempty)
  );

  // Management transmit queue
  assign mtx_data_wr = write_done && global_r && in_array(word, OFFSET_MTX_DATA, MGMT_WORDS);
  assign mtx_ctrl_wr = write_done && global_r && (word == word_of(OFFSET_MTX_CTRL));

  iw_regs_mtx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_mtx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data_wr   (mtx_data_wr),
      .i_ctrl_wr   (mtx_ctrl_wr),
      .i_word      (word[MGMT_WORD_W-1:0]),
      .i_wdata     (wdata_r),
      .i_link_state(link_state),
      .o_data_rd   (mtx_data_rd),
      .o_ctrl      (mtx_ctrl),
      .o_busy      (mtx_busy),
      .o_mtx_valid (o_mtx_valid),
      .o_mtx_data  (o_mtx_data),
      .o_mtx_bytes (o_mtx_bytes),
      .i_mtx_done  (i_mtx_done),
      .o_done_evt  (o_mtx_done_evt)
  );

  // Choose the answer a cycle ahead, so the last read stage is a plain AND-OR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_global_r <= 1'b0;
      answer_port_r   <= '0;
      answer_ft_r     <= 1'b0;
      answer_mon_r    <= 1'b0;
    end else begin
      answer_global_r <= (state_r == ACC_READ) && global_r;
      answer_port_r   <= (state_r == ACC_READ) ? port_oh_r : '0;
      answer_ft_r     <= (state_r == ACC_FT_READ) && ft_ack;
      answer_mon_r    <= (state_r == ACC_MON) && i_mon_ack;
    end
  end

  // Select the answer in the second read stage
  always_comb begin
    rdata = (global_rdata & {32{answer_global_r}}) | (ft_rdata & {32{answer_ft_r}})
        | (mon_rdata_r & {32{answer_mon_r}});
    for (int p = 0; p < NUM_PORTS; p++) begin
      rdata = rdata | (port_rdata[p] & {32{answer_port_r[p]}});
    end
  end

  // Answer from registers only, so no input reaches an APB output in the same cycle
  assign o_prdata  = rdata;
  assign o_pready  = (state_r == ACC_DONE);
  assign o_pslverr = (state_r == ACC_DONE) && (access_r == ACCESS_ERROR);

  // Assertions
`ifndef SYNTHESIS
  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=>
      i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ))
  else $error("APB access changed before its ready");

  a_apb_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("pready outside an access phase");

  a_apb_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready)
  else $error("pslverr without pready");

  a_apb_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !o_pready)
  else $error("access completed in its setup cycle");

  a_ft_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ft_wr_en || o_ft_rd_req != '0 |-> init_done)
  else $error("table access before initialization");

  a_mon_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mon_req |-> state_r == ACC_MON)
  else $error("monitor request outside a monitor access");

  a_mon_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mon_ack |-> state_r == ACC_MON && !o_mon_req)
  else $error("monitor acknowledge without a request");

  a_one_port_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_oh_r))
  else $error("several ports selected");

  a_answer_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    answer_global_r || answer_ft_r || answer_mon_r || answer_port_r != '0 |-> state_r == ACC_DONE)
  else $error("read answer selected outside the completing cycle");

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {answer_global_r, answer_ft_r, answer_mon_r, answer_port_r}
  ))
  else $error("several read answers selected");

  a_port_and_global :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(global_r && port_oh_r != '0))
  else $error("global and port registers selected together");
`endif

endmodule
