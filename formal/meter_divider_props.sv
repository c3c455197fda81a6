// Proof harness for meter_div_engine, the divider's sequential engine, scaled down through DIVISOR_W and
// QUO_W: a reference of the specification's operands and timing, and at o_done dividend = quotient x divisor
// + remainder with remainder below the divisor, overflow exactly when the quotient does not fit, saturation.
module meter_divider_props #(
    parameter int unsigned DIVISOR_W = 4,
    parameter int unsigned QUO_W     = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_abort,
    input logic                       i_start,
    input logic [      DIVISOR_W-1:0] i_init_rem,
    input logic [          QUO_W-1:0] i_low_bits,
    input logic [$clog2(QUO_W+1)-1:0] i_steps,
    input logic [      DIVISOR_W-1:0] i_divisor
);

  localparam int unsigned STEP_W = $clog2(QUO_W + 1);
  localparam int unsigned DIVIDEND_W = DIVISOR_W + QUO_W;
  // cycles since the start, up to the done cycle 2 x (QUO_W + 1)
  localparam int unsigned AGE_W = $clog2(2 * (QUO_W + 1) + 1);
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [STEP_W-1:0] STEPS_MIN = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEPS_MAX = STEP_W'(QUO_W);
  localparam logic [QUO_W-1:0] QUO_ONES = '1;

  logic                 o_busy;
  logic                 o_done;
  logic [    QUO_W-1:0] o_quotient;
  logic [DIVISOR_W-1:0] o_remainder;
  logic                 o_overflow;

  meter_div_engine #(
      .DIVISOR_W(DIVISOR_W),
      .QUO_W    (QUO_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (i_start),
      .i_init_rem (i_init_rem),
      .i_low_bits (i_low_bits),
      .i_steps    (i_steps),
      .i_divisor  (i_divisor),
      .o_busy     (o_busy),
      .o_done     (o_done),
      .o_quotient (o_quotient),
      .o_remainder(o_remainder),
      .o_overflow (o_overflow)
  );

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification: the operands of the division in progress and its age in cycles
  // ------------------------------------------------------------------------------------------------
  logic                  init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic                  ref_busy_r;
  logic [     AGE_W-1:0] ref_age_r;
  logic [    STEP_W-1:0] ref_steps_r;
  logic [ DIVISOR_W-1:0] ref_divisor_r;
  logic [ DIVISOR_W-1:0] ref_init_rem_r;
  logic [     QUO_W-1:0] ref_low_bits_r;
  logic [DIVIDEND_W-1:0] ref_dividend_r;
  logic                  ref_done;
  logic                  ref_overflow;
  logic [     QUO_W-1:0] ref_sat;
  logic [DIVIDEND_W-1:0] start_dividend;
  logic [DIVIDEND_W-1:0] product_plus_rem;

  // The dividend is init_rem x 2^Q + (low_bits >> (QUO_W - Q)).
  assign start_dividend = (DIVIDEND_W'(i_init_rem) << i_steps)
                          | DIVIDEND_W'(i_low_bits >> (STEP_W'(QUO_W) - i_steps));
  assign ref_done = ref_busy_r && (ref_age_r == AGE_W'(2 * (int'(ref_steps_r) + 1)));
  // The quotient does not fit in Q bits exactly when N >= D x 2^Q (this includes D = 0).
  assign ref_overflow = ref_dividend_r >= (DIVIDEND_W'(ref_divisor_r) << ref_steps_r);
  assign ref_sat = ~(QUO_ONES << ref_steps_r);
  assign product_plus_rem = DIVIDEND_W'(o_quotient) * DIVIDEND_W'(ref_divisor_r) + DIVIDEND_W'(o_remainder);

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0; a start only while free or in the done cycle, with a legal Q; the
  // divider never starts and aborts in the same cycle (its start pulse is both its abort and a block on
  // the engine's start)
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    assume (i_rst_n == !init_r);
    if (!init_r) begin
      assume (!i_start || !ref_busy_r || ref_done);
      assume (!i_start || ((i_steps >= STEPS_MIN) && (i_steps <= STEPS_MAX)));
      assume (!(i_start && i_abort));
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      ref_busy_r <= 1'b0;
      ref_age_r  <= '0;
    end else if (i_start) begin
      ref_busy_r     <= 1'b1;
      ref_age_r      <= AGE_ONE;
      ref_steps_r    <= i_steps;
      ref_divisor_r  <= i_divisor;
      ref_init_rem_r <= i_init_rem;
      ref_low_bits_r <= i_low_bits;
      ref_dividend_r <= start_dividend;
    end else if (i_abort || ref_done) begin
      ref_busy_r <= 1'b0;
    end else if (ref_busy_r) begin
      ref_age_r <= ref_age_r + AGE_ONE;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // timing: busy from the edge after the start, done in cycle start + 2 x (Q + 1), abort ends it
      p_busy : assert (o_busy == ref_busy_r);
      p_done_timing : assert (o_done == ref_done);
      if (ref_done) begin
        // dividend = quotient x divisor + remainder, remainder below the divisor
        p_division_identity : assert (ref_overflow || (product_plus_rem == ref_dividend_r));
        p_remainder_below_divisor : assert (ref_overflow || (o_remainder < ref_divisor_r));
        // overflow exactly when the quotient would not fit (or the divisor is zero); then 2^Q - 1
        p_overflow_exact : assert (o_overflow == ref_overflow);
        p_overflow_saturates : assert (!ref_overflow || (o_quotient == ref_sat));
        // the quotient is zero above bit Q-1
        p_quotient_width : assert ((o_quotient & ~ref_sat) == '0);
      end
    end
  end

`ifdef KIND_HELPERS
  // Helpers: the engine's registers as a function of the operands and the number of bits shifted in.
  logic [    STEP_W-1:0] shifted;  // dividend bits shifted in so far (steps 1..Q done)
  logic [DIVIDEND_W-1:0] partial_product_plus_rem;
  logic [ DIVISOR_W-1:0] trial_divisor;
  assign shifted = u_dut.step_r - STEP_W'(1);
  assign partial_product_plus_rem = DIVIDEND_W'(u_dut.quo_r) * DIVIDEND_W'(ref_divisor_r)
                                    + DIVIDEND_W'(u_dut.rem_r);
  assign trial_divisor = u_dut.divisor_r;
  always_comb begin
    if (!init_r) begin
      h_busy : assert (u_dut.busy_r == ref_busy_r);
      if (ref_busy_r) begin
        h_age : assert (ref_age_r == AGE_W'(2 * int'(u_dut.step_r) + int'(u_dut.phase_hi_r) + 1));
        h_ref_steps : assert ((ref_steps_r >= STEPS_MIN) && (ref_steps_r <= STEPS_MAX));
        h_ref_dividend :
        assert (ref_dividend_r == ((DIVIDEND_W'(ref_init_rem_r) << ref_steps_r)
                                   | DIVIDEND_W'(ref_low_bits_r >> (STEP_W'(QUO_W) - ref_steps_r))));
        h_step_range : assert (u_dut.step_r <= ref_steps_r);
        h_check_step : assert (u_dut.check_step_r == (u_dut.step_r == '0));
        h_steps : assert (u_dut.steps_r == ref_steps_r);
        h_divisor : assert (trial_divisor == ref_divisor_r);
        h_sat_mask : assert (u_dut.sat_mask_r == ref_sat);
        // the low half of the trial subtract, registered in the first cycle of each step
        h_low_half : assert (!u_dut.phase_hi_r || ({u_dut.lo_borrow_r, u_dut.lo_diff_r} == u_dut.lo_sub));
        if (u_dut.check_step_r) begin
          h_check_operands :
          assert ((u_dut.rem_r == ref_init_rem_r) && (u_dut.bits_r == ref_low_bits_r) && (u_dut.quo_r == '0));
        end else begin
          h_overflow : assert (u_dut.ovf_r == ref_overflow);
          h_bits : assert (u_dut.bits_r == (ref_low_bits_r << shifted));
          h_quo_width : assert ((DIVIDEND_W'(u_dut.quo_r) >> shifted) == '0);
          h_rem_below : assert (ref_overflow || (u_dut.rem_r < ref_divisor_r));
          h_identity :
          assert (ref_overflow || (partial_product_plus_rem == (ref_dividend_r >> (ref_steps_r - shifted))));
        end
      end
    end
  end
`endif

  // Covers: results of interest are reachable within the depth.
  always_comb begin
    if (!init_r) begin
      c_exact : cover (ref_done && !o_overflow && (o_quotient > QUO_W'(2)) && (o_remainder > '0));
      c_full_width : cover (ref_done && !o_overflow && (ref_steps_r == STEPS_MAX) && o_quotient[QUO_W-1]);
      c_one_step : cover (ref_done && !o_overflow && (ref_steps_r == STEPS_MIN) && (o_quotient == QUO_W'(1)));
      c_overflow : cover (ref_done && o_overflow && (ref_divisor_r != '0));
      c_zero_divisor : cover (ref_done && (ref_divisor_r == '0));
      c_back_to_back : cover (ref_done && i_start);
      c_abort : cover (ref_busy_r && (ref_age_r > AGE_W'(2)) && i_abort);
    end
  end

endmodule
