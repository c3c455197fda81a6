// Unit bench for sig_gate: one environment at GATE_W 32 and one at GATE_W 4 (MAX_GATE up to 2^GATE_W-1),
// selected by +gate_w=; each checks every output every cycle against its reference model.
// Tests (+test=): transitions, window, timeout, fast, commands, reset, cross, random (default).
module tb_sig_gate;
  import km_bench_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic            clk;
  logic            active_wide;
  logic            active_narrow;
  logic            done_wide;
  logic            done_narrow;
  longint unsigned errors_wide;
  longint unsigned errors_narrow;
  longint unsigned checks_wide;
  longint unsigned checks_narrow;

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  sg_env #(
      .GATE_W(32)
  ) u_env_wide (
      .i_clk   (clk),
      .i_active(active_wide),
      .o_done  (done_wide),
      .o_errors(errors_wide),
      .o_checks(checks_wide)
  );

  sg_env #(
      .GATE_W(4)
  ) u_env_narrow (
      .i_clk   (clk),
      .i_active(active_narrow),
      .o_done  (done_narrow),
      .o_errors(errors_narrow),
      .o_checks(checks_narrow)
  );

  initial begin
    int unsigned gate_w;
    int unsigned seed = seed_arg();
    if (!$value$plusargs("gate_w=%d", gate_w)) gate_w = 32;
    void'($urandom(seed));
    $display("test %s seed %0d GATE_W %0d", test_arg("random"), seed, gate_w);
    active_wide   = (gate_w == 32);
    active_narrow = (gate_w == 4);
    @(posedge clk);  // the environments have set their done flags to 0
    if (gate_w == 32) begin
      wait (done_wide === 1'b1);
      $display("checks: %0d", checks_wide);
      finish_verdict(errors_wide, checks_wide);
    end else if (gate_w == 4) begin
      wait (done_narrow === 1'b1);
      $display("checks: %0d", checks_narrow);
      finish_verdict(errors_narrow, checks_narrow);
    end else begin
      $display("GATE_W %0d has no environment in this bench", gate_w);
      finish_verdict(1, 0);
    end
  end

endmodule
