// Unit bench for km_comparator: directed and random entries, masks and run control checked cycle by cycle
// against an independent model of the specification (Comparator, Record format, Monitor control).
module tb_comparator;
  import km_pkg::*;
  import cmp_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned MAX_CYCLES = 200000;

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                                  clk;

  logic                                rst_n;
  logic                                run_start;
  logic                                armed;
  logic                                clear_counters;
  logic [       WIDTH-1:0]             dc_mask;
  logic [    NUM_COND-1:0][DATA_W-1:0] cond_qmask;
  logic [    NUM_COND-1:0][DATA_W-1:0] cond_qvalue;
  logic [    NUM_COND-1:0][DATA_W-1:0] cond_dcmask;
  logic                                in_valid;
  logic                                in_pair;
  logic                                in_a_valid;
  logic                                in_b_valid;
  logic [       WIDTH-1:0]             in_a_data;
  logic [       WIDTH-1:0]             in_b_data;
  logic [     COUNT_W-1:0]             in_index;
  logic [SKEW_FIELD_W-1:0]             in_skew;
  logic [     DELTA_W-1:0]             in_delta;
  logic                                in_viol_a;
  logic                                in_viol_b;
  logic                                in_lost_entry;
  logic                                rec_valid;
  logic [    RECORD_W-1:0]             record;
  logic                                mismatch;
  logic                                align_lost;
  logic [     COUNT_W-1:0]             div_index;
  logic [      DATA_W-1:0]             div_a;
  logic [      DATA_W-1:0]             div_b;
  logic [      DATA_W-1:0]             div_diff;
  logic [     COUNT_W-1:0]             pair_count;
  logic [     COUNT_W-1:0]             run_pair_count;
  logic [     COUNT_W-1:0]             mismatch_count;

  km_comparator #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run_start     (run_start),
      .i_armed         (armed),
      .i_clear_counters(clear_counters),
      .i_dc_mask       (dc_mask),
      .i_cond_qmask    (cond_qmask),
      .i_cond_qvalue   (cond_qvalue),
      .i_cond_dcmask   (cond_dcmask),
      .i_valid         (in_valid),
      .i_pair          (in_pair),
      .i_a_valid       (in_a_valid),
      .i_b_valid       (in_b_valid),
      .i_a_data        (in_a_data),
      .i_b_data        (in_b_data),
      .i_index         (in_index),
      .i_skew          (in_skew),
      .i_delta         (in_delta),
      .i_viol_a        (in_viol_a),
      .i_viol_b        (in_viol_b),
      .i_lost_entry    (in_lost_entry),
      .o_rec_valid     (rec_valid),
      .o_record        (record),
      .o_mismatch      (mismatch),
      .o_align_lost    (align_lost),
      .o_div_index     (div_index),
      .o_div_a         (div_a),
      .o_div_b         (div_b),
      .o_div_diff      (div_diff),
      .o_pair_count    (pair_count),
      .o_run_pair_count(run_pair_count),
      .o_mismatch_count(mismatch_count)
  );

  cmp_model    model;
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  bit          model_valid;
  km_xorshift  rng;
  string       test_name;
  int unsigned seed;
  // per-run stimulus state
  int unsigned pair_index;
  int unsigned a_index;
  int unsigned b_index;
  bit          run_lost;
  bit          run_armed;  // armed from the cycle after run_start to the run end
  // coverage of the required cases (each must be hit, else the run fails)
  int unsigned cov_mismatch;
  int unsigned cov_masked_diff;
  int unsigned cov_cond_hit;
  int unsigned cov_single;
  int unsigned cov_clear;
  int unsigned cov_clear_leaving;
  int unsigned cov_reset;
  int unsigned cov_second_mis;
  int unsigned cov_end_in_flight;
  int unsigned cov_end_last_record;

  km_bench_clock #(.WATCHDOG_CYCLES(MAX_CYCLES)) u_clock (.o_clk(clk));

  // a sparse random word: a few set bits
  function automatic bit [31:0] sparse();
    bit [31:0] value = '0;
    int unsigned bits = rng.urange(1, 3);
    for (int k = 0; k < bits; k++) value[rng.urange(0, 31)] = 1'b1;
    return value;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_eq(string what, logic [127:0] got, logic [127:0] expected);
    checks++;
    if (got !== expected) fail($sformatf("%s: expected %h got %h", what, expected, got));
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Compare DUT outputs of the current cycle with the model's prediction
  // ----------------------------------------------------------------------------------------------
  function automatic void check_outputs();
    bit first_now;
    bit [31:0] new_a, new_b, new_index;
    if (!model_valid) return;
    check_eq("o_rec_valid", rec_valid, model.s2_valid);
    if (model.s2_valid) begin
      check_eq("o_record", record, model.s2_rec);
      check_eq("o_mismatch", mismatch, model.s2_rec[REC_FLAGS_LSB+FLAG_MISMATCH]);
      check_eq("o_align_lost", align_lost, model.s2_rec[REC_FLAGS_LSB+FLAG_ALIGN_LOST]);
    end
    check_eq("o_pair_count", pair_count, model.pair_count);
    check_eq("o_mismatch_count", mismatch_count, model.mismatch_count);
    check_eq("o_run_pair_count", run_pair_count, model.run_pair_count);
    // the first divergence may become visible in its record cycle or the cycle after
    first_now = model.s2_valid && model.s2_pair && model.s2_mis && !model.div_latched;
    new_index = model.s2_rec[REC_STAMP_LSB+:32];
    new_a = model.s2_rec[REC_A_LSB+:32];
    new_b = model.s2_rec[REC_B_LSB+:32];
    checks++;
    if (first_now && div_index === new_index && div_a === new_a && div_b === new_b &&
        div_diff === model.s2_diff) begin
      // latched early: allowed
    end else if ({div_index, div_a, div_b, div_diff} !==
                 {model.div_index, model.div_a, model.div_b, model.div_diff}) begin
      fail($sformatf(
           "first divergence: expected idx %0d a %h b %h diff %h, got idx %0d a %h b %h diff %h",
           model.div_index,
           model.div_a,
           model.div_b,
           model.div_diff,
           div_index,
           div_a,
           div_b,
           div_diff
           ));
    end
    if (model.s2_valid && model.s2_pair && model.s2_mis) cov_mismatch++;
    if (model.s2_valid && model.s2_mis && model.div_latched) cov_second_mis++;
    if (model.s2_valid && model.s2_rec[REC_FLAGS_LSB+FLAG_MASKED_DIFF]) cov_masked_diff++;
    if (model.s2_valid && !model.s2_pair) cov_single++;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // One cycle: check this cycle's outputs, drive this cycle's inputs, advance the model
  // ----------------------------------------------------------------------------------------------
  task automatic tick(cmp_entry_t entry, bit do_run_start, bit do_clear, bit reset_low);
    bit armed_now = run_armed && !do_run_start && !reset_low;
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n = !reset_low;
    run_start = do_run_start;
    armed = armed_now;
    clear_counters = do_clear;
    in_valid = entry.valid;
    in_pair = entry.pair;
    in_a_valid = entry.a_valid;
    in_b_valid = entry.b_valid;
    in_a_data = entry.a_data[WIDTH-1:0];
    in_b_data = entry.b_data[WIDTH-1:0];
    in_index = entry.index;
    in_skew = entry.skew;
    in_delta = entry.delta;
    in_viol_a = entry.viol_a;
    in_viol_b = entry.viol_b;
    in_lost_entry = entry.lost_entry;
    dc_mask = model.dc_mask[WIDTH-1:0];
    for (int k = 0; k < NUM_COND; k++) begin
      cond_qmask[k]  = model.qmask[k];
      cond_qvalue[k] = model.qvalue[k];
      cond_dcmask[k] = model.cdmask[k];
    end
    // not armed: no record leaves in this cycle, whatever the stages held
    #1;
    if (model_valid && !reset_low && !armed_now) begin
      checks++;
      if (rec_valid !== 1'b0) fail("o_rec_valid in a cycle with i_armed low");
      if (model.s2_valid) cov_end_in_flight++;
    end
    model.step(!reset_low, do_run_start, armed_now, do_clear, entry);
    if (reset_low) model_valid = 1;
    if (do_run_start) run_armed = 1;
    if (reset_low) run_armed = 0;
  endtask

  // an idle cycle whose other entry fields are random (they must be ignored)
  function automatic cmp_entry_t idle_entry();
    cmp_entry_t entry;
    entry.valid = 0;
    entry.pair = rng.chance(50);
    entry.a_valid = rng.chance(50);
    entry.b_valid = rng.chance(50);
    entry.a_data = rng.rnd32();
    entry.b_data = rng.rnd32();
    entry.index = rng.rnd32();
    entry.skew = rng.rnd32();
    entry.delta = rng.rnd32();
    entry.viol_a = rng.chance(50);
    entry.viol_b = rng.chance(50);
    entry.lost_entry = rng.chance(50);
    return entry;
  endfunction

  // A's pins: often built to satisfy one or more qualifiers
  function automatic bit [31:0] gen_a_data();
    bit [31:0] data = rng.rnd32();
    for (int k = 0; k < NUM_COND; k++) begin
      if (rng.chance(40)) data = (data & ~model.qmask[k]) | (model.qvalue[k] & model.qmask[k]);
    end
    if (rng.chance(10)) data = 0;
    if (rng.chance(5)) data = '1;
    return data;
  endfunction

  function automatic cmp_entry_t gen_pair(bit [31:0] a_data, bit [31:0] b_data);
    cmp_entry_t entry;
    entry.valid = 1;
    entry.pair = 1;
    entry.a_valid = 1;
    entry.b_valid = 1;
    entry.a_data = a_data;
    entry.b_data = b_data;
    entry.index = pair_index;
    entry.skew = rng.rnd32();
    entry.delta = rng.chance(20) ? (rng.chance(50) ? 16'h7FFF : 16'h8000) : rng.rnd32();
    entry.viol_a = rng.chance(15);
    entry.viol_b = rng.chance(15);
    entry.lost_entry = 0;
    pair_index++;
    return entry;
  endfunction

  function automatic cmp_entry_t gen_random_pair();
    bit [31:0] a_data = gen_a_data();
    bit [31:0] dcm = model.dont_care(a_data);
    bit [31:0] diff;
    int unsigned kind = rng.urange(0, 3);
    case (kind)
      0: diff = 0;
      1: diff = rng.rnd32() & dcm;  // masked difference (or none)
      2: diff = sparse();
      default: diff = rng.rnd32();
    endcase
    for (int k = 0; k < NUM_COND; k++) begin
      if (model.qmask[k] != 0 && ((a_data & model.qmask[k]) == (model.qvalue[k] & model.qmask[k])) &&
          (diff & model.cdmask[k]) != 0)
        cov_cond_hit++;
    end
    return gen_pair(a_data, a_data ^ diff);
  endfunction

  // a single-side entry after the loss of alignment; the absent side's data are 0
  function automatic cmp_entry_t gen_single(bit side_a);
    cmp_entry_t entry;
    entry.valid = 1;
    entry.pair = 0;
    entry.a_valid = side_a;
    entry.b_valid = !side_a;
    entry.a_data = side_a ? rng.rnd32() : 0;
    entry.b_data = side_a ? 0 : rng.rnd32();
    entry.index = side_a ? a_index : b_index;
    if (side_a) a_index++;
    else b_index++;
    entry.skew = rng.rnd32();
    entry.delta = 0;
    entry.viol_a = side_a && rng.chance(20);
    entry.viol_b = !side_a && rng.chance(20);
    entry.lost_entry = 1;
    return entry;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Configuration and run control
  // ----------------------------------------------------------------------------------------------
  function automatic void random_config(int unsigned kind);
    model.dc_mask = 0;
    for (int k = 0; k < NUM_COND; k++) begin
      model.qmask[k]  = 0;
      model.qvalue[k] = 0;
      model.cdmask[k] = 0;
    end
    case (kind)
      0: ;  // all zero: every difference mismatches
      1: model.dc_mask = rng.chance(50) ? sparse() : rng.rnd32();  // static mask only
      2: begin  // one conditional set
        int unsigned k = rng.urange(0, NUM_COND - 1);
        model.qmask[k]  = sparse();
        model.qvalue[k] = rng.rnd32();
        model.cdmask[k] = rng.rnd32();
      end
      3: begin  // a set with QMASK 0 always matches
        int unsigned k = rng.urange(0, NUM_COND - 1);
        model.qvalue[k] = rng.rnd32();
        model.cdmask[k] = sparse();
      end
      default: begin  // everything, overlapping sets
        model.dc_mask = sparse();
        for (int k = 0; k < NUM_COND; k++) begin
          model.qmask[k]  = rng.chance(20) ? 0 : (rng.chance(50) ? sparse() : rng.rnd32() & rng.rnd32());
          model.qvalue[k] = rng.rnd32();
          model.cdmask[k] = rng.chance(50) ? sparse() : rng.rnd32() & rng.rnd32();
        end
        if (rng.chance(50)) model.cdmask[1] = model.cdmask[0] | sparse();
      end
    endcase
  endfunction

  // wait until the pipeline is empty, then start a run
  task automatic start_run();
    repeat (3) tick(idle_entry(), 0, 0, 0);
    tick(idle_entry(), 1, 0, 0);
    pair_index = 0;
    a_index = 0;
    b_index = 0;
    run_lost = 0;
  endtask

  // the run ends: i_armed low from the next tick on, until the next run_start
  task automatic end_run();
    run_armed = 0;
  endtask

  task automatic do_reset(int unsigned cycles);
    repeat (cycles) begin
      cmp_entry_t junk = idle_entry();
      junk.valid = rng.chance(50);
      tick(junk, rng.chance(20), rng.chance(20), 1);
    end
    cov_reset++;
  endtask

  // random traffic for a number of cycles; clear and loss of alignment at random points
  task automatic random_traffic(int unsigned cycles, int unsigned density, bit allow_loss);
    for (int unsigned n = 0; n < cycles; n++) begin
      cmp_entry_t entry = idle_entry();
      bit clear = 0;
      if (allow_loss && !run_lost && rng.chance(1)) run_lost = 1;
      if (rng.chance(density)) entry = run_lost ? gen_single(rng.chance(60)) : gen_random_pair();
      // CLEAR_COUNTERS at random, also in a cycle a record leaves (that record is not counted)
      if (rng.chance(2)) begin
        clear = 1;
        cov_clear++;
        if (model.s2_valid && model.s2_pair) cov_clear_leaving++;
      end
      tick(entry, 0, clear, 0);
    end
  endtask

  // ----------------------------------------------------------------------------------------------
  // Directed cases with explicit expectations (independent of the model's arithmetic)
  // ----------------------------------------------------------------------------------------------
  task automatic directed();
    cmp_entry_t  entry;
    int unsigned start_cycle;
    // latency: one pair with a known mismatch, record exactly two cycles later
    random_config(0);
    start_run();
    entry = gen_pair(32'h1234_5678, 32'h1234_5679);
    start_cycle = cycle + 1;
    tick(entry, 0, 0, 0);
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (rec_valid) fail("record one cycle after the entry (latency must be 2)");
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (rec_valid !== 1'b1 || record[REC_FLAGS_LSB+FLAG_MISMATCH] !== 1'b1 || mismatch !== 1'b1)
      fail($sformatf("no mismatching record two cycles after the entry of cycle %0d", start_cycle));
    tick(idle_entry(), 0, 0, 0);
    repeat (3) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (div_index !== 0 || div_a !== 32'h1234_5678 || div_b !== 32'h1234_5679 || div_diff !== 32'h1)
      fail("first divergence registers after the directed mismatch");
    if (pair_count !== 1 || mismatch_count !== 1) fail("counts after one mismatching pair");
    // a second mismatch does not move the latch; masked difference does not count
    model.dc_mask = 32'h0000_00F0;
    tick(idle_entry(), 0, 0, 0);
    tick(gen_pair(32'hAAAA_0000, 32'hAAAA_00F0), 0, 0, 0);  // masked difference
    tick(gen_pair(32'h0000_0001, 32'h8000_0001), 0, 0, 0);  // second mismatch, index 2
    repeat (4) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (div_index !== 0 || div_a !== 32'h1234_5678) fail("first divergence latch moved by a later mismatch");
    if (pair_count !== 3 || mismatch_count !== 2) fail("counts after three pairs, two mismatching");
    // CLEAR_COUNTERS clears the counts but not the first-divergence latch, and does not renumber the pairs:
    // the run pair count (pair records since the arm, which TRIG_INDEX is taken from) holds
    checks++;
    if (run_pair_count !== 3) fail($sformatf("run pair count %0d after three pairs", run_pair_count));
    tick(idle_entry(), 0, 1, 0);
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (pair_count !== 0 || mismatch_count !== 0) fail("counts not cleared by CLEAR_COUNTERS");
    if (div_a !== 32'h1234_5678) fail("first divergence cleared by CLEAR_COUNTERS");
    if (run_pair_count !== 3)
      fail($sformatf("run pair count %0d after CLEAR_COUNTERS, not 3", run_pair_count));
    // after the clear the counts restart and the run pair count goes on from the arm
    tick(gen_pair(32'h0000_0C0C, 32'h0000_0C0C), 0, 0, 0);  // index 3
    tick(gen_pair(32'h0000_0D0D, 32'h0000_0D0F), 0, 0, 0);  // index 4, mismatch
    repeat (4) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (pair_count !== 2 || mismatch_count !== 1 || run_pair_count !== 5 || div_index !== 0)
      fail($sformatf(
           "after the clear: counts %0d/%0d, run pair count %0d (expected 2/1, 5), div_index %0d",
           pair_count,
           mismatch_count,
           run_pair_count,
           div_index
           ));
    // a clear in the cycle a pair record leaves (presented two cycles after its entry): PAIR_COUNT does not
    // count that record, the run pair count does
    tick(gen_pair(32'h0000_0E0E, 32'h0000_0E0E), 0, 0, 0);  // index 5
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (!model.s2_valid) fail("directed clear: the record does not leave in the clear cycle");
    tick(idle_entry(), 0, 1, 0);
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (run_pair_count !== 6 || pair_count !== 0 || mismatch_count !== 0)
      fail($sformatf(
           "clear with a leaving record: run pair count %0d (expected 6), counts %0d/%0d (expected 0/0)",
           run_pair_count,
           pair_count,
           mismatch_count
           ));
    // a new run clears the latch; single-side entries never mismatch
    random_config(0);
    start_run();
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (div_index !== 0 || div_a !== 0 || div_b !== 0 || div_diff !== 0 || pair_count !== 0 ||
        run_pair_count !== 0)
      fail("results not cleared in the arm cycle");
    run_lost = 1;
    for (int n = 0; n < 6; n++) tick(gen_single(n[0]), 0, 0, 0);
    repeat (4) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (mismatch_count !== 0 || pair_count !== 0 || run_pair_count !== 0 || div_b !== 0)
      fail("single-side entries counted as pairs or mismatches");
    // a QMASK 0 set always matches; a non-matching qualifier does not apply its mask
    random_config(0);
    model.qmask[2]  = 0;
    model.qvalue[2] = 32'hFFFF_FFFF;
    model.cdmask[2] = 32'h0000_FF00;
    model.qmask[3]  = 32'hF000_0000;
    model.qvalue[3] = 32'h5000_0000;
    model.cdmask[3] = 32'h00FF_0000;
    start_run();
    tick(gen_pair(32'h0000_0000, 32'h0000_AB00), 0, 0, 0);  // set 2 hides it: masked difference
    tick(gen_pair(32'h5000_0000, 32'h5012_0000), 0, 0, 0);  // set 3 qualifier matches: masked
    tick(gen_pair(32'h6000_0000, 32'h6012_0000), 0, 0, 0);  // set 3 does not match: mismatch
    repeat (4) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (mismatch_count !== 1 || div_index !== 2 || div_diff !== 32'h0012_0000)
      fail($sformatf(
           "conditional sets: mismatches %0d div_index %0d diff %h", mismatch_count, div_index, div_diff));
  endtask

  // ----------------------------------------------------------------------------------------------
  // Run end (Monitor control): entries in flight when i_armed falls are discarded, the record leaving in the
  // last armed cycle still counts, and nothing taken while not armed changes a result
  // ----------------------------------------------------------------------------------------------
  task automatic not_armed_traffic(int unsigned cycles, int unsigned density);
    for (int unsigned n = 0; n < cycles; n++) begin
      cmp_entry_t entry = idle_entry();
      if (rng.chance(density)) entry = rng.chance(20) ? gen_single(rng.chance(50)) : gen_random_pair();
      tick(entry, 0, 0, 0);
    end
  endtask

  task automatic run_end_directed();
    // case 1: P (match) leaves in the last armed cycle and counts; Y (mismatch, in stage 2) and X (mismatch,
    // in stage 1) are discarded when i_armed falls: no mismatch, no latch
    random_config(0);
    start_run();
    tick(idle_entry(), 0, 0, 0);
    tick(gen_pair(32'h0000_1111, 32'h0000_1111), 0, 0, 0);  // P, presented in L-2
    tick(gen_pair(32'h0000_2222, 32'h0000_2223), 0, 0, 0);  // Y, presented in L-1
    tick(gen_pair(32'h0000_3333, 32'h0000_3373), 0, 0, 0);  // X, presented in L (the last armed cycle)
    end_run();
    for (int n = 0; n < 20; n++) tick(gen_pair(32'hFFFF_0000 | n, 32'h0000_FFFF), 0, 0, 0);
    checks++;
    if (pair_count !== 1 || mismatch_count !== 0 || run_pair_count !== 1)
      fail($sformatf(
           "run end: counts %0d/%0d run pair count %0d, expected 1 pair 0 mismatches",
           pair_count,
           mismatch_count,
           run_pair_count
           ));
    checks++;
    if (div_index !== 0 || div_a !== 0 || div_b !== 0 || div_diff !== 0)
      fail($sformatf("run end: first divergence latched from a discarded entry (a %h b %h)", div_a, div_b));
    // case 2: a mismatching record leaving in the last armed cycle counts and is latched
    random_config(0);
    start_run();
    tick(idle_entry(), 0, 0, 0);
    tick(gen_pair(32'h0000_00A5, 32'h0000_00A4), 0, 0, 0);  // M, presented in L-2
    tick(gen_pair(32'h0000_0001, 32'h0000_0001), 0, 0, 0);  // discarded
    tick(idle_entry(), 0, 0, 0);  // L
    end_run();
    cov_end_last_record++;
    for (int n = 0; n < 10; n++) tick(gen_pair(32'h1234_0000 | n, 32'h4321_0000), 0, 0, 0);
    checks++;
    if (pair_count !== 1 || mismatch_count !== 1 || run_pair_count !== 1 || div_index !== 0 ||
        div_a !== 32'h0000_00A5 || div_b !== 32'h0000_00A4 || div_diff !== 32'h0000_0001)
      fail($sformatf(
           "run end: last armed record: counts %0d/%0d div %0d %h %h %h",
           pair_count,
           mismatch_count,
           div_index,
           div_a,
           div_b,
           div_diff
           ));
    // CLEAR_COUNTERS after the run end clears the counts; the run pair count holds until the next arm
    tick(idle_entry(), 0, 1, 0);
    tick(idle_entry(), 0, 0, 0);
    checks++;
    if (pair_count !== 0 || mismatch_count !== 0 || run_pair_count !== 1 || div_a !== 32'h0000_00A5)
      fail($sformatf(
           "clear after the run end: counts %0d/%0d run pair count %0d",
           pair_count,
           mismatch_count,
           run_pair_count
           ));
    // the next run starts clean: nothing of the discarded entries comes out
    start_run();
    repeat (4) tick(idle_entry(), 0, 0, 0);
    checks++;
    if (pair_count !== 0 || mismatch_count !== 0 || run_pair_count !== 0 || div_a !== 0)
      fail("run end: the next run does not start from cleared results");
  endtask

  task automatic run_end_random(int unsigned runs);
    for (int run = 0; run < int'(runs); run++) begin
      random_config(run % 5 == 4 ? rng.urange(0, 4) : run % 5);
      start_run();
      random_traffic(rng.urange(10, 300), rng.urange(40, 95), 1);
      // dense to the end, so that both stages hold entries when i_armed falls
      random_traffic(rng.urange(1, 4), 100, 0);
      end_run();
      not_armed_traffic(rng.urange(1, 40), rng.urange(30, 100));
      if (rng.chance(15)) do_reset(rng.urange(1, 3));
    end
  endtask

  initial begin
    model = new();
    model.reset_all();
    run_armed = 0;
    checks = 0;
    errors = 0;
    cycle = 0;
    model_valid = 0;
    seed = seed_arg();
    test_name = test_arg("all");
    rng = new(64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 17) ^ longint'(seed));
    $display("tb_comparator: test %s seed %0d", test_name, seed);
    rst_n = 0;
    do_reset(rng.urange(2, 4));
    if (test_name == "all" || test_name == "directed") directed();
    if (test_name == "all" || test_name == "random" || test_name == "reset") begin
      for (int run = 0; run < 60; run++) begin
        random_config(run % 5 == 4 ? rng.urange(0, 4) : run % 5);
        start_run();
        random_traffic(rng.urange(100, 400), rng.urange(20, 90), 1);
        if (test_name != "random" && rng.chance(50)) begin
          random_traffic(rng.urange(0, 30), 80, 0);
          do_reset(rng.urange(1, 3));
        end
      end
    end
    if (test_name == "all" || test_name == "runend") begin
      run_end_directed();
      run_end_random(60);
      checks++;
      if (cov_end_in_flight < 20 || cov_end_last_record == 0)
        fail($sformatf("coverage: run end with a record in flight %0d times", cov_end_in_flight));
    end
    repeat (5) tick(idle_entry(), 0, 0, 0);
    if (test_name == "all" || test_name == "random") begin
      checks++;
      if (cov_mismatch == 0 || cov_masked_diff == 0 || cov_single == 0 || cov_clear == 0 ||
          cov_clear_leaving == 0 || cov_second_mis == 0 || cov_cond_hit == 0)
        fail($sformatf(
             "coverage: mismatch %0d masked %0d single %0d clear %0d (%0d at a pair) second %0d cond %0d",
             cov_mismatch,
             cov_masked_diff,
             cov_single,
             cov_clear,
             cov_clear_leaving,
             cov_second_mis,
             cov_cond_hit
             ));
    end
    if (test_name == "reset") begin
      checks++;
      if (cov_reset < 5) fail("too few resets in operation");
    end
    $display("checks: %0d  mismatching records %0d  masked differences %0d  single-side %0d  resets %0d",
             checks, cov_mismatch, cov_masked_diff, cov_single, cov_reset);
    $display("run ends with a record in stage 2: %0d", cov_end_in_flight);
    finish_verdict(errors, checks);
  end

endmodule
