// kestrel_sig gate control: IDLE, WAIT_START, OPEN, HOLD; single and continuous runs; the window rule, the
// clock edge distance check (CLOCK_FAST), the gate length and clock counters and the MAX_GATE timeout.
module sig_gate
  import sig_pkg::*;
#(
    parameter int unsigned GATE_W = 32
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // front end, one cycle after the filtered edges (plus the positive sample offset)
    input  logic                          i_clk_edge,
    input  logic                          i_start_edge,
    input  logic                          i_stop_edge,
    input  logic                          i_qual,
    // configuration, static while running
    input  logic                          i_qual_enable,
    input  logic                          i_qual_low,
    input  logic        [MIN_CLOCK_W-1:0] i_min_clock,
    input  logic        [     GATE_W-1:0] i_max_gate,
    // command pulses from the register file
    input  logic                          i_run_single,
    input  logic                          i_run_cont,
    input  logic                          i_stop_run,
    // state and decisions
    output gate_state_e                   o_state,
    output logic                          o_continuous,
    output logic                          o_gate,
    output logic                          o_open,
    output logic                          o_take,
    output logic                          o_close,
    output logic                          o_timeout,
    output logic                          o_fast,
    output logic        [     GATE_W-1:0] o_clk_count,
    output logic        [     GATE_W-1:0] o_gate_len
);

  localparam logic [MIN_CLOCK_W-1:0] SINCE_MAX = '1;  // saturated: no reference edge

  if (GATE_W < 4 || GATE_W > 32) begin : g_bad_gate_w
    $error("sig_gate: GATE_W must be 4..32");
  end

  gate_state_e                   state_r;
  gate_state_e                   state_nxt;
  logic                          cont_r;
  logic                          cont_nxt;
  logic        [     GATE_W-1:0] len_r;
  logic        [     GATE_W-1:0] len_nxt;
  logic        [     GATE_W-1:0] count_r;
  logic        [     GATE_W-1:0] count_nxt;
  logic        [MIN_CLOCK_W-1:0] since_r;
  logic        [MIN_CLOCK_W-1:0] since_nxt;

  // ------------------------------------------------------------------------------------------------
  // Decisions of the cycle
  // ------------------------------------------------------------------------------------------------
  logic                          waiting;
  logic                          is_open;
  logic                          running;
  logic                          len_at_max;
  logic                          open_now;
  logic                          close_now;
  logic                          timeout_now;
  logic                          stays_open;
  logic                          in_window;
  logic                          accept;
  logic                          qual_ok;
  logic                          take_now;
  logic                          fast_now;

  assign waiting = state_r == GATE_WAIT_START;
  assign is_open = state_r == GATE_OPEN;
  assign running = waiting || is_open;
  assign len_at_max = len_r == i_max_gate;

  // A START while open only counts in a continuous-mode closing cycle, where it opens the next gate.
  assign open_now    = !i_stop_run && ((waiting && i_start_edge) ||
                                       (is_open && i_stop_edge && i_start_edge && cont_r));
  assign close_now = !i_stop_run && is_open && i_stop_edge;
  assign timeout_now = !i_stop_run && is_open && !i_stop_edge && len_at_max;
  // The window is [open cycle, close cycle): the clock edge of the opening cycle is in, that of the closing
  // cycle belongs to the next gate or to none, and the timeout cycle is past the longest window.
  assign stays_open = !i_stop_run && is_open && !i_stop_edge && !len_at_max;
  assign in_window = open_now || stays_open;

  assign accept = i_clk_edge && (since_r >= i_min_clock);
  assign qual_ok = !i_qual_enable || (i_qual == !i_qual_low);
  assign take_now = accept && in_window && qual_ok;
  assign fast_now = i_clk_edge && !accept && in_window && qual_ok;

  // ------------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    cont_nxt  = cont_r;
    if (i_stop_run) begin
      state_nxt = GATE_IDLE;
    end else begin
      unique case (state_r)
        GATE_IDLE, GATE_HOLD: begin
          if (i_run_cont) begin
            state_nxt = GATE_WAIT_START;
            cont_nxt  = 1'b1;
          end else if (i_run_single) begin
            state_nxt = GATE_WAIT_START;
            cont_nxt  = 1'b0;
          end
        end
        GATE_WAIT_START: begin
          if (i_start_edge) begin
            state_nxt = GATE_OPEN;
          end
        end
        GATE_OPEN: begin
          if (close_now || timeout_now) begin
            if (!cont_r) begin
              state_nxt = GATE_HOLD;
            end else if (open_now) begin
              state_nxt = GATE_OPEN;
            end else begin
              state_nxt = GATE_WAIT_START;
            end
          end
        end
        default: state_nxt = GATE_IDLE;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    len_nxt   = len_r;
    count_nxt = count_r;
    if (open_now) begin
      len_nxt   = GATE_W'(1);
      count_nxt = GATE_W'(take_now);
    end else if (is_open && !close_now && !timeout_now) begin
      len_nxt   = len_r + GATE_W'(1);
      count_nxt = count_r + GATE_W'(take_now);
    end
  end

  // The reference is the last accepted edge, in the window or not, so ringing cannot move it.
  always_comb begin
    if (!running || i_stop_run) begin
      since_nxt = SINCE_MAX;
    end else if (accept) begin
      since_nxt = MIN_CLOCK_W'(1);
    end else if (since_r == SINCE_MAX) begin
      since_nxt = since_r;
    end else begin
      since_nxt = since_r + MIN_CLOCK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= GATE_IDLE;
      cont_r  <= 1'b0;
      len_r   <= '0;
      count_r <= '0;
      since_r <= SINCE_MAX;
    end else begin
      state_r <= state_nxt;
      cont_r  <= cont_nxt;
      len_r   <= len_nxt;
      count_r <= count_nxt;
      since_r <= since_nxt;
    end
  end

  assign o_state      = state_r;
  assign o_continuous = cont_r;
  assign o_gate       = is_open;
  assign o_open       = open_now;
  assign o_take       = take_now;
  assign o_close      = close_now;
  assign o_timeout    = timeout_now;
  assign o_fast       = fast_now;
  assign o_clk_count  = count_r;
  assign o_gate_len   = len_r;

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Only the legal transitions of the state machine.
  a_legal_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_nxt == state_r) ||
    (state_r == GATE_IDLE && state_nxt == GATE_WAIT_START) ||
    (state_r == GATE_WAIT_START && (state_nxt == GATE_OPEN || state_nxt == GATE_IDLE)) ||
    (state_r == GATE_OPEN && (state_nxt == GATE_WAIT_START || state_nxt == GATE_HOLD ||
                              state_nxt == GATE_IDLE)) ||
    (state_r == GATE_HOLD && (state_nxt == GATE_WAIT_START || state_nxt == GATE_IDLE)));
  // OPEN is entered only through an opening START.
  a_open_entered_by_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_open |=> is_open == $past(open_now));
  a_open_has_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_now |-> i_start_edge);

  // No completed gate without a START then a STOP: a shadow flag set by the opening START and dropped
  // when the state leaves OPEN.
  logic seen_start_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_start_r <= 1'b0;
    end else begin
      seen_start_r <= (state_nxt == GATE_OPEN) && (open_now || seen_start_r);
    end
  end
  a_close_needs_start_then_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_now |-> seen_start_r && i_stop_edge);
  a_flag_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_start_r == is_open);

  // GATE_TIMEOUT exactly MAX_GATE cycles after the opening cycle, counted by a shadow counter one bit wider.
  logic [GATE_W:0] open_cycles_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_cycles_r <= '0;
    end else if (open_now) begin
      open_cycles_r <= (GATE_W + 1)'(1);
    end else if (is_open && !(&open_cycles_r)) begin
      open_cycles_r <= open_cycles_r + (GATE_W + 1)'(1);
    end
  end
  a_timeout_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_now == (is_open && !i_stop_edge && !i_stop_run && (open_cycles_r == (GATE_W + 1)'(i_max_gate))));
  a_len_is_open_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_open |-> (GATE_W + 1)'(len_r) == open_cycles_r);
  // MAX_GATE is configuration: it does not move while running, so the length stays in 1..MAX_GATE.
  a_max_gate_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running |=> $stable(i_max_gate) || !running);
  a_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    is_open |-> (len_r >= GATE_W'(1)) && (len_r <= i_max_gate));
  a_count_le_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_open |-> count_r <= len_r);
  // A taken or fast edge is a clock edge inside the window, never both.
  a_take_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_now |-> i_clk_edge && in_window);
  a_take_not_fast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_now && fast_now));
  a_close_not_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_now && timeout_now));
  a_since_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) since_r != '0);
  a_run_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_run_single && i_run_cont));
  a_gate_is_open_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate == (state_r == GATE_OPEN));

  c_reopen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_now && open_now);
  c_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) timeout_now);
  c_stop_at_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_now && len_at_max);
  c_fast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fast_now);
  c_take_at_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_now && open_now);
`endif

endmodule
