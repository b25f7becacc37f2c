// Error counting and messages of the testbench.
//
// Every check of the environment reports through error(); the test ends with TEST FAILED when
// the count is nonzero. After max_errors the simulation stops at once, so a broken design does
// not flood the log. info() lines carry the simulation time.
class jice_env_report;

  static int unsigned errors     = 0;
  static int unsigned max_errors = 20;
  static bit          verbose    = 1'b0;

  static function void error(string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[%0t] %s", $time, msg);
  endfunction

  // One of two strings (a ternary of string literals would be padded to the longer one)
  static function string pick(bit cond, string a, string b);
    return cond ? a : b;
  endfunction

  // A check that compares two values and reports a mismatch with its name
  static function bit check_eq(string what, longint unsigned got, longint unsigned exp);
    if (got != exp) begin
      error($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
      return 1'b0;
    end
    return 1'b1;
  endfunction

endclass : jice_env_report
