// kestrel_sig results: every result of a completed gate latched in one cycle (signatures, clock count, gate
// length, MISMATCH and UNSTABLE masks, gate count), the CLOCK_FAST counter, the event pulses, and the
// selected channel's signature in the field-service character set.
module sig_result
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS = 16,
    parameter int unsigned GATE_W   = 32
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // gate decisions and counters of the cycle
    input  logic                               i_close,
    input  logic                               i_timeout,
    input  logic                               i_fast,
    input  logic [      GATE_W-1:0]            i_clk_count,
    input  logic [      GATE_W-1:0]            i_gate_len,
    // command pulses
    input  logic                               i_run,
    input  logic                               i_clear,
    // LFSR bank and configuration
    input  logic [    CHANNELS-1:0][SIG_W-1:0] i_signature,
    input  logic [    CHANNELS-1:0][SIG_W-1:0] i_ref_sig,
    input  logic [    CHANNELS-1:0]            i_cmp_enable,
    input  logic [       SEL_W-1:0]            i_channel_sel,
    // results
    output logic [    CHANNELS-1:0][SIG_W-1:0] o_signature,
    output logic [      GATE_W-1:0]            o_clk_count,
    output logic [      GATE_W-1:0]            o_gate_len,
    output logic [    CHANNELS-1:0]            o_mismatch,
    output logic [    CHANNELS-1:0]            o_unstable,
    output logic [GATE_COUNT_W-1:0]            o_gate_count,
    output logic [FAST_COUNT_W-1:0]            o_fast_count,
    output logic                               o_prev_valid,
    output logic [       SIG_W-1:0]            o_sel_signature,
    output logic [       REG_W-1:0]            o_sel_ascii,
    output logic [  NUM_EVENTS-1:0]            o_events
);

  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned DIGITS = SIG_W / DIGIT_W;
  localparam logic [FAST_COUNT_W-1:0] FAST_COUNT_MAX = '1;

  logic [    CHANNELS-1:0][SIG_W-1:0] sig_r;
  logic [    CHANNELS-1:0][SIG_W-1:0] sig_nxt;
  logic [      GATE_W-1:0]            clk_count_r;
  logic [      GATE_W-1:0]            clk_count_nxt;
  logic [      GATE_W-1:0]            gate_len_r;
  logic [      GATE_W-1:0]            gate_len_nxt;
  logic [    CHANNELS-1:0]            mismatch_r;
  logic [    CHANNELS-1:0]            mismatch_nxt;
  logic [    CHANNELS-1:0]            unstable_r;
  logic [    CHANNELS-1:0]            unstable_nxt;
  logic [GATE_COUNT_W-1:0]            gate_count_r;
  logic [GATE_COUNT_W-1:0]            gate_count_nxt;
  logic [FAST_COUNT_W-1:0]            fast_count_r;
  logic [FAST_COUNT_W-1:0]            fast_count_nxt;
  logic                               prev_valid_r;
  logic                               prev_valid_nxt;

  // ------------------------------------------------------------------------------------------------
  // Compare masks of the closing gate
  // ------------------------------------------------------------------------------------------------
  logic [    CHANNELS-1:0]            mismatch_now;
  logic [    CHANNELS-1:0]            unstable_now;
  logic                               prev_usable;

  // CLEAR acts before a completion in the same cycle: that gate has no previous gate to compare with.
  assign prev_usable = prev_valid_r && !i_clear;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      mismatch_now[channel] = i_cmp_enable[channel] && (i_signature[channel] != i_ref_sig[channel]);
      unstable_now[channel] = prev_usable && (i_signature[channel] != sig_r[channel]);
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Result group: all of it changes at the edge that ends the closing cycle
  // ------------------------------------------------------------------------------------------------
  logic [GATE_COUNT_W-1:0] gate_count_base;
  logic [FAST_COUNT_W-1:0] fast_count_base;

  assign gate_count_base = i_clear ? '0 : gate_count_r;
  assign fast_count_base = (i_clear || i_run) ? '0 : fast_count_r;

  always_comb begin
    sig_nxt        = sig_r;
    clk_count_nxt  = clk_count_r;
    gate_len_nxt   = gate_len_r;
    mismatch_nxt   = mismatch_r;
    unstable_nxt   = unstable_r;
    gate_count_nxt = gate_count_base;
    prev_valid_nxt = prev_usable;
    if (i_close) begin
      sig_nxt        = i_signature;
      clk_count_nxt  = i_clk_count;
      gate_len_nxt   = i_gate_len;
      mismatch_nxt   = mismatch_now;
      unstable_nxt   = unstable_now;
      gate_count_nxt = gate_count_base + GATE_COUNT_W'(1);
      prev_valid_nxt = 1'b1;
    end
  end

  always_comb begin
    fast_count_nxt = fast_count_base;
    if (i_fast && (fast_count_base != FAST_COUNT_MAX)) begin
      fast_count_nxt = fast_count_base + FAST_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_r        <= '0;
      clk_count_r  <= '0;
      gate_len_r   <= '0;
      mismatch_r   <= '0;
      unstable_r   <= '0;
      gate_count_r <= '0;
      fast_count_r <= '0;
      prev_valid_r <= 1'b0;
    end else begin
      sig_r        <= sig_nxt;
      clk_count_r  <= clk_count_nxt;
      gate_len_r   <= gate_len_nxt;
      mismatch_r   <= mismatch_nxt;
      unstable_r   <= unstable_nxt;
      gate_count_r <= gate_count_nxt;
      fast_count_r <= fast_count_nxt;
      prev_valid_r <= prev_valid_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Event pulses, in the cycle of their source
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    o_events                  = '0;
    o_events[EV_GATE_DONE]    = i_close;
    o_events[EV_MISMATCH]     = i_close && (|mismatch_now);
    o_events[EV_UNSTABLE]     = i_close && (|unstable_now);
    o_events[EV_GATE_TIMEOUT] = i_timeout;
    o_events[EV_NO_CLOCK]     = i_close && (i_clk_count == '0);
    o_events[EV_CLOCK_FAST]   = i_fast;
  end

  // ------------------------------------------------------------------------------------------------
  // Selected channel, raw and as four characters (leftmost digit in the lowest byte)
  // ------------------------------------------------------------------------------------------------
  logic [SIG_W-1:0] sel_signature;

  always_comb begin
    sel_signature = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (i_channel_sel == SEL_W'(channel)) begin
        sel_signature = sig_r[channel];
      end
    end
  end

  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      o_sel_ascii[digit*CHAR_W+:CHAR_W] = FS_HEX_ASCII[sel_signature[SIG_W-1-digit*DIGIT_W-:DIGIT_W]];
    end
  end

  assign o_signature     = sig_r;
  assign o_clk_count     = clk_count_r;
  assign o_gate_len      = gate_len_r;
  assign o_mismatch      = mismatch_r;
  assign o_unstable      = unstable_r;
  assign o_gate_count    = gate_count_r;
  assign o_fast_count    = fast_count_r;
  assign o_prev_valid    = prev_valid_r;
  assign o_sel_signature = sel_signature;

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No signature without a completed gate: the result group moves only at a close.
  a_results_only_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_close |=> $stable(
      sig_r
  ) && $stable(
      clk_count_r
  ) && $stable(
      gate_len_r
  ) && $stable(
      mismatch_r
  ) && $stable(
      unstable_r
  ));
  a_count_steps_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |=> gate_count_r == $past(
      gate_count_base
  ) + GATE_COUNT_W'(1));
  a_count_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_close && !i_clear |=> $stable(gate_count_r));
  a_close_not_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_close && i_timeout));
  a_first_gate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !prev_valid_r && i_close |=> unstable_r == '0);
  a_fast_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fast_count_r == FAST_COUNT_MAX) && !i_clear && !i_run |=> fast_count_r == FAST_COUNT_MAX);
  a_selection_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_channel_sel) < int'(CHANNELS));
  c_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events[EV_MISMATCH]);
  c_unstable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events[EV_UNSTABLE]);
  c_no_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events[EV_NO_CLOCK]);
`endif

endmodule
