// kestrel-match comparator: compares each aligned pair under the static and conditional don't-care masks,
// builds the 128-bit capture record, latches the first divergence and counts pairs and mismatches.
// Two stages: mask and difference, then reduction and record; aligner entry in cycle t -> record in t+2.
// Only while armed: at the run end both stages are discarded, so counts and the latch are final.
module km_comparator
  import km_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_run_start,
    input  logic                                i_armed,
    input  logic                                i_clear_counters,
    input  logic [       WIDTH-1:0]             i_dc_mask,
    input  logic [    NUM_COND-1:0][DATA_W-1:0] i_cond_qmask,
    input  logic [    NUM_COND-1:0][DATA_W-1:0] i_cond_qvalue,
    input  logic [    NUM_COND-1:0][DATA_W-1:0] i_cond_dcmask,
    input  logic                                i_valid,
    input  logic                                i_pair,
    input  logic                                i_a_valid,
    input  logic                                i_b_valid,
    input  logic [       WIDTH-1:0]             i_a_data,
    input  logic [       WIDTH-1:0]             i_b_data,
    input  logic [     COUNT_W-1:0]             i_index,
    input  logic [SKEW_FIELD_W-1:0]             i_skew,
    input  logic [     DELTA_W-1:0]             i_delta,
    input  logic                                i_viol_a,
    input  logic                                i_viol_b,
    input  logic                                i_lost_entry,
    output logic                                o_rec_valid,
    output logic [    RECORD_W-1:0]             o_record,
    output logic                                o_mismatch,
    output logic                                o_align_lost,
    output logic [     COUNT_W-1:0]             o_div_index,
    output logic [      DATA_W-1:0]             o_div_a,
    output logic [      DATA_W-1:0]             o_div_b,
    output logic [      DATA_W-1:0]             o_div_diff,
    output logic [     COUNT_W-1:0]             o_pair_count,
    output logic [     COUNT_W-1:0]             o_run_pair_count,
    output logic [     COUNT_W-1:0]             o_mismatch_count
);

  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // ------------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------------
  // stage 1: the entry, its A ^ B difference and its effective don't-care mask
  logic                    s1_valid_r;
  logic                    s1_pair_r;
  logic                    s1_a_valid_r;
  logic                    s1_b_valid_r;
  logic [       WIDTH-1:0] s1_a_data_r;
  logic [       WIDTH-1:0] s1_b_data_r;
  logic [     COUNT_W-1:0] s1_index_r;
  logic [SKEW_FIELD_W-1:0] s1_skew_r;
  logic [     DELTA_W-1:0] s1_delta_r;
  logic                    s1_viol_a_r;
  logic                    s1_viol_b_r;
  logic                    s1_lost_entry_r;
  logic [       WIDTH-1:0] s1_diff_r;
  logic [       WIDTH-1:0] s1_dont_care_r;
  // stage 2: the record
  logic                    rec_valid_r;
  logic                    rec_pair_r;
  logic                    rec_mismatch_r;
  logic                    rec_align_lost_r;
  logic [    RECORD_W-1:0] record_r;
  logic [      DATA_W-1:0] rec_care_diff_r;
  // first divergence of the run
  logic                    div_latched_r;
  logic [     COUNT_W-1:0] div_index_r;
  logic [      DATA_W-1:0] div_a_r;
  logic [      DATA_W-1:0] div_b_r;
  logic [      DATA_W-1:0] div_diff_r;
  // counts of records already presented; the run count is PAIR_COUNT without the CLEAR_COUNTERS clear, since
  // a clear does not renumber the pairs and the trigger index counts from the arm
  logic [     COUNT_W-1:0] pair_count_r;
  logic [     COUNT_W-1:0] run_pair_count_r;
  logic [     COUNT_W-1:0] mismatch_count_r;

  // next state
  logic                    s1_valid_nxt;
  logic [       WIDTH-1:0] dont_care_nxt;
  logic [       WIDTH-1:0] diff_nxt;
  logic                    rec_valid_nxt;
  logic                    rec_pair_nxt;
  logic                    rec_mismatch_nxt;
  logic                    rec_align_lost_nxt;
  logic [    RECORD_W-1:0] record_nxt;
  logic [      DATA_W-1:0] rec_care_diff_nxt;
  logic                    div_latched_nxt;
  logic [     COUNT_W-1:0] div_index_nxt;
  logic [      DATA_W-1:0] div_a_nxt;
  logic [      DATA_W-1:0] div_b_nxt;
  logic [      DATA_W-1:0] div_diff_nxt;
  logic [     COUNT_W-1:0] pair_count_nxt;
  logic [     COUNT_W-1:0] run_pair_count_nxt;
  logic [     COUNT_W-1:0] mismatch_count_nxt;

  logic [    NUM_COND-1:0] cond_match;
  logic [       WIDTH-1:0] care_diff;
  logic                    s1_is_pair;
  logic                    differs;
  logic                    mismatch;
  logic                    masked_diff;
  logic                    rec_out;
  logic                    div_write;
  logic [      DATA_W-1:0] a_ext;
  logic [      DATA_W-1:0] b_ext;
  logic [      DATA_W-1:0] care_diff_ext;

  // ------------------------------------------------------------------------------------------------
  // Stage 1: effective don't-care mask from A's pins, and the raw difference
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    dont_care_nxt = i_dc_mask;
    for (int cond = 0; cond < NUM_COND; cond++) begin
      cond_match[cond] = ((i_a_data ^ i_cond_qvalue[cond][WIDTH-1:0]) & i_cond_qmask[cond][WIDTH-1:0]) == '0;
      if (cond_match[cond]) dont_care_nxt = dont_care_nxt | i_cond_dcmask[cond][WIDTH-1:0];
    end
    diff_nxt     = i_a_data ^ i_b_data;
    // an entry is taken only in armed cycles other than the arm cycle
    s1_valid_nxt = i_valid && i_armed && !i_run_start;
  end

  // ------------------------------------------------------------------------------------------------
  // Stage 2: mismatch and record. The record leaves only in an armed cycle: a record still in this stage
  // in the first idle cycle is discarded, so everything that follows a record (counts, first-divergence
  // latch, DIVERGED) is taken from the record that leaves, in the cycle after it leaves.
  // ------------------------------------------------------------------------------------------------
  assign s1_is_pair  = s1_valid_r && s1_pair_r;
  assign care_diff   = s1_diff_r & ~s1_dont_care_r;
  assign differs     = s1_diff_r != '0;
  // single-side entries never mismatch
  assign mismatch    = s1_is_pair && (care_diff != '0);
  assign masked_diff = s1_is_pair && differs && !mismatch;
  assign rec_out     = rec_valid_r && i_armed;
  assign div_write   = rec_out && rec_mismatch_r && !div_latched_r && !i_run_start;

  always_comb begin
    a_ext = '0;
    a_ext[WIDTH-1:0] = s1_a_data_r;
    b_ext = '0;
    b_ext[WIDTH-1:0] = s1_b_data_r;
    care_diff_ext = '0;
    care_diff_ext[WIDTH-1:0] = care_diff;

    // TRIGGER stays 0 here (the capture sets it); reserved bits are 0
    record_nxt = '0;
    if (s1_valid_r && i_armed) begin
      record_nxt[REC_A_LSB+:DATA_W]                         = a_ext;
      record_nxt[REC_B_LSB+:DATA_W]                         = b_ext;
      record_nxt[REC_STAMP_LSB+:COUNT_W]                    = s1_index_r;
      record_nxt[REC_FLAGS_LSB+FLAG_A_VALID]                = s1_a_valid_r;
      record_nxt[REC_FLAGS_LSB+FLAG_B_VALID]                = s1_b_valid_r;
      record_nxt[REC_FLAGS_LSB+FLAG_MISMATCH]               = mismatch;
      record_nxt[REC_FLAGS_LSB+FLAG_ALIGN_LOST]             = s1_lost_entry_r;
      record_nxt[REC_FLAGS_LSB+FLAG_VIOL_A]                 = s1_viol_a_r;
      record_nxt[REC_FLAGS_LSB+FLAG_VIOL_B]                 = s1_viol_b_r;
      record_nxt[REC_FLAGS_LSB+FLAG_MASKED_DIFF]            = masked_diff;
      record_nxt[REC_FLAGS_LSB+FLAG_SKEW_LSB+:SKEW_FIELD_W] = s1_skew_r;
      record_nxt[REC_FLAGS_LSB+FLAG_DELTA_LSB+:DELTA_W]     = s1_delta_r;
    end
    // stage 1 advances only while armed: at the run end its entry is discarded
    rec_valid_nxt      = s1_valid_r && i_armed;
    rec_pair_nxt       = s1_is_pair && i_armed;
    rec_mismatch_nxt   = mismatch && i_armed;
    rec_align_lost_nxt = s1_valid_r && s1_lost_entry_r && i_armed;
    rec_care_diff_nxt  = care_diff_ext;

    // first divergence, once per run, from the record that leaves
    div_latched_nxt    = div_latched_r || div_write;
    div_index_nxt      = div_write ? record_r[REC_STAMP_LSB+:COUNT_W] : div_index_r;
    div_a_nxt          = div_write ? record_r[REC_A_LSB+:DATA_W] : div_a_r;
    div_b_nxt          = div_write ? record_r[REC_B_LSB+:DATA_W] : div_b_r;
    div_diff_nxt       = div_write ? rec_care_diff_r : div_diff_r;

    // Counts follow the record that leaves by one cycle: in the cycle a record is presented they still count
    // only the records before it, which is what the trigger index is taken from.
    pair_count_nxt     = pair_count_r;
    if (rec_out && rec_pair_r && (pair_count_r != COUNT_MAX)) pair_count_nxt = pair_count_r + COUNT_ONE;
    run_pair_count_nxt = run_pair_count_r;
    if (rec_out && rec_pair_r && (run_pair_count_r != COUNT_MAX)) begin
      run_pair_count_nxt = run_pair_count_r + COUNT_ONE;
    end
    mismatch_count_nxt = mismatch_count_r;
    if (rec_out && rec_mismatch_r && (mismatch_count_r != COUNT_MAX)) begin
      mismatch_count_nxt = mismatch_count_r + COUNT_ONE;
    end
    if (i_clear_counters) begin
      pair_count_nxt     = '0;
      mismatch_count_nxt = '0;
    end

    if (i_run_start) begin
      rec_valid_nxt      = 1'b0;
      rec_pair_nxt       = 1'b0;
      rec_mismatch_nxt   = 1'b0;
      rec_align_lost_nxt = 1'b0;
      record_nxt         = '0;
      div_latched_nxt    = 1'b0;
      div_index_nxt      = '0;
      div_a_nxt          = '0;
      div_b_nxt          = '0;
      div_diff_nxt       = '0;
      pair_count_nxt     = '0;
      run_pair_count_nxt = '0;
      mismatch_count_nxt = '0;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r       <= 1'b0;
      rec_valid_r      <= 1'b0;
      rec_pair_r       <= 1'b0;
      rec_mismatch_r   <= 1'b0;
      rec_align_lost_r <= 1'b0;
      record_r         <= '0;
      div_latched_r    <= 1'b0;
      div_index_r      <= '0;
      div_a_r          <= '0;
      div_b_r          <= '0;
      div_diff_r       <= '0;
      pair_count_r     <= '0;
      run_pair_count_r <= '0;
      mismatch_count_r <= '0;
    end else begin
      s1_valid_r       <= s1_valid_nxt;
      rec_valid_r      <= rec_valid_nxt;
      rec_pair_r       <= rec_pair_nxt;
      rec_mismatch_r   <= rec_mismatch_nxt;
      rec_align_lost_r <= rec_align_lost_nxt;
      record_r         <= record_nxt;
      div_latched_r    <= div_latched_nxt;
      div_index_r      <= div_index_nxt;
      div_a_r          <= div_a_nxt;
      div_b_r          <= div_b_nxt;
      div_diff_r       <= div_diff_nxt;
      pair_count_r     <= pair_count_nxt;
      run_pair_count_r <= run_pair_count_nxt;
      mismatch_count_r <= mismatch_count_nxt;
    end
  end

  // Stage-1 payload is qualified by s1_valid_r and the record's differing bits by rec_valid_r, so they need
  // no reset.
  always_ff @(posedge i_clk) begin
    s1_pair_r       <= i_pair;
    s1_a_valid_r    <= i_a_valid;
    s1_b_valid_r    <= i_b_valid;
    s1_a_data_r     <= i_a_data;
    s1_b_data_r     <= i_b_data;
    s1_index_r      <= i_index;
    s1_skew_r       <= i_skew;
    s1_delta_r      <= i_delta;
    s1_viol_a_r     <= i_viol_a;
    s1_viol_b_r     <= i_viol_b;
    s1_lost_entry_r <= i_lost_entry;
    s1_diff_r       <= diff_nxt;
    s1_dont_care_r  <= dont_care_nxt;
    rec_care_diff_r <= rec_care_diff_nxt;
  end

  // The record is held back in the first idle cycle; its payload need not be cleared, only its qualifiers.
  assign o_rec_valid      = rec_out;
  assign o_record         = record_r;
  assign o_mismatch       = rec_out && rec_mismatch_r;
  assign o_align_lost     = rec_out && rec_align_lost_r;
  assign o_div_index      = div_index_r;
  assign o_div_a          = div_a_r;
  assign o_div_b          = div_b_r;
  assign o_div_diff       = div_diff_r;
  assign o_pair_count     = pair_count_r;
  assign o_run_pair_count = run_pair_count_r;
  assign o_mismatch_count = mismatch_count_r;

  // ------------------------------------------------------------------------------------------------
  // Invariants
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic sva_rec_mismatch_flag;
  logic sva_rec_masked_flag;
  logic sva_rec_trigger_flag;
  logic sva_rec_lost_flag;
  logic sva_rec_a_valid_flag;
  logic sva_rec_b_valid_flag;

  assign sva_rec_mismatch_flag = record_r[REC_FLAGS_LSB+FLAG_MISMATCH];
  assign sva_rec_masked_flag   = record_r[REC_FLAGS_LSB+FLAG_MASKED_DIFF];
  assign sva_rec_trigger_flag  = record_r[REC_FLAGS_LSB+FLAG_TRIGGER];
  assign sva_rec_lost_flag     = record_r[REC_FLAGS_LSB+FLAG_ALIGN_LOST];
  assign sva_rec_a_valid_flag  = record_r[REC_FLAGS_LSB+FLAG_A_VALID];
  assign sva_rec_b_valid_flag  = record_r[REC_FLAGS_LSB+FLAG_B_VALID];

  // the aligner's entry is self-consistent: a pair carries both sides
  a_in_pair_both_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_pair) |-> (i_a_valid && i_b_valid));
  // mismatch only on pairs, never together with a masked difference or an alignment-lost record
  a_mismatch_only_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mismatch |-> (o_rec_valid && rec_pair_r && sva_rec_a_valid_flag && sva_rec_b_valid_flag));
  a_mismatch_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mismatch == (o_rec_valid && sva_rec_mismatch_flag));
  a_mismatch_masked_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sva_rec_mismatch_flag && sva_rec_masked_flag));
  a_masked_only_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_rec_masked_flag |-> (rec_valid_r && rec_pair_r));
  a_lost_not_mismatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_align_lost |-> (o_rec_valid && !o_mismatch));
  a_lost_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_align_lost == (o_rec_valid && sva_rec_lost_flag));
  a_trigger_flag_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sva_rec_trigger_flag);
  a_empty_record_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rec_valid_r |-> (record_r == '0));
  // the first-divergence latch is written once per run and then holds
  a_div_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_write |-> !div_latched_r);
  a_div_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (div_latched_r && !i_run_start) |=> (div_latched_r && $stable(
      div_index_r
  ) && $stable(
      div_a_r
  ) && $stable(
      div_b_r
  ) && $stable(
      div_diff_r
  )));
  a_div_zero_until_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !div_latched_r |-> ((div_index_r == '0) && (div_a_r == '0) && (div_b_r == '0) && (div_diff_r == '0)));
  a_div_diff_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_latched_r |-> (div_diff_r != '0));
  // Run end: nothing leaves while not armed, both stages are empty after an unarmed cycle, and the counts
  // and the first-divergence latch hold until the next arm cycle (CLEAR_COUNTERS still clears the counts).
  a_no_record_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed |-> !o_rec_valid && !o_mismatch);
  a_stages_empty_after_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed |=> !s1_valid_r && !rec_valid_r);
  a_results_hold_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_armed && !i_run_start && !i_clear_counters |=> $stable(
      pair_count_r
  ) && $stable(
      run_pair_count_r
  ) && $stable(
      mismatch_count_r
  ) && $stable(
      div_latched_r
  ) && $stable(
      div_index_r
  ) && $stable(
      div_a_r
  ) && $stable(
      div_b_r
  ) && $stable(
      div_diff_r
  ));
  // the first divergence is latched from the record that leaves, in the cycle after
  a_div_from_leaving_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    div_write |=> div_latched_r && (div_index_r == $past(
      record_r[REC_STAMP_LSB+:COUNT_W]
  )));
  // counts never pass their pairs: at most one mismatch per pair record, both saturating upward
  a_pair_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_run_start && !i_clear_counters) |=> ((pair_count_r == $past(
      pair_count_r
  )) || (pair_count_r == $past(
      pair_count_r
  ) + COUNT_ONE)));
  a_mismatch_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_run_start && !i_clear_counters) |=> ((mismatch_count_r == $past(
      mismatch_count_r
  )) || (mismatch_count_r == $past(
      mismatch_count_r
  ) + COUNT_ONE)));
  // the run count steps like PAIR_COUNT and only the arm cycle clears it, so PAIR_COUNT never passes it
  a_run_pair_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run_start |=> ((run_pair_count_r == $past(
      run_pair_count_r
  )) || (run_pair_count_r == $past(
      run_pair_count_r
  ) + COUNT_ONE)));
  a_pair_count_within_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_count_r <= run_pair_count_r);
`endif

endmodule
