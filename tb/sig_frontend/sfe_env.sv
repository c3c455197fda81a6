// Front-end bench environment for one CHANNELS and FILTER_LEN: board-pin stimulus (random runs, or clean
// levels with glitches of up to FILTER_LEN-1 samples), every output checked every cycle, configuration
// changes included, against sfe_model and, for clean stimulus, against the ideal "board level delayed by the
// filter"; a sig_gate behind it for the rate target.
module sfe_env
  import sig_pkg::*;
  import sfe_model_pkg::*;
  import sg_model_pkg::*;
#(
    parameter int unsigned CHANNELS   = 16,
    parameter int unsigned FILTER_LEN = 3
) (
    input  logic            i_clk,
    input  logic            i_active,
    output logic            o_done,
    output longint unsigned o_errors,
    output longint unsigned o_checks
);

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned NUM_BITS = B_DATA + CHANNELS;
  localparam int unsigned RING = 64;
  localparam int unsigned GATE_W = 32;

  typedef enum int {
    PIN_RANDOM,
    PIN_CLEAN,
    PIN_PERIODIC
  } pin_mode_e;

  // One board pin: queues of upcoming samples and of the glitch-free level behind them.
  class sfe_pin;
    int unsigned filter_len;
    pin_mode_e mode;
    int unsigned min_run;
    int unsigned max_run;
    int unsigned glitch_pct;
    bit level;
    bit sample_q[$];
    bit base_q[$];
    int unsigned glitches_max;  // glitches of exactly FILTER_LEN-1 samples
    int unsigned glitches;
    int unsigned pulses_min;  // level runs of exactly FILTER_LEN samples

    function new(int unsigned filter_len_arg);
      filter_len = filter_len_arg;
      mode = PIN_RANDOM;
      min_run = filter_len;
      max_run = 4 * filter_len;
      glitch_pct = 30;
      level = 1'($urandom_range(1));
      glitches_max = 0;
      glitches = 0;
      pulses_min = 0;
    endfunction

    function void configure(pin_mode_e mode_arg, int unsigned min_arg, int unsigned max_arg,
                            int unsigned glitch_arg);
      mode = mode_arg;
      min_run = (min_arg < filter_len) ? filter_len : min_arg;
      max_run = (max_arg < min_run) ? min_run : max_arg;
      glitch_pct = glitch_arg;
      restart();
    endfunction

    // drop what is queued; the next run starts with FILTER_LEN clean samples of the present level
    function void restart();
      sample_q.delete();
      base_q.delete();
    endfunction

    function void push(bit sample, bit base, int unsigned count);
      repeat (count) begin
        sample_q.push_back(sample);
        base_q.push_back(base);
      end
    endfunction

    function void refill();
      int unsigned run;
      case (mode)
        PIN_RANDOM: begin
          level = !level;
          run = ($urandom_range(2) == 0) ? $urandom_range(filter_len - 1, 1) :
              $urandom_range(3 * filter_len, 1);
          push(level, level, run);
        end
        PIN_PERIODIC: begin
          level = !level;
          push(level, level, min_run);
        end
        default: begin
          int unsigned left;
          int unsigned pick = $urandom_range(99);
          if ((min_run <= filter_len) && (pick < 25)) run = filter_len;
          else if ((min_run <= filter_len + 1) && (pick < 35)) run = filter_len + 1;
          else run = $urandom_range(max_run, min_run);
          if (run == filter_len) pulses_min++;
          // the first FILTER_LEN samples of a level are clean; then glitches, each followed by a clean sample
          push(level, level, filter_len);
          left = run - filter_len;
          while (left > 0) begin
            if ((left >= 2) && ($urandom_range(99) < glitch_pct)) begin
              int unsigned glitch = ($urandom_range(
                  99
              ) < 40) ? filter_len - 1 : $urandom_range(
                  filter_len - 1, 1
              );
              if (glitch > left - 1) glitch = left - 1;
              push(!level, level, glitch);
              push(level, level, 1);
              left -= glitch + 1;
              glitches++;
              if (glitch == filter_len - 1) glitches_max++;
            end else begin
              push(level, level, 1);
              left--;
            end
          end
          level = !level;
        end
      endcase
    endfunction

    function void next(output bit sample, output bit base);
      if (sample_q.size() == 0) refill();
      sample = sample_q.pop_front();
      base   = base_q.pop_front();
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------------
  // Units under test: the front end and, behind it, the gate (for the throughput target)
  // ------------------------------------------------------------------------------------------------
  logic                       rst_n;
  logic                       sa_clk;
  logic                       sa_start;
  logic                       sa_stop;
  logic                       sa_qual;
  logic        [CHANNELS-1:0] sa_data;
  logic                       clk_falling;
  logic                       start_falling;
  logic                       stop_falling;
  logic                       stop_from_start;
  logic signed [OFFSET_W-1:0] sample_offset;
  logic                       clk_edge;
  logic                       start_edge;
  logic                       stop_edge;
  logic                       qual;
  logic        [CHANNELS-1:0] sample_data;

  sig_frontend #(
      .CHANNELS  (CHANNELS),
      .FILTER_LEN(FILTER_LEN)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_sa_clk         (sa_clk),
      .i_sa_start       (sa_start),
      .i_sa_stop        (sa_stop),
      .i_sa_qual        (sa_qual),
      .i_sa_data        (sa_data),
      .i_clk_falling    (clk_falling),
      .i_start_falling  (start_falling),
      .i_stop_falling   (stop_falling),
      .i_stop_from_start(stop_from_start),
      .i_sample_offset  (sample_offset),
      .o_clk_edge       (clk_edge),
      .o_start_edge     (start_edge),
      .o_stop_edge      (stop_edge),
      .o_qual           (qual),
      .o_sample_data    (sample_data)
  );

  logic                          run_cont;
  logic                          stop_run;
  logic        [MIN_CLOCK_W-1:0] min_clock;
  logic        [     GATE_W-1:0] max_gate;
  gate_state_e                   gate_state;
  logic                          gate_take;
  logic                          gate_fast;
  logic                          gate_level;
  logic                          unused_continuous;
  logic                          unused_open;
  logic                          unused_close;
  logic                          unused_timeout;
  logic        [     GATE_W-1:0] unused_count;
  logic        [     GATE_W-1:0] unused_len;

  sig_gate #(
      .GATE_W(GATE_W)
  ) u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_clk_edge   (clk_edge),
      .i_start_edge (start_edge),
      .i_stop_edge  (stop_edge),
      .i_qual       (qual),
      .i_qual_enable(1'b1),
      .i_qual_low   (1'b0),
      .i_min_clock  (min_clock),
      .i_max_gate   (max_gate),
      .i_run_single (1'b0),
      .i_run_cont   (run_cont),
      .i_stop_run   (stop_run),
      .o_state      (gate_state),
      .o_continuous (unused_continuous),
      .o_gate       (gate_level),
      .o_open       (unused_open),
      .o_take       (gate_take),
      .o_close      (unused_close),
      .o_timeout    (unused_timeout),
      .o_fast       (gate_fast),
      .o_clk_count  (unused_count),
      .o_gate_len   (unused_len)
  );

  // ------------------------------------------------------------------------------------------------
  // Bench state
  // ------------------------------------------------------------------------------------------------
  sfe_model model;
  sg_model gate_model;
  sfe_pin pins[NUM_BITS];
  sfe_cfg_t cfg;
  sfe_word_t base_ring[RING];  // base level captured at edge k, at index k % RING
  sfe_cfg_t cfg_ring[RING];  // configuration driven in cycle k (captured at the edge that ends it)
  longint unsigned cycle;
  longint unsigned errors;
  longint unsigned checks;
  longint unsigned ideal_from;  // ideal checks from this cycle on (clean stimulus only, not before a reset)
  bit checking;
  bit ideal_on;
  longint unsigned last_clk_edge_cycle;
  longint unsigned last_clk_edge_formed;  // the cycle in which that clock edge was formed (t-1-D)
  longint unsigned last_cfg_change;  // the last cycle k whose configuration differs from that of k-1
  bit clk_edge_seen;
  longint unsigned n_clk_edges, n_start_edges, n_stop_edges, n_offset_checks;
  longint unsigned n_offered, n_taken;
  bit gate_cmd_cont;
  bit gate_cmd_stop;
  bit expect_zero;
  sfe_out_t out_before;  // the outputs at the start of the cycle, before this cycle's inputs are driven
  sfe_cfg_t cfg_driven;  // the configuration driven in the previous cycle
  bit cfg_changed;
  bit strict_registers;
  longint unsigned n_cfg_comb;
  int unsigned gate_min_clock;  // the gate's MIN_CLOCK and MAX_GATE, changed only while it is not running
  longint unsigned gate_max;

  assign o_errors = errors;
  assign o_checks = checks;

  task automatic fail(string message);
    errors++;
    $display("MISMATCH CHANNELS=%0d FILTER_LEN=%0d cycle %0d: %s", CHANNELS, FILTER_LEN, cycle, message);
    if (errors >= (strict_registers ? 10 * MAX_ERRORS : MAX_ERRORS)) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check_value(string name, longint unsigned actual, longint unsigned expected);
    checks++;
    if (actual != expected) fail($sformatf("%s: expected 0x%0h, got 0x%0h", name, expected, actual));
  endtask

  function automatic int unsigned delay_ctrl(sfe_cfg_t of_cfg);
    return (of_cfg.offset > 0) ? of_cfg.offset : 0;
  endfunction

  function automatic int unsigned delay_data(sfe_cfg_t of_cfg);
    return (of_cfg.offset < 0) ? -of_cfg.offset : 0;
  endfunction

  function automatic sfe_word_t base_at(longint unsigned index);
    return base_ring[index%RING];
  endfunction

  function automatic bit [31:0] data_mask();
    return (CHANNELS >= 32) ? 32'hFFFF_FFFF : ((32'd1 << CHANNELS) - 1);
  endfunction

  function automatic void set_cfg(sfe_cfg_t new_cfg);
    cfg = new_cfg;
  endfunction

  function automatic sfe_cfg_t random_cfg();
    sfe_cfg_t new_cfg;
    new_cfg.clk_falling = 1'($urandom_range(1));
    new_cfg.start_falling = 1'($urandom_range(1));
    new_cfg.stop_falling = 1'($urandom_range(1));
    new_cfg.stop_from_start = 1'($urandom_range(1));
    new_cfg.offset = $urandom_range(15) - 8;
    return new_cfg;
  endfunction

  // Ideal outputs of cycle t for clean stimulus: F(x, t) is the base level captured at edge t-1-FILTER_LEN.
  // The output registers are loaded with the taps that the offset of cycle t-1 selects; an edge pulse carries
  // the edge select of its own cycle e = t-1-D.
  task automatic ideal_check();
    sfe_cfg_t tap_cfg = cfg_ring[(cycle-1)%RING];
    longint unsigned edge_cycle = cycle - 1 - delay_ctrl(tap_cfg);
    sfe_cfg_t edge_cfg = cfg_ring[edge_cycle%RING];
    longint unsigned edge_index = cycle - 2 - FILTER_LEN - delay_ctrl(tap_cfg);
    longint unsigned data_index = cycle - 2 - FILTER_LEN - delay_data(tap_cfg);
    sfe_word_t now_ctrl = base_at(edge_index);
    sfe_word_t before_ctrl = base_at(edge_index - 1);
    bit stop_src_now = edge_cfg.stop_from_start ? now_ctrl[B_START] : now_ctrl[B_STOP];
    bit stop_src_before = edge_cfg.stop_from_start ? before_ctrl[B_START] : before_ctrl[B_STOP];
    check_value("ideal o_clk_edge", clk_edge, sfe_model::edge_of(
                now_ctrl[B_CLK], before_ctrl[B_CLK], edge_cfg.clk_falling));
    check_value("ideal o_start_edge", start_edge, sfe_model::edge_of(
                now_ctrl[B_START], before_ctrl[B_START], edge_cfg.start_falling));
    check_value("ideal o_stop_edge", stop_edge, sfe_model::edge_of(
                stop_src_now, stop_src_before, edge_cfg.stop_falling));
    check_value("ideal o_qual", qual, now_ctrl[B_QUAL]);
    check_value("ideal o_sample_data", 32'(sample_data), 32'(base_at(data_index) >> B_DATA) & data_mask());
    // the specification's sample point: the word shifted for the pin edge captured at k is the data at k + d
    if (clk_edge) begin
      longint unsigned pin_edge = edge_index;
      check_value($sformatf("sample at offset %0d", tap_cfg.offset), 32'(sample_data), 32'(base_at(
                  pin_edge + longint'(tap_cfg.offset)) >> B_DATA) & data_mask());
      n_offset_checks++;
    end
  endtask

  // One core cycle: the test hands the reset input to the one driver process below and waits for that cycle.
  bit req_rst;
  bit req_pending = 1'b0;

  task automatic cycle_run(bit rst_in = 1'b1);
    req_rst = rst_in;
    req_pending = 1'b1;
    wait (req_pending == 1'b0);
  endtask

  initial begin
    forever begin
      wait (req_pending == 1'b1);
      cycle_work(req_rst);
      req_pending = 1'b0;
    end
  end

  // The work of one cycle: check cycle t, then drive the pins for the edge that ends it and step the models.
  task automatic cycle_work(bit rst_in);
    sfe_word_t pin_word;
    sfe_word_t base_word;
    sg_in_t gate_in;
    sg_dec_t gate_dec;
    @(negedge i_clk);
    cycle++;
    out_before.clk_edge = clk_edge;
    out_before.start_edge = start_edge;
    out_before.stop_edge = stop_edge;
    out_before.qual = qual;
    out_before.data = 32'(sample_data);
    if (expect_zero) begin
      check_value("o_clk_edge after reset", clk_edge, 0);
      check_value("o_start_edge after reset", start_edge, 0);
      check_value("o_stop_edge after reset", stop_edge, 0);
      check_value("o_qual after reset", qual, 0);
      check_value("o_sample_data after reset", 32'(sample_data), 0);
      expect_zero = 1'b0;
    end
    if (checking) begin
      check_value("o_clk_edge", clk_edge, model.out.clk_edge);
      check_value("o_start_edge", start_edge, model.out.start_edge);
      check_value("o_stop_edge", stop_edge, model.out.stop_edge);
      check_value("o_qual", qual, model.out.qual);
      check_value("o_sample_data", 32'(sample_data), model.out.data);
      // same-polarity filtered edges are at least 2 x FILTER_LEN cycles apart: checked between two clock
      // edges formed and delayed under one configuration (a polarity change, or an offset change that
      // repeats or skips delay-line taps, legitimately brings them closer)
      if (clk_edge) begin
        longint unsigned formed = cycle - 1 - delay_ctrl(cfg_ring[(cycle-1)%RING]);
        if (clk_edge_seen && (last_cfg_change <= last_clk_edge_formed)) begin
          checks++;
          if (cycle - last_clk_edge_cycle < 2 * FILTER_LEN)
            fail($sformatf("clock edges %0d cycles apart", cycle - last_clk_edge_cycle));
        end
        clk_edge_seen = 1'b1;
        last_clk_edge_cycle = cycle;
        last_clk_edge_formed = formed;
      end
      if (ideal_on && (cycle >= ideal_from)) ideal_check();
      n_clk_edges += clk_edge;
      n_start_edges += start_edge;
      n_stop_edges += stop_edge;
    end
    // the gate behind the front end, on the front end's own outputs
    gate_in = '{default: 0};
    gate_in.clk = clk_edge;
    gate_in.start = start_edge;
    gate_in.stop = stop_edge;
    gate_in.qual = qual;
    gate_in.qual_enable = 1'b1;
    gate_in.min_clock = gate_min_clock;
    gate_in.max_gate = gate_max;
    gate_in.run_cont = gate_cmd_cont;
    gate_in.stop_run = gate_cmd_stop;
    run_cont = gate_cmd_cont;
    stop_run = gate_cmd_stop;
    min_clock = MIN_CLOCK_W'(gate_min_clock);
    max_gate = GATE_W'(gate_max);
    gate_cmd_cont = 1'b0;
    gate_cmd_stop = 1'b0;
    #1;
    if (checking) begin
      gate_dec = gate_model.decide(gate_in);
      check_value("gate o_state", 32'(gate_state), gate_model.state);
      check_value("gate o_gate", gate_level, gate_model.state == SG_OPEN);
      check_value("gate o_take", gate_take, gate_dec.take);
      check_value("gate o_fast", gate_fast, gate_dec.fast);
      if (clk_edge && gate_dec.in_window && gate_dec.qual_ok) n_offered++;
      n_taken += gate_take;
      gate_model.step(gate_in, rst_in);
    end
    // board pins for the edge at the end of this cycle
    for (int unsigned bit_index = 0; bit_index < NUM_BITS; bit_index++) begin
      bit sample, base;
      pins[bit_index].next(sample, base);
      pin_word[bit_index]  = sample;
      base_word[bit_index] = base;
    end
    pin_word[WORD_W-1:NUM_BITS]  = '0;
    base_word[WORD_W-1:NUM_BITS] = '0;
    base_ring[(cycle+1)%RING]    = base_word;
    if (cfg != cfg_ring[(cycle-1)%RING]) last_cfg_change = cycle;
    cfg_ring[cycle%RING] = cfg;
    sa_clk               = pin_word[B_CLK];
    sa_start             = pin_word[B_START];
    sa_stop              = pin_word[B_STOP];
    sa_qual              = pin_word[B_QUAL];
    sa_data              = CHANNELS'(pin_word >> B_DATA);
    clk_falling          = cfg.clk_falling;
    start_falling        = cfg.start_falling;
    stop_falling         = cfg.stop_falling;
    stop_from_start      = cfg.stop_from_start;
    sample_offset        = OFFSET_W'(cfg.offset);
    rst_n                = rst_in;
    // The outputs are registers: new pins and reset change nothing before the next edge. A configuration
    // change is checked the same way only in the registers test (it changes configuration on purpose).
    #1;
    cfg_changed = (cfg != cfg_driven);
    cfg_driven  = cfg;
    if (checking && (!cfg_changed || strict_registers)) begin
      bit held = (clk_edge == out_before.clk_edge) && (start_edge == out_before.start_edge)
                 && (stop_edge == out_before.stop_edge) && (qual == out_before.qual)
                 && (32'(sample_data) == out_before.data);
      checks++;
      if (!held) begin
        if (cfg_changed) n_cfg_comb++;
        fail($sformatf(
             {
               "outputs changed between clock edges%s: clk %0d->%0d start %0d->%0d stop %0d->%0d ",
               "qual %0d->%0d data 0x%0h->0x%0h"
             },
             cfg_changed ? " on a configuration change" : "",
             out_before.clk_edge,
             clk_edge,
             out_before.start_edge,
             start_edge,
             out_before.stop_edge,
             stop_edge,
             out_before.qual,
             qual,
             out_before.data,
             sample_data
             ));
      end
    end
    model.step(pin_word, rst_in, cfg);
    if (!rst_in) begin
      if (!checking) gate_model.reset();
      checking = 1'b1;
      clk_edge_seen = 1'b0;
      if (ideal_from < cycle + 2 * FILTER_LEN + 16) ideal_from = cycle + 2 * FILTER_LEN + 16;
      // the board levels start again from clean runs, so the ideal reference holds after the reset
      foreach (pins[bit_index]) pins[bit_index].restart();
    end
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) cycle_run();
  endtask

  // data pins clean with glitches; control pins with runs that suit each role
  task automatic pins_clean(int unsigned glitch_pct);
    pins[B_CLK].configure(PIN_CLEAN, FILTER_LEN, 3 * FILTER_LEN, glitch_pct);
    pins[B_START].configure(PIN_CLEAN, 20, 120, glitch_pct);
    pins[B_STOP].configure(PIN_CLEAN, 20, 120, glitch_pct);
    pins[B_QUAL].configure(PIN_CLEAN, FILTER_LEN, 6 * FILTER_LEN, glitch_pct);
    for (int unsigned bit_index = B_DATA; bit_index < NUM_BITS; bit_index++)
      pins[bit_index].configure(PIN_CLEAN, FILTER_LEN, 4 * FILTER_LEN, glitch_pct);
  endtask

  task automatic pins_random();
    foreach (pins[bit_index]) pins[bit_index].configure(PIN_RANDOM, 1, 1, 0);
  endtask

  task automatic expect_some(string name, longint unsigned count);
    checks++;
    if (count == 0) fail($sformatf("%s: none seen", name));
  endtask

  // ------------------------------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------------------------------

  // The gate behind the front end: STOP_RUN, new MIN_CLOCK and MAX_GATE once it is not running, RUN_CONT.
  task automatic gate_restart(int unsigned new_min_clock, longint unsigned new_max);
    gate_cmd_stop = 1'b1;
    cycle_run();
    cycle_run();
    gate_min_clock = new_min_clock;
    gate_max = new_max;
    gate_cmd_cont = 1'b1;
    cycle_run();
  endtask

  // Random pin runs (many shorter than FILTER_LEN), random configuration, resets in operation: model only.
  // The gate behind runs short gates with random MIN_CLOCK, so it also sees timeouts and CLOCK_FAST edges.
  task automatic test_random(int unsigned cycles_total);
    ideal_on = 1'b0;
    pins_random();
    for (int unsigned n = 0; n < cycles_total; n++) begin
      if (n % 700 == 0) begin
        set_cfg(random_cfg());
        gate_restart($urandom_range(4 * FILTER_LEN), $urandom_range(80, 1));
      end
      cycle_run($urandom_range(2500) != 0);
    end
    expect_some("clock edges", n_clk_edges);
  endtask

  // Clean levels with glitches of 1..FILTER_LEN-1 samples on every input, and level runs of exactly
  // FILTER_LEN: the outputs equal the ideal delayed levels (no glitch passes, every FILTER_LEN run is taken).
  task automatic test_glitch(int unsigned cycles_total);
    int unsigned glitches_max = 0, pulses_min = 0, glitches = 0;
    ideal_on = 1'b1;
    pins_clean(60);
    for (int unsigned n = 0; n < cycles_total; n++) begin
      if (n % 1500 == 0) set_cfg(random_cfg());
      cycle_run();
    end
    foreach (pins[bit_index]) begin
      glitches += pins[bit_index].glitches;
      glitches_max += pins[bit_index].glitches_max;
      pulses_min += pins[bit_index].pulses_min;
    end
    $display("glitches %0d (of FILTER_LEN-1 samples: %0d), runs of exactly FILTER_LEN: %0d", glitches,
             glitches_max, pulses_min);
    expect_some("glitches of FILTER_LEN-1", glitches_max);
    expect_some("runs of FILTER_LEN", pulses_min);
    expect_some("clock edges", n_clk_edges);
    expect_some("START edges", n_start_edges);
    expect_some("STOP edges", n_stop_edges);
  endtask

  // Every edge-select combination (clock, START, STOP polarity, STOP from START), clean with glitches.
  task automatic test_polarity();
    ideal_on = 1'b1;
    pins_clean(40);
    for (int combo = 0; combo < 16; combo++) begin
      sfe_cfg_t new_cfg;
      longint unsigned clk_before = n_clk_edges, start_before = n_start_edges, stop_before = n_stop_edges;
      new_cfg.clk_falling = combo[0];
      new_cfg.start_falling = combo[1];
      new_cfg.stop_falling = combo[2];
      new_cfg.stop_from_start = combo[3];
      new_cfg.offset = $urandom_range(15) - 8;
      set_cfg(new_cfg);
      run_cycles(900);
      expect_some($sformatf("clock edges, combination %0d", combo), n_clk_edges - clk_before);
      expect_some($sformatf("START edges, combination %0d", combo), n_start_edges - start_before);
      expect_some($sformatf("STOP edges, combination %0d", combo), n_stop_edges - stop_before);
    end
  endtask

  // Every sample offset -8..+7, clean with glitches: the word for each clock edge is the data at that offset.
  task automatic test_offset();
    ideal_on = 1'b1;
    pins_clean(30);
    for (int offset = -8; offset <= 7; offset++) begin
      sfe_cfg_t new_cfg = random_cfg();
      longint unsigned count_before = n_offset_checks;
      new_cfg.offset = offset;
      set_cfg(new_cfg);
      run_cycles(500);
      expect_some($sformatf("sample checks at offset %0d", offset), n_offset_checks - count_before);
    end
  endtask

  // Resets in operation, with clean and with random pins.
  task automatic test_reset();
    for (int round = 0; round < 40; round++) begin
      ideal_on = round[0];
      if (round[0]) pins_clean(40);
      else pins_random();
      set_cfg(random_cfg());
      run_cycles($urandom_range(300, 30));
      repeat ($urandom_range(3, 1)) cycle_run(1'b0);
      // the outputs are 0 in the cycle after the reset edge
      expect_zero = 1'b1;
      cycle_run();
    end
  endtask

  // Throughput at the filter's bound: a clean board clock with runs of exactly FILTER_LEN (a same-polarity
  // edge every 2 x FILTER_LEN core cycles), MIN_CLOCK = 2 x FILTER_LEN, back-to-back continuous gates (START
  // = STOP, same input and edge): every qualified edge inside the windows must be taken.
  task automatic test_bound(int unsigned cycles_total);
    sfe_cfg_t new_cfg = random_cfg();
    ideal_on = 1'b1;
    new_cfg.stop_from_start = 1'b1;
    new_cfg.stop_falling = new_cfg.start_falling;
    pins_clean(30);
    pins[B_CLK].configure(PIN_PERIODIC, FILTER_LEN, FILTER_LEN, 0);
    pins[B_QUAL].configure(PIN_CLEAN, 100000, 100000, 0);
    pins[B_QUAL].level = 1'b1;
    pins[B_QUAL].restart();
    set_cfg(new_cfg);
    run_cycles(3 * FILTER_LEN + 20);
    gate_cmd_cont = 1'b1;
    run_cycles(cycles_total);
    gate_cmd_stop = 1'b1;
    run_cycles(2);
    $display("TARGET bound_edges_taken=%0d offered=%0d filter_len=%0d edge_period=%0d channels=%0d", n_taken,
             n_offered, FILTER_LEN, 2 * FILTER_LEN, CHANNELS);
    expect_some("offered clock edges at the bound", n_offered);
    check_value("clock edges at the filter's bound taken", n_taken, n_offered);
    checks++;
    // every board edge of the run reached the gate: runs of FILTER_LEN give one edge per 2 x FILTER_LEN
    // cycles
    if (n_offered < ((cycles_total - 300) / (2 * FILTER_LEN)) - 2)
      fail($sformatf("only %0d edges offered in %0d cycles", n_offered, cycles_total));
  endtask

  // The outputs are registers: a configuration change (one field at a time, while the pins move) must not
  // change them before the next clock edge.
  task automatic test_registers();
    string field_names[5] = '{
        "CLK_FALLING",
        "START_FALLING",
        "STOP_FALLING",
        "STOP_FROM_START",
        "SAMPLE_OFFSET"
    };
    ideal_on = 1'b0;
    strict_registers = 1'b1;
    pins_clean(30);
    set_cfg(random_cfg());
    run_cycles(40);
    for (int field = 0; field < 5; field++) begin
      longint unsigned errors_before = errors;
      int changes = (field == 4) ? 40 : 16;
      for (int round = 0; round < changes; round++) begin
        sfe_cfg_t new_cfg = cfg;
        case (field)
          0: new_cfg.clk_falling = !cfg.clk_falling;
          1: new_cfg.start_falling = !cfg.start_falling;
          2: new_cfg.stop_falling = !cfg.stop_falling;
          3: new_cfg.stop_from_start = !cfg.stop_from_start;
          default: new_cfg.offset = ((cfg.offset + 9 + $urandom_range(14)) % 16) - 8;
        endcase
        set_cfg(new_cfg);
        run_cycles($urandom_range(60, 30));
      end
      $display("configuration field %s: %0d changes, outputs changed between edges in %0d",
               field_names[field], changes, errors - errors_before);
    end
  endtask

  initial begin
    string test_name;
    o_done = 1'b0;
    rst_n = 1'b0;  // in reset until the test starts, also when not selected
    errors = 0;
    checks = 0;
    cycle = 0;
    ideal_from = 0;
    checking = 1'b0;
    ideal_on = 1'b0;
    clk_edge_seen = 1'b0;
    last_clk_edge_formed = 0;
    last_cfg_change = 0;
    n_clk_edges = 0;
    n_start_edges = 0;
    n_stop_edges = 0;
    n_offset_checks = 0;
    n_offered = 0;
    n_taken = 0;
    gate_cmd_cont = 1'b0;
    gate_cmd_stop = 1'b0;
    expect_zero = 1'b0;
    strict_registers = 1'b0;
    n_cfg_comb = 0;
    gate_min_clock = 2 * FILTER_LEN;
    gate_max = (64'd1 << GATE_W) - 1;
    foreach (base_ring[idx]) base_ring[idx] = '0;
    model = new(CHANNELS, FILTER_LEN);
    gate_model = new(GATE_W);
    foreach (pins[bit_index]) pins[bit_index] = new(FILTER_LEN);
    cfg = random_cfg();
    wait (i_active === 1'b1);
    test_name = km_bench_pkg::test_arg("random");
    // from a random initial state: pins moving, then reset
    pins_random();
    repeat ($urandom_range(5, 2)) cycle_run(1'b0);
    case (test_name)
      "random": test_random(40000);
      "glitch": test_glitch(30000);
      "polarity": test_polarity();
      "offset": test_offset();
      "reset": test_reset();
      "bound": test_bound(20000);
      "registers": test_registers();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    run_cycles(2);
    $display("CHANNELS=%0d FILTER_LEN=%0d: %0d cycles, edges clock %0d START %0d STOP %0d, sample checks %0d",
             CHANNELS, FILTER_LEN, cycle, n_clk_edges, n_start_edges, n_stop_edges, n_offset_checks);
    o_done = 1'b1;
  end

endmodule
