// Unit bench for km_strobe_sampler: accept pulses, pins and the strobe time are driven directly and every bus
// cycle the sampler presents is checked against the reference model, cycle by cycle.
// Tests (+test=): offset0, offset1, offset15, long (offset beyond the period), random (default).
module tb_strobe_sampler;
  import km_pkg::*;
  import ss_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_ERRORS = 10;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                  clk;

  logic                rst_n;
  logic                run_start;
  logic                armed;
  logic [OFFSET_W-1:0] offset;
  logic                accept;
  logic                accept_viol;
  logic [   WIDTH-1:0] pins;
  logic [ STAMP_W-1:0] stamp;
  logic                cyc_valid;
  logic [   WIDTH-1:0] cyc_data;
  logic [ STAMP_W-1:0] cyc_stamp;
  logic                cyc_viol;

  km_strobe_sampler #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run_start  (run_start),
      .i_armed      (armed),
      .i_offset     (offset),
      .i_accept     (accept),
      .i_accept_viol(accept_viol),
      .i_pins       (pins),
      .i_stamp      (stamp),
      .o_valid      (cyc_valid),
      .o_data       (cyc_data),
      .o_stamp      (cyc_stamp),
      .o_viol       (cyc_viol)
  );

  ss_model         model;
  longint unsigned cycle;
  longint unsigned checks;
  longint unsigned data_checks;
  longint unsigned unarmed_accepts;
  int unsigned     errors;
  bit              checking;
  bit              prev_armed;
  string           test_name;
  int              seed;
  int unsigned     next_offset;
  int unsigned     accept_gap;
  // reset in operation: one reset in reset_odds+1 cycles; with reset_armed the armed input stays high through
  // the reset and the run goes on after it
  int unsigned     reset_odds;
  bit              reset_armed;
  longint unsigned armed_resets;
  longint unsigned reset_strobes;

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  task automatic fail(string message);
    errors++;
    $display("MISMATCH cycle %0d: %s", cycle, message);
  endtask

  // the error limit ends the test from this one process (within the cycle of the last error), so the end of
  // test is not compiled again at every check
  initial begin
    wait (errors >= MAX_ERRORS);
    finish_test();
  end

  task automatic finish_test();
    $display("checks: %0d (cycles), %0d (bus cycles compared)", checks, data_checks);
    $display("strobes %0d, most pulses in flight %0d, accepts while not armed %0d", model.strobes,
             model.in_flight_max, unarmed_accepts);
    finish_verdict(errors, checks);
  endtask

  task automatic check_outputs();
    if (!checking) return;
    checks++;
    // first cycle after the armed input falls: the spec leaves open whether the last armed strobe shows
    if (prev_armed && !armed && !cyc_valid && model.valid) return;
    if (cyc_valid !== model.valid) begin
      fail($sformatf("o_valid expected %0b got %0b", model.valid, cyc_valid));
    end else if (model.valid) begin
      data_checks++;
      if (cyc_data !== model.data[WIDTH-1:0] || cyc_stamp !== model.stamp || cyc_viol !== model.viol)
        fail($sformatf(
             "bus cycle expected data %h stamp %h viol %0b, got data %h stamp %h viol %0b",
             model.data[WIDTH-1:0],
             model.stamp,
             model.viol,
             cyc_data,
             cyc_stamp,
             cyc_viol
             ));
    end
  endtask

  // One core cycle: take the edge, step the model, apply the next inputs, check the cycle's outputs.
  task automatic cycle_step(bit rst_n_next, bit run_start_next, bit armed_next, bit accept_next);
    @(posedge clk);
    cycle++;
    // a strobe due in a reset cycle: reset clears the control state, so it never becomes a bus cycle
    if (!rst_n && armed && ((offset == 0) ? accept : model.accept_line[offset])) reset_strobes++;
    model.step(rst_n, run_start, armed, offset, accept, accept_viol, pins, stamp);
    if (!rst_n) checking = 1'b1;
    prev_armed = armed;
    #1;
    rst_n = rst_n_next;
    run_start = run_start_next;
    armed = armed_next;
    offset = OFFSET_W'(next_offset);
    accept = accept_next;
    accept_viol = 1'(($urandom_range(3) == 0));
    pins = $urandom;
    stamp = stamp + 1'b1;  // free-running strobe time, wraps at 2^24
    #1;
    check_outputs();
  endtask

  // Accept pulses at least two cycles apart, as the edge qualifier produces them.
  function automatic bit next_accept(int unsigned max_gap);
    if (accept_gap > 0) begin
      accept_gap--;
      return 1'b0;
    end
    accept_gap = $urandom_range(max_gap, 1);
    return 1'b1;
  endfunction

  task automatic run_runs(int unsigned runs, int fixed_offset, int unsigned max_gap, bit with_reset);
    repeat (runs) begin
      int unsigned gap = $urandom_range(12, 1);
      int unsigned run_len = $urandom_range(400, 20);
      for (int unsigned index = 0; index < gap; index++) begin
        bit stray;
        if (index == 0 && gap >= 2) next_offset = (fixed_offset < 0) ? $urandom_range(15) : fixed_offset;
        // pulses while not armed (never in the arm cycle) must produce nothing
        stray = (index != gap - 1) && ($urandom_range(3) == 0);
        if (stray) unarmed_accepts++;
        cycle_step(1'b1, index == gap - 1, 1'b0, stray);
      end
      accept_gap = $urandom_range(3);
      for (int unsigned index = 0; index < run_len; index++) begin
        if (with_reset && $urandom_range(reset_odds) == 0) begin
          if (reset_armed) begin
            armed_resets++;
            repeat ($urandom_range(2, 1)) cycle_step(1'b0, 1'b0, 1'b1, next_accept(max_gap));
            continue;
          end
          repeat ($urandom_range(3, 1)) cycle_step(1'b0, 1'b0, 1'b0, 1'(($urandom_range(1))));
          break;
        end
        cycle_step(1'b1, 1'b0, 1'b1, next_accept(max_gap));
      end
    end
  endtask

  initial begin
    seed = seed_arg();
    test_name = test_arg("random");
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    model = new();
    cycle = 0;
    checks = 0;
    data_checks = 0;
    unarmed_accepts = 0;
    errors = 0;
    checking = 1'b0;
    prev_armed = 1'b0;
    accept_gap = 0;
    next_offset = 0;
    reset_odds = 1999;
    reset_armed = 1'b0;
    armed_resets = 0;
    reset_strobes = 0;
    rst_n = 1'b0;
    run_start = 1'b0;
    armed = 1'b0;
    offset = '0;
    accept = 1'b0;
    accept_viol = 1'b0;
    pins = '0;
    stamp = STAMP_W'($urandom_range(32'h00FF_FFFF, 32'h00FF_F000));  // wraps early in the run
    repeat ($urandom_range(4, 2)) cycle_step(1'b0, 1'b0, 1'b0, 1'b0);
    case (test_name)
      "offset0": run_runs(60, 0, 12, 1'b0);
      "offset1": run_runs(60, 1, 12, 1'b0);
      "offset15": run_runs(60, 15, 20, 1'b0);
      "long": run_runs(80, -1, 4, 1'b0);  // periods of 2..5 cycles, offsets up to 15: several in flight
      "random": run_runs(300, -1, 24, 1'b1);
      "reset_armed": begin
        reset_odds  = 40;
        reset_armed = 1'b1;
        run_runs(60, -1, 6, 1'b1);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) cycle_step(1'b1, 1'b0, 1'b0, 1'b0);
    if (model.strobes == 0) fail("scenario not exercised: no strobe");
    if (test_name == "long" && model.in_flight_max < 3) fail("scenario not exercised: offset beyond period");
    if (test_name == "reset_armed") begin
      $display("resets with the armed input high %0d, strobes due in a reset cycle %0d", armed_resets,
               reset_strobes);
      if (reset_strobes == 0) fail("scenario not exercised: no strobe due in a reset cycle");
    end
    finish_test();
  end

endmodule
