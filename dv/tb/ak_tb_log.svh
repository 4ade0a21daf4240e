// =============================================================================
// ak_tb_log.svh : testbench messages and error count
// =============================================================================

class ak_tb_log;

  static int    errors;
  static int    checks;
  static int    max_errors = 20;
  static string test_name  = "";

  static function void info(string text);
    $display("[%0t] %s", $time, text);
  endfunction

  static function void error(string text);
    errors++;
    $display("[%0t] ERROR %s", $time, text);
    if (errors >= max_errors) begin
      $fatal(1, "too many errors (%0d)", errors);
    end
  endfunction

  static function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // One line that a log search can find, then the exit status
  static function void summary(string seed_name);
    if (errors == 0 && checks > 0) begin
      $display("TB RESULT %s seed=%s PASS checks=%0d", test_name, seed_name, checks);
    end else begin
      $display("TB RESULT %s seed=%s FAIL errors=%0d checks=%0d", test_name, seed_name, errors,
               checks);
      $error("test %s failed", test_name);
    end
  endfunction

endclass
