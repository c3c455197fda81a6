// Unit bench for the capture ring (km_capture_ctrl, km_ram_1rw) and the stream readout (km_stream_out):
// one ring of 256 records on the SRAM macro model and one of 8 records on the behavioural array, in parallel.
module tb_capture_stream;
  import km_bench_pkg::*;

  localparam int unsigned MAX_CYCLES = 400000;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit          clk;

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

  km_bench_clock #(.WATCHDOG_CYCLES(MAX_CYCLES)) u_clock (.o_clk(clk));

  initial begin
    int unsigned cycles = 0;
    while (!(finished_big && finished_small)) begin
      @(posedge clk);
      cycles++;
    end
    $display("checks: %0d (DEPTH 256) + %0d (DEPTH 8) in %0d cycles", checks_big, checks_small, cycles);
    // each instance must have checked something
    finish_verdict(errors_big + errors_small + (checks_big == 0) + (checks_small == 0),
                   checks_big + checks_small);
  end

endmodule
