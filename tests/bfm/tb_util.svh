// Shared unit-testbench utilities, included inside a module: the +seed=N
// plusarg, the xorshift32 generator, failure and check counting, cover points
// that fail at zero, and the closing PASS/FAIL line with its counts.

  int unsigned rng_state;
  string tb_name = "tb";  // set by the including module, printed after FAIL/PASS
  int n_errors = 0;
  int n_checks = 0;  // comparisons of the design against an expected value
  int n_covers = 0;
  int n_fail_lines = 0;
  int fail_stop_at = 0;  // stop the run at this many errors (0: run on)

  function automatic int read_seed();
    int seed_val;
    if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
    return seed_val;
  endfunction

  // Set by its declaration, before any initial block runs (rng_init sets the
  // same value again).
  int seed = read_seed();

  // State = base ^ (seed * seed_mult) ^ salt; zero is xorshift's fixed point.
  task automatic rng_init(input int unsigned base, input int unsigned seed_mult,
                          input int unsigned salt);
    seed = read_seed();
    rng_state = base ^ (seed * seed_mult) ^ salt;
    if (rng_state == 0) rng_state = 1;
  endtask

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // Reduction XOR is X when any bit is X or Z (Icarus 13 mis-evaluates
  // $isunknown of a concatenation).
  function automatic bit has_x(input logic [127:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic tb_finish();
    if (n_errors == 0 && n_checks == 0) begin
      $display("FAIL %s seed %0d: no check ran", tb_name, seed);
      $fatal(1, "no check ran");
    end else if (n_errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors, %0d checks, %0d cover points", tb_name, seed,
               n_errors, n_checks, n_covers);
      $fatal(1, "test failed");
    end
    $display("PASS %s seed %0d: %0d checks, %0d cover points", tb_name, seed, n_checks, n_covers);
    $finish;
  endtask

  task automatic fail(input string msg);
    n_errors = n_errors + 1;
    if (n_fail_lines < 20) $display("FAIL %s t=%0t: %s", tb_name, $time, msg);
    n_fail_lines = n_fail_lines + 1;
    if (fail_stop_at > 0 && n_errors >= fail_stop_at) begin
      $display("FAIL %s: stopped after %0d errors", tb_name, n_errors);
      tb_finish();
    end
  endtask

  // A condition the run cannot continue after (watchdog, timeout).
  task automatic fail_stop(input string msg);
    fail(msg);
    tb_finish();
  endtask

  task automatic check_ok(input bit ok, input string msg);
    n_checks = n_checks + 1;
    if (!ok) fail(msg);
  endtask

  // Cover point: printed, and a count of zero fails the test.
  task automatic cover_point(input string name, input longint count);
    $display("COVER %-32s %0d", name, count);
    n_covers = n_covers + 1;
    if (count == 0) fail($sformatf("cover point %s never hit", name));
  endtask
