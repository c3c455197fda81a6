// Proof harness for the signature path: sig_gate, sig_lfsr and sig_result wired as in the top. No signature,
// clock count, gate length or gate count is reported without a gate that a START opened and a STOP closed;
// the reported signature is the LFSR of the closing cycle; a timed-out gate reports nothing.
module sig_result_props
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS = 2,
    parameter int unsigned GATE_W   = 4
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_clk_edge,
    input logic                              i_start_edge,
    input logic                              i_stop_edge,
    input logic                              i_qual,
    input logic                              i_qual_enable,
    input logic                              i_qual_low,
    input logic [MIN_CLOCK_W-1:0]            i_min_clock,
    input logic [     GATE_W-1:0]            i_max_gate,
    input logic                              i_run_single,
    input logic                              i_run_cont,
    input logic                              i_stop_run,
    input logic                              i_clear,
    input logic [   CHANNELS-1:0]            i_data,
    input logic [   CHANNELS-1:0][SIG_W-1:0] i_ref_sig,
    input logic [   CHANNELS-1:0]            i_cmp_enable,
    input logic [      SEL_W-1:0]            i_channel_sel
);

  gate_state_e                               gate_state;
  logic                                      gate_continuous;
  logic                                      gate_open_level;
  logic                                      gate_open;
  logic                                      gate_take;
  logic                                      gate_close;
  logic                                      gate_timeout;
  logic                                      gate_fast;
  logic        [      GATE_W-1:0]            gate_clk_count;
  logic        [      GATE_W-1:0]            gate_len;
  logic        [    CHANNELS-1:0][SIG_W-1:0] lfsr_sig;
  logic        [    CHANNELS-1:0][SIG_W-1:0] res_signature;
  logic        [      GATE_W-1:0]            res_clk_count;
  logic        [      GATE_W-1:0]            res_gate_len;
  logic        [    CHANNELS-1:0]            res_mismatch;
  logic        [    CHANNELS-1:0]            res_unstable;
  logic        [GATE_COUNT_W-1:0]            res_gate_count;
  logic        [FAST_COUNT_W-1:0]            res_fast_count;
  logic                                      res_prev_valid;
  logic        [       SIG_W-1:0]            res_sel_signature;
  logic        [       REG_W-1:0]            res_sel_ascii;
  logic        [  NUM_EVENTS-1:0]            res_events;

  sig_gate #(
      .GATE_W(GATE_W)
  ) u_gate (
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
      .o_state      (gate_state),
      .o_continuous (gate_continuous),
      .o_gate       (gate_open_level),
      .o_open       (gate_open),
      .o_take       (gate_take),
      .o_close      (gate_close),
      .o_timeout    (gate_timeout),
      .o_fast       (gate_fast),
      .o_clk_count  (gate_clk_count),
      .o_gate_len   (gate_len)
  );

  sig_lfsr #(
      .CHANNELS(CHANNELS)
  ) u_lfsr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (gate_open),
      .i_shift    (gate_take),
      .i_data     (i_data),
      .o_signature(lfsr_sig)
  );

  sig_result #(
      .CHANNELS(CHANNELS),
      .GATE_W  (GATE_W)
  ) u_result (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_close        (gate_close),
      .i_timeout      (gate_timeout),
      .i_fast         (gate_fast),
      .i_clk_count    (gate_clk_count),
      .i_gate_len     (gate_len),
      .i_run          (i_run_single || i_run_cont),
      .i_clear        (i_clear),
      .i_signature    (lfsr_sig),
      .i_ref_sig      (i_ref_sig),
      .i_cmp_enable   (i_cmp_enable),
      .i_channel_sel  (i_channel_sel),
      .o_signature    (res_signature),
      .o_clk_count    (res_clk_count),
      .o_gate_len     (res_gate_len),
      .o_mismatch     (res_mismatch),
      .o_unstable     (res_unstable),
      .o_gate_count   (res_gate_count),
      .o_fast_count   (res_fast_count),
      .o_prev_valid   (res_prev_valid),
      .o_sel_signature(res_sel_signature),
      .o_sel_ascii    (res_sel_ascii),
      .o_events       (res_events)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0, legal configuration, static while the previous cycle was running
  // ------------------------------------------------------------------------------------------------
  localparam logic [1:0] S_WAIT = 2'd1;
  localparam logic [1:0] S_OPEN = 2'd2;

  logic                   init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic                   past_valid_r;
  logic                   prev_running_r;
  logic                   prev_qual_enable_r;
  logic                   prev_qual_low_r;
  logic [MIN_CLOCK_W-1:0] prev_min_clock_r;
  logic [     GATE_W-1:0] prev_max_gate_r;

  always_ff @(posedge i_clk) begin
    init_r             <= 1'b0;
    past_valid_r       <= !init_r;
    prev_running_r     <= (gate_state == S_WAIT) || (gate_state == S_OPEN);
    prev_qual_enable_r <= i_qual_enable;
    prev_qual_low_r    <= i_qual_low;
    prev_min_clock_r   <= i_min_clock;
    prev_max_gate_r    <= i_max_gate;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (i_max_gate != '0);
    assume (!(i_run_single && i_run_cont));
    assume (32'(i_channel_sel) < CHANNELS);
    if (!init_r && prev_running_r) begin
      assume (i_qual_enable == prev_qual_enable_r);
      assume (i_qual_low == prev_qual_low_r);
      assume (i_min_clock == prev_min_clock_r);
      assume (i_max_gate == prev_max_gate_r);
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Observation: a gate that a START opened (from the gate's own pulses and the inputs), previous values
  // ------------------------------------------------------------------------------------------------
  logic                               opened_by_start_r;
  logic                               prev_completed_r;  // last cycle closed a gate that a START opened
  logic                               prev_close_r;
  logic                               prev_timeout_r;
  logic                               prev_clear_r;
  logic [    CHANNELS-1:0][SIG_W-1:0] prev_lfsr_r;
  logic [    CHANNELS-1:0][SIG_W-1:0] prev_res_signature_r;
  logic [      GATE_W-1:0]            prev_gate_clk_count_r;
  logic [      GATE_W-1:0]            prev_gate_len_r;
  logic [      GATE_W-1:0]            prev_res_clk_count_r;
  logic [      GATE_W-1:0]            prev_res_gate_len_r;
  logic [GATE_COUNT_W-1:0]            prev_res_gate_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) opened_by_start_r <= 1'b0;
    else if (gate_open) opened_by_start_r <= i_start_edge;
    else if (gate_close || gate_timeout || i_stop_run) opened_by_start_r <= 1'b0;
    prev_completed_r      <= gate_close && opened_by_start_r && i_stop_edge;
    prev_close_r          <= gate_close;
    prev_timeout_r        <= gate_timeout;
    prev_clear_r          <= i_clear;
    prev_lfsr_r           <= lfsr_sig;
    prev_res_signature_r  <= res_signature;
    prev_gate_clk_count_r <= gate_clk_count;
    prev_gate_len_r       <= gate_len;
    prev_res_clk_count_r  <= res_clk_count;
    prev_res_gate_len_r   <= res_gate_len;
    prev_res_gate_count_r <= res_gate_count;
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r && past_valid_r) begin
      // results change only at the edge that ends the closing cycle of a START-then-STOP gate
      p_signature_needs_gate : assert ((res_signature == prev_res_signature_r) || prev_completed_r);
      p_clk_count_needs_gate : assert ((res_clk_count == prev_res_clk_count_r) || prev_completed_r);
      p_gate_len_needs_gate : assert ((res_gate_len == prev_res_gate_len_r) || prev_completed_r);
      p_gate_count_needs_gate :
      assert ((res_gate_count == prev_res_gate_count_r) || prev_completed_r || prev_clear_r);
      // what a completed gate reports: the LFSR, count and length of its closing cycle, and one more gate
      p_signature_is_lfsr : assert (!prev_completed_r || (res_signature == prev_lfsr_r));
      p_clk_count_at_close : assert (!prev_completed_r || (res_clk_count == prev_gate_clk_count_r));
      p_gate_len_at_close : assert (!prev_completed_r || (res_gate_len == prev_gate_len_r));
      p_gate_count_step :
      assert (!prev_completed_r || prev_clear_r || (res_gate_count == prev_res_gate_count_r + 32'd1));
      // CLEAR acts before a completion in its cycle: that gate is number 1
      p_gate_count_clear_first : assert (!(prev_completed_r && prev_clear_r) || (res_gate_count == 32'd1));
      // a close is always a completed START-then-STOP gate; a timeout reports nothing
      p_close_completed : assert (!prev_close_r || prev_completed_r);
      p_timeout_no_result : assert (!prev_timeout_r || (res_signature == prev_res_signature_r));
    end
    if (!init_r) begin
      p_done_event : assert (res_events[EV_GATE_DONE] == gate_close);
      p_timeout_event : assert (res_events[EV_GATE_TIMEOUT] == gate_timeout);
`ifdef KIND_HELPERS
      h_open_from_start : assert ((gate_state != S_OPEN) || opened_by_start_r);
`endif
    end
  end

  always_comb begin
    if (!init_r) begin
      c_result : cover (past_valid_r && prev_completed_r && (res_signature[0] != '0));
      c_timeout : cover (gate_timeout);
      c_two_gates : cover (res_gate_count == 32'd2);
    end
  end

endmodule
