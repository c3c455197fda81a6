// kestrel_sig LFSR bank: one 16-bit register per channel, polynomial x^16 + x^12 + x^9 + x^7 + 1, cleared
// when a gate opens and shifted once per taken clock edge with that channel's sampled bit.
module sig_lfsr
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_shift,
    input  logic [CHANNELS-1:0]            i_data,
    output logic [CHANNELS-1:0][SIG_W-1:0] o_signature
);

  // Data XOR the outputs of stages 7, 9, 12 and 16 feed stage 1.
  function automatic logic [SIG_W-1:0] lfsr_step(input logic [SIG_W-1:0] state, input logic data_bit);
    return {state[SIG_W-2:0], data_bit ^ (^(state & SIG_FEEDBACK_TAPS))};
  endfunction

  logic [CHANNELS-1:0][SIG_W-1:0] lfsr_r;
  logic [CHANNELS-1:0][SIG_W-1:0] lfsr_nxt;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      // A clock edge in the opening cycle is the first shift of the new gate: it starts from zero.
      if (i_shift) begin
        lfsr_nxt[channel] = lfsr_step(i_clear ? '0 : lfsr_r[channel], i_data[channel]);
      end else if (i_clear) begin
        lfsr_nxt[channel] = '0;
      end else begin
        lfsr_nxt[channel] = lfsr_r[channel];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= '0;
    end else begin
      lfsr_r <= lfsr_nxt;
    end
  end

  assign o_signature = lfsr_r;

`ifndef SYNTHESIS
  // Reference LFSR, written bit by bit from the polynomial (stage k is bit k-1), fed the same bits.
  logic [CHANNELS-1:0][SIG_W-1:0] shadow_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (i_clear || i_shift) begin
          for (int stage = 1; stage < SIG_W; stage++) begin
            shadow_r[channel][stage] <= i_clear ? 1'b0 : shadow_r[channel][stage-1];
          end
          shadow_r[channel][0] <= i_shift && (i_data[channel] ^ (!i_clear && (shadow_r[channel][15] ^
              shadow_r[channel][11] ^ shadow_r[channel][8] ^ shadow_r[channel][6])));
        end
      end
    end
  end
  a_matches_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r == shadow_r);
  // A register changes only on a shift or a clear.
  a_holds_without_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_shift && !i_clear |=> $stable(lfsr_r));
  a_clear_gives_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && !i_shift |=> lfsr_r == '0);
  c_clear_and_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_shift);
`endif

endmodule
