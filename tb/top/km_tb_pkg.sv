// kestrel-match top-level bench components: random source, board models for side A and B, AXI4-Lite master
// and AXI4-Stream sink. Plain classes stepped once per core cycle by tb_top; no DUT signal is touched here.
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
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        glitch_left[pin]  = 0;
        glitch_block[pin] = 0;
      end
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
  // AXI4-Lite master: one write and one read in flight, random VALID timing and AW/W order
  // ------------------------------------------------------------------------------------------------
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

  class km_axil_op;
    bit                 is_write;
    bit          [ 7:0] addr;
    bit          [31:0] data;
    bit          [ 3:0] strb;
    bit                 done;
    bit                 aborted;
    bit          [ 1:0] resp;  // what the DUT answered
    bit          [31:0] rdata;
    bit          [ 1:0] exp_resp;  // what the model predicted
    bit          [31:0] exp_rdata;
    bit          [31:0] care_mask;
    bit                 exact;
    longint             performed_cycle;  // write: the performing edge; read: the address handshake edge
    int unsigned        aw_delay;
    int unsigned        w_delay;
  endclass

  class km_axil_master;
    km_rng       rng;
    km_axil_op   wq                                                                                 [$];
    km_axil_op   rq                                                                                 [$];
    km_axil_op   wcur;
    km_axil_op   rcur;
    bit          aw_done;
    bit          w_done;
    bit          performed;
    bit          ar_done;
    axil_in_t    drv;
    // handshakes sampled just before the coming edge
    bit          aw_hs;
    bit          w_hs;
    bit          b_hs;
    bit          ar_hs;
    bit          r_hs;
    axil_out_t   pre;
    axil_out_t   pre_prev;
    bit          pre_prev_valid;
    bit          drv_prev_bready;
    bit          drv_prev_rready;
    bit          fast;  // zero delays, ready always high
    int          w_delay_force;  // >= 0: this W delay instead of a random one
    int unsigned max_delay;
    int unsigned ready_permille;
    int unsigned wait_cycles_w;
    int unsigned wait_cycles_r;
    // writes performed, for the bench (ARM accepted, IRQ_ENABLE value)
    km_axil_op   last_performed;
    bit          performed_now;
    bit          write_will_perform;  // known before the edge: the current write is performed at it

    function new(bit [63:0] seed);
      rng            = new(seed ^ 64'hA11A_A11A);
      fast           = 0;
      w_delay_force  = -1;
      max_delay      = 3;
      ready_permille = 600;
      reset_state();
    endfunction

    function void reset_state();
      wcur           = null;
      rcur           = null;
      aw_done        = 0;
      w_done         = 0;
      performed      = 0;
      ar_done        = 0;
      drv            = '{default: 0};
      aw_hs          = 0;
      w_hs           = 0;
      b_hs           = 0;
      ar_hs          = 0;
      r_hs           = 0;
      pre_prev_valid = 0;
      performed_now  = 0;
      wait_cycles_w  = 0;
      wait_cycles_r  = 0;
    endfunction

    // reset: every operation in flight or queued is dropped
    function void abort_all();
      if (wcur != null) begin
        wcur.aborted = 1;
        wcur.done    = 1;
      end
      if (rcur != null) begin
        rcur.aborted = 1;
        rcur.done    = 1;
      end
      foreach (wq[i]) begin
        wq[i].aborted = 1;
        wq[i].done    = 1;
      end
      foreach (rq[i]) begin
        rq[i].aborted = 1;
        rq[i].done    = 1;
      end
      wq.delete();
      rq.delete();
      reset_state();
    endfunction

    function bit idle();
      return wcur == null && rcur == null && wq.size() == 0 && rq.size() == 0;
    endfunction

    function km_axil_op post_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb);
      km_axil_op op;
      op          = new();
      op.is_write = 1;
      op.addr     = addr;
      op.data     = data;
      op.strb     = strb;
      wq.push_back(op);
      return op;
    endfunction

    function km_axil_op post_read(bit [7:0] addr);
      km_axil_op op;
      op          = new();
      op.is_write = 0;
      op.addr     = addr;
      op.strb     = '0;
      rq.push_back(op);
      return op;
    endfunction

    function int unsigned pick_delay();
      return fast ? 0 : rng.below(max_delay + 1);
    endfunction

    function bit pick_ready();
      return fast ? 1'b1 : rng.chance(ready_permille);
    endfunction

    // falling edge: decide the master's outputs for the coming edge
    function void drive();
      if (wcur == null && wq.size() > 0) begin
        wcur          = wq.pop_front();
        wcur.aw_delay = pick_delay();
        wcur.w_delay  = w_delay_force >= 0 ? w_delay_force : pick_delay();
        aw_done       = 0;
        w_done        = 0;
        performed     = 0;
        wait_cycles_w = 0;
      end
      if (rcur == null && rq.size() > 0) begin
        rcur          = rq.pop_front();
        rcur.aw_delay = pick_delay();
        ar_done       = 0;
        wait_cycles_r = 0;
      end
      drv.awvalid = 0;
      drv.wvalid  = 0;
      drv.bready  = pick_ready();
      drv.arvalid = 0;
      drv.rready  = pick_ready();
      if (wcur != null) begin
        wait_cycles_w++;
        if (!aw_done) begin
          if (wcur.aw_delay > 0) wcur.aw_delay--;
          else drv.awvalid = 1;
        end
        if (!w_done) begin
          if (wcur.w_delay > 0) wcur.w_delay--;
          else drv.wvalid = 1;
        end
        drv.awaddr = wcur.addr;
        drv.wdata  = wcur.data;
        drv.wstrb  = wcur.strb;
      end
      if (rcur != null) begin
        wait_cycles_r++;
        if (!ar_done) begin
          if (rcur.aw_delay > 0) rcur.aw_delay--;
          else drv.arvalid = 1;
        end
        drv.araddr = rcur.addr;
      end
    endfunction

    // just before the edge: handshakes and slave protocol checks
    function void sample (axil_out_t outs, bit in_reset);
      aw_hs = drv.awvalid && outs.awready;
      w_hs = drv.wvalid && outs.wready;
      b_hs = drv.bready && outs.bvalid;
      ar_hs = drv.arvalid && outs.arready;
      r_hs = drv.rready && outs.rvalid;
      write_will_perform = wcur != null && !performed && (aw_done || aw_hs) && (w_done || w_hs);
      if (in_reset) pre_prev_valid = 0;
      if (pre_prev_valid) begin
        if (pre_prev.bvalid && !(drv_prev_bready)) begin
          km_log::check(outs.bvalid && outs.bresp == pre_prev.bresp, "AXI4-Lite: BVALID/BRESP not held");
        end
        if (pre_prev.rvalid && !(drv_prev_rready)) begin
          km_log::check(outs.rvalid && outs.rresp == pre_prev.rresp && outs.rdata == pre_prev.rdata,
                        "AXI4-Lite: RVALID/RDATA/RRESP not held");
        end
      end
      if (outs.bvalid && !in_reset)
        km_log::check(wcur != null && performed, "AXI4-Lite: BVALID without a performed write");
      if (outs.rvalid && !in_reset)
        km_log::check(rcur != null && ar_done, "AXI4-Lite: RVALID without an accepted read");
      pre             = outs;
      pre_prev        = outs;
      drv_prev_bready = drv.bready;
      drv_prev_rready = drv.rready;
      pre_prev_valid  = !in_reset;
    endfunction

    // after the edge, before model.step(): the read whose address handshake completed at this edge
    function void edge_read(km_ref_model model, longint cycle);
      if (ar_hs) begin
        bit [31:0] data;
        rcur.exp_resp        = model.read(rcur.addr, data);
        rcur.exp_rdata       = data;
        rcur.care_mask       = model.read_care_mask;
        rcur.performed_cycle = cycle;
        ar_done              = 1;
      end
    endfunction

    // after model.step(): the write performed at this edge, then the responses taken at this edge
    function void edge_rest(km_ref_model model, longint cycle, axil_out_t post);
      performed_now = 0;
      if (wcur != null && !performed) begin
        if (aw_hs) aw_done = 1;
        if (w_hs) w_done = 1;
        if (aw_done && w_done) begin
          performed            = 1;
          performed_now        = 1;
          wcur.exp_resp        = model.write(wcur.addr, wcur.data, wcur.strb);
          wcur.exact           = model.write_exact;
          wcur.performed_cycle = cycle;
          last_performed       = wcur;
          km_log::check(
              post.bvalid, $sformatf(
              "AXI4-Lite: BVALID not high right after the edge that performs the write to 0x%02h", wcur.addr
              ));
        end
      end
      if (b_hs && wcur != null && performed) begin
        wcur.resp = pre.bresp;
        if (wcur.exact)
          km_log::check(pre.bresp == wcur.exp_resp, $sformatf(
                        "write 0x%02h data 0x%08h strb %b: BRESP %0d, model %0d",
                        wcur.addr,
                        wcur.data,
                        wcur.strb,
                        pre.bresp,
                        wcur.exp_resp
                        ));
        wcur.done = 1;
        wcur      = null;
      end
      if (r_hs && rcur != null && ar_done) begin
        rcur.resp  = pre.rresp;
        rcur.rdata = pre.rdata;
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
        rcur.done = 1;
        rcur      = null;
      end
      if (wcur != null && wait_cycles_w > 200) begin
        km_log::fail($sformatf("AXI4-Lite: write to 0x%02h not answered in 200 cycles", wcur.addr));
        wcur.aborted = 1;
        wcur.done = 1;
        wcur = null;
      end
      if (rcur != null && wait_cycles_r > 200) begin
        km_log::fail($sformatf("AXI4-Lite: read of 0x%02h not answered in 200 cycles", rcur.addr));
        rcur.aborted = 1;
        rcur.done = 1;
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
