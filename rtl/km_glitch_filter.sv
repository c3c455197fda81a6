// kestrel-match glitch filter: per pin, a new level is taken only after FILTER_LEN equal samples.
// A window of the current sample and FILTER_LEN-1 history flops feeds a registered filtered level.
module km_glitch_filter
  import km_pkg::*;
#(
    parameter int unsigned PINS       = 1,
    parameter int unsigned FILTER_LEN = 3
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic [PINS-1:0] i_sample,
    output logic [PINS-1:0] o_level
);

  localparam int unsigned HIST_LEN = FILTER_LEN - 1;

  if (FILTER_LEN < 2 || FILTER_LEN > 8) begin : g_bad_filter_len
    $error("km_glitch_filter: FILTER_LEN must be 2..8");
  end

  logic [PINS-1:0][  HIST_LEN-1:0] history_r;
  logic [PINS-1:0][FILTER_LEN-1:0] window;
  logic [PINS-1:0]                 all_high;
  logic [PINS-1:0]                 all_low;
  logic [PINS-1:0]                 level_nxt;
  logic [PINS-1:0]                 level_r;

  for (genvar pin = 0; pin < PINS; pin++) begin : g_pin
    // window[pin][0] is the current sample, higher bits are older samples
    assign window[pin]    = {history_r[pin], i_sample[pin]};
    assign all_high[pin]  = &window[pin];
    assign all_low[pin]   = ~|window[pin];
    assign level_nxt[pin] = all_high[pin] | (level_r[pin] & ~all_low[pin]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      level_r   <= '0;
    end else begin
      for (int pin = 0; pin < PINS; pin++) begin
        history_r[pin] <= window[pin][HIST_LEN-1:0];
      end
      level_r <= level_nxt;
    end
  end

  assign o_level = level_r;

`ifndef SYNTHESIS
  // Pins whose level must hold at the next edge: the window does not all show the other level.
  logic [PINS-1:0] hold_low;
  logic [PINS-1:0] hold_high;
  assign hold_low  = ~level_r & ~all_high;
  assign hold_high = level_r & ~all_low;
  for (genvar pin = 0; pin < PINS; pin++) begin : g_assert
    // The level changes only after FILTER_LEN samples that all equal the new level.
    a_no_rise_without_full_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_low[pin] |=> !level_r[pin]);
    a_no_fall_without_full_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_high[pin] |=> level_r[pin]);
    // A full window is always taken at the next edge.
    a_full_window_high_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) all_high[pin] |=> level_r[pin]);
    a_full_window_low_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) all_low[pin] |=> !level_r[pin]);
  end
  // Test-plan cover points: a pulse of FILTER_LEN-1 samples is removed; a pulse of FILTER_LEN samples passes.
  logic [PINS-1:0] short_pulse_removed;
  logic [PINS-1:0] min_pulse_taken;
  for (genvar pin = 0; pin < PINS; pin++) begin : g_cover
    assign short_pulse_removed[pin] = !level_r[pin] && (window[pin] == {{HIST_LEN{1'b1}}, 1'b0});
    assign min_pulse_taken[pin]     = !level_r[pin] && all_high[pin];
  end
  c_short_pulse_removed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |short_pulse_removed);
  c_min_pulse_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |min_pulse_taken);
`endif

endmodule
