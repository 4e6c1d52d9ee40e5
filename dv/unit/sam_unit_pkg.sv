// Shared helpers of the unit testbenches

package sam_unit_pkg;
  import sam_pkg::*;

  localparam int RANDOM_BITS = 1024;
  localparam int FIELD_POLYNOMIAL = 'h11d;

  typedef gf_t row_bytes_t[NUM_COLS];

  string unit_name = "unit";
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int error_limit = 20;
  bit stop_on_fail = 0;

  string case_name = "";
  int case_failed = 0;

  // name the test and read its seed
  // The seed is only read here. A testbench seeds its own generators with it, so that each
  // keeps the random stream it had.
  function automatic void unit_start(input string name);
    unit_name = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stop_on_fail = $test$plusargs("stop_on_fail");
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

    // The mutant runner asks for +stop_on_fail, because its verdict needs only the first failure
    if (stop_on_fail) begin
      $display("%s: %0d passed, %0d failed", unit_name, passed, failed);
      $fatal(1, "%s: stopped at the first failed check", unit_name);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      fail(what);
    end
  endfunction

  // compare a count or a value with its expected one
  function automatic void check_value(input longint actual, input longint expected,
                                      input string what);
    check(actual == expected, $sformatf("%s %0d, expected %0d", what, actual, expected));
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
  // The first draw lands in the top word of the width.
  function automatic logic [RANDOM_BITS-1:0] random_bits(input int width);
    logic [RANDOM_BITS-1:0] bits = '0;
    for (int i = 0; i < (width + 31) / 32; i++) begin
      bits = {bits[RANDOM_BITS-33:0], 32'($urandom())};
    end
    return bits;
  endfunction

  // The simulator draws the words of a concatenation from right to left, unlike random_bits.
  // The concatenation is kept, so that the testbenches that drew words this way keep their streams.
  function automatic word_t random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // field arithmetic from the polynomial, apart from the design tables
  gf_t field_exp[2*255];
  int field_log[256];
  bit field_ready = 1'b0;

  function automatic void field_build();
    int value = 1;
    for (int i = 0; i < 255; i++) begin
      field_exp[i] = gf_t'(value);
      field_exp[i+255] = gf_t'(value);
      field_log[value] = i;
      value = value << 1;
      if ((value & 'h100) != 0) value = value ^ FIELD_POLYNOMIAL;
    end
    field_log[0] = -1;
    field_ready  = 1'b1;
  endfunction

  // alpha to any power, negative ones included
  function automatic gf_t field_power(input int power);
    int reduced = power % 255;
    if (!field_ready) field_build();
    if (reduced < 0) reduced += 255;
    return field_exp[reduced];
  endfunction

  function automatic int field_logarithm(input gf_t value);
    if (!field_ready) field_build();
    return field_log[value];
  endfunction

  function automatic gf_t field_multiply(input gf_t a, input gf_t b);
    if (!field_ready) field_build();
    if (a == 0 || b == 0) return 0;
    return field_exp[field_log[a]+field_log[b]];
  endfunction

  // a divide by zero gives zero
  function automatic gf_t field_divide(input gf_t a, input gf_t b);
    if (!field_ready) field_build();
    if (a == 0 || b == 0) return 0;
    return field_exp[field_log[a]-field_log[b]+255];
  endfunction

  function automatic int bit_weight(input gf_t value);
    return $countones(value);
  endfunction

  // locators of the codes, with the extension row at zero
  function automatic gf_t column_locator(input int col);
    return field_power(NUM_COLS - 1 - col);
  endfunction

  function automatic gf_t row_locator(input int row);
    return (row == EXT_ROW) ? gf_t'(0) : field_power(EXT_ROW - 1 - row);
  endfunction

  // C1 row code
  // S1 and S2 straight from the definition, S2 in the upper byte
  function automatic logic [15:0] c1_syndromes(input row_bytes_t bytes);
    gf_t s1 = 0;
    gf_t s2 = 0;
    for (int col = 0; col < NUM_COLS; col++) begin
      s1 ^= field_multiply(bytes[col], column_locator(col));
      s2 ^= field_multiply(bytes[col], field_power(2 * (NUM_COLS - 1 - col)));
    end
    return {s2, s1};
  endfunction

  // random data bytes and the two parity bytes that zero both syndromes
  function automatic row_bytes_t random_c1_row();
    row_bytes_t bytes;
    gf_t d1 = 0;
    gf_t d2 = 0;
    gf_t parity;
    for (int col = 0; col < NUM_DATA_COLS; col++) begin
      bytes[col] = gf_t'($urandom);
      d1 ^= field_multiply(bytes[col], column_locator(col));
      d2 ^= field_multiply(bytes[col], field_power(2 * (NUM_COLS - 1 - col)));
    end
    parity = field_divide(d1 ^ d2, field_power(1) ^ field_power(2));
    bytes[NUM_COLS-2] = parity;
    bytes[NUM_COLS-1] = d1 ^ field_multiply(parity, field_power(1));
    return bytes;
  endfunction

endpackage
