// Unit bench for sig_frontend (with a sig_gate behind it for the rate target): environments at CHANNELS 16 /
// FILTER_LEN 3, CHANNELS 1 / FILTER_LEN 2 and CHANNELS 32 / FILTER_LEN 8, selected by +channels= and
// +filter_len=. Tests (+test=): random (default), glitch, polarity, offset, reset, bound, registers.
module tb_sig_frontend;
  import km_bench_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NUM_ENVS = 3;

  logic                           clk;
  logic            [NUM_ENVS-1:0] active;
  logic            [NUM_ENVS-1:0] done;
  longint unsigned                errors [NUM_ENVS];
  longint unsigned                checks [NUM_ENVS];

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  sfe_env #(
      .CHANNELS  (16),
      .FILTER_LEN(3)
  ) u_env_ch16_len3 (
      .i_clk   (clk),
      .i_active(active[0]),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  sfe_env #(
      .CHANNELS  (1),
      .FILTER_LEN(2)
  ) u_env_ch1_len2 (
      .i_clk   (clk),
      .i_active(active[1]),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  sfe_env #(
      .CHANNELS  (32),
      .FILTER_LEN(8)
  ) u_env_ch32_len8 (
      .i_clk   (clk),
      .i_active(active[2]),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  initial begin
    int unsigned channels;
    int unsigned filter_len;
    int env_index;
    int unsigned seed = seed_arg();
    if (!$value$plusargs("channels=%d", channels)) channels = 16;
    if (!$value$plusargs("filter_len=%d", filter_len)) filter_len = 3;
    void'($urandom(seed));
    env_index = ((channels == 16) && (filter_len == 3)) ? 0 :
                ((channels == 1) && (filter_len == 2)) ? 1 :
                ((channels == 32) && (filter_len == 8)) ? 2 : -1;
    $display("test %s seed %0d CHANNELS %0d FILTER_LEN %0d", test_arg("random"), seed, channels, filter_len);
    active = '0;
    if (env_index < 0) begin
      $display("CHANNELS %0d FILTER_LEN %0d has no environment in this bench", channels, filter_len);
      finish_verdict(1, 0);
    end
    active[env_index] = 1'b1;
    @(posedge clk);  // the environments have set their done flags to 0
    wait (done[env_index] === 1'b1);
    $display("checks: %0d", checks[env_index]);
    finish_verdict(errors[env_index], checks[env_index]);
  end

endmodule
