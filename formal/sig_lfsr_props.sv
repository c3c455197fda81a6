// Proof harness for sig_lfsr: each channel's register equals a bitwise reference LFSR (x^16 + x^12 + x^9 +
// x^7 + 1, data XOR stages 7, 9, 12 and 16 into stage 1) fed the same clear, shift and data bits, in every
// cycle.
module sig_lfsr_props
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS = 2
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_clear,
    input logic                i_shift,
    input logic [CHANNELS-1:0] i_data
);

  logic [CHANNELS-1:0][SIG_W-1:0] o_signature;

  sig_lfsr #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_shift    (i_shift),
      .i_data     (i_data),
      .o_signature(o_signature)
  );

  logic init_r = 1'b1;  // formal only: marks step 0, the reset cycle

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb assume (i_rst_n == !init_r);

  // reference, written bit by bit from the specification's shift
  logic [CHANNELS-1:0][SIG_W-1:0] ref_sig_r;
  logic [CHANNELS-1:0]            ref_feedback;

  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      ref_feedback[channel] = i_data[channel] ^ ref_sig_r[channel][15] ^ ref_sig_r[channel][11]
                              ^ ref_sig_r[channel][8] ^ ref_sig_r[channel][6];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      if (!i_rst_n) begin
        ref_sig_r[channel] <= '0;
      end else if (i_clear && i_shift) begin
        ref_sig_r[channel] <= {15'b0, i_data[channel]};
      end else if (i_clear) begin
        ref_sig_r[channel] <= '0;
      end else if (i_shift) begin
        for (int stage = 15; stage > 0; stage--) ref_sig_r[channel][stage] <= ref_sig_r[channel][stage-1];
        ref_sig_r[channel][0] <= ref_feedback[channel];
      end
    end
  end

  for (genvar channel = 0; channel < int'(CHANNELS); channel++) begin : g_channel
    always_comb begin
      if (!init_r) begin
        p_lfsr_equals_reference : assert (o_signature[channel] == ref_sig_r[channel]);
      end
    end
  end

  // Covers: a register with its top bit set, and the specification's twenty 1s (0xE733) on channel 0.
  always_comb begin
    if (!init_r) begin
      c_top_bit : cover (o_signature[0][15]);
      c_twenty_ones : cover (o_signature[0] == 16'hE733);
    end
  end

endmodule
