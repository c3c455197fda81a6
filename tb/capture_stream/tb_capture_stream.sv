// Unit bench for the capture ring (km_capture_ctrl, km_ram_1rw) and the stream readout (km_stream_out):
// one ring of 256 records on the SRAM macro model and one of 8 records on the behavioural array, in parallel.
module tb_capture_stream;
  localparam int unsigned MAX_CYCLES = 400000;

  logic        clk;
  bit          finished_big;
  bit          finished_small;
  int unsigned errors_big;
  int unsigned errors_small;
  int unsigned checks_big;
  int unsigned checks_small;

  cs_env #(
      .DEPTH(256)
  ) u_env_big (
      .i_clk     (clk),
      .o_finished(finished_big),
      .o_errors  (errors_big),
      .o_checks  (checks_big)
  );

  cs_env #(
      .DEPTH(8)
  ) u_env_small (
      .i_clk     (clk),
      .o_finished(finished_small),
      .o_errors  (errors_small),
      .o_checks  (checks_small)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned cycles = 0;
    while (!(finished_big && finished_small)) begin
      @(posedge clk);
      cycles++;
      if (cycles > MAX_CYCLES) begin
        $display("watchdog: %0d cycles", MAX_CYCLES);
        $display("TEST FAILED");
        $fatal(1, "watchdog expired");
      end
    end
    $display("checks: %0d (DEPTH 256) + %0d (DEPTH 8) in %0d cycles", checks_big, checks_small, cycles);
    if (errors_big == 0 && errors_small == 0 && checks_big > 0 && checks_small > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d + %0d errors", errors_big, errors_small);
    end
  end

endmodule
