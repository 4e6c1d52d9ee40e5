// Shared helpers of the unit testbenches

package sam_unit_pkg;

  localparam int RANDOM_BITS = 1024;

  string unit_name = "unit";
  int unsigned cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int error_limit = 20;

  string case_name = "";
  int case_failed = 0;

  // name the test and read its seed
  // The seed is only read here. A testbench seeds its own generators with it, so that each
  // keeps the random stream it had.
  function automatic void unit_start(input string name);
    unit_name = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("%s: seed %0d", unit_name, seed);
  endfunction

  // record checks
  function automatic void fail(input string what);
    failed++;
    if (failed <= error_limit && case_name != "") begin
      $display("%s: ERROR cycle %0d: %s: %s", unit_name, cycle, case_name, what);
    end else if (failed <= error_limit) begin
      $display("%s: ERROR cycle %0d: %s", unit_name, cycle, what);
    end else if (failed == error_limit + 1) begin
      $display("%s: more errors, not printed", unit_name);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      fail(what);
    end
  endfunction

  // report progress
  function automatic void report(input string phase);
    $display("%s: cycle %0d, %0d passed, %0d failed: %s", unit_name, cycle, passed, failed, phase);
  endfunction

  function automatic void case_begin(input string name);
    case_name   = name;
    case_failed = failed;
    $display("%s: cycle %0d, case %s", unit_name, cycle, name);
  endfunction

  function automatic void case_end();
    if (failed == case_failed) begin
      passed++;
      $display("%s: cycle %0d, case %s passed", unit_name, cycle, case_name);
    end else begin
      $display("%s: cycle %0d, case %s FAILED (%0d errors)", unit_name, cycle, case_name,
               failed - case_failed);
    end
  endfunction

  // stop a hung test
  // Every testbench reports a hang with the word watchdog, which the mutant runner reads as no kill.
  function automatic void watchdog_expired();
    $display("%s: %0d passed, %0d failed", unit_name, passed, failed + 1);
    $fatal(1, "%s: watchdog expired at cycle %0d", unit_name, cycle);
  endfunction

  // end with the verdict
  task automatic unit_finish();
    $display("%s: %0d passed, %0d failed", unit_name, passed, failed);
    if (failed != 0) begin
      $fatal(1, "%s: %0d checks failed", unit_name, failed);
    end
    $finish;
  endtask

  // draw stimulus
  // The first draw lands in the top word of the width, as in a concatenation of draws.
  function automatic logic [RANDOM_BITS-1:0] random_bits(input int width);
    logic [RANDOM_BITS-1:0] bits = '0;
    for (int i = 0; i < (width + 31) / 32; i++) begin
      bits = {bits[RANDOM_BITS-33:0], 32'($urandom())};
    end
    return bits;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
