// Rewinds behind held lanes
class tb_storm_traffic extends tb_traffic;
  int dlids[$];
  bit running;

  function new();
    running = 1'b1;
  endfunction

  // Sizes weighted to the shortest and the largest packets
  function int pick_size();
    int roll = $urandom_range(99, 0);
    if (roll < 35) return MIN_PKT_BYTES;
    if (roll < 70) return MAX_PKT_BYTES;
    return 4 * $urandom_range(MAX_PKT_BYTES / 4, MIN_PKT_BYTES / 4);
  endfunction

  virtual function int remaining();
    return running ? 1 : 0;
  endfunction

  // Keep every data lane two packets deep, so that only credit stops the host
  virtual function void refill(tb_host host, longint cycle);
    if (!running) return;
    for (int v = 0; v < NUM_DATA_VLS; v++) begin
      while (host.txq[v].size() < 2) begin
        int dlid = dlids[$urandom_range(dlids.size()-1, 0)];
        host.enqueue(make(host.port, host.lid, dlid, v, v, pick_size()));
      end
    end
  endfunction
endclass

class tb_test_rewind_storm extends tb_test;
  localparam int STORM_CYCLES = 80000;
  localparam int STEP = 25;
  localparam int POLL_PERIOD = 500;
  localparam int REPORT_PERIOD = 4000;

  // Output stalls and credit withheld downstream, in cycles
  localparam int RUN_MIN = 300;
  localparam int RUN_MAX = 3000;
  localparam int STALL_MIN = 100;
  localparam int STALL_MAX = 2500;
  localparam int WITHHOLD_MIN = 2000;
  localparam int WITHHOLD_MAX = 8000;
  localparam int WITHHOLD_MOST = 6;

  // CRC errors per mille toward the switch
  localparam int CRC_PM = 60;
  localparam int CRC_AFTER_LARGE_PM = 250;
  localparam int CRC_AFTER_BAD_PM = 300;
  localparam int REPLAY_CRC_PM = 40;

  // Credit a receiver may offer: on one VL at all, on one VL with the reset
  // RESERVED and SHARED_MAX, and over the data VLs with the reset MGMT_CELLS
  // out of the 896 cells that back credit, less the 140 kept with retry
  localparam int OFFER_MAX = 2047;
  localparam int RESERVED_CELLS = 80;
  localparam int VL_CELLS = RESERVED_CELLS + 128;
  localparam int CREDIT_CELLS = 896;
  localparam int VERDICT_CELLS = 140;
  localparam int MGMT_CELLS = 16;

  tb_storm_traffic sources[];
  bit stalled[];
  longint next_toggle[];
  longint withheld_until[][NUM_DATA_VLS];
  int refused[];
  bit offer_failed[];
  bit sum_failed;
  int stalls;
  int withholds;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function int data_cells();
    return CREDIT_CELLS - (env.retry_en ? VERDICT_CELLS : 0) - MGMT_CELLS;
  endfunction

  function int faults_put();
    int n = 0;
    foreach (env.host[p]) if (env.sb.faults[p].exists(FAULT_CRC)) n += env.sb.faults[p][FAULT_CRC];
    return n;
  endfunction

  function int replays();
    int n = 0;
    foreach (env.host[p]) n += env.host[p].replays;
    return n;
  endfunction

  function int withheld_now();
    int n = 0;
    foreach (withheld_until[q, v]) n += (withheld_until[q][v] != 0);
    return n;
  endfunction

  function int stalled_now();
    int n = 0;
    foreach (stalled[q]) n += stalled[q];
    return n;
  endfunction

  // Stop and start each output's PCS at random intervals
  function void step_stalls();
    foreach (stalled[q]) begin
      if (env.cycle < next_toggle[q]) continue;
      stalled[q] = !stalled[q];
      env.chan[q].ready_pct = stalled[q] ? 0 : 100;
      next_toggle[q] = env.cycle +
          (stalled[q] ? $urandom_range(STALL_MAX, STALL_MIN) : $urandom_range(RUN_MAX, RUN_MIN));
      stalls += stalled[q];
    end
  endfunction

  // Withhold credit downstream on a few outputs and VLs for long periods
  function void step_withholds();
    foreach (withheld_until[q, v]) begin
      if (withheld_until[q][v] == 0 || env.cycle < withheld_until[q][v]) continue;
      withheld_until[q][v] = 0;
      env.host[q].set_withhold(v, 1'b0);
    end
    if (withheld_now() < WITHHOLD_MOST && $urandom_range(99, 0) < 10) begin
      int q = $urandom_range(env.num_ports - 1, 0);
      int v = $urandom_range(NUM_DATA_VLS - 1, 0);
      if (withheld_until[q][v] == 0) begin
        withheld_until[q][v] = env.cycle + $urandom_range(WITHHOLD_MAX, WITHHOLD_MIN);
        env.host[q].set_withhold(v, 1'b1);
        withholds++;
      end
    end
  endfunction

  // No input may refuse a packet sent within its credit
  // The first refusals of each input fail the test and later ones are noted,
  // so that a failing run still reaches its drain and final counts.
  task check_refusals();
    for (int p = 0; p < env.num_ports; p++) begin
      bit [31:0] data;
      string what;
      env.apb.read(port_reg(p, PREG_DISC_COUNT + 20'(4 * DISC_NO_CREDIT)), data);
      if (int'(data) <= refused[p]) continue;
      what = $sformatf(
          "input %0d refused %0d packets sent within its advertised credit (DISC_NO_CREDIT %0d, %0d replays so far)",
          p,
          int'(data) - refused[p],
          data,
          env.host[p].replays
      );
      if (refused[p] == 0) tb_report::fail(what);
      else tb_report::note({name, ": ", what});
      refused[p] = int'(data);
    end
  endtask

  // No input may offer more credit than it has cells for
  // Each input fails once for one VL, and the inputs fail once together for the sum.
  function void check_offers();
    string over = "";
    int worst = 0;
    foreach (env.host[p]) begin
      string what = "";
      int sum = env.host[p].offer_peak_sum;
      foreach (env.host[p].offer_peak[v]) begin
        int peak = env.host[p].offer_peak[v];
        if (peak > OFFER_MAX)
          what = $sformatf("%0d blocks of credit on vl %0d, more than %0d", peak, v, OFFER_MAX);
        else if (peak > VL_CELLS && what == "")
          what = $sformatf(
              "%0d blocks of credit on vl %0d, more than its %0d cells", peak, v, VL_CELLS
          );
      end
      if (what != "" && !offer_failed[p]) begin
        tb_report::fail($sformatf("input %0d offered %s", p, what));
        offer_failed[p] = 1'b1;
      end
      if (sum > data_cells()) begin
        over = {over, $sformatf(" %0d", p)};
        if (sum > worst) worst = sum;
      end
    end
    if (over != "" && !sum_failed) begin
      tb_report::fail($sformatf(
                      "inputs%s offered up to %0d blocks of credit over their data VLs, more than the %0d cells that back them",
                      over,
                      worst,
                      data_cells()
                      ));
      sum_failed = 1'b1;
    end
  endfunction

  // Every credit comes back once the switch is empty
  function void check_returned();
    string short = "";
    int sum_low = 1_000_000;
    int sum_high = 0;
    foreach (env.host[p]) begin
      int sum = 0;
      string lanes = "";
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        int free = env.host[p].credit_free(v);
        sum += free;
        lanes = {lanes, $sformatf(" %0d", free)};
        if (free < RESERVED_CELLS || free > VL_CELLS)
          tb_report::fail($sformatf(
                          "input %0d offers %0d blocks of credit on vl %0d when empty, not %0d to %0d",
                          p,
                          free,
                          v,
                          RESERVED_CELLS,
                          VL_CELLS
                          ));
      end
      tb_report::note($sformatf("%s: input %0d offers%s when empty, %0d in all", name, p, lanes, sum
                      ));
      if (sum != data_cells()) short = {short, $sformatf(" %0d", p)};
      if (sum < sum_low) sum_low = sum;
      if (sum > sum_high) sum_high = sum;
    end
    if (short != "")
      tb_report::fail($sformatf(
                      "inputs%s offer %0d to %0d blocks of credit when empty, not the %0d cells that back credit",
                      short,
                      sum_low,
                      sum_high,
                      data_cells()
                      ));
  endfunction

  task report(string phase);
    int waiting = 0;
    foreach (env.host[p]) waiting += env.host[p].queued();
    tb_report::note($sformatf(
                    "%s: %s, %0d injected, %0d delivered, %0d outstanding, %0d queued at hosts, %0d CRC errors, %0d replays, %0d outputs stalled, %0d VLs withheld",
                    name,
                    phase,
                    env.sb.total_injected,
                    env.sb.total_delivered,
                    env.sb.pending.num(),
                    waiting,
                    faults_put(),
                    replays(),
                    stalled_now(),
                    withheld_now()
                    ));
  endtask

  virtual task run();
    int n = env.num_ports;
    longint storm_start;
    longint next_poll;
    longint next_report;
    tb_report::cycle_limit = 400000;
    sources = new[n];
    stalled = new[n];
    next_toggle = new[n];
    withheld_until = new[n];
    refused = new[n];
    offer_failed = new[n];
    stalls = 0;
    withholds = 0;
    sum_failed = 1'b0;
    start(0);

    // Send every host to every other at full credit, with CRC errors
    for (int p = 0; p < n; p++) begin
      sources[p] = new();
      for (int q = 0; q < n; q++) if (q != p) sources[p].dlids.push_back(lid_of(q));
      env.host[p].source = sources[p];
      env.host[p].crc_pm = CRC_PM;
      env.host[p].crc_after_large_pm = CRC_AFTER_LARGE_PM;
      env.host[p].crc_after_bad_pm = CRC_AFTER_BAD_PM;
      if (env.host[p].retry) env.chan[p].replay_crc_pm = REPLAY_CRC_PM;
      stalled[p] = 1'b0;
      next_toggle[p] = env.cycle + $urandom_range(RUN_MAX, 0);
      for (int v = 0; v < NUM_DATA_VLS; v++) withheld_until[p][v] = 0;
      refused[p] = 0;
      offer_failed[p] = 1'b0;
    end
    env.ctl_gap_limit += STALL_MAX;
    storm_start = env.cycle;
    tb_report::note($sformatf(
                    "%s: %0d hosts at full credit on every VL, CRC errors %0d, %0d behind a largest packet and %0d behind a bad one per mille, %0d on replays, retry %0d",
                    name,
                    n,
                    CRC_PM,
                    CRC_AFTER_LARGE_PM,
                    CRC_AFTER_BAD_PM,
                    env.host[0].retry ? REPLAY_CRC_PM : 0,
                    env.host[0].retry
                    ));

    // Stall outputs and withhold credit while the rewinds come
    next_poll   = storm_start + POLL_PERIOD;
    next_report = storm_start + REPORT_PERIOD;
    while (env.cycle - storm_start < STORM_CYCLES) begin
      step_stalls();
      step_withholds();
      env.wait_cycles(STEP);
      if (env.cycle >= next_poll) begin
        check_refusals();
        check_offers();
        next_poll += POLL_PERIOD;
      end
      if (env.cycle >= next_report) begin
        report("storm");
        next_report += REPORT_PERIOD;
      end
    end
    tb_report::note(
        $sformatf(
        "%s: storm over after %0d output stalls and %0d withheld VLs", name, stalls, withholds));

    // Release everything and drain
    foreach (env.host[p]) begin
      sources[p].running = 1'b0;
      env.host[p].crc_pm = 0;
      env.host[p].crc_after_large_pm = 0;
      env.host[p].crc_after_bad_pm = 0;
      env.chan[p].replay_crc_pm = 0;
      env.chan[p].ready_pct = 100;
      stalled[p] = 1'b0;
      for (int v = 0; v < NUM_DATA_VLS; v++) begin
        env.host[p].set_withhold(v, 1'b0);
        withheld_until[p][v] = 0;
      end
    end
    env.drain();
    check_refusals();
    check_offers();
    report("drained");
    if (faults_put() == 0 || (env.host[0].retry && replays() == 0) || stalls == 0 || withholds == 0)
      tb_report::fail("the storm put no CRC error, replay, stall or withheld VL on the switch");
    check_returned();
    env.final_check();
    env.print_hosts();
  endtask
endclass
