// Helpers shared by the unit benches: +seed/+test plusargs, a 64-bit xorshift generator for benches that keep
// their own random stream apart from $urandom, and the pass/fail verdict line the test runner reads.
package km_bench_pkg;

  // +seed=N, 1 when absent
  function automatic int unsigned seed_arg();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // +test=NAME, default_name when absent
  function automatic string test_arg(string default_name);
    string name;
    if (!$value$plusargs("test=%s", name)) name = default_name;
    return name;
  endfunction

  // Xorshift (13, 7, 17) on 64 bits; each bench or environment seeds its own from +seed and a constant of its
  // own, and the first eight words are dropped so that nearby seeds do not start alike.
  class km_xorshift;
    longint unsigned state;

    function new(longint unsigned initial_state);
      state = initial_state;
      repeat (8) void'(rnd32());
    endfunction

    function int unsigned rnd32();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0];
    endfunction

    // uniform in low..high, both included
    function int unsigned urange(int unsigned low, int unsigned high);
      return low + (rnd32() % (high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return (rnd32() % 100) < percent;
    endfunction
  endclass

  // The verdict: TEST PASSED only with no error and at least one check; otherwise TEST FAILED and a non-zero exit.
  task automatic finish_verdict(longint unsigned errors, longint unsigned checks);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors, %0d checks", errors, checks);
    end
  endtask

endpackage
