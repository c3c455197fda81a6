// Unit-bench clock and cycle watchdog: a test that has not ended after WATCHDOG_CYCLES clock cycles fails.
// The clock is two-state and the bench's clock variable should be too: with random initial values a four-state
// clock could show a falling edge at time 0, one that processes of other modules would see.
module km_bench_clock #(
    parameter int unsigned HALF_PERIOD     = 5,
    parameter int unsigned WATCHDOG_CYCLES = 100000
) (
    output bit o_clk
);

  initial begin
    o_clk = 1'b0;
    forever #(HALF_PERIOD) o_clk = !o_clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge o_clk);
    $display("watchdog: %0d cycles without an end of test", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
