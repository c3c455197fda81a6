// Test sequences of the gate-control bench, as a class so that each sequence is compiled once: the tests
// hand one cycle of inputs at a time to the environment's driver and read back what the driver observed.
package sg_tests_pkg;
  import sg_model_pkg::*;

  typedef struct {
    sg_in_t in;
    bit rst_n;
  } sg_req_t;

  class sg_tests #(
      parameter int unsigned GATE_W = 32
  );
    localparam int unsigned MAX_ERRORS = 10;
    localparam longint unsigned GATE_FULL = (GATE_W >= 64) ? '1 : ((64'd1 << GATE_W) - 1);

    mailbox #(sg_req_t) req_mb;
    mailbox #(bit) ack_mb;
    sg_model model;
    sg_in_t cfg;  // configuration fields; pulses are per cycle
    longint unsigned cycle;
    longint unsigned errors;
    longint unsigned checks;
    bit checking;
    int unsigned prev_state;
    longint unsigned trans_seen[4][4];
    // decision pulses seen, for the directed tests' own expectations
    longint unsigned n_open, n_close, n_timeout, n_take, n_fast;
    longint unsigned last_open_cycle, last_close_cycle, last_timeout_cycle;
    sg_dec_t last_dec;
    // the unit's registered outputs in the last cycle driven, as the driver saw them
    longint unsigned obs_state, obs_len, obs_count;
    bit obs_cont, obs_gate;

    function new();
      req_mb = new();
      ack_mb = new();
      model = new(GATE_W);
      cfg = '{default: 0};
      cfg.max_gate = GATE_FULL;
      cycle = 0;
      errors = 0;
      checks = 0;
      checking = 1'b0;
      prev_state = SG_IDLE;
      n_open = 0;
      n_close = 0;
      n_timeout = 0;
      n_take = 0;
      n_fast = 0;
      foreach (trans_seen[from, to]) trans_seen[from][to] = 0;
    endfunction

    static function bit legal_transition(int unsigned from, int unsigned to);
      case (from)
        SG_IDLE: return (to == SG_IDLE) || (to == SG_WAIT_START);
        SG_WAIT_START: return (to == SG_WAIT_START) || (to == SG_OPEN) || (to == SG_IDLE);
        SG_OPEN: return 1'b1;
        default: return (to == SG_HOLD) || (to == SG_WAIT_START) || (to == SG_IDLE);
      endcase
    endfunction

    function void fail(string message);
      errors++;
      $display("MISMATCH GATE_W=%0d cycle %0d: %s", GATE_W, cycle, message);
      if (errors >= MAX_ERRORS) begin
        $display("TEST FAILED");
        $fatal(1, "too many errors");
      end
    endfunction

    function void check_value(string name, longint unsigned actual, longint unsigned expected);
      checks++;
      if (actual != expected) fail($sformatf("%s: expected 0x%0h, got 0x%0h", name, expected, actual));
    endfunction

    function void expect_value(string name, longint unsigned actual, longint unsigned expected);
      checks++;
      if (actual != expected) fail($sformatf("%s: expected %0d, got %0d", name, expected, actual));
    endfunction

    function sg_in_t idle_in();
      sg_in_t in = cfg;
      in.clk = 1'b0;
      in.start = 1'b0;
      in.stop = 1'b0;
      in.run_single = 1'b0;
      in.run_cont = 1'b0;
      in.stop_run = 1'b0;
      return in;
    endfunction

    // one core cycle, done by the environment's driver
    task cycle_run(sg_in_t in, bit rst_in = 1'b1);
      sg_req_t req;
      bit ack;
      req.in = in;
      req.rst_n = rst_in;
      req_mb.put(req);
      ack_mb.get(ack);
    endtask

    task idle_cycles(int unsigned count);
      repeat (count) cycle_run(idle_in());
    endtask

    task pulse(bit clk_p, bit start_p, bit stop_p);
      sg_in_t in = idle_in();
      in.clk   = clk_p;
      in.start = start_p;
      in.stop  = stop_p;
      cycle_run(in);
    endtask

    task command(bit single, bit cont_cmd, bit stop_cmd);
      sg_in_t in = idle_in();
      in.run_single = single;
      in.run_cont   = cont_cmd;
      in.stop_run   = stop_cmd;
      cycle_run(in);
    endtask

    function void set_cfg(int unsigned min_clk, longint unsigned max_g, bit q_en, bit q_low);
      cfg.min_clock = min_clk;
      cfg.max_gate = max_g;
      cfg.qual_enable = q_en;
      cfg.qual_low = q_low;
    endfunction

    // ----------------------------------------------------------------------------------------------
    // Directed tests. Each one also checks its own expectations (open, close and timeout cycles, counts)
    // computed here from the specification's text, on top of the per-cycle model comparison.
    // ----------------------------------------------------------------------------------------------

    // Every legal transition at least once; the per-cycle check flags any other.
    task test_transitions();
      set_cfg(0, 5, 1'b0, 1'b0);
      idle_cycles(2);  // IDLE -> IDLE
      command(1, 0, 0);  // IDLE -> WAIT_START
      idle_cycles(2);  // WAIT_START -> WAIT_START
      command(0, 0, 1);  // WAIT_START -> IDLE
      command(1, 0, 0);
      pulse(0, 1, 0);  // WAIT_START -> OPEN
      idle_cycles(2);  // OPEN -> OPEN
      pulse(0, 0, 1);  // OPEN -> HOLD (single, STOP)
      idle_cycles(2);  // HOLD -> HOLD
      command(0, 1, 0);  // HOLD -> WAIT_START (continuous)
      pulse(0, 1, 0);
      pulse(0, 0, 1);  // OPEN -> WAIT_START (continuous, STOP)
      pulse(0, 1, 0);
      pulse(0, 1, 1);  // OPEN -> OPEN (continuous reopen)
      command(0, 0, 1);  // OPEN -> IDLE
      command(1, 0, 0);
      pulse(0, 1, 0);
      idle_cycles(6);  // OPEN -> HOLD by timeout (single)
      command(0, 0, 1);  // HOLD -> IDLE
      command(1, 0, 0);
      command(0, 0, 1);
      command(0, 1, 0);
      pulse(0, 1, 0);
      idle_cycles(6);  // OPEN -> WAIT_START by timeout (continuous)
      command(0, 0, 1);
      command(0, 0, 0);  // an idle cycle after STOP_RUN
      command(0, 0, 1);  // STOP_RUN while IDLE: no effect
      for (int from = 0; from < 4; from ++)
        for (int to = 0; to < 4; to++) begin
          if (legal_transition(from, to)) begin
            checks++;
            if (trans_seen[from][to] == 0)
              fail($sformatf("legal transition %0d -> %0d never seen", from, to));
          end
        end
    endtask

    // The window rule in the same-cycle cases.
    task test_window();
      longint unsigned take_before;
      set_cfg(0, GATE_FULL, 1'b0, 1'b0);
      // single: clock edge with the opening START belongs, clock edge with the closing STOP does not
      command(1, 0, 0);
      take_before = n_take;
      pulse(1, 1, 0);  // open, taken
      pulse(1, 0, 0);  // taken
      pulse(0, 0, 0);
      pulse(1, 0, 0);  // taken
      pulse(1, 0, 1);  // close, not taken
      expect_value("single: taken edges", n_take - take_before, 3);
      expect_value("single: CLK_COUNT at close", last_dec.close ? obs_count : 99, 3);
      idle_cycles(1);
      expect_value("single: state after close", obs_state, SG_HOLD);
      // START and STOP in the same cycle that opens the gate: the STOP is ignored
      command(1, 0, 0);
      pulse(0, 1, 1);
      expect_value("STOP with opening START: open", last_dec.open, 1);
      expect_value("STOP with opening START: no close", last_dec.close, 0);
      idle_cycles(1);
      expect_value("STOP with opening START: state", obs_state, SG_OPEN);
      // START while open is ignored (single and continuous without STOP)
      pulse(1, 1, 0);
      expect_value("START while open: no open", last_dec.open, 0);
      pulse(0, 0, 1);
      expect_value("single gate length", obs_len, 3);
      // START = STOP, same input and edge, single: the first edge opens, the next one closes
      command(1, 0, 0);
      take_before = n_take;
      pulse(1, 1, 1);  // opens (STOP ignored), clock taken
      pulse(0, 0, 0);
      pulse(1, 0, 0);  // taken
      pulse(0, 0, 0);
      pulse(1, 1, 1);  // closes, clock not taken
      expect_value("START=STOP single: taken", n_take - take_before, 2);
      expect_value("START=STOP single: close", last_dec.close, 1);
      expect_value("START=STOP single: no reopen", last_dec.open, 0);
      idle_cycles(1);
      expect_value("START=STOP single: HOLD", obs_state, SG_HOLD);
      pulse(1, 1, 1);  // ignored in HOLD
      expect_value("START=STOP in HOLD: no open", last_dec.open, 0);
      // START = STOP continuous: back-to-back gates, the coincident clock edge belongs to the gate it opens
      command(0, 1, 0);
      pulse(1, 1, 1);  // opens gate 1, clock taken
      pulse(1, 0, 0);  // taken
      pulse(1, 1, 1);  // closes gate 1 (count 2), opens gate 2 with this clock: count loads 1
      expect_value("continuous reopen: close", last_dec.close, 1);
      expect_value("continuous reopen: open", last_dec.open, 1);
      expect_value("continuous reopen: take", last_dec.take, 1);
      expect_value("continuous reopen: count at close", obs_count, 2);
      idle_cycles(1);
      expect_value("continuous reopen: count loads the take", obs_count, 1);
      expect_value("continuous reopen: len loads 1", obs_len, 1);
      expect_value("continuous reopen: gate stays high", obs_gate, 1);
      pulse(0, 1, 1);  // closes gate 2 (len 2, count 1), opens gate 3
      expect_value("gate 2 length", obs_len, 2);
      expect_value("gate 2 count", obs_count, 1);
      pulse(1, 0, 1);  // STOP alone: closes gate 3, clock not taken, WAIT_START
      expect_value("STOP alone continuous: no open", last_dec.open, 0);
      expect_value("STOP alone continuous: no take", last_dec.take, 0);
      idle_cycles(1);
      expect_value("continuous: WAIT_START", obs_state, SG_WAIT_START);
      pulse(1, 0, 1);  // STOP while not open: ignored, clock outside the window
      expect_value("STOP in WAIT_START: no close", last_dec.close, 0);
      expect_value("clock in WAIT_START: not taken", last_dec.take, 0);
      command(0, 0, 1);
      // a clock edge in a timeout cycle is not in the window
      set_cfg(0, 3, 1'b0, 1'b0);
      command(1, 0, 0);
      pulse(1, 1, 0);  // o, len 1 after
      pulse(1, 0, 0);  // len 1
      pulse(1, 0, 0);  // len 2
      pulse(1, 0, 0);  // len 3 = MAX: timeout, not taken
      expect_value("timeout cycle: timeout", last_dec.timeout, 1);
      expect_value("timeout cycle: not taken", last_dec.take, 0);
      idle_cycles(1);
      expect_value("timeout single: HOLD", obs_state, SG_HOLD);
      // STOP in cycle o + MAX completes the gate with length MAX
      command(1, 0, 0);
      pulse(0, 1, 0);
      pulse(1, 0, 0);
      pulse(1, 0, 0);
      pulse(1, 0, 1);
      expect_value("STOP at o+MAX: close", last_dec.close, 1);
      expect_value("STOP at o+MAX: no timeout", last_dec.timeout, 0);
      expect_value("STOP at o+MAX: length", obs_len, 3);
      expect_value("STOP at o+MAX: count", obs_count, 2);
      // continuous timeout with a START in the timeout cycle: no reopen (START while open ignored)
      command(0, 1, 0);
      pulse(0, 1, 0);
      idle_cycles(2);
      pulse(1, 1, 0);
      expect_value("continuous timeout with START: timeout", last_dec.timeout, 1);
      expect_value("continuous timeout with START: no open", last_dec.open, 0);
      idle_cycles(1);
      expect_value("continuous timeout: WAIT_START", obs_state, SG_WAIT_START);
      command(0, 0, 1);
    endtask

    // GATE_TIMEOUT exactly at MAX_GATE, for several MAX values; a STOP at o+MAX completes instead.
    task test_timeout();
      longint unsigned max_values[$];
      max_values = '{1, 2, 3, 5, 16, 100};
      if (GATE_W <= 8) max_values.push_back(GATE_FULL);
      foreach (max_values[idx]) begin
        longint unsigned max_value = max_values[idx];
        if (max_value > GATE_FULL) continue;
        for (int variant = 0; variant < 4; variant++) begin
          longint unsigned open_at;
          bit cont_mode = variant[0];
          bit stop_at_max = variant[1];
          set_cfg(0, max_value, 1'b0, 1'b0);
          if (cont_mode) command(0, 1, 0);
          else command(1, 0, 0);
          idle_cycles($urandom_range(3));
          pulse($urandom_range(1), 1, 0);
          open_at = cycle;
          for (longint unsigned k = 1; k < max_value; k++) pulse($urandom_range(1), 0, 0);
          if (stop_at_max) begin
            pulse(1, 0, 1);
            expect_value("STOP at o+MAX completes", last_dec.close, 1);
            expect_value("length at o+MAX", obs_len, max_value);
          end else begin
            pulse($urandom_range(1), 0, 0);
            expect_value($sformatf("timeout at o+MAX (MAX %0d)", max_value), last_dec.timeout, 1);
            expect_value("timeout cycle - open cycle", last_timeout_cycle - open_at, max_value);
          end
          idle_cycles(2);
          expect_value("after the end", obs_state, cont_mode ? SG_WAIT_START : SG_HOLD);
          command(0, 0, 1);
        end
      end
    endtask

    // CLOCK_FAST and MIN_CLOCK: distances around MIN_CLOCK, the reference kept on a rejected edge, edges
    // outside the window and unqualified edges move the reference, the first edge after RUN is accepted.
    task test_fast();
      int unsigned min_values[$];
      min_values = '{0, 1, 2, 3, 6, 10};
      foreach (min_values[idx]) begin
        int unsigned min_value = min_values[idx];
        longint unsigned take_before, fast_before;
        // the sequence below keeps one gate open for about 2 x MIN_CLOCK + 6 cycles: below MAX_GATE
        if (2 * min_value + 6 > GATE_FULL) continue;
        set_cfg(min_value, GATE_FULL, 1'b1, 1'b0);
        command(0, 1, 0);
        // an edge in WAIT_START, unqualified, outside the window: accepted as the reference
        cfg.qual = 1'b0;
        pulse(1, 0, 0);
        cfg.qual = 1'b1;
        // START with an edge at distance 1: fast if MIN_CLOCK > 1
        take_before = n_take;
        fast_before = n_fast;
        pulse(1, 1, 0);
        expect_value("edge at distance 1 taken", n_take - take_before, (min_value <= 1) ? 1 : 0);
        expect_value("edge at distance 1 fast", n_fast - fast_before, (min_value <= 1) ? 0 : 1);
        // edges at distance MIN-1 (if > 0) then MIN, from the last accepted one
        idle_cycles(min_value + 2);
        pulse(1, 0, 0);  // accepted: distance min+3
        if (min_value >= 2) begin
          take_before = n_take;
          fast_before = n_fast;
          idle_cycles(min_value - 2);
          pulse(1, 0, 0);  // distance MIN-1: fast, reference kept
          expect_value("distance MIN-1: fast", n_fast - fast_before, 1);
          pulse(1, 0, 0);  // distance MIN from the accepted edge: taken
          expect_value("distance MIN after a rejected edge: taken", n_take - take_before, 1);
        end
        // unqualified fast edge: neither taken nor fast
        fast_before = n_fast;
        cfg.qual = 1'b0;
        pulse(1, 0, 0);
        cfg.qual = 1'b1;
        expect_value("unqualified edge: no fast", n_fast - fast_before, 0);
        // burst of edges every cycle
        repeat (8) pulse(1, 0, 0);
        pulse(0, 0, 1);
        // continuous reopen with clocks
        command(0, 0, 1);
        command(1, 0, 0);
        pulse(1, 0, 0);  // first edge after RUN: accepted (WAIT_START)
        pulse(1, 1, 0);
        repeat (4) pulse(1, 0, 0);
        pulse(1, 0, 1);
        command(0, 0, 1);
      end
      // QUAL_LOW: qualifier active low
      set_cfg(0, GATE_FULL, 1'b1, 1'b1);
      command(1, 0, 0);
      cfg.qual = 1'b0;
      pulse(1, 1, 0);
      expect_value("QUAL_LOW, qual 0: taken", last_dec.take, 1);
      cfg.qual = 1'b1;
      pulse(1, 0, 0);
      expect_value("QUAL_LOW, qual 1: not taken", last_dec.take, 0);
      cfg.qual_enable = 1'b0;
      pulse(1, 0, 0);
      expect_value("QUAL_ENABLE 0: taken", last_dec.take, 1);
      pulse(0, 0, 1);
      command(0, 0, 1);
    endtask

    // RUN and STOP_RUN in every state, RUN while running ignored, STOP_RUN with other pulses in its cycle.
    task test_commands();
      set_cfg(0, 20, 1'b0, 1'b0);
      for (int mode = 0; mode < 2; mode++) begin
        command(mode == 0, mode == 1, 0);
        expect_value("RUN cycle: no open", last_dec.open, 0);
        command(mode == 1, mode == 0, 0);  // RUN in WAIT_START: ignored, mode kept
        idle_cycles(1);
        expect_value("RUN in WAIT_START keeps the mode", obs_cont, mode == 1);
        pulse(1, 1, 0);
        command(1, 0, 0);  // RUN in OPEN: ignored
        command(0, 1, 0);
        idle_cycles(1);
        expect_value("RUN in OPEN: still OPEN", obs_state, SG_OPEN);
        begin
          sg_in_t in = idle_in();
          in.stop_run = 1'b1;
          in.stop = 1'b1;
          in.start = 1'b1;
          in.clk = 1'b1;
          cycle_run(in);  // STOP_RUN with STOP, START and clock: abandoned, nothing else
          expect_value("STOP_RUN: no close", last_dec.close, 0);
          expect_value("STOP_RUN: no take", last_dec.take, 0);
        end
        idle_cycles(1);
        expect_value("STOP_RUN in OPEN: IDLE", obs_state, SG_IDLE);
        // HOLD (single) then RUN again, and STOP_RUN with RUN in the same cycle: STOP_RUN wins
        command(1, 0, 0);
        pulse(0, 1, 0);
        pulse(0, 0, 1);
        idle_cycles(1);
        command(mode == 0, mode == 1, 1);
        idle_cycles(1);
        expect_value("STOP_RUN with RUN: IDLE", obs_state, SG_IDLE);
        command(1, 0, 0);
        pulse(0, 1, 0);
        pulse(0, 0, 1);
        command(0, 1, 0);  // HOLD -> WAIT_START continuous
        idle_cycles(1);
        expect_value("RUN_CONT from HOLD", obs_cont, 1);
        command(0, 0, 1);
        command(0, 0, 1);  // STOP_RUN in IDLE
      end
    endtask

    // Reset in operation: in every state, with pulses in the reset cycles.
    task test_reset();
      set_cfg(2, 9, 1'b1, 1'b0);
      cfg.qual = 1'b1;
      for (int where = 0; where < 5; where++) begin
        command(where[0], !where[0], 0);
        if (where >= 1) pulse(1, 1, 0);
        if (where >= 2) repeat (3) pulse(1, 0, 0);
        if (where >= 3) pulse(0, 0, 1);
        if (where == 4) idle_cycles(12);
        begin
          sg_in_t in = idle_in();
          in.clk   = 1'b1;
          in.start = 1'b1;
          repeat (1 + where % 3) cycle_run(in, 1'b0);
        end
        idle_cycles(1);
        expect_value("after reset: IDLE", obs_state, SG_IDLE);
        expect_value("after reset: len", obs_len, 0);
        expect_value("after reset: count", obs_count, 0);
        expect_value("after reset: continuous", obs_cont, 0);
      end
    endtask

    // Every state (IDLE, WAIT_START, OPEN below MAX_GATE, OPEN at MAX_GATE, HOLD) in both modes where the
    // state exists, with and without an accepted reference edge one cycle before, against every combination
    // of clock, START, STOP, qualifier, STOP_RUN and one RUN command (or none) in one cycle; the model checks
    // that cycle's decisions and the state, mode and counters that follow.
    task test_cross();
      localparam int unsigned AT_IDLE = 0, AT_WAIT = 1, AT_OPEN = 2, AT_MAX = 3, AT_HOLD = 4;
      longint unsigned combos = 0;
      for (int where = AT_IDLE; where <= AT_HOLD; where++)
        for (int cont_mode = 0; cont_mode < 2; cont_mode++)
          for (int near_edge = 0; near_edge < 2; near_edge++)
            for (int combo = 0; combo < 96; combo++) begin
              sg_in_t in;
              int unsigned run_kind = combo % 3;  // none, RUN_SINGLE, RUN_CONT
              // HOLD is reached in single mode only; a state that is not running has no reference edge
              if ((where == AT_HOLD) && cont_mode) continue;
              if (((where == AT_IDLE) || (where == AT_HOLD)) && near_edge) continue;
              command(0, 0, 1);
              set_cfg(near_edge ? 50 : 0, (where == AT_MAX) ? 2 : GATE_FULL, 1'b1, 1'b0);
              if (where != AT_IDLE) command(!cont_mode, cont_mode, 0);
              case (where)
                AT_WAIT: if (near_edge) pulse(1, 0, 0);
                AT_OPEN: pulse(near_edge, 1, 0);
                AT_MAX: begin
                  pulse(near_edge, 1, 0);  // len 1 in the next cycle
                  idle_cycles(1);  // len 2 = MAX_GATE in the combination cycle
                end
                AT_HOLD: begin
                  pulse(0, 1, 0);
                  pulse(0, 0, 1);
                end
                default: ;
              endcase
              in = idle_in();
              in.clk = combo / 3 % 2;
              in.start = combo / 6 % 2;
              in.stop = combo / 12 % 2;
              in.stop_run = combo / 24 % 2;
              in.qual = combo / 48 % 2;
              in.run_single = (run_kind == 1);
              in.run_cont = (run_kind == 2);
              cycle_run(in);
              idle_cycles(2);
              combos++;
            end
      command(0, 0, 1);
      expect_value("state and input combinations driven", combos, 96 * (2 + 2 * 2 + 2 * 2 * 2 + 1));
    endtask

    // Random: pulse densities that change every few hundred cycles, random commands, configuration changed
    // only while not running, START = STOP phases, rare resets.
    task test_random(int unsigned cycles_total);
      int unsigned p_clk, p_start, p_stop, p_cmd, p_same;
      for (int unsigned n = 0; n < cycles_total; n++) begin
        sg_in_t in;
        bit rst_in = 1'b1;
        if (n % 300 == 0) begin
          p_clk   = $urandom_range(100);
          p_start = $urandom_range(40);
          p_stop  = $urandom_range(40);
          p_cmd   = $urandom_range(8);
          p_same  = ($urandom_range(3) == 0) ? 100 : 0;
        end
        if (!model.running() && ($urandom_range(20) == 0)) begin
          int unsigned kind = $urandom_range(3);
          cfg.min_clock = (kind == 0) ? 0 : (kind == 1) ? $urandom_range(8) : $urandom_range(300);
          kind = $urandom_range(3);
          cfg.max_gate = (kind == 0) ?
              GATE_FULL : (kind == 1) ? $urandom_range(8, 1) : $urandom_range(200, 1);
          if (cfg.max_gate > GATE_FULL) cfg.max_gate = GATE_FULL;
          cfg.qual_enable = 1'($urandom_range(1));
          cfg.qual_low = 1'($urandom_range(1));
        end
        in = idle_in();
        in.qual = ($urandom_range(99) < 70) ? !cfg.qual_low : cfg.qual_low;
        in.clk = ($urandom_range(99) < p_clk);
        in.start = ($urandom_range(99) < p_start);
        in.stop = ($urandom_range(99) < p_same) ? in.start : ($urandom_range(99) < p_stop);
        if ($urandom_range(99) < p_cmd) begin
          int unsigned kind = $urandom_range(9);
          // RUN_SINGLE with RUN_CONT is refused by the register file and never reaches the gate
          in.run_single = (kind <= 3);
          in.run_cont   = (kind >= 4) && (kind <= 7);
          in.stop_run   = (kind >= 8) || ((kind == 0) && ($urandom_range(9) == 0));
        end
        if ($urandom_range(4000) == 0) rst_in = 1'b0;
        cycle_run(in, rst_in);
      end
    endtask

    task run(string test_name);
      // from a random initial state: inputs random, then reset
      sg_in_t in = idle_in();
      in.clk   = 1'($urandom_range(1));
      in.start = 1'($urandom_range(1));
      repeat ($urandom_range(4, 2)) cycle_run(in, 1'b0);
      case (test_name)
        "transitions": test_transitions();
        "window": test_window();
        "timeout": test_timeout();
        "fast": test_fast();
        "commands": test_commands();
        "reset": test_reset();
        "random": test_random(60000);
        "cross": test_cross();
        default: begin
          $display("unknown test %s", test_name);
          errors++;
        end
      endcase
      idle_cycles(2);
      $display("GATE_W=%0d: %0d cycles, opens %0d closes %0d timeouts %0d takes %0d fast %0d", GATE_W, cycle,
               n_open, n_close, n_timeout, n_take, n_fast);
    endtask
  endclass

endpackage
