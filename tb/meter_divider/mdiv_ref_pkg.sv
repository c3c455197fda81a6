// Reference arithmetic for the meter divider, written from the meter specification (Divider, Quotients): each
// quotient is the exact floor of its formula in 128-bit integers, saturated to its width; a zero divisor
// saturates. Every quotient is also checked against its own definition (q x D <= N < (q + 1) x D).
package mdiv_ref_pkg;

  // Widths and fraction bits as the specification's Quotients table gives them
  localparam int unsigned REF_MEAN_W = 48;
  localparam int unsigned REF_DUTY_W = 16;
  localparam int unsigned REF_FREQ_W = 32;
  localparam int unsigned REF_MEAN_FRAC = 16;
  localparam int unsigned REF_DUTY_FRAC = 16;
  localparam int unsigned REF_FREQ_FRAC = 4;
  localparam int unsigned REF_DIV_LATENCY = 199;  // grant in cycle g, result valid in cycle g+199

  typedef struct {
    bit [REF_MEAN_W-1:0] mean;
    bit [REF_DUTY_W-1:0] duty;
    bit [REF_FREQ_W-1:0] freq;
    bit                  mean_sat;
    bit                  duty_sat;
    bit                  freq_sat;
    bit                  self_check_ok;
  } ref_quotients_t;

  // sat_W(floor(numerator / divisor)); the flag is set exactly when the formula saturated. definition_ok is
  // cleared if the 128-bit division disagrees with the definition of the floor.
  function automatic bit [127:0] sat_floor(input bit [127:0] numerator, input bit [127:0] divisor,
                                           input int unsigned width, output bit saturated,
                                           output bit definition_ok);
    bit [127:0] all_ones;
    bit [127:0] quotient;
    all_ones = (128'd1 << width) - 128'd1;
    definition_ok = 1'b1;
    if (divisor == 128'd0) begin
      saturated = 1'b1;
      return all_ones;
    end
    quotient = numerator / divisor;
    // operands stay below 2^66, so both products fit in 128 bits
    if (quotient * divisor > numerator || (quotient + 128'd1) * divisor <= numerator) definition_ok = 1'b0;
    if (quotient > all_ones) begin
      saturated = 1'b1;
      return all_ones;
    end
    saturated = 1'b0;
    return quotient;
  endfunction

  // MEAN = sat_48(SUM_PERIOD x 2^16 / PERIOD_COUNT), DUTY = sat_16(SUM_HIGH x 2^16 / SUM_PERIOD),
  // FREQ = sat_32(CLK_HZ x PERIOD_COUNT x 2^4 / SUM_PERIOD)
  function automatic ref_quotients_t exact_quotients(input bit [31:0] period_count,
                                                     input bit [47:0] sum_period, input bit [47:0] sum_high,
                                                     input bit [28:0] clk_hz);
    ref_quotients_t result;
    bit [127:0] value;
    bit ok_mean, ok_duty, ok_freq;
    value = sat_floor(128'(sum_period) << REF_MEAN_FRAC, 128'(period_count), REF_MEAN_W, result.mean_sat,
                      ok_mean);
    result.mean = value[REF_MEAN_W-1:0];
    value =
        sat_floor(128'(sum_high) << REF_DUTY_FRAC, 128'(sum_period), REF_DUTY_W, result.duty_sat, ok_duty);
    result.duty = value[REF_DUTY_W-1:0];
    value = sat_floor(
        (128'(clk_hz) * 128'(period_count)) << REF_FREQ_FRAC,
        128'(sum_period),
        REF_FREQ_W,
        result.freq_sat,
        ok_freq
    );
    result.freq = value[REF_FREQ_W-1:0];
    result.self_check_ok = ok_mean && ok_duty && ok_freq;
    return result;
  endfunction

endpackage
