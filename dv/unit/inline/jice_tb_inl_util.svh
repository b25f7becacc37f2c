// Cycle count, error count, random helpers and the pass/fail line of the inline port test. Every
// check calls fail(); the test ends with final_report(), which prints "TEST PASSED" only when no
// check failed. After max_errors failures the simulation stops with "TEST FAILED".
class jice_tb_inl_util;

  static longint unsigned cycle      = 0;
  static int unsigned     errors     = 0;
  static int unsigned     max_errors = 20;

  static function void fail(string msg);
    errors++;
    $display("ERROR [cycle %0d]: %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED: %0d errors, stopping", errors);
      $finish;
    end
  endfunction

  static function void info(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  // Bus order to block order and back: byte i at bits [8i+7:8i] against byte 0 at [127:120]
  static function bit [127:0] bswap128(bit [127:0] x);
    bit [127:0] y;
    for (int unsigned i = 0; i < 16; i++) y[8*i+:8] = x[8*(15-i)+:8];
    return y;
  endfunction

  // 1 with probability pct percent
  static function bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  static function void final_report(string name);
    if (errors == 0) begin
      $display("TEST PASSED: %s (%0d cycles)", name, cycle);
    end else begin
      $display("TEST FAILED: %s: %0d errors", name, errors);
    end
  endfunction

endclass : jice_tb_inl_util
