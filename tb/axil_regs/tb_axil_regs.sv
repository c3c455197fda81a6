// Unit bench for km_axil_regs: two instances (default parameters, and a small ring with a 10-bit address,
// other limits and parameter values), each driven by its own AXI4-Lite master and checked against the model.
module tb_axil_regs;
  localparam int unsigned MAX_CYCLES = 300000;

  logic        clk;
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned cycles = 0;
    while (!(finished_default && finished_alt)) begin
      @(posedge clk);
      cycles++;
      if (cycles > MAX_CYCLES) begin
        $display("watchdog: %0d cycles", MAX_CYCLES);
        $display("TEST FAILED");
        $fatal(1, "watchdog expired");
      end
    end
    $display("checks: %0d (default) + %0d (alternative parameters) in %0d cycles", checks_default,
             checks_alt, cycles);
    if (errors_default == 0 && errors_alt == 0 && checks_default > 0 && checks_alt > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d + %0d errors", errors_default, errors_alt);
    end
  end

endmodule
