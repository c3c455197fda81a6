// Reference model of the signature analyzer's gate control, from the specification's decision table, next-
// state priority list, counter rules and edge-distance rule; one call per core cycle, decisions before the
// step.
package sg_model_pkg;

  localparam int unsigned SG_IDLE = 0;
  localparam int unsigned SG_WAIT_START = 1;
  localparam int unsigned SG_OPEN = 2;
  localparam int unsigned SG_HOLD = 3;
  localparam int unsigned SINCE_FULL = 16'hFFFF;

  // the gate's inputs in one core cycle
  typedef struct {
    bit clk;
    bit start;
    bit stop;
    bit qual;
    bit qual_enable;
    bit qual_low;
    int unsigned min_clock;
    longint unsigned max_gate;
    bit run_single;
    bit run_cont;
    bit stop_run;
  } sg_in_t;

  // the decisions of one cycle
  typedef struct {
    bit open;
    bit close;
    bit timeout;
    bit in_window;
    bit accept;
    bit qual_ok;
    bit take;
    bit fast;
  } sg_dec_t;

  class sg_model;
    int unsigned gate_w;
    longint unsigned len_mask;
    int unsigned state;
    bit cont;
    longint unsigned len;
    longint unsigned count;
    int unsigned since;

    function new(int unsigned gate_w_arg);
      gate_w   = gate_w_arg;
      len_mask = (gate_w >= 64) ? '1 : ((64'd1 << gate_w) - 1);
      reset();
    endfunction

    function void reset();
      state = SG_IDLE;
      cont  = 1'b0;
      len   = 0;
      count = 0;
      since = SINCE_FULL;
    endfunction

    function bit running();
      return (state == SG_WAIT_START) || (state == SG_OPEN);
    endfunction

    function sg_dec_t decide(sg_in_t in);
      sg_dec_t dec;
      bit is_wait = (state == SG_WAIT_START);
      bit is_open = (state == SG_OPEN);
      bit len_at_max = (len == in.max_gate);
      bit live = !in.stop_run;
      dec.open = live && ((is_wait && in.start) || (is_open && in.stop && in.start && cont));
      dec.close = live && is_open && in.stop;
      dec.timeout = live && is_open && !in.stop && len_at_max;
      dec.in_window = live && ((is_wait && in.start) || (is_open && !in.stop && !len_at_max)
                               || (is_open && in.stop && in.start && cont));
      dec.accept = in.clk && (since >= in.min_clock);
      dec.qual_ok = !in.qual_enable || (in.qual == !in.qual_low);
      dec.take = in.clk && dec.accept && dec.in_window && dec.qual_ok;
      dec.fast = in.clk && !dec.accept && dec.in_window && dec.qual_ok;
      return dec;
    endfunction

    // the edge at the end of the cycle; rst_n is the reset input of that cycle
    function void step(sg_in_t in, bit rst_n);
      sg_dec_t dec = decide(in);
      bit was_running = running();
      if (!rst_n) begin
        reset();
        return;
      end
      // counters, from the state of this cycle
      if (dec.open) begin
        len   = 1;
        count = dec.take ? 1 : 0;
      end else if ((state == SG_OPEN) && !dec.close && !dec.timeout) begin
        len   = (len + 1) & len_mask;
        count = (count + (dec.take ? 1 : 0)) & len_mask;
      end
      // edge distance
      if (!was_running || in.stop_run) since = SINCE_FULL;
      else if (in.clk && dec.accept) since = 1;
      else if (since < SINCE_FULL) since++;
      // next state, in priority order
      if (in.stop_run) begin
        state = SG_IDLE;
      end else if (((state == SG_IDLE) || (state == SG_HOLD)) && (in.run_single || in.run_cont)) begin
        state = SG_WAIT_START;
        cont  = in.run_cont;
      end else if ((state == SG_WAIT_START) && in.start) begin
        state = SG_OPEN;
      end else if (dec.close) begin
        if (cont) state = in.start ? SG_OPEN : SG_WAIT_START;
        else state = SG_HOLD;
      end else if (dec.timeout) begin
        state = cont ? SG_WAIT_START : SG_HOLD;
      end
    endfunction
  endclass

endpackage
