// Unit bench for km_axil_regs: two instances (default parameters, and a small ring with a 10-bit address,
// other limits and parameter values), each driven by its own AXI4-Lite master and checked against the model.
module tb_axil_regs;
  import km_bench_pkg::*;

  localparam int unsigned MAX_CYCLES = 300000;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit          clk;

  bit          finished_default;
  bit          finished_alt;
  int unsigned errors_default;
  int unsigned errors_alt;
  int unsigned checks_default;
  int unsigned checks_alt;

  ar_env u_env_default (
      .i_clk     (clk),
      .o_finished(finished_default),
      .o_errors  (errors_default),
      .o_checks  (checks_default)
  );

  ar_env #(
      .WIDTH      (32),
      .FILTER_LEN (5),
      .MIN_PERIOD (4),
      .MAX_PERIOD (1000),
      .MAX_SKEW   (7),
      .DEPTH      (16),
      .AXIL_ADDR_W(10)
  ) u_env_alt (
      .i_clk     (clk),
      .o_finished(finished_alt),
      .o_errors  (errors_alt),
      .o_checks  (checks_alt)
  );

  km_bench_clock #(.WATCHDOG_CYCLES(MAX_CYCLES)) u_clock (.o_clk(clk));

  initial begin
    int unsigned cycles = 0;
    while (!(finished_default && finished_alt)) begin
      @(posedge clk);
      cycles++;
    end
    $display("checks: %0d (default) + %0d (alternative parameters) in %0d cycles", checks_default,
             checks_alt, cycles);
    // each instance must have checked something
    finish_verdict(errors_default + errors_alt + (checks_default == 0) + (checks_alt == 0),
                   checks_default + checks_alt);
  end

endmodule
