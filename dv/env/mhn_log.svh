// ============================================================================
// mhn_log.svh  Error counting and messages of the testbench
// ============================================================================

class mhn_log;

  static int          errors     = 0;
  static int          error_stop = 20;
  static int unsigned cycle      = 0;
  static int          verbose    = 0;

  static function void error(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
    if (errors >= error_stop) begin
      $fatal(1, "[%0d] stopping after %0d errors", cycle, errors);
    end
  endfunction

  static function void fatal(string text);
    $fatal(1, "[%0d] %s", cycle, text);
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  static function void debug(string text);
    if (verbose > 0) $display("[%0d] %s", cycle, text);
  endfunction

endclass
