// Switch top-level testbench
module tb_switch #(
    parameter int NUM_PORTS   = 8,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN    = 1
);
  import iw_pkg::*;
  import tb_switch_pkg::*;

  localparam time HALF_PERIOD = 1111ps;

  logic clk;
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0] rx_start;
  logic [NUM_PORTS-1:0] rx_end;
  logic [NUM_PORTS-1:0][BYTES_W-1:0] rx_bytes;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_data;
  logic [NUM_PORTS-1:0] link_up;
  logic [NUM_PORTS-1:0] tx_valid;
  logic [NUM_PORTS-1:0] tx_start;
  logic [NUM_PORTS-1:0] tx_end;
  logic [NUM_PORTS-1:0][BYTES_W-1:0] tx_bytes;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_data;
  logic [NUM_PORTS-1:0] tx_ready;

  tb_apb_if apb_if (.clk(clk));
  tb_port_if port_if[NUM_PORTS] (.clk(clk));
  virtual tb_port_if port_vif[NUM_PORTS];

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Switch under test
  iw_switch #(
      .NUM_PORTS  (NUM_PORTS),
      .ADAPTIVE_EN(ADAPTIVE_EN),
      .RETRY_EN   (RETRY_EN)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (apb_if.rst_n),
      .i_rx_valid(rx_valid),
      .i_rx_start(rx_start),
      .i_rx_end  (rx_end),
      .i_rx_bytes(rx_bytes),
      .i_rx_data (rx_data),
      .i_link_up (link_up),
      .o_tx_valid(tx_valid),
      .o_tx_start(tx_start),
      .o_tx_end  (tx_end),
      .o_tx_bytes(tx_bytes),
      .o_tx_data (tx_data),
      .i_tx_ready(tx_ready),
      .i_psel    (apb_if.psel),
      .i_penable (apb_if.penable),
      .i_pwrite  (apb_if.pwrite),
      .i_paddr   (apb_if.paddr),
      .i_pwdata  (apb_if.pwdata),
      .o_prdata  (apb_if.prdata),
      .o_pready  (apb_if.pready),
      .o_pslverr (apb_if.pslverr),
      .o_irq     (apb_if.irq)
  );

  // Port pins to their interfaces
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rx_valid[p] = port_if[p].rx_valid;
    assign rx_start[p] = port_if[p].rx_start;
    assign rx_end[p] = port_if[p].rx_end;
    assign rx_bytes[p] = port_if[p].rx_bytes;
    assign rx_data[p] = port_if[p].rx_data;
    assign link_up[p] = port_if[p].link_up;
    assign tx_ready[p] = port_if[p].tx_ready;
    assign port_if[p].tx_valid = tx_valid[p];
    assign port_if[p].tx_start = tx_start[p];
    assign port_if[p].tx_end = tx_end[p];
    assign port_if[p].tx_bytes = tx_bytes[p];
    assign port_if[p].tx_data = tx_data[p];
  end

  // Hand the interfaces to the classes
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vif
    initial port_vif[p] = port_if[p];
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (tb_report::cycle_limit > 0 && apb_if.cycle > tb_report::cycle_limit) begin
      $fatal(1, "watchdog: test ran past %0d cycles", tb_report::cycle_limit);
    end
  end

  // Transmit rule: the outputs hold while the PCS is not ready
  // A link drop ends the rule, because a DOWN port offers nothing.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx_check
    logic held;
    logic [BEAT_W+BYTES_W+1:0] last_beat;
    always @(posedge clk) begin
      if (!apb_if.rst_n) begin
        held <= 1'b0;
      end else begin
        if (held && link_up[p] === 1'b1 &&
            (tx_valid[p] !== 1'b1 || {tx_start[p], tx_end[p], tx_bytes[p], tx_data[p]} !== last_beat)) begin
          tb_report::fail($sformatf("port %0d changed its offered beat while i_tx_ready was low", p
                          ));
        end
        held <= (tx_valid[p] === 1'b1) && (tx_ready[p] !== 1'b1);
        last_beat <= {tx_start[p], tx_end[p], tx_bytes[p], tx_data[p]};
      end
    end
  end

  // Probes inside the switch
  // A run on the units' netlists defines TB_NETLIST, because the netlists keep
  // neither the RAM wrappers nor the allocator's typed ports. Tests that damage
  // RAM contents or read the commit probe need them.
`ifndef TB_NETLIST
  // ECC faults: flip bits through the RAM wrappers' simulation task and log the writes of one
  // port's RAMs
  // The task reaches the simulation models behind the wrappers, so the RTL keeps no switch
  // for this.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_backdoor
    // Replay buffer, present only with retry
    if (RETRY_EN) begin : g_replay
      always @(posedge clk) begin
        if (tb_backdoor::spy_on && tb_backdoor::spy_port == p &&
            dut.g_port[p].u_port.u_tx_link.g_replay.u_replay.u_store.u_ram.i_en &&
            dut.g_port[p].u_port.u_tx_link.g_replay.u_replay.u_store.u_ram.i_we) begin
          tb_backdoor::note_write(
              RAM_REPLAY,
              int'(dut.g_port[p].u_port.u_tx_link.g_replay.u_replay.u_store.u_ram.i_addr),
              SPY_DATA_W'(dut.g_port[p].u_port.u_tx_link.g_replay.u_replay.u_store.u_ram.i_wdata));
        end
      end
      always @(posedge clk) begin
        if (tb_backdoor::flip_req && tb_backdoor::flip_port == p && tb_backdoor::flip_ram == RAM_REPLAY &&
            $time > tb_backdoor::flip_after) begin
          foreach (tb_backdoor::flip_bits[i])
          dut.g_port[p].u_port.u_tx_link.g_replay.u_replay.u_store.u_ram.flip_bit(
              tb_backdoor::flip_addr, tb_backdoor::flip_bits[i]);
          tb_backdoor::flip_req = 1'b0;
        end
      end
    end

    always @(posedge clk) begin
      if (tb_backdoor::spy_on && tb_backdoor::spy_port == p) begin
        if (dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[0].u_ram.i_en && dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[0].u_ram.i_we)
          tb_backdoor::note_write(
              RAM_CELL0, int'(dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[0].u_ram.i_addr),
              SPY_DATA_W'(dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[0].u_ram.i_wdata));
        if (dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[1].u_ram.i_en && dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[1].u_ram.i_we)
          tb_backdoor::note_write(
              RAM_CELL1, int'(dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[1].u_ram.i_addr),
              SPY_DATA_W'(dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[1].u_ram.i_wdata));
        if (dut.g_port[p].u_port.u_ibuf.u_laneq.u_desc_ram.i_wr_en)
          tb_backdoor::note_write(RAM_DESC,
                                  int'(dut.g_port[p].u_port.u_ibuf.u_laneq.u_desc_ram.i_wr_addr));
        if (dut.g_port[p].u_port.u_ibuf.u_laneq.u_list_ram.i_wr_en)
          tb_backdoor::note_write(RAM_LIST,
                                  int'(dut.g_port[p].u_port.u_ibuf.u_laneq.u_list_ram.i_wr_addr));
        // The read engine follows its own copy of the next pointers, and the freer keeps
        // another. Only the reader's copy is logged and damaged.
        if (dut.g_port[p].u_port.u_ibuf.u_walk.u_rd_link_ram.i_wr_en)
          tb_backdoor::note_write(RAM_LINK,
                                  int'(dut.g_port[p].u_port.u_ibuf.u_walk.u_rd_link_ram.i_wr_addr));
        if (dut.g_port[p].u_port.u_fwd_table.g_bank[0].u_ram.i_wr_en)
          tb_backdoor::note_write(RAM_TABLE0,
                                  int'(dut.g_port[p].u_port.u_fwd_table.g_bank[0].u_ram.i_wr_addr));
        if (dut.g_port[p].u_port.u_fwd_table.g_bank[1].u_ram.i_wr_en)
          tb_backdoor::note_write(RAM_TABLE1,
                                  int'(dut.g_port[p].u_port.u_fwd_table.g_bank[1].u_ram.i_wr_addr));
        if (dut.g_port[p].u_port.u_fwd_table.g_bank[2].u_ram.i_wr_en)
          tb_backdoor::note_write(RAM_TABLE2,
                                  int'(dut.g_port[p].u_port.u_fwd_table.g_bank[2].u_ram.i_wr_addr));
        if (dut.g_port[p].u_port.u_fwd_table.g_bank[3].u_ram.i_wr_en)
          tb_backdoor::note_write(RAM_TABLE3,
                                  int'(dut.g_port[p].u_port.u_fwd_table.g_bank[3].u_ram.i_wr_addr));
      end

      // Flip the requested bits
      // A flip armed on a write waits for a later edge, so that the write itself does not undo it.
      if (tb_backdoor::flip_req && tb_backdoor::flip_port == p && tb_backdoor::flip_ram != RAM_REPLAY &&
          $time > tb_backdoor::flip_after) begin
        foreach (tb_backdoor::flip_bits[i]) begin
          automatic int a = tb_backdoor::flip_addr;
          automatic int b = tb_backdoor::flip_bits[i];
          case (tb_backdoor::flip_ram)
            RAM_CELL0: dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[0].u_ram.flip_bit(a, b);
            RAM_CELL1: dut.g_port[p].u_port.u_ibuf.u_wr.g_bank[1].u_ram.flip_bit(a, b);
            RAM_DESC: dut.g_port[p].u_port.u_ibuf.u_laneq.u_desc_ram.flip_bit(a, b);
            RAM_LIST: dut.g_port[p].u_port.u_ibuf.u_laneq.u_list_ram.flip_bit(a, b);
            RAM_LINK: dut.g_port[p].u_port.u_ibuf.u_walk.u_rd_link_ram.flip_bit(a, b);
            RAM_TABLE0: dut.g_port[p].u_port.u_fwd_table.g_bank[0].u_ram.flip_bit(a, b);
            RAM_TABLE1: dut.g_port[p].u_port.u_fwd_table.g_bank[1].u_ram.flip_bit(a, b);
            RAM_TABLE2: dut.g_port[p].u_port.u_fwd_table.g_bank[2].u_ram.flip_bit(a, b);
            default: dut.g_port[p].u_port.u_fwd_table.g_bank[3].u_ram.flip_bit(a, b);
          endcase
        end
        tb_backdoor::flip_req = 1'b0;
      end
    end
  end
`endif

  // Count where every output spends its cycles
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stats
    always @(posedge clk) begin
      if (apb_if.rst_n === 1'b1) begin
        tb_cycle_stats::sample_out(
            p, tx_valid[p] === 1'b1, tx_ready[p] === 1'b1,
            tx_start[p] === 1'b1 && tx_end[p] === 1'b1 && tx_data[p][0] === KIND_CTL,
            tx_end[p] === 1'b1);
      end
    end
  end

`ifndef TB_NETLIST
  // Note commits to each output and the falls of its link
  // The probe names the allocator's charge output, which the architecture
  // gives as o_charge, because no port of the switch shows a commit.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_commit_probe
    always @(posedge clk) begin
      if (apb_if.rst_n === 1'b1) begin
        tb_cycle_stats::note_output(p, apb_if.cycle, dut.u_sw_alloc.o_charge[p].valid === 1'b1,
                                    link_up[p] === 1'b1);
      end
    end
  end
`endif

  // Run the test named by +test
  initial begin
    string name;
    int unsigned seed;
    int host_retry;
    tb_env env;
    tb_test test;
    if (!$value$plusargs("test=%s", name)) name = "single_packet";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", tb_report::trace_port)) tb_report::trace_port = -1;
    if (!$value$plusargs("max_errors=%d", tb_report::max_errors)) tb_report::max_errors = 20;
    process::self().srandom(seed);
    $display("tb_switch: test %s, seed %0d, %0d ports, adaptive %0d, retry %0d", name, seed,
             NUM_PORTS, ADAPTIVE_EN, RETRY_EN);
    #2ps;
    env = new(NUM_PORTS, ADAPTIVE_EN, RETRY_EN, apb_if);
    foreach (port_vif[p]) env.set_port_if(p, port_vif[p]);

    // Run the hosts without retry on a retry build when asked
    if ($value$plusargs("host_retry=%d", host_retry)) begin
      foreach (env.host[p]) env.host[p].retry = (host_retry != 0);
      env.sb.retry = (host_retry != 0);
      $display("tb_switch: hosts run with retry %0d", host_retry);
    end
    case (name)
      "single_packet": begin
        automatic tb_test_single_packet t = new(name, env);
        test = t;
      end
      "random_mixed": begin
        automatic tb_test_random_mixed t = new(name, env);
        test = t;
      end
      "random_mixed_a0": begin
        automatic tb_test_random_mixed t = new(name, env, 0);
        test = t;
      end
      "random_mixed_a1": begin
        automatic tb_test_random_mixed t = new(name, env, 1);
        test = t;
      end
      "adaptive_rewrite": begin
        automatic tb_test_adaptive_rewrite t = new(name, env);
        test = t;
      end
      "adaptive_no_credit": begin
        automatic tb_test_adaptive_no_credit t = new(name, env);
        test = t;
      end
      "adaptive_pass": begin
        automatic tb_test_adaptive_pass t = new(name, env);
        test = t;
      end
      "single_beat": begin
        automatic tb_test_single_beat t = new(name, env);
        test = t;
      end
      "rx_errors": begin
        automatic tb_test_rx_errors t = new(name, env);
        test = t;
      end
      "no_route": begin
        automatic tb_test_no_route t = new(name, env);
        test = t;
      end
      "vl_blocked": begin
        automatic tb_test_vl_blocked t = new(name, env);
        test = t;
      end
      "vl_burst": begin
        automatic tb_test_vl_burst t = new(name, env);
        test = t;
      end
      "table_rewrite": begin
        automatic tb_test_table_rewrite t = new(name, env);
        test = t;
      end
      "reset_traffic": begin
        automatic tb_test_reset_traffic t = new(name, env);
        test = t;
      end
      "recovery": begin
        automatic tb_test_recovery t = new(name, env);
        test = t;
      end
      "drop_unsent": begin
        automatic tb_test_drop_unsent t = new(name, env);
        test = t;
      end
      "strand_four": begin
        automatic tb_test_strand t = new(name, env);
        test = t;
      end
      "strand_masks": begin
        automatic tb_test_strand t = new(name, env);
        test = t;
      end
      "strand_retire_cycle": begin
        automatic tb_test_strand_retire t = new(name, env);
        test = t;
      end
      "strand_retire_twice": begin
        automatic tb_test_strand_twice t = new(name, env);
        test = t;
      end
      "strand_port_reset": begin
        automatic tb_test_strand_reset t = new(name, env);
        test = t;
      end
      "strand_widened": begin
        automatic tb_test_strand_widened t = new(name, env);
        test = t;
      end
      "strand_commit", "strand_late": begin
        automatic tb_test_strand_fall t = new(name, env);
        test = t;
      end
      "strand_verdict": begin
        automatic tb_test_strand_verdict t = new(name, env);
        test = t;
      end
      "strand_all_32": begin
        automatic tb_test_strand_all t = new(name, env);
        test = t;
      end
      "hoq_discard": begin
        automatic tb_test_timeouts t = new(name, env);
        test = t;
      end
      "lifetime": begin
        automatic tb_test_timeouts t = new(name, env);
        test = t;
      end
      "link_flap": begin
        automatic tb_test_link_flap t = new(name, env);
        test = t;
      end
      "link_rejoin": begin
        automatic tb_test_link_flap t = new(name, env);
        test = t;
      end
      "port_reset_input": begin
        automatic tb_test_port_reset t = new(name, env);
        test = t;
      end
      "port_reset_output": begin
        automatic tb_test_port_reset t = new(name, env);
        test = t;
      end
      "port_reset_both": begin
        automatic tb_test_port_reset t = new(name, env);
        test = t;
      end
      "mgmt_local", "mgmt_send", "mgmt_output", "mgmt_flood": begin
        automatic tb_test_mgmt t = new(name, env);
        test = t;
      end
      "irq_causes": begin
        automatic tb_test_irq t = new(name, env);
        test = t;
      end
      "ecc_buffer", "ecc_table", "ecc_pointer", "ecc_replay", "ecc_mgmt": begin
        automatic tb_test_ecc t = new(name, env);
        test = t;
      end
      "vl_arb": begin
        automatic tb_test_vl_arb t = new(name, env);
        test = t;
      end
      "latency", "latency_idle": begin
        automatic tb_test_latency t = new(name, env);
        test = t;
      end
      "line_rate": begin
        automatic tb_test_line_rate t = new(name, env);
        test = t;
      end
      "credit_wrap": begin
        automatic tb_test_credit_wrap t = new(name, env);
        test = t;
      end
      "throughput": begin
        automatic tb_test_throughput t = new(name, env);
        test = t;
      end
      "retry_errors": begin
        automatic tb_test_retry_errors t = new(name, env);
        test = t;
      end
      "retry_wrap": begin
        automatic tb_test_retry_wrap t = new(name, env);
        test = t;
      end
      "retry_room": begin
        automatic tb_test_retry_room t = new(name, env);
        test = t;
      end
      "retry_link_drop": begin
        automatic tb_test_retry_link_drop t = new(name, env);
        test = t;
      end
      "throughput_saturated": begin
        automatic tb_test_throughput t = new(name, env, 1'b1);
        test = t;
      end
      "dep_order": begin
        automatic tb_test_dep_order t = new(name, env);
        test = t;
      end
      "early_end_link", "early_end_reset": begin
        automatic tb_test_early_end t = new(name, env);
        test = t;
      end
      "rx_idle_limit": begin
        automatic tb_test_rx_idle t = new(name, env);
        test = t;
      end
      "bank_pressure": begin
        automatic tb_test_bank_pressure t = new(name, env);
        test = t;
      end
      "pcs_stall": begin
        automatic tb_test_pcs_stall t = new(name, env);
        test = t;
      end
      "replay_in_flight": begin
        automatic tb_test_replay_in_flight t = new(name, env);
        test = t;
      end
      "reset_committed": begin
        automatic tb_test_reset_committed t = new(name, env);
        test = t;
      end
      "output_drop": begin
        automatic tb_test_output_drop t = new(name, env);
        test = t;
      end
      "alternate_outputs": begin
        automatic tb_test_alternate_outputs t = new(name, env);
        test = t;
      end
      "dep_fail": begin
        automatic tb_test_dep_fail t = new(name, env);
        test = t;
      end
      "bad_hdr_seq": begin
        automatic tb_test_bad_hdr_seq t = new(name, env);
        test = t;
      end
      "restart_flush": begin
        automatic tb_test_restart_flush t = new(name, env);
        test = t;
      end
      "init_ack_answer": begin
        automatic tb_test_init_ack_answer t = new(name, env);
        test = t;
      end
      "len_short": begin
        automatic tb_test_len_short t = new(name, env);
        test = t;
      end
      "ctl_neither": begin
        automatic tb_test_ctl_neither t = new(name, env);
        test = t;
      end
      "seq_after_write": begin
        automatic tb_test_seq_after_write t = new(name, env);
        test = t;
      end
      "flush_count": begin
        automatic tb_test_flush_count t = new(name, env);
        test = t;
      end
      "credit_backed", "credit_backed_32": begin
        automatic tb_test_credit_backed t = new(name, env);
        test = t;
      end
      "window_fourth": begin
        automatic tb_test_window_fourth t = new(name, env);
        test = t;
      end
      "window_reset": begin
        automatic tb_test_window_reset t = new(name, env);
        test = t;
      end
      "credit_starve": begin
        automatic tb_test_credit_starve t = new(name, env);
        test = t;
      end
      "rewind_storm": begin
        automatic tb_test_rewind_storm t = new(name, env);
        test = t;
      end
      "rewind_pair": begin
        automatic tb_test_rewind_pair t = new(name, env);
        test = t;
      end
      "held_reserve": begin
        automatic tb_test_held_reserve t = new(name, env);
        test = t;
      end
      "rewind_periodic", "rewind_periodic_held": begin
        automatic tb_test_rewind_periodic t = new(name, env);
        test = t;
      end
      "retire_pre_verdict": begin
        automatic tb_test_retire_verdict t = new(name, env);
        test = t;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    fork
      env.run();
    join_none
    test.run();
    $display("traffic signature %08h over %0d packets", env.sb.signature, env.sb.signed_packets);
    if (tb_report::errors != 0)
      $fatal(1, "TEST %s FAILED with %0d errors", name, tb_report::errors);
    $display("TEST %s PASSED", name);
    $finish;
  end
endmodule
