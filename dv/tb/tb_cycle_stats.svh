// Cycle accounting of outputs and inputs
// Every state is taken from the port pins and the hosts, so the accounting
// does not depend on the design's internal names.
class tb_cycle_stats;
  typedef enum int {
    OUT_SENT,
    OUT_CTL,
    OUT_PCS_WAIT,
    OUT_GAP_IN_PACKET,
    OUT_IDLE,
    NUM_OUT_STATES
  } out_state_e;

  typedef enum int {
    IN_DATA,
    IN_CTL,
    IN_GAP_IN_PACKET,
    IN_WAIT,
    IN_IDLE,
    NUM_IN_STATES
  } in_state_e;

  static bit     on                                         = 1'b0;
  static longint cycles;
  static longint out_count    [MAX_PORTS] [NUM_OUT_STATES];
  static longint in_count     [MAX_PORTS] [ NUM_IN_STATES];
  static bit     out_in_packet[MAX_PORTS];

  // Last commit to each output and the last fall of its link, kept also while counting is off
  static longint last_commit  [MAX_PORTS];
  static longint link_fall    [MAX_PORTS];
  static bit     link_was_up  [MAX_PORTS];

  static function void note_output(int p, longint cycle, bit commit, bit link_up);
    if (commit) last_commit[p] = cycle;
    if (link_was_up[p] && !link_up) link_fall[p] = cycle;
    link_was_up[p] = link_up;
  endfunction

  static function void clear();
    cycles = 0;
    foreach (out_count[p, s]) out_count[p][s] = 0;
    foreach (in_count[p, s]) in_count[p][s] = 0;
  endfunction

  // Classify one output's cycle from its pins
  static function void sample_out(int p, bit valid, bit ready, bit ctl, bit last);
    out_state_e state;
    if (valid && ready && !ctl) state = OUT_SENT;
    else if (valid && ready) state = OUT_CTL;
    else if (valid) state = OUT_PCS_WAIT;
    else if (out_in_packet[p]) state = OUT_GAP_IN_PACKET;
    else state = OUT_IDLE;
    if (valid && ready && !ctl) out_in_packet[p] = !last;
    if (!on) return;
    if (p == 0) cycles++;
    out_count[p][state]++;
  endfunction

  // Classify one input's cycle from the beat its host drove
  static function void sample_in(int p, bit valid, bit ctl, bit in_packet, bit waiting);
    in_state_e state;
    if (!on) return;
    if (valid && !ctl) state = IN_DATA;
    else if (valid) state = IN_CTL;
    else if (in_packet) state = IN_GAP_IN_PACKET;
    else if (waiting) state = IN_WAIT;
    else state = IN_IDLE;
    in_count[p][state]++;
  endfunction

  static function string pct(longint n);
    return $sformatf("%5.1f", (cycles == 0) ? 0.0 : 100.0 * real'(n) / real'(cycles));
  endfunction

  // Print every port's row and the mean over the ports, in percent of the window
  static function void print(string name, int num_ports);
    string  line;
    longint total;
    tb_report::note($sformatf(
                    "%s: cycle accounting over %0d cycles, percent of cycles", name, cycles));
    tb_report::note($sformatf("%s: output  sent   ctl   pcs  ingap  idle", name));
    for (int p = 0; p <= num_ports; p++) begin
      line = "";
      for (int s = 0; s < NUM_OUT_STATES; s++) begin
        total = 0;
        if (p == num_ports) for (int q = 0; q < num_ports; q++) total += out_count[q][s];
        else total = out_count[p][s];
        line = {line, " ", pct((p == num_ports) ? total / num_ports : total)};
      end
      tb_report::note($sformatf(
                      "%s: %6s %s", name, (p == num_ports) ? "mean" : $sformatf("%0d", p), line));
    end
    tb_report::note($sformatf("%s: input   data   ctl  ingap  wait  idle", name));
    for (int p = 0; p <= num_ports; p++) begin
      line = "";
      for (int s = 0; s < NUM_IN_STATES; s++) begin
        total = 0;
        if (p == num_ports) for (int q = 0; q < num_ports; q++) total += in_count[q][s];
        else total = in_count[p][s];
        line = {line, " ", pct((p == num_ports) ? total / num_ports : total)};
      end
      tb_report::note($sformatf(
                      "%s: %6s %s", name, (p == num_ports) ? "mean" : $sformatf("%0d", p), line));
    end
  endfunction
endclass
