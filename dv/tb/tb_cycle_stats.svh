// Cycle accounting of outputs and inputs
// The testbench module samples the design through hierarchical probes and calls
// the sample functions every cycle while counting is on.
class tb_cycle_stats;
  typedef enum int {
    OUT_SENT,
    OUT_CTL,
    OUT_PCS_WAIT,
    OUT_GAP_IN_PACKET,
    OUT_STARTED,
    OUT_QUEUED,
    OUT_EMPTY,
    NUM_OUT_STATES
  } out_state_e;

  typedef enum int {
    IN_ISSUE,
    IN_ENGINE_WAIT,
    IN_QUEUED,
    IN_IDLE,
    NUM_IN_STATES
  } in_state_e;

  typedef enum int {
    WIN_EMPTY,
    WIN_NO_REQUEST,
    WIN_UNMATCHED,
    WIN_REFUSED_SLOT,
    WIN_REFUSED_IN_QUEUE,
    WIN_REFUSED_OUT_QUEUE,
    WIN_REFUSED_CREDIT,
    WIN_REFUSED_REPLAY,
    WIN_REFUSED_OTHER,
    WIN_COMMIT_ROUND,
    WIN_COMMIT_EXPRESS,
    NUM_WIN_STATES
  } win_state_e;

  static bit     on = 1'b0;
  static longint cycles;
  static longint out_count[MAX_PORTS][NUM_OUT_STATES];
  static longint in_count[MAX_PORTS][NUM_IN_STATES];
  static longint win_count[MAX_PORTS][NUM_WIN_STATES];
  static longint in_queue_sum[MAX_PORTS];
  static longint out_queue_sum[MAX_PORTS];
  static bit     in_packet[MAX_PORTS];

  // Last commit to each output and the last fall of its link, kept also while counting is off
  static longint last_commit[MAX_PORTS];
  static longint link_fall[MAX_PORTS];
  static bit     link_was_up[MAX_PORTS];

  static function void note_output(int p, longint cycle, bit commit, bit link_up);
    if (commit) last_commit[p] = cycle;
    if (link_was_up[p] && !link_up) link_fall[p] = cycle;
    link_was_up[p] = link_up;
  endfunction

  static function void clear();
    cycles = 0;
    foreach (out_count[p, s]) out_count[p][s] = 0;
    foreach (in_count[p, s]) in_count[p][s] = 0;
    foreach (win_count[p, s]) win_count[p][s] = 0;
    foreach (in_queue_sum[p]) begin
      in_queue_sum[p]  = 0;
      out_queue_sum[p] = 0;
    end
  endfunction

  // Classify one output's cycle, first matching state first
  static function void sample_out(int p, bit valid, bit ready, bit packet, bit last, bit busy,
                                  bit in_flight, int queued);
    out_state_e state;
    if (valid && ready && packet) state = OUT_SENT;
    else if (valid && ready) state = OUT_CTL;
    else if (valid) state = OUT_PCS_WAIT;
    else if (in_packet[p]) state = OUT_GAP_IN_PACKET;
    else if (busy || in_flight) state = OUT_STARTED;
    else if (queued != 0) state = OUT_QUEUED;
    else state = OUT_EMPTY;
    if (valid && ready && packet) in_packet[p] = !last;
    if (!on) return;
    if (p == 0) cycles++;
    out_count[p][state]++;
    out_queue_sum[p] += queued;
  endfunction

  // Classify one input's read engine and its window and commit stage
  static function void sample_in(int p, bit issue, bit busy, int queued, bit live, bit request,
                                 bit match, bit commit, bit express, bit slot_ok, bit in_room,
                                 bit out_room, bit fit, bit replay_short);
    in_state_e  engine;
    win_state_e window;
    if (!on) return;
    if (issue) engine = IN_ISSUE;
    else if (busy) engine = IN_ENGINE_WAIT;
    else if (queued != 0) engine = IN_QUEUED;
    else engine = IN_IDLE;
    if (commit) window = express ? WIN_COMMIT_EXPRESS : WIN_COMMIT_ROUND;
    else if (match && !slot_ok) window = WIN_REFUSED_SLOT;
    else if (match && !in_room) window = WIN_REFUSED_IN_QUEUE;
    else if (match && !out_room) window = WIN_REFUSED_OUT_QUEUE;
    else if (match && !fit) window = replay_short ? WIN_REFUSED_REPLAY : WIN_REFUSED_CREDIT;
    else if (match) window = WIN_REFUSED_OTHER;
    else if (request) window = WIN_UNMATCHED;
    else if (live) window = WIN_NO_REQUEST;
    else window = WIN_EMPTY;
    in_count[p][engine]++;
    win_count[p][window]++;
    in_queue_sum[p] += queued;
  endfunction

  static function string pct(longint n);
    return $sformatf("%5.1f", (cycles == 0) ? 0.0 : 100.0 * real'(n) / real'(cycles));
  endfunction

  // Print every port's row and the mean over the ports, in percent of the window
  static function void print(string name, int num_ports);
    string line;
    longint total;
    tb_report::note($sformatf("%s: cycle accounting over %0d cycles, percent of cycles", name,
                              cycles));
    tb_report::note($sformatf(
                    "%s: output  sent   ctl   pcs  ingap started queued empty | mean queue", name));
    for (int p = 0; p <= num_ports; p++) begin
      line = "";
      for (int s = 0; s < NUM_OUT_STATES; s++) begin
        total = 0;
        if (p == num_ports) for (int q = 0; q < num_ports; q++) total += out_count[q][s];
        else total = out_count[p][s];
        line = {line, " ", pct((p == num_ports) ? total / num_ports : total)};
      end
      total = 0;
      if (p == num_ports) for (int q = 0; q < num_ports; q++) total += out_queue_sum[q];
      else total = out_queue_sum[p];
      tb_report::note($sformatf("%s: %6s %s | %.2f", name,
                                (p == num_ports) ? "mean" : $sformatf("%0d", p), line,
                                real'(total) / real'((p == num_ports) ? num_ports * cycles : cycles)));
    end
    tb_report::note($sformatf(
                    "%s: input  issue  wait queued  idle | wempty noreq unmatch r-slot r-inq r-outq r-cred r-repl r-other c-round c-exp | mean queue",
                    name));
    for (int p = 0; p <= num_ports; p++) begin
      line = "";
      for (int s = 0; s < NUM_IN_STATES; s++) begin
        total = 0;
        if (p == num_ports) for (int q = 0; q < num_ports; q++) total += in_count[q][s];
        else total = in_count[p][s];
        line = {line, " ", pct((p == num_ports) ? total / num_ports : total)};
      end
      line = {line, " |"};
      for (int s = 0; s < NUM_WIN_STATES; s++) begin
        total = 0;
        if (p == num_ports) for (int q = 0; q < num_ports; q++) total += win_count[q][s];
        else total = win_count[p][s];
        line = {line, " ", pct((p == num_ports) ? total / num_ports : total)};
      end
      total = 0;
      if (p == num_ports) for (int q = 0; q < num_ports; q++) total += in_queue_sum[q];
      else total = in_queue_sum[p];
      tb_report::note($sformatf("%s: %5s %s | %.2f", name,
                                (p == num_ports) ? "mean" : $sformatf("%0d", p), line,
                                real'(total) / real'((p == num_ports) ? num_ports * cycles : cycles)));
    end
  endfunction
endclass
