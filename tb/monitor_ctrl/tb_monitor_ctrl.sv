// Unit bench for km_monitor_ctrl: directed cases and random traffic checked every cycle against an
// independent model of the specification (Monitor control), from random initial state, with resets.
// Test runend: records and aligner losses in IDLE cycles set no event; those of the last armed cycle do.
module tb_monitor_ctrl;
  import km_pkg::*;
  import mon_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                           clk;

  logic                         rst_n;
  logic                         cmd_arm;
  logic                         cmd_disarm;
  logic                         cmd_sw_trigger;
  logic        [NUM_CAUSES-1:0] trig_enable;
  logic                         trig_ext;
  logic                         rec_valid;
  logic                         rec_mismatch;
  logic                         rec_align_lost;
  logic        [   COUNT_W-1:0] run_pair_count;
  logic                         lost_event;
  logic                         timeout_a;
  logic                         timeout_b;
  logic                         viol_a;
  logic                         viol_b;
  logic                         cap_done;
  end_reason_e                  cap_end_reason;
  logic        [NUM_EVENTS-1:0] events_clear;
  logic        [NUM_EVENTS-1:0] irq_enable;
  mon_state_e                   state;
  logic                         run_start;
  logic                         armed;
  logic                         trigger_now;
  logic                         trigger;
  logic        [NUM_EVENTS-1:0] events;
  logic                         irq;
  logic        [NUM_CAUSES-1:0] trig_cause;
  logic        [   COUNT_W-1:0] trig_index;
  logic        [   STAMP_W-1:0] stamp;

  km_monitor_ctrl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cmd_arm       (cmd_arm),
      .i_cmd_disarm    (cmd_disarm),
      .i_cmd_sw_trigger(cmd_sw_trigger),
      .i_trig_enable   (trig_enable),
      .i_trig_ext      (trig_ext),
      .i_rec_valid     (rec_valid),
      .i_rec_mismatch  (rec_mismatch),
      .i_rec_align_lost(rec_align_lost),
      .i_run_pair_count(run_pair_count),
      .i_lost_event    (lost_event),
      .i_timeout_a     (timeout_a),
      .i_timeout_b     (timeout_b),
      .i_viol_a        (viol_a),
      .i_viol_b        (viol_b),
      .i_cap_done      (cap_done),
      .i_cap_end_reason(cap_end_reason),
      .i_events_clear  (events_clear),
      .i_irq_enable    (irq_enable),
      .o_state         (state),
      .o_run_start     (run_start),
      .o_armed         (armed),
      .o_trigger_now   (trigger_now),
      .o_trigger       (trigger),
      .o_events        (events),
      .o_irq           (irq),
      .o_trig_cause    (trig_cause),
      .o_trig_index    (trig_index),
      .o_stamp         (stamp)
  );

  mon_model                     model;
  int unsigned                  checks;
  int unsigned                  errors;
  int unsigned                  cycle;
  bit                           model_valid;
  km_xorshift                   rng;
  string                        test_name;
  int unsigned                  seed;
  // levels the bench holds between cycles
  bit          [NUM_CAUSES-1:0] cur_enable;
  bit          [NUM_EVENTS-1:0] cur_irq_enable;
  bit                           cur_ext;
  bit          [          31:0] cur_run_pairs;  // the comparator's pair records since the arm
  // random-traffic stand-in for the capture's end
  int                           done_countdown;
  end_reason_e                  done_reason;
  bit                           run_lost;
  // coverage of the required cases
  int unsigned                  cov_cause_alone                                               [NUM_CAUSES];
  int unsigned                  cov_idle_source;
  int unsigned                  cov_multi;
  int unsigned                  cov_disarm_armed;
  int unsigned                  cov_disarm_triggered;
  int unsigned                  cov_disarm_with_cause;
  int unsigned                  cov_set_clear;
  int unsigned                  cov_irq;
  int unsigned                  cov_arm_refused;
  int unsigned                  cov_masked_cause;

  km_bench_clock #(.WATCHDOG_CYCLES(MAX_CYCLES)) u_clock (.o_clk(clk));

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic void check_eq(string what, logic [63:0] got, logic [63:0] expected);
    checks++;
    if (got !== expected) fail($sformatf("%s: expected %h got %h", what, expected, got));
  endfunction

  function automatic mon_in_t quiet();
    mon_in_t in;
    in.cmd_arm = 0;
    in.cmd_disarm = 0;
    in.cmd_sw_trigger = 0;
    in.rec_valid = 0;
    in.rec_mismatch = 0;
    in.rec_align_lost = 0;
    in.lost_event = 0;
    in.timeout_a = 0;
    in.timeout_b = 0;
    in.viol_a = 0;
    in.viol_b = 0;
    in.cap_done = 0;
    in.events_clear = '0;
    in.rst_n = 1;
    in.trig_enable = cur_enable;
    in.irq_enable = cur_irq_enable;
    in.trig_ext = cur_ext;
    in.run_pair_count = cur_run_pairs;
    in.cap_end_reason = END_NONE;
    return in;
  endfunction

  // One cycle: drive the inputs, check every output against the model, advance the model.
  task automatic tick(mon_in_t in);
    bit [NUM_CAUSES-1:0] causes;
    @(negedge clk);
    cycle++;
    rst_n = in.rst_n;
    cmd_arm = in.cmd_arm;
    cmd_disarm = in.cmd_disarm;
    cmd_sw_trigger = in.cmd_sw_trigger;
    trig_enable = in.trig_enable;
    trig_ext = in.trig_ext;
    rec_valid = in.rec_valid;
    rec_mismatch = in.rec_mismatch;
    rec_align_lost = in.rec_align_lost;
    run_pair_count = in.run_pair_count;
    lost_event = in.lost_event;
    timeout_a = in.timeout_a;
    timeout_b = in.timeout_b;
    viol_a = in.viol_a;
    viol_b = in.viol_b;
    cap_done = in.cap_done;
    cap_end_reason = in.cap_end_reason;
    events_clear = in.events_clear;
    irq_enable = in.irq_enable;
    cur_ext = in.trig_ext;
    #1;
    if (model_valid) begin
      check_eq("o_state", state, model.state);
      check_eq("o_armed", armed, model.state != MON_IDLE);
      check_eq("o_run_start", run_start, model.run_start_now(in));
      check_eq("o_trigger_now", trigger_now, model.trigger_now(in));
      check_eq("o_trigger", trigger, model.trigger_r);
      check_eq("o_events", events, model.events);
      check_eq("o_irq", irq, model.irq(in));
      check_eq("o_trig_cause", trig_cause, model.trig_cause);
      check_eq("o_trig_index", trig_index, model.trig_index);
      check_eq("o_stamp", stamp, model.stamp);
      // coverage
      causes = model.fired(in);
      if (model.trigger_now(in)) begin
        for (int k = 0; k < NUM_CAUSES; k++) if ((causes & in.trig_enable) == (1 << k)) cov_cause_alone[k]++;
        if ($countones(causes & in.trig_enable) > 1) cov_multi++;
        if ((causes & ~in.trig_enable) != 0) cov_masked_cause++;
      end
      if (model.state == MON_ARMED && in.cmd_disarm) cov_disarm_armed++;
      if (model.state == MON_ARMED && in.cmd_disarm && (causes & in.trig_enable) != 0)
        cov_disarm_with_cause++;
      if (model.state == MON_TRIGGERED && in.cmd_disarm) cov_disarm_triggered++;
      if (model.state != MON_IDLE && in.cmd_arm) cov_arm_refused++;
      if ((in.events_clear & {in.viol_a, 4'b0}) != 0 || (in.events_clear[EV_DIVERGED] && in.rec_mismatch &&
                                                         in.rec_valid))
        cov_set_clear++;
      if (model.events != 0 && (model.events & in.irq_enable) == 0) cov_irq++;
    end
    model.step(in);
    if (!in.rst_n) model_valid = 1;
  endtask

  task automatic quiet_cycles(int unsigned cycles);
    repeat (cycles) tick(quiet());
  endtask

  task automatic arm();
    mon_in_t in = quiet();
    in.cmd_arm = 1;
    tick(in);
    check(run_start === 1'b1, "ARM in IDLE did not give run_start");
    run_lost = 0;
  endtask

  task automatic finish_capture(end_reason_e reason);
    mon_in_t in = quiet();
    in.cap_done = 1;
    in.cap_end_reason = reason;
    tick(in);
    tick(quiet());
    check(state === MON_IDLE, "not IDLE after the capture ended");
  endtask

  // one cycle in which cause k fires
  function automatic mon_in_t with_cause(mon_in_t base, int unsigned k);
    mon_in_t in = base;
    case (k)
      CAUSE_MISMATCH: begin
        in.rec_valid = 1;
        in.rec_mismatch = 1;
      end
      CAUSE_ALIGN_LOST: begin
        in.rec_valid = 1;
        in.rec_align_lost = 1;
      end
      CAUSE_TIMEOUT: begin
        if (rng.chance(50)) in.timeout_a = 1;
        else in.timeout_b = 1;
      end
      CAUSE_VIOLATION: begin
        if (rng.chance(50)) in.viol_a = 1;
        else in.viol_b = 1;
      end
      CAUSE_SOFTWARE: in.cmd_sw_trigger = 1;
      default: in.trig_ext = 1;
    endcase
    return in;
  endfunction

  task automatic ext_low();
    cur_ext = 0;
    tick(quiet());
  endtask

  // ----------------------------------------------------------------------------------------------
  // Directed cases (the model checks every cycle; the explicit checks restate the key expectations)
  // ----------------------------------------------------------------------------------------------
  task automatic directed();
    mon_in_t in;
    // every cause alone, enabled and disabled
    for (int k = 0; k < NUM_CAUSES; k++) begin
      ext_low();
      cur_enable = 1 << k;
      arm();
      quiet_cycles(2);
      cur_run_pairs = rng.rnd32();
      tick(with_cause(quiet(), k));
      check(trigger_now === 1'b1, $sformatf("cause %0d alone did not trigger", k));
      tick(quiet());
      check(
          trig_cause === NUM_CAUSES'(1 << k) && trig_index === cur_run_pairs && trigger === 1'b1 &&
            state === MON_TRIGGERED && events[EV_TRIGGERED] === 1'b1,
          $sformatf("cause %0d: TRIG_CAUSE %b TRIG_INDEX %0d state %0d", k, trig_cause, trig_index, state));
      finish_capture(k == CAUSE_TIMEOUT ? END_TIMEOUT : END_POST_LEN);
      check(trigger === 1'b1, "o_trigger fell at the end of the capture");
      ext_low();
      cur_enable = ~(NUM_CAUSES'(1 << k));
      arm();
      quiet_cycles(1);
      tick(with_cause(quiet(), k));
      check(trigger_now === 1'b0, $sformatf("cause %0d triggered with its enable off", k));
      tick(quiet());
      check(state === MON_ARMED && trigger === 1'b0, "disabled cause changed the state");
      in = quiet();
      in.cmd_disarm = 1;
      tick(in);
      tick(quiet());
      check(state === MON_IDLE && trigger === 1'b0, "DISARM before the trigger did not return to IDLE");
    end
    // several causes in one cycle, only the enabled ones latched
    cur_enable = 6'b11_1111;
    ext_low();
    arm();
    in = with_cause(with_cause(with_cause(quiet(), CAUSE_MISMATCH), CAUSE_TIMEOUT), CAUSE_SOFTWARE);
    tick(in);
    tick(quiet());
    check(trig_cause === 6'b01_0101, $sformatf("several causes: TRIG_CAUSE %b", trig_cause));
    finish_capture(END_TIMEOUT);
    cur_enable = TRIG_ENABLE_RESET;
    arm();
    in = with_cause(with_cause(with_cause(quiet(), CAUSE_MISMATCH), CAUSE_TIMEOUT), CAUSE_VIOLATION);
    tick(in);
    tick(quiet());
    check(trig_cause === 6'b00_0001, $sformatf("masked causes latched: TRIG_CAUSE %b", trig_cause));
    finish_capture(END_OVERFLOW);
    check(events[EV_OVERFLOW] === 1'b1 && events[EV_CAPTURE_DONE] === 1'b1, "OVERFLOW/CAPTURE_DONE events");
    // the first cause wins; later causes change nothing
    cur_enable = 6'b11_1111;
    arm();
    cur_run_pairs = 32'd77;
    tick(with_cause(quiet(), CAUSE_VIOLATION));
    cur_run_pairs = 32'd78;
    tick(with_cause(quiet(), CAUSE_SOFTWARE));
    tick(with_cause(quiet(), CAUSE_MISMATCH));
    check(trig_cause === 6'b00_1000 && trig_index === 32'd77, "a later cause moved the trigger latch");
    // DISARM after the trigger: the state stays TRIGGERED until the capture ends
    in = quiet();
    in.cmd_disarm = 1;
    tick(in);
    quiet_cycles(2);
    check(state === MON_TRIGGERED, "DISARM while triggered left TRIGGERED before the capture ended");
    finish_capture(END_DISARM);
    // DISARM and a cause in one cycle: no trigger
    arm();
    in = with_cause(quiet(), CAUSE_SOFTWARE);
    in.cmd_disarm = 1;
    tick(in);
    check(trigger_now === 1'b0, "trigger taken in a DISARM cycle");
    tick(quiet());
    check(state === MON_IDLE && trigger === 1'b0 && events[EV_TRIGGERED] === 1'b0, "DISARM with a cause");
    // ARM while armed is ignored (no run_start, nothing cleared)
    arm();
    tick(with_cause(quiet(), CAUSE_VIOLATION));
    in = quiet();
    in.cmd_arm = 1;
    tick(in);
    check(run_start === 1'b0, "run_start while TRIGGERED");
    tick(quiet());
    check(trigger === 1'b1 && events[EV_TRIGGERED] === 1'b1, "ARM while armed cleared the run");
    finish_capture(END_POST_LEN);
    // o_trigger holds until the next arm; the arm clears it and the events
    quiet_cycles(5);
    check(trigger === 1'b1, "o_trigger fell before the next arm");
    arm();
    check(trigger === 1'b1, "o_trigger fell in the arm cycle itself");
    tick(quiet());
    check(trigger === 1'b0 && events === 0 && trig_cause === 0 && trig_index === 0, "arm did not clear");
    // a set wins over a clear in the same cycle; irq masking (no cause enabled for this run)
    in = quiet();
    in.cmd_disarm = 1;
    tick(in);
    cur_enable = 0;
    arm();
    cur_irq_enable = 1 << EV_VIOL_A;
    in = quiet();
    in.viol_b = 1;
    tick(in);
    tick(quiet());
    check(events[EV_VIOL_B] === 1'b1 && irq === 1'b0, "VIOL_B event or its masked interrupt");
    in = quiet();
    in.viol_a = 1;
    in.events_clear = 1 << EV_VIOL_A;
    tick(in);
    tick(quiet());
    check(events[EV_VIOL_A] === 1'b1 && irq === 1'b1, "set over clear, or the enabled interrupt");
    in = quiet();
    in.events_clear = 1 << EV_VIOL_A;
    tick(in);
    tick(quiet());
    check(events[EV_VIOL_A] === 1'b0 && events[EV_VIOL_B] === 1'b1 && irq === 1'b0, "write-1-to-clear");
    in = quiet();
    in.cmd_disarm = 1;
    tick(in);
    // external trigger: a level already high at the arm is not an edge
    cur_enable = 1 << CAUSE_EXTERNAL;
    cur_ext = 1;
    quiet_cycles(2);
    arm();
    quiet_cycles(4);
    check(state === MON_ARMED, "a held-high external input triggered without an edge");
    ext_low();
    cur_ext = 1;
    tick(quiet());
    check(trigger_now === 1'b1, "external rising edge did not trigger");
    quiet_cycles(2);
    finish_capture(END_POST_LEN);
    cur_irq_enable = 0;
  endtask

  // ----------------------------------------------------------------------------------------------
  // Random traffic: sources only while armed and never in the arm cycle, the capture's end emulated
  // ----------------------------------------------------------------------------------------------
  task automatic random_traffic(int unsigned cycles, int unsigned reset_pct, bit idle_sources = 0);
    for (int unsigned n = 0; n < cycles; n++) begin
      mon_in_t in = quiet();
      bit is_armed = model.state != MON_IDLE;
      if (rng.chance(3)) cur_irq_enable = rng.rnd32();
      if (rng.chance(4)) cur_ext = !cur_ext;
      in.irq_enable = cur_irq_enable;
      in.trig_ext   = cur_ext;
      if (rng.chance(8)) in.events_clear = rng.rnd32();
      if (model.state == MON_IDLE) begin
        if (rng.chance(10))
          cur_enable = rng.chance(30) ? NUM_CAUSES'(1 << rng.urange(0, NUM_CAUSES - 1)) : rng.rnd32();
        in.trig_enable = cur_enable;
        if (rng.chance(8)) begin
          in.cmd_arm = 1;
          run_lost = 0;
          done_countdown = -1;
        end
        if (rng.chance(3)) in.cmd_disarm = !in.cmd_arm;
        if (rng.chance(3)) in.cmd_sw_trigger = 1;
        // after the run end: records still arriving and aligner losses must set no event
        if (idle_sources) begin
          if (rng.chance(30)) begin
            in.rec_valid = 1;
            if (rng.chance(50)) in.rec_mismatch = 1;
            else in.rec_align_lost = 1;
          end
          in.lost_event = rng.chance(10);
          if (in.rec_valid || in.lost_event) cov_idle_source++;
        end
      end else begin
        if (rng.chance(2)) in.cmd_arm = 1;
        if (rng.chance(2)) in.cmd_disarm = !in.cmd_arm;
        if (rng.chance(3)) in.cmd_sw_trigger = 1;
        if (rng.chance(20)) begin
          in.rec_valid = 1;
          if (run_lost) in.rec_align_lost = 1;
          else in.rec_mismatch = rng.chance(15);
          if (!run_lost) cur_run_pairs++;
        end
        if (!run_lost && rng.chance(1)) begin
          run_lost = 1;
          in.lost_event = 1;
        end
        in.timeout_a = rng.chance(2);
        in.timeout_b = rng.chance(2);
        in.viol_a = rng.chance(3);
        in.viol_b = rng.chance(3);
        if (rng.chance(1)) cur_run_pairs = rng.rnd32();
        in.run_pair_count = cur_run_pairs;
        if (model.state == MON_TRIGGERED) begin
          if (done_countdown < 0) begin
            done_countdown = rng.urange(0, 25);
            done_reason = rng.chance(30) ? END_OVERFLOW : END_POST_LEN;
          end
          if (in.cmd_disarm) begin
            done_countdown = rng.urange(0, 2);
            done_reason = END_DISARM;
          end
          if (done_countdown == 0) begin
            in.cap_done = 1;
            in.cap_end_reason = done_reason;
            done_countdown = -1;
          end else begin
            done_countdown--;
          end
        end
      end
      if (rng.chance(reset_pct)) in.rst_n = 0;
      if (!in.rst_n) done_countdown = -1;
      tick(in);
    end
  endtask

  // The run end: a mismatching record in the capture's last cycle or in a DISARM cycle sets DIVERGED; records
  // and losses from the first IDLE cycle on set nothing.
  task automatic run_end_directed();
    mon_in_t in;
    // start from IDLE whatever the traffic before left
    if (model.state == MON_ARMED) begin
      in = quiet();
      in.cmd_disarm = 1;
      tick(in);
    end
    if (model.state == MON_TRIGGERED) finish_capture(END_DISARM);
    cur_enable = 1 << CAUSE_SOFTWARE;
    ext_low();
    arm();
    tick(with_cause(quiet(), CAUSE_SOFTWARE));
    quiet_cycles(2);
    in = quiet();
    in.cap_done = 1;
    in.cap_end_reason = END_POST_LEN;
    in.rec_valid = 1;
    in.rec_mismatch = 1;
    tick(in);  // the last armed cycle
    in = quiet();
    in.lost_event = 1;
    in.rec_valid = 1;
    in.rec_align_lost = 1;
    tick(in);  // the first IDLE cycle
    check(state === MON_IDLE && events[EV_DIVERGED] === 1'b1,
          "a mismatch in the last armed cycle did not set DIVERGED");
    tick(quiet());
    check(events[EV_ALIGN_LOST] === 1'b0, "a loss in the first IDLE cycle set ALIGN_LOST");
    in = quiet();
    in.events_clear = '1;
    tick(in);
    for (int n = 0; n < 8; n++) begin
      in = quiet();
      in.rec_valid = 1;
      in.rec_mismatch = n[0];
      in.rec_align_lost = !n[0];
      in.lost_event = n[1];
      tick(in);
    end
    tick(quiet());
    check(events === '0, $sformatf("records or losses in IDLE set events %b", events));
    // DISARM before a trigger: that cycle is still armed, the next one is not
    cur_enable = 0;
    arm();
    quiet_cycles(2);
    in = quiet();
    in.cmd_disarm = 1;
    in.rec_valid = 1;
    in.rec_align_lost = 1;
    in.lost_event = 1;
    tick(in);
    in = quiet();
    in.rec_valid = 1;
    in.rec_mismatch = 1;
    tick(in);
    tick(quiet());
    check(state === MON_IDLE && events[EV_ALIGN_LOST] === 1'b1 && events[EV_DIVERGED] === 1'b0, $sformatf(
          "DISARM cycle sources: state %0d events %b", state, events));
    cur_enable = TRIG_ENABLE_RESET;
  endtask

  initial begin
    rst_n = 1'b0;
    model = new();
    model.reset();
    checks = 0;
    errors = 0;
    cycle = 0;
    model_valid = 0;
    cur_enable = TRIG_ENABLE_RESET;
    cur_irq_enable = 0;
    cur_ext = 0;
    cur_run_pairs = 0;
    done_countdown = -1;
    seed = seed_arg();
    test_name = test_arg("all");
    rng = new(64'hA076_1D64_78BD_642F ^ (longint'(seed) << 23) ^ longint'(seed));
    $display("tb_monitor_ctrl: test %s seed %0d", test_name, seed);
    begin
      mon_in_t in = quiet();
      in.rst_n = 0;
      in.trig_ext = 1;  // must not count as an edge before the reset ends
      repeat (rng.urange(1, 3)) tick(in);
    end
    if (test_name == "all" || test_name == "directed") directed();
    if (test_name == "all" || test_name == "random") random_traffic(30000, 0);
    if (test_name == "all" || test_name == "reset") random_traffic(30000, 1);
    if (test_name == "all" || test_name == "runend") begin
      run_end_directed();
      random_traffic(30000, 0, 1);
      check(cov_idle_source > 1000, $sformatf("coverage: %0d IDLE cycles with a source", cov_idle_source));
    end
    quiet_cycles(4);
    if (test_name == "random" || test_name == "all") begin
      for (int k = 0; k < NUM_CAUSES; k++)
      check(cov_cause_alone[k] > 0, $sformatf("coverage: cause %0d never triggered alone", k));
      check(
          cov_multi > 0 && cov_disarm_armed > 0 && cov_disarm_triggered > 0 && cov_disarm_with_cause > 0 &&
            cov_irq > 0 && cov_arm_refused > 0 && cov_masked_cause > 0,
          $sformatf(
          "coverage: multi %0d disarm %0d/%0d/%0d irq-masked %0d arm-refused %0d masked %0d",
          cov_multi,
          cov_disarm_armed,
          cov_disarm_triggered,
          cov_disarm_with_cause,
          cov_irq,
          cov_arm_refused,
          cov_masked_cause
          ));
    end
    $display("checks: %0d  multi-cause triggers %0d  disarms %0d/%0d  set-with-clear %0d", checks, cov_multi,
             cov_disarm_armed, cov_disarm_triggered, cov_set_clear);
    finish_verdict(errors, checks);
  end

endmodule
