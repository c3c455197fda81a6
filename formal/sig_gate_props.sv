// Proof harness for sig_gate: a reference of the specification's decision table, next-state list and
// counters, checked against the unit with immediate assertions. The environment keeps the configuration legal
// and static while running, and never sends RUN_SINGLE and RUN_CONT together (the register file refuses that
// write).
module sig_gate_props
  import sig_pkg::*;
#(
    parameter int unsigned GATE_W = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_clk_edge,
    input logic                   i_start_edge,
    input logic                   i_stop_edge,
    input logic                   i_qual,
    input logic                   i_qual_enable,
    input logic                   i_qual_low,
    input logic [MIN_CLOCK_W-1:0] i_min_clock,
    input logic [     GATE_W-1:0] i_max_gate,
    input logic                   i_run_single,
    input logic                   i_run_cont,
    input logic                   i_stop_run
);

  localparam logic [1:0] S_IDLE = 2'd0;
  localparam logic [1:0] S_WAIT = 2'd1;
  localparam logic [1:0] S_OPEN = 2'd2;
  localparam logic [1:0] S_HOLD = 2'd3;
  localparam logic [GATE_W-1:0] LEN_ONE = GATE_W'(1);
  localparam logic [GATE_W-1:0] LEN_ZERO = '0;
  localparam logic [MIN_CLOCK_W-1:0] SINCE_FULL = '1;
  localparam logic [MIN_CLOCK_W-1:0] SINCE_ONE = MIN_CLOCK_W'(1);
  // cycles since the gate opened, one bit wider than MAX_GATE so it cannot wrap before MAX
  localparam int unsigned AGE_W = GATE_W + 1;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);

  gate_state_e              o_state;
  logic                     o_continuous;
  logic                     o_gate;
  logic                     o_open;
  logic                     o_take;
  logic                     o_close;
  logic                     o_timeout;
  logic                     o_fast;
  logic        [GATE_W-1:0] o_clk_count;
  logic        [GATE_W-1:0] o_gate_len;

  sig_gate #(
      .GATE_W(GATE_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clk_edge   (i_clk_edge),
      .i_start_edge (i_start_edge),
      .i_stop_edge  (i_stop_edge),
      .i_qual       (i_qual),
      .i_qual_enable(i_qual_enable),
      .i_qual_low   (i_qual_low),
      .i_min_clock  (i_min_clock),
      .i_max_gate   (i_max_gate),
      .i_run_single (i_run_single),
      .i_run_cont   (i_run_cont),
      .i_stop_run   (i_stop_run),
      .o_state      (o_state),
      .o_continuous (o_continuous),
      .o_gate       (o_gate),
      .o_open       (o_open),
      .o_take       (o_take),
      .o_close      (o_close),
      .o_timeout    (o_timeout),
      .o_fast       (o_fast),
      .o_clk_count  (o_clk_count),
      .o_gate_len   (o_gate_len)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0, legal configuration, static while the previous cycle was running
  // ------------------------------------------------------------------------------------------------
  logic                   init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic                   past_valid_r;
  logic [            1:0] ref_state_r;
  logic                   prev_running_r;
  logic                   prev_qual_enable_r;
  logic                   prev_qual_low_r;
  logic [MIN_CLOCK_W-1:0] prev_min_clock_r;
  logic [     GATE_W-1:0] prev_max_gate_r;
  logic [            1:0] prev_dut_state_r;

  always_ff @(posedge i_clk) begin
    init_r             <= 1'b0;
    past_valid_r       <= !init_r;
    prev_running_r     <= (ref_state_r == S_WAIT) || (ref_state_r == S_OPEN);
    prev_qual_enable_r <= i_qual_enable;
    prev_qual_low_r    <= i_qual_low;
    prev_min_clock_r   <= i_min_clock;
    prev_max_gate_r    <= i_max_gate;
    prev_dut_state_r   <= o_state;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (i_max_gate != LEN_ZERO);
    assume (!(i_run_single && i_run_cont));
    if (!init_r && prev_running_r) begin
      assume (i_qual_enable == prev_qual_enable_r);
      assume (i_qual_low == prev_qual_low_r);
      assume (i_min_clock == prev_min_clock_r);
      assume (i_max_gate == prev_max_gate_r);
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification
  // ------------------------------------------------------------------------------------------------
  logic                   ref_cont_r;
  logic [     GATE_W-1:0] ref_len_r;
  logic [     GATE_W-1:0] ref_count_r;
  logic [MIN_CLOCK_W-1:0] ref_since_r;
  logic                   ref_is_wait;
  logic                   ref_is_open;
  logic                   ref_running;
  logic                   ref_open;
  logic                   ref_close;
  logic                   ref_timeout;
  logic                   ref_in_window;
  logic                   ref_accept;
  logic                   ref_qual_ok;
  logic                   ref_take;
  logic                   ref_fast;
  // START then STOP: the open gate was opened by a START edge, and its age in cycles
  logic                   opened_by_start_r;
  logic [      AGE_W-1:0] age_r;

  assign ref_is_wait = (ref_state_r == S_WAIT);
  assign ref_is_open = (ref_state_r == S_OPEN);
  assign ref_running = ref_is_wait || ref_is_open;
  assign ref_open      = !i_stop_run && ((ref_is_wait && i_start_edge)
                                         || (ref_is_open && i_stop_edge && i_start_edge && ref_cont_r));
  assign ref_close = !i_stop_run && ref_is_open && i_stop_edge;
  assign ref_timeout = !i_stop_run && ref_is_open && !i_stop_edge && (ref_len_r == i_max_gate);
  assign ref_in_window = !i_stop_run && ((ref_is_wait && i_start_edge)
                                         || (ref_is_open && !i_stop_edge && (ref_len_r != i_max_gate))
                                         || (ref_is_open && i_stop_edge && i_start_edge && ref_cont_r));
  assign ref_accept = i_clk_edge && (ref_since_r >= i_min_clock);
  assign ref_qual_ok = !i_qual_enable || (i_qual == !i_qual_low);
  assign ref_take = i_clk_edge && ref_accept && ref_in_window && ref_qual_ok;
  assign ref_fast = i_clk_edge && !ref_accept && ref_in_window && ref_qual_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_state_r       <= S_IDLE;
      ref_cont_r        <= 1'b0;
      ref_len_r         <= LEN_ZERO;
      ref_count_r       <= LEN_ZERO;
      ref_since_r       <= SINCE_FULL;
      opened_by_start_r <= 1'b0;
      age_r             <= '0;
    end else begin
      if (ref_open) begin
        ref_len_r   <= LEN_ONE;
        ref_count_r <= ref_take ? LEN_ONE : LEN_ZERO;
      end else if (ref_is_open && !ref_close && !ref_timeout) begin
        ref_len_r   <= ref_len_r + LEN_ONE;
        ref_count_r <= ref_count_r + (ref_take ? LEN_ONE : LEN_ZERO);
      end
      if (!ref_running || i_stop_run) ref_since_r <= SINCE_FULL;
      else if (ref_accept) ref_since_r <= SINCE_ONE;
      else if (ref_since_r != SINCE_FULL) ref_since_r <= ref_since_r + SINCE_ONE;
      if (i_stop_run) begin
        ref_state_r <= S_IDLE;
      end else if (((ref_state_r == S_IDLE) || (ref_state_r == S_HOLD)) && (i_run_single || i_run_cont)) begin
        ref_state_r <= S_WAIT;
        ref_cont_r  <= i_run_cont;
      end else if (ref_is_wait && i_start_edge) begin
        ref_state_r <= S_OPEN;
      end else if (ref_close) begin
        ref_state_r <= ref_cont_r ? (i_start_edge ? S_OPEN : S_WAIT) : S_HOLD;
      end else if (ref_timeout) begin
        ref_state_r <= ref_cont_r ? S_WAIT : S_HOLD;
      end
      // whether the unit's own open pulse came with a START edge and no end since, from its pulses only
      if (o_open) opened_by_start_r <= i_start_edge;
      else if (o_close || o_timeout || i_stop_run) opened_by_start_r <= 1'b0;
      // the gate's age in cycles since the reference opened it
      if (ref_open) age_r <= AGE_ONE;
      else if (ref_is_open && (age_r != '1)) age_r <= age_r + AGE_ONE;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // only the legal transitions
      if (past_valid_r) begin
        p_legal_from_idle : assert (prev_dut_state_r != S_IDLE || o_state == S_IDLE || o_state == S_WAIT);
        p_legal_from_wait : assert (prev_dut_state_r != S_WAIT || o_state != S_HOLD);
        p_legal_from_hold : assert (prev_dut_state_r != S_HOLD || o_state != S_OPEN);
      end
      // the state machine exactly as specified
      p_state : assert (o_state == ref_state_r);
      p_continuous : assert (o_continuous == ref_cont_r);
      p_gate : assert (o_gate == ref_is_open);
      p_open : assert (o_open == ref_open);
      p_close : assert (o_close == ref_close);
      p_len : assert (o_gate_len == ref_len_r);
      // no completed gate (and so no signature) without a START that opened it, then a STOP
      p_close_needs_start_then_stop : assert (!o_close || (opened_by_start_r && i_stop_edge));
      p_open_needs_start : assert (!o_open || i_start_edge);
      // GATE_TIMEOUT exactly MAX_GATE cycles after the open, with no STOP
      p_timeout : assert (o_timeout == ref_timeout);
      p_timeout_at_max :
      assert (!o_timeout || ((age_r == AGE_W'(i_max_gate)) && !i_stop_edge && opened_by_start_r));
      p_timeout_not_missed :
      assert (!(ref_is_open && !i_stop_run && !i_stop_edge && (age_r == AGE_W'(i_max_gate))) || o_timeout);
      p_end_exclusive : assert (!(o_close && o_timeout));
`ifdef CLOCK_PROPS
      // the clock decisions: taken and CLOCK_FAST edges, the clock count
      p_take : assert (o_take == ref_take);
      p_fast : assert (o_fast == ref_fast);
      p_count : assert (o_clk_count == ref_count_r);
`endif
`ifdef KIND_HELPERS
      h_open_from_start : assert (!ref_is_open || opened_by_start_r);
      h_age : assert (!ref_is_open || (age_r == AGE_W'(ref_len_r)));
      h_len_range : assert (!ref_is_open || ((ref_len_r != LEN_ZERO) && (ref_len_r <= i_max_gate)));
`ifdef CLOCK_PROPS
      h_count_le_len : assert (!ref_is_open || (ref_count_r <= ref_len_r));
`endif
`endif
    end
  end

  // Covers: each transition and decision of interest is reachable within the depth.
  always_comb begin
    if (!init_r) begin
      c_reopen : cover (o_close && o_open);
      c_timeout_single : cover (o_timeout && !ref_cont_r);
      c_timeout_cont : cover (o_timeout && ref_cont_r);
      c_close_at_max : cover (o_close && (ref_len_r == i_max_gate) && (i_max_gate > GATE_W'(2)));
      c_timeout_max3 : cover (o_timeout && (i_max_gate == GATE_W'(3)));
      c_take_open : cover (o_take && o_open);
      c_fast : cover (o_fast);
      c_hold_to_wait : cover (past_valid_r && (prev_dut_state_r == S_HOLD) && (o_state == S_WAIT));
      c_open_to_idle : cover (past_valid_r && (prev_dut_state_r == S_OPEN) && (o_state == S_IDLE));
    end
  end

endmodule
