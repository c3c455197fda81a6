// Unit bench for sig_lfsr: environments at CHANNELS 1, 16 and 32, selected by +channels=, each checked every
// cycle against the bitwise reference. Tests (+test=): example (the specification's figures), clear, reset,
// random.
module tb_sig_lfsr;
  import km_bench_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NUM_ENVS = 3;

  logic                           clk;
  logic            [NUM_ENVS-1:0] active;
  logic            [NUM_ENVS-1:0] done;
  longint unsigned                errors [NUM_ENVS];
  longint unsigned                checks [NUM_ENVS];

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  sl_env #(
      .CHANNELS(1)
  ) u_env_ch1 (
      .i_clk   (clk),
      .i_active(active[0]),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  sl_env #(
      .CHANNELS(16)
  ) u_env_ch16 (
      .i_clk   (clk),
      .i_active(active[1]),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  sl_env #(
      .CHANNELS(32)
  ) u_env_ch32 (
      .i_clk   (clk),
      .i_active(active[2]),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  initial begin
    int unsigned channels;
    int env_index;
    int unsigned seed = seed_arg();
    if (!$value$plusargs("channels=%d", channels)) channels = 16;
    void'($urandom(seed));
    env_index = (channels == 1) ? 0 : (channels == 16) ? 1 : (channels == 32) ? 2 : -1;
    $display("test %s seed %0d CHANNELS %0d", test_arg("random"), seed, channels);
    active = '0;
    if (env_index < 0) begin
      $display("CHANNELS %0d has no environment in this bench", channels);
      finish_verdict(1, 0);
    end
    active[env_index] = 1'b1;
    @(posedge clk);  // the environments have set their done flags to 0
    wait (done[env_index] === 1'b1);
    $display("checks: %0d", checks[env_index]);
    finish_verdict(errors[env_index], checks[env_index]);
  end

endmodule
