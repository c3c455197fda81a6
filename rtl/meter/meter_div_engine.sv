// kestrel-meter sequential restoring divider: one quotient bit per two-cycle step. The trial subtract is split
// into a low half whose borrow is registered and a high half, so no stage carries more than 25 bits. Step 0
// checks that the quotient fits (and that the divisor is not zero); on overflow the quotient saturates.
module meter_div_engine #(
    parameter int unsigned DIVISOR_W = 48,
    parameter int unsigned QUO_W     = 48
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_abort,
    input  logic                       i_start,
    input  logic [      DIVISOR_W-1:0] i_init_rem,
    input  logic [          QUO_W-1:0] i_low_bits,
    input  logic [$clog2(QUO_W+1)-1:0] i_steps,
    input  logic [      DIVISOR_W-1:0] i_divisor,
    output logic                       o_busy,
    output logic                       o_done,
    output logic [          QUO_W-1:0] o_quotient,
    output logic [      DIVISOR_W-1:0] o_remainder,
    output logic                       o_overflow
);

  localparam int unsigned STEP_W = $clog2(QUO_W + 1);
  localparam int unsigned TRIAL_W = DIVISOR_W + 1;  // twice a remainder below the divisor, plus one bit
  localparam int unsigned LO_W = (TRIAL_W + 1) / 2;
  localparam int unsigned HI_W = TRIAL_W - LO_W;

  logic                 busy_r;
  logic                 busy_nxt;
  logic                 phase_hi_r;  // 0: low half of the trial subtract, 1: high half and decision
  logic                 phase_hi_nxt;
  logic                 check_step_r;  // step 0, the overflow check
  logic                 check_step_nxt;
  logic [   STEP_W-1:0] step_r;
  logic [   STEP_W-1:0] step_nxt;
  logic [   STEP_W-1:0] steps_r;
  logic [   STEP_W-1:0] steps_nxt;
  logic [DIVISOR_W-1:0] rem_r;
  logic [DIVISOR_W-1:0] rem_nxt;
  logic [    QUO_W-1:0] bits_r;
  logic [    QUO_W-1:0] bits_nxt;
  logic [    QUO_W-1:0] quo_r;
  logic [    QUO_W-1:0] quo_nxt;
  logic [    QUO_W-1:0] sat_mask_r;
  logic [    QUO_W-1:0] sat_mask_nxt;
  logic                 ovf_r;
  logic                 ovf_nxt;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVISOR_W-1:0] divisor_nxt;
  logic [     LO_W-1:0] lo_diff_r;
  logic [     LO_W-1:0] lo_diff_nxt;
  logic                 lo_borrow_r;
  logic                 lo_borrow_nxt;

  logic [  TRIAL_W-1:0] trial;
  logic [  TRIAL_W-1:0] divisor_ext;
  logic [       LO_W:0] lo_sub;
  logic [       HI_W:0] hi_sub;
  logic                 trial_ge;
  logic [DIVISOR_W-1:0] trial_diff;
  logic [DIVISOR_W-1:0] rem_after;
  logic [    QUO_W-1:0] quo_after;
  logic                 last_step;

  // Step 0 compares the initial remainder alone; later steps shift in the next dividend bit.
  assign trial = check_step_r ? TRIAL_W'(rem_r) : {rem_r, bits_r[QUO_W-1]};
  assign divisor_ext = TRIAL_W'(divisor_r);
  assign lo_sub = {1'b0, trial[LO_W-1:0]} - {1'b0, divisor_ext[LO_W-1:0]};
  assign hi_sub      = {1'b0, trial[TRIAL_W-1:LO_W]} - {1'b0, divisor_ext[TRIAL_W-1:LO_W]} - (HI_W + 1)'(lo_borrow_r);
  assign trial_ge = !hi_sub[HI_W];
  assign trial_diff = {hi_sub[HI_W-2:0], lo_diff_r};
  // Below the divisor either way: the difference when the trial was at least the divisor, else the trial.
  assign rem_after = trial_ge ? trial_diff : trial[DIVISOR_W-1:0];
  assign quo_after = {quo_r[QUO_W-2:0], trial_ge};
  assign last_step = phase_hi_r && (step_r == steps_r);

  always_comb begin
    busy_nxt       = busy_r;
    phase_hi_nxt   = phase_hi_r;
    check_step_nxt = check_step_r;
    step_nxt       = step_r;
    steps_nxt      = steps_r;
    rem_nxt        = rem_r;
    bits_nxt       = bits_r;
    quo_nxt        = quo_r;
    sat_mask_nxt   = sat_mask_r;
    ovf_nxt        = ovf_r;
    divisor_nxt    = divisor_r;
    lo_diff_nxt    = lo_diff_r;
    lo_borrow_nxt  = lo_borrow_r;
    if (busy_r && !phase_hi_r) begin
      lo_diff_nxt   = lo_sub[LO_W-1:0];
      lo_borrow_nxt = lo_sub[LO_W];
      phase_hi_nxt  = 1'b1;
    end
    if (busy_r && phase_hi_r) begin
      phase_hi_nxt   = 1'b0;
      check_step_nxt = 1'b0;
      step_nxt       = step_r + STEP_W'(1);
      if (check_step_r) begin
        ovf_nxt = trial_ge;
      end else begin
        rem_nxt  = rem_after;
        bits_nxt = {bits_r[QUO_W-2:0], 1'b0};
        quo_nxt  = quo_after;
      end
      if (last_step) begin
        busy_nxt = 1'b0;
      end
    end
    if (i_start) begin
      busy_nxt       = 1'b1;
      phase_hi_nxt   = 1'b0;
      check_step_nxt = 1'b1;
      step_nxt       = '0;
      steps_nxt      = i_steps;
      rem_nxt        = i_init_rem;
      bits_nxt       = i_low_bits;
      quo_nxt        = '0;
      sat_mask_nxt   = ~({QUO_W{1'b1}} << i_steps);
      ovf_nxt        = 1'b0;
      divisor_nxt    = i_divisor;
    end
    if (i_abort) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      phase_hi_r   <= 1'b0;
      check_step_r <= 1'b0;
      step_r       <= '0;
      steps_r      <= '0;
    end else begin
      busy_r       <= busy_nxt;
      phase_hi_r   <= phase_hi_nxt;
      check_step_r <= check_step_nxt;
      step_r       <= step_nxt;
      steps_r      <= steps_nxt;
    end
  end

  // Datapath registers: only meaningful while busy, loaded at every start.
  always_ff @(posedge i_clk) begin
    rem_r       <= rem_nxt;
    bits_r      <= bits_nxt;
    quo_r       <= quo_nxt;
    sat_mask_r  <= sat_mask_nxt;
    ovf_r       <= ovf_nxt;
    divisor_r   <= divisor_nxt;
    lo_diff_r   <= lo_diff_nxt;
    lo_borrow_r <= lo_borrow_nxt;
  end

  assign o_busy      = busy_r;
  assign o_done      = busy_r && last_step;
  assign o_quotient  = ovf_r ? sat_mask_r : (quo_after & sat_mask_r);
  assign o_remainder = rem_after;
  assign o_overflow  = ovf_r;

`ifndef SYNTHESIS
  localparam int unsigned DIVIDEND_W = DIVISOR_W + QUO_W;
  // Shadow of the operands of the division in progress, to state the result in terms of them.
  logic        [DIVIDEND_W-1:0] dividend_r;
  logic        [ DIVISOR_W-1:0] divisor_shadow_r;
  logic        [ DIVISOR_W-1:0] init_rem_shadow_r;
  int unsigned                  cycles_r;  // cycles since the start of the division in progress
  logic        [DIVIDEND_W-1:0] product_plus_rem;
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      dividend_r <= (DIVIDEND_W'(i_init_rem) << i_steps) | DIVIDEND_W'(i_low_bits >> (QUO_W - int'(i_steps)));
      divisor_shadow_r <= i_divisor;
      init_rem_shadow_r <= i_init_rem;
    end
  end
  always_ff @(posedge i_clk) begin
    cycles_r <= i_start ? 1 : cycles_r + 1;
  end
  assign product_plus_rem = DIVIDEND_W'(o_quotient) * DIVIDEND_W'(divisor_shadow_r) + DIVIDEND_W'(o_remainder);

  // Quotient and remainder: dividend = quotient x divisor + remainder, remainder below the divisor.
  a_division_identity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && !o_overflow |-> product_plus_rem == dividend_r && o_remainder < divisor_shadow_r);
  // Overflow exactly when the quotient would not fit in its bits (this covers a zero divisor).
  a_overflow_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> o_overflow == (init_rem_shadow_r >= divisor_shadow_r));
  // A difference taken is below the divisor, so its top trial bit is clear (it is dropped).
  a_difference_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && phase_hi_r && !check_step_r && !ovf_r && trial_ge |-> !hi_sub[HI_W-1]);
  a_overflow_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_overflow |-> o_quotient == sat_mask_r);
  // The remainder stays below the divisor from the first shift on, while the quotient fits.
  a_remainder_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !check_step_r && !ovf_r |-> rem_r < divisor_shadow_r);
  // A division of Q bits takes 2 x (Q + 1) cycles, and a new one starts only when the engine is free.
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r || o_done || i_abort);
  a_steps_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_steps >= STEP_W'(1) && i_steps <= STEP_W'(QUO_W));
  a_done_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> cycles_r == 2 * (int'(steps_r) + 1));
  // ... and a division that is not aborted does reach its end at that cycle.
  a_done_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && cycles_r == 2 * (int'(steps_r) + 1) |-> o_done);
  // Busy exactly while a division is in progress: from the edge after a start until the edge after its end or
  // an abort.
  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_abort |=> o_busy);
  a_busy_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !o_done && !i_abort |=> o_busy);
  a_idle_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !i_start |=> !o_busy);
  a_idle_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_busy);
  a_idle_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy && !i_start |=> !o_busy);
  // The quotient has Q bits: zero above bit Q-1.
  a_quotient_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (o_quotient & ~sat_mask_r) == '0);
`endif

endmodule
