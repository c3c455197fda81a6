// Unit bench for km_edge_qualifier: the filtered bus-clock level is driven directly and every pulse, state and
// counter is checked each cycle against the reference model; directed scripts also carry their own expected
// events. Tests (+test=): periods, ringing, saturate, clear_viol, random (default), runstart.
module tb_edge_qualifier;
  import km_pkg::*;
  import eq_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned MAX_PERIOD = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned SAT_TOGGLE_CYCLES = 140000;
  localparam int unsigned CLEAR_VIOL_STEPS = 6;

  typedef enum int {
    EXP_NONE,
    EXP_ACCEPT,
    EXP_VIOL,
    EXP_TIMEOUT
  } exp_event_e;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                  clk;

  logic                rst_n;
  logic                run_start;
  logic                armed;
  logic                level;
  logic                falling;
  logic [PERIOD_W-1:0] min_period;
  logic [PERIOD_W-1:0] max_period;
  logic                clear_counters;
  logic                accept;
  logic                accept_viol;
  logic                viol;
  logic                timeout;
  logic                locked;
  logic [ COUNT_W-1:0] cycle_count;
  logic [VCOUNT_W-1:0] viol_count;
  logic [ COUNT_W-1:0] timeout_cycles;

  km_edge_qualifier #(
      .MAX_PERIOD(MAX_PERIOD)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run_start     (run_start),
      .i_armed         (armed),
      .i_level         (level),
      .i_falling       (falling),
      .i_min_period    (min_period),
      .i_max_period    (max_period),
      .i_clear_counters(clear_counters),
      .o_accept        (accept),
      .o_accept_viol   (accept_viol),
      .o_viol          (viol),
      .o_timeout       (timeout),
      .o_locked        (locked),
      .o_cycle_count   (cycle_count),
      .o_viol_count    (viol_count),
      .o_timeout_cycles(timeout_cycles)
  );

  eq_model         model;
  longint unsigned cycle;
  longint unsigned checks;
  longint unsigned script_checks;
  int unsigned     errors;
  bit              checking;
  bit              prev_armed;
  bit              prev_clear_applied;
  bit              prev_viol_applied;
  bit              clear_pending;
  bit              clear_aimed;
  string           test_name;
  int              seed;
  // configuration applied with the next cycle
  bit              next_falling;
  int unsigned     next_min;
  int unsigned     next_max;
  // directed script: levels from script_base on, and the events it must produce (by offset)
  bit              script_active;
  longint unsigned script_base;
  exp_event_e      exp_event          [longint unsigned];
  bit              exp_accept_viol    [longint unsigned];
  int              edge_pos           [$];
  // directed script: CLEAR_COUNTERS pulses (by offset) and the violation counts to read (by offset)
  bit              clear_pos          [int];
  int unsigned     exp_viol_count     [longint unsigned];
  // random level source
  bit              chunk_q            [$];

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
    $display("checks: %0d (model), %0d (script events)", checks, script_checks);
    $display("events: accepts %0d violations %0d timeouts %0d", model.accepts, model.viols, model.timeouts);
    $display("cover: accept@MIN %0d accept@MAX %0d viol@MIN-1 %0d timeout(WAIT) %0d timeout(LOCKED) %0d",
             model.cov_accept_at_min, model.cov_accept_at_max, model.cov_viol_at_min_m1,
             model.cov_timeout_wait, model.cov_timeout_locked);
    $display("cover: ref-after-arm %0d ref-after-timeout %0d accept_viol %0d falling-accept %0d",
             model.cov_ref_after_arm, model.cov_ref_after_timeout, model.cov_accept_viol,
             model.cov_accept_falling);
    $display("cover: run_start-while-locked %0d clear-nonzero %0d viol-saturated %0d",
             model.cov_run_start_locked, model.cov_clear_nonzero, model.cov_viol_saturated);
    $display(
        "cover: clear-in-viol-cycle %0d clear-before-viol %0d clear-after-viol %0d clear-in-viol-at-full %0d",
        model.cov_clear_with_viol, model.cov_clear_before_viol, model.cov_clear_after_viol,
        model.cov_clear_viol_saturated);
    finish_verdict(errors, checks);
  endtask

  task automatic require_cover(string name, longint unsigned value);
    if (value == 0) fail($sformatf("scenario not exercised: %s", name));
  endtask

  task automatic check_outputs();
    longint unsigned offset;
    exp_event_e expected;
    if (!checking) return;
    checks++;
    if (rst_n) begin
      if (accept !== model.accept) fail($sformatf("o_accept expected %0b got %0b", model.accept, accept));
      if (viol !== model.viol) fail($sformatf("o_viol expected %0b got %0b", model.viol, viol));
      if (timeout !== model.timeout)
        fail($sformatf("o_timeout expected %0b got %0b", model.timeout, timeout));
      if (model.accept && accept_viol !== model.accept_viol)
        fail($sformatf("o_accept_viol expected %0b got %0b", model.accept_viol, accept_viol));
    end
    // the cycle right after the armed input falls: the spec leaves open whether LOCKED still shows
    if (!(prev_armed && !armed) && locked !== (model.state == Q_LOCKED))
      fail($sformatf("o_locked expected %0b got %0b", model.state == Q_LOCKED, locked));
    if (!run_start) begin
      if (cycle_count !== COUNT_W'(model.cycle_count))
        fail($sformatf("o_cycle_count expected %0d got %0d", model.cycle_count, cycle_count));
      if (viol_count !== VCOUNT_W'(model.viol_count))
        fail($sformatf("o_viol_count expected %0d got %0d", model.viol_count, viol_count));
      if (timeout_cycles !== COUNT_W'(model.timeout_cycles))
        fail($sformatf("o_timeout_cycles expected %0d got %0d", model.timeout_cycles, timeout_cycles));
    end
    // independent of the model's counter: CLEAR_COUNTERS empties the violation counter, and a violation in the
    // cycle of the clear pulse is counted after the clear
    if (prev_clear_applied && rst_n && viol_count !== VCOUNT_W'(prev_viol_applied))
      fail($sformatf("o_viol_count after clear_counters expected %0d got %0d", prev_viol_applied, viol_count
           ));
    if (script_active) begin
      offset   = cycle - script_base;
      expected = exp_event.exists(offset) ? exp_event[offset] : EXP_NONE;
      script_checks++;
      if (accept !== (expected == EXP_ACCEPT) || viol !== (expected == EXP_VIOL) ||
          timeout !== (expected == EXP_TIMEOUT))
        fail($sformatf(
             "script offset %0d: expected %s, got accept %0b viol %0b timeout %0b",
             offset,
             expected.name(),
             accept,
             viol,
             timeout
             ));
      if (expected == EXP_ACCEPT && accept_viol !== exp_accept_viol[offset])
        fail($sformatf(
             "script offset %0d: o_accept_viol expected %0b got %0b",
             offset,
             exp_accept_viol[offset],
             accept_viol
             ));
      if (exp_viol_count.exists(offset) && viol_count !== VCOUNT_W'(exp_viol_count[offset]))
        fail(
            $sformatf(
            "script offset %0d: o_viol_count expected %0d got %0d", offset, exp_viol_count[offset], viol_count
            ));
    end
  endtask

  // One core cycle: take the edge, step the model, apply the next inputs, check the outputs of the cycle.
  // The tests call cycle_step from many places; the cycle itself runs in the one driver process below, so its
  // checks are compiled once rather than at every call site.
  bit step_pending = 1'b0;
  bit req_rst_n;
  bit req_run_start;
  bit req_armed;
  bit req_active;

  task automatic cycle_step(bit rst_n_next, bit run_start_next, bit armed_next, bit active_next);
    req_rst_n = rst_n_next;
    req_run_start = run_start_next;
    req_armed = armed_next;
    req_active = active_next;
    step_pending = 1'b1;
    wait (!step_pending);
  endtask

  initial begin
    forever begin
      wait (step_pending);
      drive_cycle(req_rst_n, req_run_start, req_armed, req_active);
      step_pending = 1'b0;
    end
  end

  task automatic drive_cycle(bit rst_n_next, bit run_start_next, bit armed_next, bit active_next);
    @(posedge clk);
    cycle++;
    model.step(rst_n, run_start, armed, level, falling, min_period, max_period, clear_counters);
    if (!rst_n) checking = 1'b1;
    prev_armed = armed;
    prev_clear_applied = clear_counters;
    prev_viol_applied = model.viol;
    #1;
    rst_n = rst_n_next;
    run_start = run_start_next;
    armed = armed_next;
    falling = next_falling;
    min_period = PERIOD_W'(next_min);
    max_period = PERIOD_W'(next_max);
    level = active_next ^ next_falling;
    model.eval(run_start, armed, level, falling, min_period, max_period);
    // a clear request goes out in this cycle, whatever its violation pulse; an aimed one waits for a violation
    clear_counters = clear_pending && (!clear_aimed || model.viol);
    if (clear_counters) begin
      clear_pending = 1'b0;
      clear_aimed   = 1'b0;
    end
    #1;
    check_outputs();
  endtask

  task automatic idle_cycles(int unsigned count, bit keep_level);
    repeat (count)
      cycle_step(1'b1, 1'b0, 1'b0, keep_level ? (level ^ next_falling) : 1'(($urandom_range(1))));
  endtask

  task automatic do_reset(int unsigned count);
    repeat (count) cycle_step(1'b0, 1'b0, 1'b0, 1'(($urandom_range(1))));
  endtask

  function automatic void configure(bit falling_cfg, int unsigned min_cfg, int unsigned max_cfg);
    next_falling = falling_cfg;
    next_min = min_cfg;
    next_max = max_cfg;
  endfunction

  // ------------------------------------------------------------------------------------------------
  // Directed scripts: edge positions relative to the first armed cycle, with the events they must cause
  // ------------------------------------------------------------------------------------------------
  function automatic void script_clear();
    exp_event.delete();
    exp_accept_viol.delete();
    edge_pos.delete();
    clear_pos.delete();
    exp_viol_count.delete();
  endfunction

  function automatic void script_edge(int pos, exp_event_e expected, bit expected_viol);
    edge_pos.push_back(pos);
    if (expected != EXP_NONE) begin
      exp_event[pos] = expected;
      exp_accept_viol[pos] = expected_viol;
    end
  endfunction

  function automatic void script_timeout(int pos);
    exp_event[pos] = EXP_TIMEOUT;
  endfunction

  // Arm, then play the script's levels (active for a random part of each gap, inactive before the first edge).
  task automatic play_script(int length);
    int edge_index;
    int active_left;
    idle_cycles($urandom_range(4, 2), 1'b0);
    idle_cycles(2, 1'b0);
    // inactive level into the arm cycle so the first scripted edge is a real edge
    cycle_step(1'b1, 1'b0, 1'b0, 1'b0);
    cycle_step(1'b1, 1'b1, 1'b0, 1'b0);
    edge_index = 0;
    active_left = 0;
    script_active = 1'b1;
    for (int pos = 0; pos < length; pos++) begin
      bit active;
      if (pos == 0) script_base = cycle + 1;
      if (edge_index < edge_pos.size() && edge_pos[edge_index] == pos) begin
        int gap = (edge_index + 1 < edge_pos.size()) ? edge_pos[edge_index+1] - pos : 3;
        active_left = $urandom_range(gap - 1, 1);
        edge_index++;
      end
      active = (active_left > 0);
      if (active_left > 0) active_left--;
      if (clear_pos.exists(pos)) clear_pending = 1'b1;
      cycle_step(1'b1, 1'b0, 1'b1, active);
    end
    script_active = 1'b0;
  endtask

  // Test sequences as numbered steps, each played by a single call of its run task: a task is compiled
  // inline at every call site, and these are the bench's largest.
  localparam int unsigned PERIODS_STEPS = 14;
  localparam int unsigned RINGING_STEPS = 6;
  bit          step_falling;
  int unsigned step_min;
  int unsigned step_max;
  bit          step_wait_timeout;
  int unsigned step_cycles;
  bit          long_runs;

  // periods, per polarity: three fixed limit pairs, then three random ones; last, MAX_PERIOD itself on both
  function automatic void periods_step_config(int unsigned step);
    int unsigned slot = step % 6;
    step_falling = 1'(step / 6);
    step_wait_timeout = 1'b0;
    if (step == 12) begin
      step_falling = 1'b0;
      step_min = 8;
      step_max = MAX_PERIOD;
      step_wait_timeout = 1'b1;
    end else if (step == 13) begin
      step_falling = 1'b1;
      step_min = 2 + 1;
      step_max = MAX_PERIOD;
    end else if (slot == 0) begin
      step_min = 8;
      step_max = 40;
    end else if (slot == 1) begin
      step_min = 3;
      step_max = 4;
      step_wait_timeout = 1'b1;
    end else if (slot == 2) begin
      step_min = 8;
      step_max = 9;
    end else begin
      step_min = $urandom_range(60, 3);
      step_max = step_min + $urandom_range(200, 1);
      step_wait_timeout = 1'($urandom_range(1));
    end
  endfunction

  // ringing, per polarity: MIN 8 / MAX 24 for 300 bus cycles, then two random limit pairs for 200 each
  function automatic void ringing_step_config(int unsigned step);
    step_falling = 1'(step / 3);
    if (step % 3 == 0) begin
      step_min = 8;
      step_max = 24;
      step_cycles = 300;
    end else begin
      step_min = $urandom_range(40, 4);
      step_max = step_min + $urandom_range(100);
      step_cycles = 200;
    end
  endfunction

  task automatic run_periods(bit falling_cfg, int unsigned min_cfg, int unsigned max_cfg, bit wait_timeout);
    int p;
    int e1, e3, e4, e5, e6, e8, e9, e10;
    int unsigned accepts_before;
    longint unsigned viols_before;
    configure(falling_cfg, min_cfg, max_cfg);
    script_clear();
    if (wait_timeout) begin
      script_timeout(max_cfg - 1);  // no edge since the arm cycle: count reaches MAX in cycle arm+MAX
      p = max_cfg + 2;
    end else begin
      p = 1;
    end
    script_edge(p, EXP_NONE, 0);  // first edge after arm or timeout: reference only
    e1 = p + min_cfg;
    script_edge(e1, EXP_ACCEPT, 0);  // period MIN
    script_edge(e1 + min_cfg - 1, EXP_VIOL, 0);  // period MIN-1: violation, reference kept
    e3 = e1 + min_cfg + 1;
    script_edge(e3, EXP_ACCEPT, 1);  // MIN+1 from the kept reference
    e4 = e3 + max_cfg;
    script_edge(e4, EXP_ACCEPT, 0);  // period MAX
    script_timeout(e4 + max_cfg);  // period MAX+1: timeout first
    e5 = e4 + max_cfg + 1;
    script_edge(e5, EXP_NONE, 0);  // the late edge only sets the reference
    e6 = e5 + min_cfg;
    script_edge(e6, EXP_ACCEPT, 0);
    script_edge(e6 + min_cfg - 1, EXP_VIOL, 0);
    script_timeout(e6 + max_cfg);  // stopped clock: one timeout, counted from the kept reference
    e8 = e6 + 4 * max_cfg;
    script_edge(e8, EXP_NONE, 0);
    e9 = e8 + min_cfg;
    script_edge(e9, EXP_ACCEPT, 1);
    e10 = e9 + (min_cfg + max_cfg) / 2;
    script_edge(e10, EXP_ACCEPT, 0);
    play_script(e10 + 4);
    // registered results at the end of the script, independent of the model
    if (cycle_count !== 6) fail($sformatf("periods: o_cycle_count expected 6 got %0d", cycle_count));
    if (viol_count !== 2) fail($sformatf("periods: o_viol_count expected 2 got %0d", viol_count));
    if (timeout_cycles !== (wait_timeout ? 0 : 3))
      fail($sformatf("periods: o_timeout_cycles expected %0d got %0d", wait_timeout ? 0 : 3, timeout_cycles));
  endtask

  task automatic run_ringing(bit falling_cfg, int unsigned min_cfg, int unsigned max_cfg,
                             int unsigned cycles);
    int ref_pos;
    int last_pos;
    int next_pos;
    bit any_ring;
    configure(falling_cfg, min_cfg, max_cfg);
    script_clear();
    ref_pos = 1;
    script_edge(ref_pos, EXP_NONE, 0);
    last_pos = ref_pos;
    repeat (cycles) begin
      next_pos = ref_pos + $urandom_range(max_cfg, min_cfg);
      any_ring = 1'b0;
      repeat ($urandom_range(
          3
      )) begin
        int ring_pos = last_pos + 2 + $urandom_range(2);
        if (ring_pos <= ref_pos + int'(min_cfg) - 1 && ring_pos <= next_pos - 2) begin
          script_edge(ring_pos, EXP_VIOL, 0);
          last_pos = ring_pos;
          any_ring = 1'b1;
        end
      end
      script_edge(next_pos, EXP_ACCEPT, any_ring);
      ref_pos  = next_pos;
      last_pos = next_pos;
    end
    play_script(ref_pos + 4);
    if (cycle_count !== cycles)
      fail($sformatf("ringing: o_cycle_count expected %0d got %0d", cycles, cycle_count));
  endtask

  // clear_viol, per polarity: violations at offsets 3, 5 and 7 after the reference at 1, a CLEAR_COUNTERS pulse
  // one cycle before (shift -1), in (0) or one cycle after (+1) the cycle of the violation at 7, then an accept at
  // period MIN and one more violation; the counts follow from the specification's clear rule
  task automatic run_clear_viol(bit falling_cfg, int clear_shift);
    int unsigned min_cfg = $urandom_range(40, 8);
    int          accept_pos = 1 + int'(min_cfg);
    configure(falling_cfg, min_cfg, min_cfg + $urandom_range(60));
    script_clear();
    script_edge(1, EXP_NONE, 0);
    script_edge(3, EXP_VIOL, 0);
    script_edge(5, EXP_VIOL, 0);
    script_edge(7, EXP_VIOL, 0);
    script_edge(accept_pos, EXP_ACCEPT, 1);
    script_edge(accept_pos + 2, EXP_VIOL, 0);
    clear_pos[7+clear_shift] = 1'b1;
    exp_viol_count[4] = 1;
    exp_viol_count[6] = 2;
    case (clear_shift)
      -1: begin
        exp_viol_count[7] = 0;
        exp_viol_count[8] = 1;
        exp_viol_count[accept_pos+3] = 2;
      end
      0: begin
        exp_viol_count[7] = 2;
        exp_viol_count[8] = 1;
        exp_viol_count[accept_pos+3] = 2;
      end
      default: begin
        exp_viol_count[8] = 3;
        exp_viol_count[9] = 0;
        exp_viol_count[accept_pos+3] = 1;
      end
    endcase
    play_script(accept_pos + 6);
  endtask

  // ------------------------------------------------------------------------------------------------
  // Random level source
  // ------------------------------------------------------------------------------------------------
  function automatic void push_period(int unsigned period);
    int unsigned high = (period > 1) ? $urandom_range(period - 1, 1) : 1;
    repeat (high) chunk_q.push_back(1'b1);
    repeat (period - high) chunk_q.push_back(1'b0);
  endfunction

  // One chunk of levels; every kind of period ends in the one call of push_period (a function is compiled
  // inline at every call site).
  function automatic void refill_chunk();
    int unsigned kind = $urandom_range(99);
    int unsigned min_cfg = next_min;
    int unsigned max_cfg = next_max;
    int unsigned period = 0;
    if (kind < 35) period = $urandom_range(max_cfg, min_cfg);
    else if (kind < 45) period = min_cfg;
    else if (kind < 55) period = max_cfg;
    else if (kind < 60) period = (min_cfg > 2) ? min_cfg - 1 : 2;
    else if (kind < 65) period = max_cfg + 1;
    else if (kind < 72) period = $urandom_range((min_cfg > 2) ? min_cfg - 1 : 2, 2);
    else if (kind < 82) begin
      // ringing: short pulses right after the edge, then the rest of a legal period
      int unsigned rings = $urandom_range(3, 1);
      period = $urandom_range(max_cfg, min_cfg);
      repeat (rings) begin
        chunk_q.push_back(1'b1);
        chunk_q.push_back(1'b0);
      end
      period = (period > 2 * rings + 2) ? period - 2 * rings : 2;
    end else if (kind < 86) begin
      bit stuck = 1'(($urandom_range(1)));
      repeat ($urandom_range(2 * max_cfg + 2, max_cfg)) chunk_q.push_back(stuck);
    end else begin
      repeat ($urandom_range(30, 1)) chunk_q.push_back(1'(($urandom_range(1))));
    end
    // the stuck and random-bit kinds leave period at 0: no period to push
    if (period != 0) push_period(period);
  endfunction

  function automatic bit next_random_active();
    if (chunk_q.size() == 0) refill_chunk();
    return chunk_q.pop_front();
  endfunction

  function automatic void random_config();
    int unsigned kind = $urandom_range(99);
    int unsigned min_cfg;
    int unsigned max_cfg;
    if (kind < 60) min_cfg = $urandom_range(20, 2);
    else min_cfg = $urandom_range(100, 2);
    kind = $urandom_range(99);
    if (kind < 8) max_cfg = MAX_PERIOD;
    else if (kind < 15) max_cfg = min_cfg;
    else max_cfg = min_cfg + $urandom_range(60);
    configure(1'(($urandom_range(1))), min_cfg, max_cfg);
  endfunction

  // Random runs: short or long, disarm and re-arm while the clock keeps running, resets now and then.
  task automatic run_random(int unsigned runs, int unsigned max_run, int unsigned max_gap, bit with_reset);
    repeat (runs) begin
      int unsigned gap = $urandom_range(max_gap, 1);
      int unsigned run_len = $urandom_range(max_run, 1);
      // unarmed gap; configuration only changes a cycle or more before the arm cycle
      for (int unsigned index = 0; index < gap; index++) begin
        if (index == 0 && gap >= 2 && $urandom_range(2) == 0) random_config();
        cycle_step(1'b1, index == gap - 1, 1'b0, next_random_active());
      end
      for (int unsigned index = 0; index < run_len; index++) begin
        if ($urandom_range(199) == 0) clear_pending = 1'b1;
        if (with_reset && $urandom_range(2999) == 0) begin
          do_reset($urandom_range(4, 1));
          break;
        end
        cycle_step(1'b1, 1'b0, 1'b1, next_random_active());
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
    script_checks = 0;
    errors = 0;
    checking = 1'b0;
    prev_armed = 1'b0;
    prev_clear_applied = 1'b0;
    prev_viol_applied = 1'b0;
    clear_pending = 1'b0;
    clear_aimed = 1'b0;
    script_active = 1'b0;
    script_base = 0;
    rst_n = 1'b0;
    run_start = 1'b0;
    armed = 1'b0;
    level = 1'b0;
    clear_counters = 1'b0;
    configure(1'b0, 8, 40);
    falling = 1'b0;
    min_period = PERIOD_W'(8);
    max_period = PERIOD_W'(40);
    do_reset($urandom_range(4, 2));
    case (test_name)
      "periods": begin
        for (int unsigned step = 0; step < PERIODS_STEPS; step++) begin
          periods_step_config(step);
          run_periods(step_falling, step_min, step_max, step_wait_timeout);
        end
        require_cover("accept at period MIN", model.cov_accept_at_min);
        require_cover("accept at period MAX", model.cov_accept_at_max);
        require_cover("violation at period MIN-1", model.cov_viol_at_min_m1);
        require_cover("timeout without reference", model.cov_timeout_wait);
        require_cover("timeout when locked", model.cov_timeout_locked);
        require_cover("reference after arm", model.cov_ref_after_arm);
        require_cover("reference after timeout", model.cov_ref_after_timeout);
        require_cover("accept_viol set", model.cov_accept_viol);
        require_cover("falling-edge accept", model.cov_accept_falling);
      end
      "ringing": begin
        for (int unsigned step = 0; step < RINGING_STEPS; step++) begin
          ringing_step_config(step);
          run_ringing(step_falling, step_min, step_max, step_cycles);
        end
        require_cover("accept_viol set", model.cov_accept_viol);
      end
      "saturate": begin
        // edges every two cycles against a long MIN: a violation on almost every edge
        configure(1'b0, MAX_PERIOD - 96, MAX_PERIOD);
        idle_cycles(3, 1'b0);
        cycle_step(1'b1, 1'b1, 1'b0, 1'b0);
        for (int unsigned index = 0; index < SAT_TOGGLE_CYCLES; index++)
        cycle_step(1'b1, 1'b0, 1'b1, 1'(index % 2));
        if (viol_count !== '1 || model.viol_total <= 64'hFFFF)
          fail($sformatf(
               "violation counter should saturate: got %0d after %0d violations", viol_count, model.viol_total
               ));
        // the clear is aimed at the next violation, at the full count: the count reads 1 after it
        clear_pending = 1'b1;
        clear_aimed   = 1'b1;
        for (int unsigned index = 0; index < 2000; index++) cycle_step(1'b1, 1'b0, 1'b1, 1'(index % 2));
        require_cover("violation counter saturated", model.cov_viol_saturated);
        require_cover("clear_counters with a non-zero count", model.cov_clear_nonzero);
        require_cover("clear_counters in a violation's cycle at the full count",
                      model.cov_clear_viol_saturated);
      end
      "clear_viol": begin
        for (int unsigned step = 0; step < CLEAR_VIOL_STEPS; step++)
        run_clear_viol(1'(step / 3), int'(step % 3) - 1);
        require_cover("clear_counters one cycle before a violation", model.cov_clear_before_viol);
        require_cover("clear_counters in a violation's cycle", model.cov_clear_with_viol);
        require_cover("clear_counters one cycle after a violation", model.cov_clear_after_viol);
      end
      "random", "runstart": begin
        // random: long runs with resets now and then; runstart: many short runs re-armed after 1 to 3 cycles
        long_runs = (test_name == "random");
        run_random(long_runs ? 120 : 1500, long_runs ? 3000 : 120, long_runs ? 20 : 3, long_runs);
        if (long_runs) begin
          require_cover("timeout", model.timeouts);
          require_cover("violation", model.viols);
        end
        require_cover("run_start while locked", model.cov_run_start_locked);
        if (long_runs) require_cover("clear_counters with a non-zero count", model.cov_clear_nonzero);
        else require_cover("accept", model.accepts);
        require_cover("clear_counters in a violation's cycle", model.cov_clear_with_viol);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle_cycles(5, 1'b0);
    finish_test();
  end

endmodule
