// Unit bench for km_glitch_filter: instances at FILTER_LEN 2, 3 and 8 checked every cycle against the reference
// model and, for clean streams with injected glitches, against the ideal "base level delayed by FILTER_LEN".
// Tests (+test=): random (default), pulses (FILTER_LEN-1 / FILTER_LEN / FILTER_LEN+1), glitch (short glitches).
module tb_glitch_filter;
  import km_pkg::*;
  import gf_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned PINS_SMALL = 5;
  localparam int unsigned PINS_WIDE = 33;  // one side: WIDTH data pins and the bus clock
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_ERRORS = 10;

  typedef enum int {
    MODE_RANDOM,
    MODE_CLEAN,
    MODE_PULSES
  } stim_mode_e;

  // Per-pin stimulus: queues of upcoming samples and of the glitch-free base level behind them.
  class gf_stim;
    int unsigned filter_len;
    int unsigned pins;
    int unsigned max_glitch;
    stim_mode_e mode;
    bit sample_q[64][$];
    bit base_q[64][$];
    bit base_level[64];
    bit run_level[64];
    int unsigned glitches;
    int unsigned pulses;

    function new(int unsigned filter_len_arg, int unsigned pins_arg, stim_mode_e mode_arg);
      filter_len = filter_len_arg;
      pins = pins_arg;
      mode = mode_arg;
      max_glitch = filter_len - 1;
      glitches = 0;
      pulses = 0;
      for (int pin = 0; pin < 64; pin++) begin
        base_level[pin] = 1'b0;
        run_level[pin]  = 1'(($urandom_range(1)));
      end
      if (mode == MODE_PULSES) build_pulse_script();
    endfunction

    function void push(int pin, bit sample, bit base, int unsigned count);
      repeat (count) begin
        sample_q[pin].push_back(sample);
        base_q[pin].push_back(base);
      end
    endfunction

    // Directed script, the same on every pin; odd pins start later so the pins do not move together.
    function void build_pulse_script();
      for (int pin = 0; pin < int'(pins); pin++) begin
        push(pin, 1'b0, 1'b0, 3 * filter_len + ((pin % 2) ? (pin % filter_len) + 1 : 0));
        for (int round = 0; round < 2; round++) begin
          for (int polarity = 0; polarity < 2; polarity++) begin
            bit base = 1'(polarity);
            if (base != base_level[pin]) begin
              push(pin, base, base, 3 * filter_len);
              base_level[pin] = base;
            end
            // FILTER_LEN-1 samples: a glitch, never passes
            push(pin, !base, base, filter_len - 1);
            push(pin, base, base, 2 * filter_len);
            if (pin == 0) glitches++;
            // exactly FILTER_LEN samples: passes, as a pulse of FILTER_LEN on the output
            push(pin, !base, !base, filter_len);
            push(pin, base, base, 2 * filter_len);
            if (pin == 0) pulses++;
            // FILTER_LEN+1 samples: passes
            push(pin, !base, !base, filter_len + 1);
            push(pin, base, base, 2 * filter_len);
            if (pin == 0) pulses++;
            // one-sample glitch
            push(pin, !base, base, 1);
            push(pin, base, base, filter_len + 1);
            if (pin == 0) glitches++;
          end
        end
      end
    endfunction

    function int unsigned pick_run_length();
      int unsigned kind = $urandom_range(99);
      if (kind < 30) return $urandom_range(filter_len - 1, 1);
      if (kind < 50) return filter_len;
      if (kind < 60) return filter_len + 1;
      return $urandom_range(4 * filter_len, 1);
    endfunction

    function void refill(int pin);
      case (mode)
        MODE_RANDOM: begin
          run_level[pin] = !run_level[pin];
          push(pin, run_level[pin], run_level[pin], pick_run_length());
        end
        MODE_CLEAN: begin
          int unsigned kind = $urandom_range(99);
          if (kind < 15) begin
            // a real level change: at least FILTER_LEN clean samples of the new level
            base_level[pin] = !base_level[pin];
            push(pin, base_level[pin], base_level[pin], filter_len + $urandom_range(6));
          end else if (kind < 75) begin
            // a glitch of 1..max_glitch samples, then at least one clean sample
            push(pin, !base_level[pin], base_level[pin], $urandom_range(max_glitch, 1));
            push(pin, base_level[pin], base_level[pin], $urandom_range(3, 1));
            glitches++;
          end else begin
            push(pin, base_level[pin], base_level[pin], $urandom_range(8, 1));
          end
        end
        default: push(pin, base_level[pin], base_level[pin], 1);
      endcase
    endfunction

    function void next(output bit [63:0] sample_word, output bit [63:0] base_word);
      sample_word = '0;
      base_word   = '0;
      for (int pin = 0; pin < int'(pins); pin++) begin
        if (sample_q[pin].size() == 0) refill(pin);
        sample_word[pin] = sample_q[pin].pop_front();
        base_word[pin]   = base_q[pin].pop_front();
      end
    endfunction

    function bit script_done();
      return sample_q[0].size() == 0;
    endfunction
  endclass

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                    clk;

  logic                  rst_n;
  logic [PINS_SMALL-1:0] sample_len2;
  logic [PINS_SMALL-1:0] level_len2;
  logic [ PINS_WIDE-1:0] sample_len3;
  logic [ PINS_WIDE-1:0] level_len3;
  logic [PINS_SMALL-1:0] sample_len8;
  logic [PINS_SMALL-1:0] level_len8;

  km_glitch_filter #(
      .PINS      (PINS_SMALL),
      .FILTER_LEN(2)
  ) u_filter_len2 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sample(sample_len2),
      .o_level (level_len2)
  );

  km_glitch_filter #(
      .PINS      (PINS_WIDE),
      .FILTER_LEN(3)
  ) u_filter_len3 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sample(sample_len3),
      .o_level (level_len3)
  );

  km_glitch_filter #(
      .PINS      (PINS_SMALL),
      .FILTER_LEN(8)
  ) u_filter_len8 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sample(sample_len8),
      .o_level (level_len8)
  );

  int unsigned filter_lens[NUM_DUTS] = '{2, 3, 8};
  int unsigned dut_pins[NUM_DUTS] = '{PINS_SMALL, PINS_WIDE, PINS_SMALL};
  gf_model models[NUM_DUTS];
  gf_stim stims[NUM_DUTS];
  bit [63:0] sample_word[NUM_DUTS];
  bit [63:0] base_word[NUM_DUTS];
  bit [63:0] base_history[NUM_DUTS][$];
  bit [63:0] prev_level[NUM_DUTS];
  longint unsigned checks;
  longint unsigned ideal_checks;
  longint unsigned passes_seen[NUM_DUTS];
  int unsigned errors;
  longint unsigned cycle;
  string test_name;
  int seed;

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
    $display("checks: %0d (model), %0d (ideal delayed level)", checks, ideal_checks);
    finish_verdict(errors, checks);
  endtask

  function automatic bit [63:0] dut_level(int dut);
    case (dut)
      0: return 64'(level_len2);
      1: return 64'(level_len3);
      default: return 64'(level_len8);
    endcase
  endfunction

  initial begin
    stim_mode_e mode;
    int unsigned run_cycles;
    int unsigned reset_left;
    bit checking;
    bit ideal_valid;
    bit prev_rst_n;
    seed = seed_arg();
    test_name = test_arg("random");
    void'($urandom(seed));
    case (test_name)
      "random": begin
        mode = MODE_RANDOM;
        run_cycles = 60000;
      end
      "pulses": begin
        mode = MODE_PULSES;
        run_cycles = 0;
      end
      "glitch": begin
        mode = MODE_CLEAN;
        run_cycles = 60000;
      end
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    $display("test %s seed %0d", test_name, seed);
    errors = 0;
    checks = 0;
    ideal_checks = 0;
    cycle = 0;
    checking = 1'b0;
    ideal_valid = (mode != MODE_RANDOM);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      models[dut] = new(filter_lens[dut], dut_pins[dut]);
      stims[dut] = new(filter_lens[dut], dut_pins[dut], mode);
      sample_word[dut] = '0;
      base_word[dut] = '0;
      prev_level[dut] = '0;
      passes_seen[dut] = 0;
    end
    // from a random initial state: reset first, pins already moving in random mode
    rst_n = 1'b0;
    reset_left = $urandom_range(4, 2);
    sample_len2 = '0;
    sample_len3 = '0;
    sample_len8 = '0;
    prev_rst_n = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      // the edge just taken: the model sees the inputs of the cycle before it
      for (int dut = 0; dut < NUM_DUTS; dut++) models[dut].step(rst_n, sample_word[dut]);
      if (!rst_n) checking = 1'b1;
      prev_rst_n = rst_n;
      #1;
      // inputs of the new cycle
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
        if (mode == MODE_RANDOM && $urandom_range(799) == 0) begin
          reset_left = $urandom_range(4, 0);
          rst_n = 1'b0;
        end
      end
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if (mode == MODE_RANDOM || rst_n) stims[dut].next(sample_word[dut], base_word[dut]);
        else sample_word[dut] = '0;
        if (mode != MODE_RANDOM) begin
          base_history[dut].push_back(rst_n ? base_word[dut] : 64'd0);
          if (base_history[dut].size() > filter_lens[dut] + 1) void'(base_history[dut].pop_front());
        end
      end
      sample_len2 = sample_word[0][PINS_SMALL-1:0];
      sample_len3 = sample_word[1][PINS_WIDE-1:0];
      sample_len8 = sample_word[2][PINS_SMALL-1:0];
      #1;
      if (checking) begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          bit [63:0] got;
          got = dut_level(dut);
          checks++;
          if (got !== models[dut].level) begin
            fail($sformatf(
                 "FILTER_LEN=%0d: o_level expected %h got %h", filter_lens[dut], models[dut].level, got));
          end
          if (ideal_valid) begin
            // output in cycle t is the base level presented in cycle t-FILTER_LEN (0 before the start)
            int unsigned depth;
            bit [63:0] ideal;
            depth = base_history[dut].size();
            ideal = (depth > filter_lens[dut]) ? base_history[dut][depth-1-filter_lens[dut]] : 64'd0;
            ideal_checks++;
            if (got !== ideal) begin
              fail($sformatf(
                   "FILTER_LEN=%0d: glitch passed or wrong latency: expected %h got %h",
                   filter_lens[dut],
                   ideal,
                   got
                   ));
            end
          end
          passes_seen[dut] += $countones(got ^ prev_level[dut]);
          prev_level[dut] = got;
        end
      end
      if (mode == MODE_PULSES) begin
        if (stims[0].script_done() && stims[1].script_done() && stims[2].script_done()) begin
          if (run_cycles == 0) run_cycles = 32'(cycle) + 40;
        end
      end
      if (run_cycles != 0 && cycle >= run_cycles) break;
    end
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      $display("FILTER_LEN=%0d: glitches injected per pin-stream %0d, output transitions %0d",
               filter_lens[dut], stims[dut].glitches, passes_seen[dut]);
      if (mode != MODE_RANDOM && (stims[dut].glitches == 0 || passes_seen[dut] == 0))
        fail("scenario not exercised: no glitch or no level change");
    end
    finish_test();
  end

endmodule
