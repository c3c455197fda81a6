// kestrel-match top-level bench components: random source, board models for side A and B, AXI4-Lite bus
// observer and AXI4-Stream sink. Plain classes stepped once per core cycle by tb_top; no DUT signal is
// touched here. The AXI4-Lite master is the project's shared model (km_axil_master_pkg).
package km_tb_pkg;
  import km_pkg::*;
  import km_ref_pkg::*;

  localparam int unsigned NUM_PINS = DATA_W + 1;  // data pins plus the bus clock
  localparam int unsigned CLK_PIN = DATA_W;  // pin number of the bus clock in glitch requests
  localparam int unsigned GLITCH_GAP = 8;  // quiet samples after a glitch before the same pin glitches again
  localparam int unsigned ISOLATION = 4;  // samples of steady base level kept around an isolated glitch
  localparam int unsigned TIME_BASE_CYCLES = 200;  // local time starts this many bus periods in

  // ------------------------------------------------------------------------------------------------
  // Pass/fail bookkeeping shared by every component
  // ------------------------------------------------------------------------------------------------
  class km_log;
    static int unsigned errors;
    static longint unsigned checks;
    static longint unsigned cycle;
    static int unsigned max_messages = 30;
    static bit active;  // set by the first reset edge: DUT outputs before it are not defined

    // the verdict comes at the end of the test ($fatal); mismatches are listed as they happen
    static function void fail(string msg);
      if (!active) return;
      errors++;
      if (errors <= max_messages) $display("ERROR: cycle %0d: %s", cycle, msg);
    endfunction

    static function void check(bit ok, string msg);
      if (!active) return;
      checks++;
      if (!ok) fail(msg);
    endfunction
  endclass

  // splitmix64 finalizer: per-index data words and ringing shapes without storing them
  function automatic bit [63:0] mix64(bit [63:0] value);
    bit [63:0] mixed;
    mixed = value;
    mixed = mixed ^ (mixed >> 30);
    mixed = mixed * 64'hBF58_476D_1CE4_E5B9;
    mixed = mixed ^ (mixed >> 27);
    mixed = mixed * 64'h94D0_49BB_1331_11EB;
    mixed = mixed ^ (mixed >> 31);
    return mixed;
  endfunction

  // xorshift64 source; every component owns one, seeded from +seed, so a run is reproducible
  class km_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = mix64(seed ^ 64'h9E37_79B9_7F4A_7C15);
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32] ^ state[31:0];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(below(hi - lo + 1));
    endfunction

    function bit chance(int unsigned permille);
      return below(1000) < permille;
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------------
  // The cycle sequence both boards run: word n of the bus, with a unique start marker
  // ------------------------------------------------------------------------------------------------
  class km_seq;
    bit     [63:0] seed;
    longint        marker;  // index of the one word that matches the start pattern; -1: none
    bit     [31:0] start_mask;
    bit     [31:0] start_value;
    bit     [31:0] word_mask;  // WIDTH bits

    function new(bit [63:0] seed_value);
      seed        = seed_value;
      marker      = -1;
      start_mask  = '0;
      start_value = '0;
      word_mask   = '1;
    endfunction

    function bit [31:0] word(longint index);
      bit [31:0] value;
      value = mix64(seed ^ (index * 64'hD6E8_FEB8_6659_FD93)) & word_mask;
      if (start_mask != 0) begin
        if (index == marker) value = (value & ~start_mask) | (start_value & start_mask);
        else if ((value & start_mask) == (start_value & start_mask)) value ^= start_mask & (~start_mask + 1);
      end
      return value;
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------------
  // One side's board: bus clock with ringing, data words in a window around the strobe point, floating
  // bits, random and directed glitches, pauses (to set lead/lag) and a clock stop.
  // Local time u: bus cycle n starts (active edge) at u = n * period.
  // ------------------------------------------------------------------------------------------------
  typedef struct {
    longint      at;
    int unsigned pin;
    int unsigned len;
  } glitch_req_t;

  class km_board;
    string name;
    int unsigned side;
    km_seq seq;
    km_rng rng;
    int unsigned filter_len;
    int unsigned data_pins;  // WIDTH: random glitches pick one of these or the clock
    // waveform
    int unsigned period;
    int unsigned high;
    int unsigned offset;  // the DUT's strobe offset for this side: data are centred on it
    bit falling;  // active edge is the falling one: the clock pin is the base waveform inverted
    int unsigned ring_max;  // samples of ringing after each clock transition, 0: clean
    // floating bits
    bit [31:0] float_mask;  // always floating
    bit [31:0] cond_float_mask;  // floating while the phase pin of the current word has phase_float_value
    int unsigned phase_bit;
    bit phase_float_value;
    // glitches
    int unsigned glitch_permille;  // chance per sample that a glitch starts on some pin
    int unsigned glitch_max;  // longest random glitch in samples
    bit glitch_isolated;  // random glitches only where the base level is steady around them
    bit glitch_on_clock;
    bit glitch_on_data;
    glitch_req_t directed[$];
    int unsigned glitch_left[NUM_PINS];
    int unsigned glitch_block[NUM_PINS];
    longint unsigned glitch_count;
    bit [NUM_PINS-1:0] glitched;  // pins that had at least one glitch
    int unsigned glitch_len_max;  // longest glitch injected, in samples
    // divergence: word index -> bits inverted in this side's data
    bit [31:0] diverge_at[longint];
    // time
    longint local_time;
    int unsigned pause_left;
    int unsigned pause_req;
    bit stop_req;
    bit stopped;
    // output for the coming edge
    bit clk_out;
    bit [31:0] pins_out;

    function new(string name_value, int unsigned side_value, km_seq seq_value, bit [63:0] seed,
                 int unsigned filter_len_value);
      name              = name_value;
      side              = side_value;
      seq               = seq_value;
      rng               = new(seed ^ (64'(side_value) << 56));
      filter_len        = filter_len_value;
      data_pins         = DATA_W;
      period            = 16;
      high              = 8;
      offset            = 3;
      falling           = 0;
      ring_max          = 0;
      float_mask        = '0;
      cond_float_mask   = '0;
      phase_bit         = 23;
      phase_float_value = 0;
      glitch_permille   = 0;
      glitch_max        = 2;
      glitch_isolated   = 0;
      glitch_on_clock   = 1;
      glitch_on_data    = 1;
      local_time        = longint'(TIME_BASE_CYCLES) * period;
      pause_left        = 0;
      pause_req         = 0;
      stop_req          = 0;
      stopped           = 0;
      glitch_count      = 0;
      glitched          = '0;
      glitch_len_max    = 0;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        glitch_left[pin]  = 0;
        glitch_block[pin] = 0;
      end
    endfunction

    function void note_glitch(int unsigned pin, int unsigned len);
      glitched[pin] = 1'b1;
      if (len > glitch_len_max) glitch_len_max = len;
    endfunction

    // pins the DUT compares (WIDTH data pins and the clock), and how many of them had a glitch
    function int unsigned pins_total();
      return $countones(seq.word_mask) + 1;
    endfunction

    function int unsigned pins_glitched();
      return $countones(glitched & {1'b1, seq.word_mask});
    endfunction

    // a new period keeps the cycle count: the next cycle starts right away with the new length
    function void set_period(int unsigned new_period);
      longint index;
      index      = local_time / period;
      period     = new_period;
      high       = new_period / 2;
      local_time = (index + 1) * new_period;
    endfunction

    function longint cur_index();
      return local_time / period;
    endfunction

    // the word change point: word n is on the pins for u in [n*P + change - P, n*P + change)
    function longint change_point();
      return longint'(offset) + period / 2 + 1;
    endfunction

    function longint word_index(longint at_time);
      return (at_time - change_point()) / longint'(period) + 1;
    endfunction

    function bit [31:0] data_word(longint at_time);
      longint    index;
      bit [31:0] value;
      index = word_index(at_time);
      value = seq.word(index);
      if (diverge_at.exists(index)) value ^= diverge_at[index];
      return value;
    endfunction

    // clock before polarity: high for pos < high; ringing pulses of at most filter_len-1 samples after
    // each transition, so the filter never passes one
    function bit base_clk(longint at_time);
      longint             index;
      int unsigned        pos;
      int unsigned        ring_pos;
      bit                 level;
      bit                 settled;
      bit          [63:0] shape;
      int unsigned        ring_len;
      bit                 cur;
      bit                 prev1;
      bit                 prev2;
      int unsigned        run;
      index   = at_time / period;
      pos     = int'(at_time % period);
      level   = pos < high;
      settled = level;
      if (ring_max == 0) return level;
      ring_pos = level ? pos : pos - high;
      shape    = mix64(seq.seed ^ (64'(index) << 2) ^ (64'(side) << 60) ^ (level ? 64'h1 : 64'h2));
      ring_len = shape[7:0] % (ring_max + 1);
      if (ring_pos >= ring_len || ring_pos == 0) return level;
      // walk the shape: runs of either level stay below filter_len
      cur = level;
      run = 1;
      for (int sample = 1; sample <= ring_pos; sample ++) begin
        bit want;
        want = shape[8+sample];
        if (want == cur) begin
          if (run + 1 >= filter_len) want = !cur;
        end
        if (want == cur) run++;
        else run = 1;
        cur = want;
      end
      return cur;
    endfunction

    function bit base_pin(int unsigned pin, longint at_time);
      bit [31:0] word_value;
      if (pin == CLK_PIN) return base_clk(at_time) ^ falling;
      word_value = data_word(at_time);
      return word_value[pin];
    endfunction

    function bit [31:0] floating_now(bit [31:0] word_value);
      bit [31:0] mask;
      mask = float_mask;
      if (word_value[phase_bit] == phase_float_value) mask |= cond_float_mask;
      return mask & seq.word_mask;
    endfunction

    function bit steady_around(int unsigned pin, int unsigned len);
      bit level;
      if (pin != CLK_PIN && (float_mask[pin] || cond_float_mask[pin])) return 0;
      level = base_pin(pin, local_time);
      for (longint at = local_time - ISOLATION; at <= local_time + len + ISOLATION; at++) begin
        if (base_pin(pin, at) != level) return 0;
      end
      return 1;
    endfunction

    // filtered-clock transitions over a window, with or without a glitch [at, at+len)
    function void clock_transitions(longint from, longint upto, longint at, int unsigned len, bit with_glitch,
                                    ref longint times[$]);
      bit          level;
      bit          last;
      int unsigned run;
      level = base_clk(from);
      last  = level;
      run   = 0;
      times.delete();
      for (longint sample_time = from; sample_time <= upto; sample_time++) begin
        bit value;
        value = base_clk(sample_time);
        if (with_glitch && sample_time >= at && sample_time < at + len) value = !value;
        if (value == last) run++;
        else run = 1;
        last = value;
        if (run >= filter_len && value != level) begin
          level = value;
          times.push_back(sample_time);
        end
      end
    endfunction

    // a clock glitch may only move a filtered edge by its own length, never add or remove one
    function bit clock_glitch_ok(int unsigned len);
      longint clean[$];
      longint glitched[$];
      longint from;
      longint upto;
      from = local_time - 2 * period;
      upto = local_time + 2 * period;
      clock_transitions(from, upto, local_time, len, 0, clean);
      clock_transitions(from, upto, local_time, len, 1, glitched);
      if (clean.size() != glitched.size()) return 0;
      foreach (clean[i]) begin
        if (glitched[i] > clean[i] + len || glitched[i] + len < clean[i]) return 0;
      end
      return 1;
    endfunction

    function int unsigned safe_pos();
      return (high >= 2) ? high - 2 : 0;
    endfunction

    // one core cycle: compute the pins the DUT samples at the coming edge, then advance local time
    function void tick();
      int unsigned pos;
      bit [31:0] word_value;
      bit [31:0] float_now;
      bit [32:0] vector;
      pos = int'(local_time % period);
      if (!stopped && pause_left == 0 && pause_req > 0 && pos == safe_pos()) begin
        pause_left = pause_req;
        pause_req  = 0;
      end
      if (!stopped && stop_req && pos == safe_pos()) begin
        stopped  = 1;
        stop_req = 0;
      end
      word_value = data_word(local_time);
      float_now = floating_now(word_value);
      vector[31:0] = (word_value & ~float_now) | (rng.next() & float_now);
      vector[CLK_PIN] = base_clk(local_time) ^ falling;
      // directed glitches
      while (directed.size() > 0 && directed[0].at <= local_time) begin
        glitch_req_t req;
        req = directed.pop_front();
        if (req.at == local_time) begin
          if ($test$plusargs("trace"))
            $display(
                "trace %0d: %s glitch pin %0d for %0d samples at local %0d (cycle %0d pos %0d)",
                km_log::cycle,
                name,
                req.pin,
                req.len,
                local_time,
                local_time / period,
                local_time % period
            );
          glitch_left[req.pin]  = req.len;
          glitch_block[req.pin] = req.len + GLITCH_GAP;
          glitch_count++;
          note_glitch(req.pin, req.len);
        end
      end
      // random glitches
      if (glitch_permille > 0 && rng.chance(glitch_permille)) begin
        int unsigned pin;
        int unsigned len;
        pin = rng.below(data_pins + 1);
        if (pin == data_pins) pin = CLK_PIN;
        len = 1 + rng.below(glitch_max);
        if (pin == CLK_PIN ? glitch_on_clock : (glitch_on_data && seq.word_mask[pin])) begin
          if (glitch_left[pin] == 0 && glitch_block[pin] == 0 && (!glitch_isolated || steady_around(
                  pin, len
              )) && (pin != CLK_PIN || clock_glitch_ok(
                  len
              ))) begin
            glitch_left[pin]  = len;
            glitch_block[pin] = len + GLITCH_GAP;
            glitch_count++;
            note_glitch(pin, len);
          end
        end
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (glitch_left[pin] > 0) begin
          vector[pin] = !vector[pin];
          glitch_left[pin]--;
        end
        if (glitch_block[pin] > 0) glitch_block[pin]--;
      end
      clk_out  = vector[CLK_PIN];
      pins_out = vector[31:0] & seq.word_mask;
      if (stopped) begin
      end else if (pause_left > 0) begin
        pause_left--;
      end else begin
        local_time++;
      end
    endfunction

    // a glitch of len samples on pin, starting at the sample point of word index (edge + offset)
    function void glitch_at_strobe(longint index, int unsigned pin, int unsigned len, int shift);
      glitch_req_t req;
      req.at  = index * longint'(period) + longint'(offset) + longint'(shift);
      req.pin = pin;
      req.len = len;
      directed.push_back(req);
    endfunction

    function void glitch_at(longint at_time, int unsigned pin, int unsigned len);
      glitch_req_t req;
      req.at  = at_time;
      req.pin = pin;
      req.len = len;
      directed.push_back(req);
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------------
  // AXI4-Lite observer: watches the bus between the shared master model (km_axil_master_pkg) and the DUT
  // on the bench's cycle grid. From the specification's register access timing it knows, for every
  // transaction, the edge the model must see it at: a write commits at the edge after the later of its AW
  // and W handshakes (its commit edge, where BVALID rises), a read returns the value of the cycle after
  // its AR handshake (RVALID rises at the edge that ends that cycle). It checks the DUT's responses
  // against the model and the slave-side channel rules.
  // ------------------------------------------------------------------------------------------------
  localparam int unsigned AXIL_ANSWER_LIMIT = 200;  // cycles a response may wait for the master's ready

  typedef struct {
    bit        awvalid;
    bit [7:0]  awaddr;
    bit        wvalid;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    bit        bready;
    bit        arvalid;
    bit [7:0]  araddr;
    bit        rready;
  } axil_in_t;

  typedef struct {
    bit        awready;
    bit        wready;
    bit        bvalid;
    bit [1:0]  bresp;
    bit        arready;
    bit        rvalid;
    bit [31:0] rdata;
    bit [1:0]  rresp;
  } axil_out_t;

  // one transaction as the observer saw it on the bus
  class km_axil_op;
    bit                 is_write;
    bit          [ 7:0] addr;
    bit          [31:0] data;
    bit          [ 3:0] strb;
    bit                 done;  // its response was taken
    bit          [ 1:0] resp;  // what the DUT answered
    bit          [31:0] rdata;
    bit          [ 1:0] exp_resp;  // what the model predicted
    bit          [31:0] exp_rdata;
    bit          [31:0] care_mask;
    bit                 exact;
    longint             performed_cycle;  // write: the commit edge; read: the AR handshake edge
    longint             handshake_cycle;  // write: the later of the AW and W handshakes
    int unsigned        wait_cycles;  // cycles the response has waited
  endclass

  class km_axil_observer;
    // handshakes of the coming edge, sampled just before it
    axil_in_t           req;
    axil_out_t          pre;
    bit                 aw_hs;
    bit                 w_hs;
    bit                 b_hs;
    bit                 ar_hs;
    bit                 r_hs;
    // the previous pre-edge sample, for the hold rules
    axil_in_t           req_prev;
    axil_out_t          pre_prev;
    bit                 prev_valid;
    // write channel: AW and W held by the slave, a write decided in this cycle, a response outstanding
    bit                 aw_held;
    bit                 w_held;
    bit          [ 7:0] aw_addr;
    bit          [31:0] w_data;
    bit          [ 3:0] w_strb;
    km_axil_op          wdecide;  // later handshake at the last edge: commits at the coming edge
    km_axil_op          wcur;  // committed, BVALID expected until taken
    // read channel
    km_axil_op          rdecide;  // AR handshake at the last edge: its value is that of the current cycle
    km_axil_op          rcur;  // value known, RVALID expected until taken
    // for the bench
    km_axil_op          last_write;  // the last committed write
    km_axil_op          last_read;  // the last read whose value the model gave
    bit                 committed_now;  // a write committed at the last edge
    int unsigned        writes_committed;
    int unsigned        reads_answered;

    function new();
      reset_state();
      writes_committed = 0;
      reads_answered   = 0;
    endfunction

    // reset: every transaction in flight is gone from the slave
    function void reset_state();
      aw_held       = 0;
      w_held        = 0;
      wdecide       = null;
      wcur          = null;
      rdecide       = null;
      rcur          = null;
      prev_valid    = 0;
      committed_now = 0;
      aw_hs         = 0;
      w_hs          = 0;
      b_hs          = 0;
      ar_hs         = 0;
      r_hs          = 0;
    endfunction

    function bit idle();
      return !aw_held && !w_held && wdecide == null && wcur == null && rdecide == null && rcur == null;
    endfunction

    // a write commits at the coming edge (known before it)
    function bit commit_at_next_edge();
      return wdecide != null;
    endfunction

    // just before the edge: handshakes and the slave's channel rules
    function void sample (axil_in_t reqs, axil_out_t outs, bit in_reset);
      req   = reqs;
      pre   = outs;
      aw_hs = reqs.awvalid && outs.awready;
      w_hs  = reqs.wvalid && outs.wready;
      b_hs  = reqs.bready && outs.bvalid;
      ar_hs = reqs.arvalid && outs.arready;
      r_hs  = reqs.rready && outs.rvalid;
      if (in_reset) begin
        prev_valid = 0;
        return;
      end
      if (prev_valid) begin
        if (pre_prev.bvalid && !req_prev.bready)
          km_log::check(outs.bvalid && outs.bresp == pre_prev.bresp, "AXI4-Lite: BVALID/BRESP not held");
        if (pre_prev.rvalid && !req_prev.rready)
          km_log::check(outs.rvalid && outs.rresp == pre_prev.rresp && outs.rdata == pre_prev.rdata,
                        "AXI4-Lite: RVALID/RDATA/RRESP not held");
      end
      // the port: at most one write and one read in flight; a ready is low while its holding register is
      // full or a response of its channel waits
      if (outs.awready)
        km_log::check(!aw_held && wdecide == null && !outs.bvalid,
                      "AXI4-Lite: AWREADY high while a write is held or its response waits");
      if (outs.wready)
        km_log::check(!w_held && wdecide == null && !outs.bvalid,
                      "AXI4-Lite: WREADY high while a write is held or its response waits");
      if (outs.arready)
        km_log::check(rdecide == null && !outs.rvalid,
                      "AXI4-Lite: ARREADY high while a read is held or its response waits");
      km_log::check(outs.bvalid == (wcur != null), $sformatf(
                    "AXI4-Lite: BVALID %0d, expected %0d (BVALID from the commit edge until taken)",
                    outs.bvalid,
                    wcur != null
                    ));
      km_log::check(outs.rvalid == (rcur != null), $sformatf(
                    "AXI4-Lite: RVALID %0d, expected %0d (from the edge after the AR handshake until taken)",
                    outs.rvalid,
                    rcur != null
                    ));
      req_prev   = reqs;
      pre_prev   = outs;
      prev_valid = 1;
    endfunction

    // after the edge, before model.step(): a read whose AR handshake was at the previous edge returns the
    // register value of the cycle that this edge ends
    function void edge_read(km_ref_model model);
      if (rdecide != null) begin
        bit [31:0] data;
        rdecide.exp_resp  = model.read(rdecide.addr, data);
        rdecide.exp_rdata = data;
        rdecide.care_mask = model.read_care_mask;
        rcur              = rdecide;
        rdecide           = null;
        last_read         = rcur;
      end
    endfunction

    // after model.step(): the write that commits at this edge, the responses taken and the handshakes of
    // this edge
    function void edge_rest(km_ref_model model, longint cycle);
      committed_now = 0;
      if (b_hs && wcur != null) begin
        wcur.resp = pre.bresp;
        wcur.done = 1;
        if (wcur.exact)
          km_log::check(pre.bresp == wcur.exp_resp, $sformatf(
                        "write 0x%02h data 0x%08h strb %b: BRESP %0d, model %0d",
                        wcur.addr,
                        wcur.data,
                        wcur.strb,
                        pre.bresp,
                        wcur.exp_resp
                        ));
        wcur = null;
      end
      if (r_hs && rcur != null) begin
        rcur.resp  = pre.rresp;
        rcur.rdata = pre.rdata;
        rcur.done  = 1;
        reads_answered++;
        km_log::check(pre.rresp == rcur.exp_resp && ((pre.rdata ^ rcur.exp_rdata) & rcur.care_mask) == 0,
                      $sformatf(
                      "read 0x%02h: RRESP %0d RDATA 0x%08h, model %0d 0x%08h (care 0x%08h)",
                      rcur.addr,
                      pre.rresp,
                      pre.rdata,
                      rcur.exp_resp,
                      rcur.exp_rdata,
                      rcur.care_mask
                      ));
        rcur = null;
      end
      if (wdecide != null) begin
        wdecide.exp_resp        = model.write(wdecide.addr, wdecide.data, wdecide.strb);
        wdecide.exact           = model.write_exact;
        wdecide.performed_cycle = cycle;
        wcur                    = wdecide;
        last_write              = wdecide;
        wdecide                 = null;
        committed_now           = 1;
        writes_committed++;
      end
      if (ar_hs) begin
        rdecide                 = new();
        rdecide.is_write        = 0;
        rdecide.addr            = req.araddr;
        rdecide.performed_cycle = cycle;
      end
      if (aw_hs) begin
        aw_held = 1;
        aw_addr = req.awaddr;
      end
      if (w_hs) begin
        w_held = 1;
        w_data = req.wdata;
        w_strb = req.wstrb;
      end
      if (aw_held && w_held) begin
        wdecide                 = new();
        wdecide.is_write        = 1;
        wdecide.addr            = aw_addr;
        wdecide.data            = w_data;
        wdecide.strb            = w_strb;
        wdecide.handshake_cycle = cycle;
        aw_held                 = 0;
        w_held                  = 0;
      end
      if (wcur != null) wcur.wait_cycles++;
      if (rcur != null) rcur.wait_cycles++;
      if (wcur != null && wcur.wait_cycles > AXIL_ANSWER_LIMIT) begin
        km_log::fail($sformatf(
                     "AXI4-Lite: write to 0x%02h not answered in %0d cycles", wcur.addr, AXIL_ANSWER_LIMIT));
        wcur = null;
      end
      if (rcur != null && rcur.wait_cycles > AXIL_ANSWER_LIMIT) begin
        km_log::fail($sformatf(
                     "AXI4-Lite: read of 0x%02h not answered in %0d cycles", rcur.addr, AXIL_ANSWER_LIMIT));
        rcur = null;
      end
    endfunction
  endclass

  // ------------------------------------------------------------------------------------------------
  // AXI4-Stream sink: TREADY policy, protocol checks, record and packet reassembly against model.pkt
  // ------------------------------------------------------------------------------------------------
  typedef enum int {
    TREADY_RANDOM,
    TREADY_HIGH,
    TREADY_LOW
  } tready_mode_e;

  class km_stream_sink;
    km_rng                  rng;
    tready_mode_e           mode;
    int unsigned            ready_permille;
    bit                     tready;
    // sampled before the edge
    bit                     valid_pre;
    bit              [31:0] data_pre;
    bit                     last_pre;
    bit                     stall_prev;  // previous edge saw TVALID without TREADY
    bit              [31:0] data_prev;
    bit                     last_prev;
    bit                     beat_hs;
    // reassembly
    rec_t                   record;
    int unsigned            beat_index;
    int unsigned            rec_index;  // records of the current packet completed
    bit                     got_last;
    bit                     active;  // the current packet belongs to a run the model knows
    int unsigned            packets_done;
    longint unsigned        beats_total;
    longint unsigned        records_total;
    // targets
    bit                     pretrig_ok;
    int unsigned            pretrig_checked;
    int unsigned            false_mismatch;
    longint unsigned        meas_cycles;
    longint unsigned        meas_beats;
    bit                     seen_valid;
    int unsigned            size_hist                                                      [8];
    // records as streamed, for test-level checks
    rec_t                   received                                                       [$];
    longint                 corrupt_at;

    function new(bit [63:0] seed);
      rng             = new(seed ^ 64'h5EED_0A15);
      mode            = TREADY_RANDOM;
      ready_permille  = 700;
      pretrig_ok      = 1;
      pretrig_checked = 0;
      false_mismatch  = 0;
      meas_cycles     = 0;
      meas_beats      = 0;
      packets_done    = 0;
      beats_total     = 0;
      records_total   = 0;
      corrupt_at      = -1;
      void'($value$plusargs("corrupt_record=%d", corrupt_at));
      new_packet();
      stall_prev = 0;
    endfunction

    function void new_packet();
      beat_index = 0;
      rec_index  = 0;
      got_last   = 0;
      seen_valid = 0;
      record     = '0;
      received.delete();
      foreach (size_hist[i]) size_hist[i] = 0;
    endfunction

    function void drive();
      case (mode)
        TREADY_HIGH: tready = 1;
        TREADY_LOW: tready = 0;
        default: tready = rng.chance(ready_permille);
      endcase
    endfunction

    function void sample (bit tvalid, bit [31:0] tdata, bit tlast, bit in_reset);
      // a reset may drop the stream at once, even before its edge
      if (stall_prev && !in_reset) begin
        km_log::check(tvalid, "AXI4-Stream: TVALID dropped while stalled");
        km_log::check(tdata == data_prev && tlast == last_prev,
                      "AXI4-Stream: TDATA/TLAST changed while stalled");
      end
      valid_pre  = tvalid;
      data_pre   = tdata;
      last_pre   = tlast;
      beat_hs    = tvalid && tready;
      stall_prev = tvalid && !tready;
      data_prev  = tdata;
      last_prev  = tlast;
    endfunction

    function void reset_stream();
      stall_prev = 0;
      beat_hs    = 0;
      new_packet();
    endfunction

    function bit complete(km_ref_model model);
      if (!model.pkt_final) return 0;
      if (model.pkt.size() == 0) return 1;
      return got_last && rec_index == model.pkt.size();
    endfunction

    // after model.step(): take the beat of this edge
    function void edge_step(km_ref_model model);
      int unsigned avail;
      bit          burst;
      // beats per cycle while TREADY is high and at least two records wait (model count 4 cycles ago)
      for (int i = 7; i > 0; i--) size_hist[i] = size_hist[i-1];
      size_hist[0] = model.pkt.size();
      if (valid_pre) seen_valid = 1;
      avail = 4 * size_hist[4];
      // a burst of record writes (the aligner draining after ALIGN_LOST) holds the one SRAM port, so cycles
      // right after two or more writes close together do not count as "records waiting"
      burst = size_hist[0] >= size_hist[7] + 2;
      if (seen_valid && tready && !got_last && !burst && avail >= 4 * rec_index + beat_index + 8) begin
        meas_cycles++;
        if (beat_hs) meas_beats++;
        else if ($test$plusargs("trace"))
          $display(
              "trace %0d: stream gap: TVALID %0d, record %0d beat %0d, model records %0d (4 cycles ago %0d)",
              km_log::cycle,
              valid_pre,
              rec_index,
              beat_index,
              model.pkt.size(),
              size_hist[4]
          );
      end
      if (!beat_hs) return;
      beats_total++;
      if (got_last) begin
        km_log::fail("AXI4-Stream: beat after TLAST of the packet");
        return;
      end
      if (beat_index == 0) model.note_record_streamed();
      record[BEAT_W*beat_index+:BEAT_W] = data_pre;
      if (beat_index != BEATS_PER_RECORD - 1) begin
        km_log::check(!last_pre, $sformatf(
                      "AXI4-Stream: TLAST on beat %0d of record %0d", beat_index, rec_index));
        beat_index++;
        return;
      end
      // a whole record; +corrupt_record=N flips one bit of record N to show that the comparison bites
      beat_index = 0;
      if (records_total == corrupt_at) record[REC_STAMP_LSB] = !record[REC_STAMP_LSB];
      records_total++;
      received.push_back(record);
      if (rec_index >= model.pkt.size()) begin
        km_log::fail($sformatf(
                     "stream: record %0d 0x%032h streamed but the model has only %0d records",
                     rec_index,
                     record,
                     model.pkt.size()
                     ));
      end else begin
        rec_t expected_rec;
        bit   is_pre;
        expected_rec = model.pkt[rec_index];
        is_pre = !pre_part_done(model, rec_index);
        if (record[REC_FLAGS_LSB+FLAG_MISMATCH] && !expected_rec[REC_FLAGS_LSB+FLAG_MISMATCH])
          false_mismatch++;
        km_log::check(record == expected_rec, $sformatf(
                      "stream record %0d: got %s, model %s", rec_index, rec_str(record), rec_str(expected_rec)
                      ));
        if (is_pre) begin
          pretrig_checked++;
          if (record != expected_rec) pretrig_ok = 0;
        end
        km_log::check(last_pre == (model.pkt_final && rec_index == model.pkt.size() - 1), $sformatf(
                      "stream record %0d of %0d: TLAST %0d, model final %0d",
                      rec_index,
                      model.pkt.size(),
                      last_pre,
                      model.pkt_final
                      ));
      end
      rec_index++;
      if (last_pre) begin
        got_last = 1;
        packets_done++;
        model.note_tlast_accepted();
      end
    endfunction

    // a record is pre-trigger when no record up to it in the model packet carries the TRIGGER flag
    function bit pre_part_done(km_ref_model model, int unsigned index);
      for (int i = 0; i <= index && i < model.pkt.size(); i++) begin
        rec_t rec;
        rec = model.pkt[i];
        if (rec[REC_FLAGS_LSB+FLAG_TRIGGER]) return 1;
      end
      return 0;
    endfunction

    static function string rec_str(rec_t rec);
      return $sformatf(
          "{A %08h B %08h n %0d flags %08h}",
          rec[REC_A_LSB+:32],
          rec[REC_B_LSB+:32],
          rec[REC_STAMP_LSB+:32],
          rec[REC_FLAGS_LSB+:32]
      );
    endfunction
  endclass

endpackage
