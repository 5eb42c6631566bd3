// Error count and the cycle counter shared by the classes
class tb_report;
  static int     errors      = 0;
  static longint cycle       = 0;
  static int     max_errors  = 20;
  static longint cycle_limit = 0;
  static int     trace_port = -1;

  static function void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= max_errors) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  static function void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Print link events of the port named by +trace
  static function void trace(int port, string msg);
    if (port == trace_port) $display("[%0d] trace %0d: %s", cycle, port, msg);
  endfunction
endclass
