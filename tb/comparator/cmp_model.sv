// Reference model of the comparator, written from the specification (Comparator, Record format):
// effective don't-care mask, mismatch and masked difference, two-stage record pipeline, counts, latch, the
// run pair count behind TRIG_INDEX (Monitor control: pair records since the arm, not renumbered by
// CLEAR_COUNTERS), and the run end: while not armed no entry is taken and both stages are discarded.
package cmp_model_pkg;
  import km_pkg::*;

  typedef struct {
    bit        valid;
    bit        pair;
    bit        a_valid;
    bit        b_valid;
    bit [31:0] a_data;
    bit [31:0] b_data;
    bit [31:0] index;
    bit [3:0]  skew;
    bit [15:0] delta;
    bit        viol_a;
    bit        viol_b;
    bit        lost_entry;
  } cmp_entry_t;

  class cmp_model;
    // configuration (static during a run)
    bit [ 31:0] dc_mask;
    bit [ 31:0] qmask          [NUM_COND];
    bit [ 31:0] qvalue         [NUM_COND];
    bit [ 31:0] cdmask         [NUM_COND];
    // two pipeline stages; stage 2 is the record presented in the current cycle
    bit         s1_valid;
    bit         s2_valid;
    bit [127:0] s1_rec;
    bit [127:0] s2_rec;
    bit         s1_pair;
    bit         s2_pair;
    bit         s1_mis;
    bit         s2_mis;
    bit [ 31:0] s1_diff;
    bit [ 31:0] s2_diff;
    // per-run results
    bit [ 31:0] pair_count;
    bit [ 31:0] mismatch_count;
    // pair records that left since the arm; only the arm cycle (and reset) clears it
    bit [ 31:0] run_pair_count;
    bit         div_latched;
    bit [ 31:0] div_index;
    bit [ 31:0] div_a;
    bit [ 31:0] div_b;
    bit [ 31:0] div_diff;

    function void reset_all();
      dc_mask = '0;
      for (int k = 0; k < NUM_COND; k++) begin
        qmask[k]  = '0;
        qvalue[k] = '0;
        cdmask[k] = '0;
      end
      s1_valid = 0;
      s2_valid = 0;
      clear_run();
    endfunction

    function void clear_run();
      pair_count = 0;
      mismatch_count = 0;
      run_pair_count = 0;
      div_latched = 0;
      div_index = 0;
      div_a = 0;
      div_b = 0;
      div_diff = 0;
    endfunction

    function bit [31:0] dont_care(bit [31:0] a_data);
      bit [31:0] mask = dc_mask;
      for (int k = 0; k < NUM_COND; k++) begin
        if ((a_data & qmask[k]) == (qvalue[k] & qmask[k])) mask |= cdmask[k];
      end
      return mask;
    endfunction

    // Builds the record the comparator must emit for an entry (TRIGGER flag always 0 here).
    function bit [127:0] make_record(cmp_entry_t e, output bit mis, output bit [31:0] diff);
      bit [127:0] rec = '0;
      bit [ 31:0] flags = '0;
      bit [ 31:0] dcm = dont_care(e.a_data);
      diff = (e.a_data ^ e.b_data) & ~dcm;
      mis = e.pair && (diff != 0);
      rec[REC_A_LSB+:32] = e.a_data;
      rec[REC_B_LSB+:32] = e.b_data;
      rec[REC_STAMP_LSB+:32] = e.index;
      flags[FLAG_A_VALID] = e.a_valid;
      flags[FLAG_B_VALID] = e.b_valid;
      flags[FLAG_MISMATCH] = mis;
      flags[FLAG_TRIGGER] = 0;
      flags[FLAG_ALIGN_LOST] = e.lost_entry;
      flags[FLAG_VIOL_A] = e.viol_a;
      flags[FLAG_VIOL_B] = e.viol_b;
      flags[FLAG_MASKED_DIFF] = e.pair && ((e.a_data ^ e.b_data) != 0) && !mis;
      flags[FLAG_SKEW_LSB+:4] = e.skew;
      flags[FLAG_DELTA_LSB+:16] = e.delta;
      rec[REC_FLAGS_LSB+:32] = flags;
      return rec;
    endfunction

    static function bit [31:0] sat_inc(bit [31:0] value);
      return (value == 32'hFFFF_FFFF) ? value : value + 1;
    endfunction

    // One clock edge: inputs are the values of the cycle that ends at this edge. A record presented in a cycle
    // with armed low is not a record: it is not counted and does not reach the latch.
    function void step(bit rst_n, bit run_start, bit armed, bit clear_counters, cmp_entry_t e);
      bit mis;
      bit [31:0] diff;
      bit [127:0] rec;
      if (!rst_n) begin
        s1_valid = 0;
        s2_valid = 0;
        clear_run();
        return;
      end
      // results of the record presented in this cycle
      if (run_start) begin
        clear_run();
      end else begin
        if (armed && s2_valid && s2_pair) begin
          pair_count = sat_inc(pair_count);
          run_pair_count = sat_inc(run_pair_count);
          if (s2_mis) begin
            mismatch_count = sat_inc(mismatch_count);
            if (!div_latched) begin
              div_latched = 1;
              div_index = s2_rec[REC_STAMP_LSB+:32];
              div_a = s2_rec[REC_A_LSB+:32];
              div_b = s2_rec[REC_B_LSB+:32];
              div_diff = s2_diff;
            end
          end
        end
        // a record that leaves in the cycle of the clear pulse is not counted; the run pair count counts it
        if (clear_counters) begin
          pair_count = 0;
          mismatch_count = 0;
        end
      end
      // pipeline advance; not armed: nothing taken, both stages emptied
      if (!armed) begin
        s1_valid = 0;
        s2_valid = 0;
        return;
      end
      rec = make_record(e, mis, diff);
      s2_valid = s1_valid;
      s2_rec = s1_rec;
      s2_pair = s1_pair;
      s2_mis = s1_mis;
      s2_diff = s1_diff;
      s1_valid = e.valid;
      s1_rec = rec;
      s1_pair = e.pair;
      s1_mis = mis;
      s1_diff = diff;
    endfunction
  endclass

endpackage
