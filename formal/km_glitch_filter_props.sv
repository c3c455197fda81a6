// Proof harness for km_glitch_filter: per pin, the filtered level changes only after FILTER_LEN equal samples,
// and FILTER_LEN equal samples are always taken. The harness counts the run of equal samples itself.
module km_glitch_filter_props
  import km_pkg::*;
#(
    parameter int unsigned PINS       = 2,
    parameter int unsigned FILTER_LEN = 3
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [PINS-1:0] i_sample
);

  localparam int unsigned RUN_W = $clog2(FILTER_LEN + 1);
  localparam logic [RUN_W-1:0] RUN_ONE = RUN_W'(1);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(FILTER_LEN);

  logic [PINS-1:0] o_level;

  km_glitch_filter #(
      .PINS      (PINS),
      .FILTER_LEN(FILTER_LEN)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(i_sample),
      .o_level (o_level)
  );

  // Environment: reset in step 0 only; the samples are free.
  logic init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb assume (i_rst_n == !init_r);

  // Per pin: the last sample, how many equal samples end with it (saturating at FILTER_LEN, counting only
  // samples taken after reset), and the filtered level of the previous cycle.
  logic [PINS-1:0]            last_sample_r;
  logic [PINS-1:0][RUN_W-1:0] run_len_r;
  logic [PINS-1:0]            level_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_sample_r <= '0;
      run_len_r     <= '0;
      level_prev_r  <= '0;
    end else begin
      level_prev_r  <= o_level;
      last_sample_r <= i_sample;
      for (int pin = 0; pin < PINS; pin++) begin
        if ((i_sample[pin] != last_sample_r[pin]) || (run_len_r[pin] == '0)) run_len_r[pin] <= RUN_ONE;
        else if (run_len_r[pin] != RUN_FULL) run_len_r[pin] <= run_len_r[pin] + RUN_ONE;
      end
    end
  end

  // The samples that end in cycle t-1 decide the level of cycle t: both sides are registers here.
  for (genvar pin = 0; pin < PINS; pin++) begin : g_pin
    always_comb begin
      if (!init_r) begin
        // a new level only after FILTER_LEN samples that all equal it
        p_change_needs_full_run :
        assert ((o_level[pin] == level_prev_r[pin])
                || ((run_len_r[pin] == RUN_FULL) && (last_sample_r[pin] == o_level[pin])));
        // FILTER_LEN equal samples are always taken
        p_full_run_taken : assert ((run_len_r[pin] != RUN_FULL) || (o_level[pin] == last_sample_r[pin]));
        c_rise : cover ((o_level[pin] != level_prev_r[pin]) && o_level[pin]);
        c_fall : cover ((o_level[pin] != level_prev_r[pin]) && !o_level[pin]);
        // a pulse of FILTER_LEN-1 samples that ends without passing
        c_short_pulse_removed :
        cover ((run_len_r[pin] == RUN_W'(FILTER_LEN - 1)) && (i_sample[pin] != last_sample_r[pin])
               && (last_sample_r[pin] != o_level[pin]));
      end
    end
  end

endmodule
