// Reset check counters
`timescale 1ns / 1ps

package gate_reset_pkg;
  int unsigned samples = 0;
  int unsigned unknown = 0;
  int unsigned cycle = 0;

  // Report the first unknown values of a run
  function automatic void note_unknown(string name);
    unknown++;
    if (unknown <= 20) begin
      $display("gate_reset: cycle %0d after reset, %s holds x or z", cycle, name);
    end
  endfunction

  function automatic void tabulate(string name, int unsigned group_samples, int unsigned group_unknown);
    $display("gate_reset: %s, %0d samples, %0d unknown", name, group_samples, group_unknown);
  endfunction
endpackage
