// Gate-control bench environment for one GATE_W: the driver runs sig_gate one cycle at a time on the inputs
// the test sequences (sg_tests) hand it, and checks every output every cycle against the reference model.
module sg_env
  import sig_pkg::*;
  import sg_model_pkg::*;
  import sg_tests_pkg::*;
#(
    parameter int unsigned GATE_W = 32
) (
    input  logic            i_clk,
    input  logic            i_active,
    output logic            o_done,
    output longint unsigned o_errors,
    output longint unsigned o_checks
);

  logic                          rst_n;
  logic                          clk_edge;
  logic                          start_edge;
  logic                          stop_edge;
  logic                          qual;
  logic                          qual_enable;
  logic                          qual_low;
  logic        [MIN_CLOCK_W-1:0] min_clock;
  logic        [     GATE_W-1:0] max_gate;
  logic                          run_single;
  logic                          run_cont;
  logic                          stop_run;
  gate_state_e                   state;
  logic                          continuous;
  logic                          gate;
  logic                          open_pulse;
  logic                          take;
  logic                          close;
  logic                          timeout;
  logic                          fast;
  logic        [     GATE_W-1:0] clk_count;
  logic        [     GATE_W-1:0] gate_len;

  sig_gate #(
      .GATE_W(GATE_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_clk_edge   (clk_edge),
      .i_start_edge (start_edge),
      .i_stop_edge  (stop_edge),
      .i_qual       (qual),
      .i_qual_enable(qual_enable),
      .i_qual_low   (qual_low),
      .i_min_clock  (min_clock),
      .i_max_gate   (max_gate),
      .i_run_single (run_single),
      .i_run_cont   (run_cont),
      .i_stop_run   (stop_run),
      .o_state      (state),
      .o_continuous (continuous),
      .o_gate       (gate),
      .o_open       (open_pulse),
      .o_take       (take),
      .o_close      (close),
      .o_timeout    (timeout),
      .o_fast       (fast),
      .o_clk_count  (clk_count),
      .o_gate_len   (gate_len)
  );

  sg_tests #(.GATE_W(GATE_W)) tests;

  // The work of one cycle: check the registers against the model, drive the inputs, check the decisions,
  // step.
  task automatic cycle_work(sg_in_t in, bit rst_in);
    sg_dec_t dec;
    @(negedge i_clk);
    tests.cycle++;
    tests.obs_state = 64'(state);
    tests.obs_cont  = continuous;
    tests.obs_gate  = gate;
    tests.obs_len   = 64'(gate_len);
    tests.obs_count = 64'(clk_count);
    if (tests.checking) begin
      tests.check_value("o_state", 64'(state), tests.model.state);
      tests.check_value("o_continuous", 64'(continuous), 64'(tests.model.cont));
      tests.check_value("o_gate", 64'(gate), 64'(tests.model.state == SG_OPEN));
      tests.check_value("o_gate_len", 64'(gate_len), tests.model.len);
      tests.check_value("o_clk_count", 64'(clk_count), tests.model.count);
      tests.checks++;
      if (!sg_tests#(GATE_W)::legal_transition(tests.prev_state, 32'(state)))
        tests.fail($sformatf("illegal transition %0d -> %0d", tests.prev_state, state));
      tests.trans_seen[tests.prev_state][32'(state)]++;
    end
    tests.prev_state = 32'(state);
    rst_n            = rst_in;
    clk_edge         = in.clk;
    start_edge       = in.start;
    stop_edge        = in.stop;
    qual             = in.qual;
    qual_enable      = in.qual_enable;
    qual_low         = in.qual_low;
    min_clock        = MIN_CLOCK_W'(in.min_clock);
    max_gate         = GATE_W'(in.max_gate);
    run_single       = in.run_single;
    run_cont         = in.run_cont;
    stop_run         = in.stop_run;
    #1;
    // the state, mode, gate and counters are registers: this cycle's inputs change nothing before the edge
    if (tests.checking) begin
      tests.check_value("o_state held until the edge", 64'(state), tests.obs_state);
      tests.check_value("o_continuous held until the edge", 64'(continuous), 64'(tests.obs_cont));
      tests.check_value("o_gate held until the edge", 64'(gate), 64'(tests.obs_gate));
      tests.check_value("o_gate_len held until the edge", 64'(gate_len), tests.obs_len);
      tests.check_value("o_clk_count held until the edge", 64'(clk_count), tests.obs_count);
    end
    dec = tests.model.decide(in);
    tests.last_dec = dec;
    if (tests.checking) begin
      tests.check_value("o_open", 64'(open_pulse), 64'(dec.open));
      tests.check_value("o_close", 64'(close), 64'(dec.close));
      tests.check_value("o_timeout", 64'(timeout), 64'(dec.timeout));
      tests.check_value("o_take", 64'(take), 64'(dec.take));
      tests.check_value("o_fast", 64'(fast), 64'(dec.fast));
    end
    if (dec.open) begin
      tests.n_open++;
      tests.last_open_cycle = tests.cycle;
    end
    if (dec.close) begin
      tests.n_close++;
      tests.last_close_cycle = tests.cycle;
    end
    if (dec.timeout) begin
      tests.n_timeout++;
      tests.last_timeout_cycle = tests.cycle;
    end
    if (dec.take) tests.n_take++;
    if (dec.fast) tests.n_fast++;
    tests.model.step(in, rst_in);
    if (!rst_in) tests.checking = 1'b1;
  endtask

  assign o_errors = (tests == null) ? 0 : tests.errors;
  assign o_checks = (tests == null) ? 0 : tests.checks;

  initial begin
    o_done = 1'b0;
    rst_n  = 1'b0;  // in reset until the test starts, also when not selected
    tests  = new();
    wait (i_active === 1'b1);
    fork
      forever begin
        sg_req_t req;
        tests.req_mb.get(req);
        cycle_work(req.in, req.rst_n);
        tests.ack_mb.put(1'b1);
      end
    join_none
    tests.run(km_bench_pkg::test_arg("random"));
    o_done = 1'b1;
  end

endmodule
