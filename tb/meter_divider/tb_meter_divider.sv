// Unit bench for meter_divider at two parameter sets, run side by side on one clock: CHANNELS 4 at the default
// CLK_HZ, and the most channels (8) at the largest CLK_HZ (2^29 - 1). Tests (+test=): random (default), corners,
// allreq, overrun, reset; each starts from a random initial state with a reset.
module tb_meter_divider;
  import km_bench_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 150000;

  bit clk;
  bit done_wide;
  bit done_eight;
  longint unsigned errors_wide;
  longint unsigned errors_eight;
  longint unsigned checks_wide;
  longint unsigned checks_eight;

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  mdiv_env #(
      .CHANNELS(4),
      .CLK_HZ  (400_000_000),
      .ENV_ID  (0)
  ) u_env_wide (
      .i_clk   (clk),
      .o_done  (done_wide),
      .o_errors(errors_wide),
      .o_checks(checks_wide)
  );

  mdiv_env #(
      .CHANNELS(8),
      .CLK_HZ  (536_870_911),
      .ENV_ID  (1)
  ) u_env_eight (
      .i_clk   (clk),
      .o_done  (done_eight),
      .o_errors(errors_eight),
      .o_checks(checks_eight)
  );

  initial begin
    $display("test %s seed %0d", test_arg("random"), seed_arg());
    wait (done_wide && done_eight);
    $display("checks: %0d, errors: %0d", checks_wide + checks_eight, errors_wide + errors_eight);
    finish_verdict(errors_wide + errors_eight, checks_wide + checks_eight);
  end

endmodule
