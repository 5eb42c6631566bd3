// Two-switch testbench
// Each switch has 16 host ports and four ports to the other switch, 20 in
// all, which is the smallest size that carries the four links beside 16 hosts.
module tb_fabric #(
    parameter int NUM_PORTS   = 20,
    parameter bit ADAPTIVE_EN = 1,
    parameter bit RETRY_EN    = 1
);
  import iw_pkg::*;
  import tb_switch_pkg::*;
  import tb_fabric_pkg::*;

  localparam time HALF_PERIOD = 1111ps;
  localparam int HOSTS = 16;
  localparam int LINKS = NUM_PORTS - HOSTS;

  logic clk;

  tb_apb_if apb_if[2] (.clk(clk));
  tb_port_if port_if[2*NUM_PORTS] (.clk(clk));
  virtual tb_apb_if apb_vif[2];
  virtual tb_port_if port_vif[2*NUM_PORTS];

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Switches under test
  for (genvar s = 0; s < 2; s++) begin : g_switch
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

    iw_switch #(
        .NUM_PORTS  (NUM_PORTS),
        .ADAPTIVE_EN(ADAPTIVE_EN),
        .RETRY_EN   (RETRY_EN)
    ) dut (
        .i_clk     (clk),
        .i_rst_n   (apb_if[s].rst_n),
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
        .i_psel    (apb_if[s].psel),
        .i_penable (apb_if[s].penable),
        .i_pwrite  (apb_if[s].pwrite),
        .i_paddr   (apb_if[s].paddr),
        .i_pwdata  (apb_if[s].pwdata),
        .o_prdata  (apb_if[s].prdata),
        .o_pready  (apb_if[s].pready),
        .o_pslverr (apb_if[s].pslverr),
        .o_irq     (apb_if[s].irq)
    );

    // Port pins to their interfaces
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign rx_valid[p] = port_if[s*NUM_PORTS+p].rx_valid;
      assign rx_start[p] = port_if[s*NUM_PORTS+p].rx_start;
      assign rx_end[p] = port_if[s*NUM_PORTS+p].rx_end;
      assign rx_bytes[p] = port_if[s*NUM_PORTS+p].rx_bytes;
      assign rx_data[p] = port_if[s*NUM_PORTS+p].rx_data;
      assign link_up[p] = port_if[s*NUM_PORTS+p].link_up;
      assign tx_ready[p] = port_if[s*NUM_PORTS+p].tx_ready;
      assign port_if[s*NUM_PORTS+p].tx_valid = tx_valid[p];
      assign port_if[s*NUM_PORTS+p].tx_start = tx_start[p];
      assign port_if[s*NUM_PORTS+p].tx_end = tx_end[p];
      assign port_if[s*NUM_PORTS+p].tx_bytes = tx_bytes[p];
      assign port_if[s*NUM_PORTS+p].tx_data = tx_data[p];
    end
  end

  // Hand the interfaces to the classes
  for (genvar i = 0; i < 2 * NUM_PORTS; i++) begin : g_vif
    initial port_vif[i] = port_if[i];
  end
  for (genvar s = 0; s < 2; s++) begin : g_apb_vif
    initial apb_vif[s] = apb_if[s];
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (tb_report::cycle_limit > 0 && apb_if[0].cycle > tb_report::cycle_limit)
      $fatal(1, "watchdog: test ran past %0d cycles", tb_report::cycle_limit);
  end

  // Run the test named by +test
  initial begin
    string name;
    int unsigned seed;
    int host_retry;
    tb_fabric_env env;
    tb_fabric_test test;
    if (!$value$plusargs("test=%s", name)) name = "fabric_mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", tb_report::trace_port)) tb_report::trace_port = -1;
    if (!$value$plusargs("max_errors=%d", tb_report::max_errors)) tb_report::max_errors = 20;
    process::self().srandom(seed);
    $display("tb_fabric: test %s, seed %0d, 2 switches of %0d ports, adaptive %0d, retry %0d", name,
             seed, NUM_PORTS, ADAPTIVE_EN, RETRY_EN);
    #2ps;
    env = new(NUM_PORTS, HOSTS, ADAPTIVE_EN, RETRY_EN, apb_vif[0], apb_vif[1]);
    for (int h = 0; h < 2 * HOSTS; h++) env.set_host_if(h, port_vif[(h / HOSTS) * NUM_PORTS + h % HOSTS]);
    for (int i = 0; i < LINKS; i++) env.make_link(i, port_vif[HOSTS+i], port_vif[NUM_PORTS+HOSTS+i]);

    if ($value$plusargs("host_retry=%d", host_retry)) begin
      foreach (env.host[h]) env.host[h].retry = (host_retry != 0);
      $display("tb_fabric: hosts run with retry %0d", host_retry);
    end
    case (name)
      "fabric_mixed": begin
        automatic tb_test_fabric_mixed t = new(name, env);
        test = t;
      end
      "fabric_spread": begin
        automatic tb_test_fabric_spread t = new(name, env, 1'b0);
        test = t;
      end
      "fabric_periodic": begin
        automatic tb_test_fabric_spread t = new(name, env, 1'b1);
        test = t;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    fork
      env.run();
    join_none
    test.run();
    $display("traffic signature %08h over %0d packets", env.sb.signature, env.sb.signed_packets);
    if (tb_report::errors != 0) $fatal(1, "TEST %s FAILED with %0d errors", name, tb_report::errors);
    $display("TEST %s PASSED", name);
    $finish;
  end
endmodule
