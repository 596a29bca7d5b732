// Test selection, failure count and final line of the unit testbenches.
package tev_tb_report_pkg;

  string test;  // +TEST
  string test_name;  // +TEST_NAME, the name in the PASS or FAIL line
  int unsigned seed;  // +SEED
  int unsigned fail_count;
  string first_failure;

  // PLUSARGS
  // Without +TEST_NAME the name is the prefix followed by the test.
  function automatic void start(string default_test, string prefix);
    if (!$value$plusargs("TEST=%s", test)) test = default_test;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = {prefix, test};
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
  endfunction

  // Cycle limit of the watchdog, which +WATCHDOG overrides
  function automatic int unsigned watchdog_cycles(int unsigned cycles);
    int unsigned limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = cycles;
    return limit;
  endfunction

  // RANDOM CHOICES
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // FAILURES
  // The FAIL line carries the first reason. Only the first few errors are printed, so a
  // check that fails in every cycle does not flood the log.
  localparam int unsigned ShownErrors = 20;

  function automatic void error(string reason);
    if (fail_count == 0) first_failure = reason;
    fail_count++;
    if (fail_count <= ShownErrors) $display("ERROR at %0t: %s", $time, reason);
  endfunction

  // Both values are widened to 64 bits before an operator in the call applies, so an
  // inverted 32-bit constant must be passed as a named 32-bit value.
  function automatic void check(string what, logic [63:0] actual, logic [63:0] expected);
    if (actual !== expected) error($sformatf("%s: got %0h, expected %0h", what, actual, expected));
  endfunction

  function automatic void finish_test();
    if (fail_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_failure);
      $fatal(1, "%0d failures", fail_count);
    end
  endfunction

  function automatic void fail(string reason);
    error(reason);
    finish_test();
  endfunction

endpackage
