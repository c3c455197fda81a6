// Proof harness for km_skew_aligner: skew and loss against the cycle counts, FIFOs that never overflow, index
// order, and no pair once alignment is lost. PROPS_CONTROL and PROPS_INDEX select the property groups.
module km_skew_aligner_props
  import km_pkg::*;
#(
    parameter int unsigned WIDTH      = 2,
    parameter int unsigned MAX_SKEW   = 2,
    parameter int unsigned FILTER_LEN = 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_run_start,
    input logic               i_armed,
    input logic [  WIDTH-1:0] i_start_mask,
    input logic [  WIDTH-1:0] i_start_value,
    input logic               i_a_valid,
    input logic [  WIDTH-1:0] i_a_data,
    input logic [STAMP_W-1:0] i_a_stamp,
    input logic               i_a_viol,
    input logic               i_b_valid,
    input logic [  WIDTH-1:0] i_b_data,
    input logic [STAMP_W-1:0] i_b_stamp,
    input logic               i_b_viol,
    input logic [COUNT_W-1:0] i_magic_index
);

  // The spec's rate argument: a bus cycle needs FILTER_LEN samples high and FILTER_LEN low.
  localparam int unsigned RATE_GAP = 2 * FILTER_LEN;
  localparam int unsigned GAP_W = $clog2(RATE_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_ONE = GAP_W'(1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(RATE_GAP);
  localparam int unsigned FIFO_DEPTH = 2 ** $clog2(MAX_SKEW + 1);
  localparam int unsigned OCC_W = $clog2(FIFO_DEPTH) + 1;
  localparam logic signed [SKEW_W-1:0] SKEW_ONE = SKEW_W'(1);
  localparam logic signed [SKEW_W-1:0] SKEW_SAT_MAX = SKEW_W'((2 ** (SKEW_W - 1)) - 1);
  localparam logic signed [SKEW_W-1:0] SKEW_SAT_MIN = -SKEW_SAT_MAX;
  localparam logic signed [SKEW_W-1:0] SKEW_LIMIT_POS = SKEW_W'(MAX_SKEW);
  localparam logic signed [SKEW_W-1:0] SKEW_LIMIT_NEG = -SKEW_LIMIT_POS;
  localparam logic [COUNT_W-1:0] INDEX_ONE = COUNT_W'(1);

  logic                    o_valid;
  logic                    o_pair;
  logic                    o_a_valid;
  logic                    o_b_valid;
  logic [       WIDTH-1:0] o_a_data;
  logic [       WIDTH-1:0] o_b_data;
  logic [     COUNT_W-1:0] o_index;
  logic [SKEW_FIELD_W-1:0] o_skew;
  logic [     DELTA_W-1:0] o_delta;
  logic                    o_viol_a;
  logic                    o_viol_b;
  logic                    o_lost_entry;
  logic                    o_started_a;
  logic                    o_started_b;
  logic                    o_lost;
  logic                    o_lost_event;
  logic [      SKEW_W-1:0] o_skew_now;
  logic [      SKEW_W-1:0] o_skew_min;
  logic [      SKEW_W-1:0] o_skew_max;

  km_skew_aligner #(
      .WIDTH   (WIDTH),
      .MAX_SKEW(MAX_SKEW)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (i_run_start),
      .i_armed      (i_armed),
      .i_start_mask (i_start_mask),
      .i_start_value(i_start_value),
      .i_a_valid    (i_a_valid),
      .i_a_data     (i_a_data),
      .i_a_stamp    (i_a_stamp),
      .i_a_viol     (i_a_viol),
      .i_b_valid    (i_b_valid),
      .i_b_data     (i_b_data),
      .i_b_stamp    (i_b_stamp),
      .i_b_viol     (i_b_viol),
      .o_valid      (o_valid),
      .o_pair       (o_pair),
      .o_a_valid    (o_a_valid),
      .o_b_valid    (o_b_valid),
      .o_a_data     (o_a_data),
      .o_b_data     (o_b_data),
      .o_index      (o_index),
      .o_skew       (o_skew),
      .o_delta      (o_delta),
      .o_viol_a     (o_viol_a),
      .o_viol_b     (o_viol_b),
      .o_lost_entry (o_lost_entry),
      .o_started_a  (o_started_a),
      .o_started_b  (o_started_b),
      .o_lost       (o_lost),
      .o_lost_event (o_lost_event),
      .o_skew_now   (o_skew_now),
      .o_skew_min   (o_skew_min),
      .o_skew_max   (o_skew_max)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0; armed only from the cycle after a run start; start pattern static while
  // armed; within a run each side delivers at most one bus cycle every 2 x FILTER_LEN core cycles (the
  // specification's rate argument for the FIFO bound).
  // ------------------------------------------------------------------------------------------------
  logic             init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic [WIDTH-1:0] start_mask_prev_r;
  logic [WIDTH-1:0] start_value_prev_r;
  logic [GAP_W-1:0] since_a_valid_r;
  logic [GAP_W-1:0] since_b_valid_r;

  always_ff @(posedge i_clk) begin
    init_r             <= 1'b0;
    start_mask_prev_r  <= i_start_mask;
    start_value_prev_r <= i_start_value;
    // per run: a run start clears the aligner, so cycles of the previous run do not count
    if (!i_rst_n || i_run_start) begin
      since_a_valid_r <= GAP_FULL;
      since_b_valid_r <= GAP_FULL;
    end else begin
      if (i_a_valid) since_a_valid_r <= GAP_ONE;
      else if (since_a_valid_r != GAP_FULL) since_a_valid_r <= since_a_valid_r + GAP_ONE;
      if (i_b_valid) since_b_valid_r <= GAP_ONE;
      else if (since_b_valid_r != GAP_FULL) since_b_valid_r <= since_b_valid_r + GAP_ONE;
    end
  end

  logic [COUNT_W-1:0] magic_index_prev_r;
  always_ff @(posedge i_clk) magic_index_prev_r <= i_magic_index;

  always_comb begin
    assume (i_rst_n == !init_r);
    // the watched cycle number is an arbitrary constant of the run
    if (!init_r) assume (i_magic_index == magic_index_prev_r);
    if (!init_r && i_armed) begin
      assume (i_start_mask == start_mask_prev_r);
      assume (i_start_value == start_value_prev_r);
    end
    if (!init_r) begin
      assume (!i_a_valid || (since_a_valid_r == GAP_FULL));
      assume (!i_b_valid || (since_b_valid_r == GAP_FULL));
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification: start, push, skew = count_A - count_B (saturating), loss.
  // ------------------------------------------------------------------------------------------------
  logic                      started_a_r;
  logic                      started_b_r;
  logic                      push_a;
  logic                      push_b;
  logic signed [ SKEW_W-1:0] skew_r;
  logic signed [ SKEW_W-1:0] skew_nxt;
  logic                      lost_r;
  logic                      lost_prev_r;
  logic                      run_start_prev_r;
  logic                      armed_prev_r;
  logic                      started_a_prev_r;
  logic                      started_b_prev_r;
  logic signed [ SKEW_W-1:0] skew_prev_r;
  logic signed [ SKEW_W-1:0] skew_min_prev_r;
  logic signed [ SKEW_W-1:0] skew_max_prev_r;
  logic        [COUNT_W-1:0] out_count_a_r;
  logic        [COUNT_W-1:0] out_count_b_r;
  logic        [  OCC_W-1:0] occ_a_prev_r;
  logic        [  OCC_W-1:0] occ_b_prev_r;

  assign push_a = i_armed && !i_run_start && i_a_valid
                  && (started_a_r || (((i_a_data ^ i_start_value) & i_start_mask) == '0));
  assign push_b = i_armed && !i_run_start && i_b_valid
                  && (started_b_r || (((i_b_data ^ i_start_value) & i_start_mask) == '0));

  always_comb begin
    skew_nxt = skew_r;
    if (push_a && !push_b && (skew_r != SKEW_SAT_MAX)) skew_nxt = skew_r + SKEW_ONE;
    if (push_b && !push_a && (skew_r != SKEW_SAT_MIN)) skew_nxt = skew_r - SKEW_ONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_a_r      <= 1'b0;
      started_b_r      <= 1'b0;
      skew_r           <= '0;
      lost_r           <= 1'b0;
      lost_prev_r      <= 1'b0;
      run_start_prev_r <= 1'b0;
      armed_prev_r     <= 1'b0;
      started_a_prev_r <= 1'b0;
      started_b_prev_r <= 1'b0;
      skew_prev_r      <= '0;
      skew_min_prev_r  <= '0;
      skew_max_prev_r  <= '0;
      occ_a_prev_r     <= '0;
      occ_b_prev_r     <= '0;
      out_count_a_r    <= '0;
      out_count_b_r    <= '0;
    end else begin
      lost_prev_r      <= o_lost;
      run_start_prev_r <= i_run_start;
      armed_prev_r     <= i_armed;
      started_a_prev_r <= o_started_a;
      started_b_prev_r <= o_started_b;
      skew_prev_r      <= o_skew_now;
      skew_min_prev_r  <= o_skew_min;
      skew_max_prev_r  <= o_skew_max;
      occ_a_prev_r     <= u_dut.occ_a_r;
      occ_b_prev_r     <= u_dut.occ_b_r;
      if (i_run_start) begin
        started_a_r   <= 1'b0;
        started_b_r   <= 1'b0;
        skew_r        <= '0;
        lost_r        <= 1'b0;
        out_count_a_r <= '0;
        out_count_b_r <= '0;
      end else begin
        started_a_r <= started_a_r || push_a;
        started_b_r <= started_b_r || push_b;
        skew_r      <= skew_nxt;
        if ((skew_nxt > SKEW_LIMIT_POS) || (skew_nxt < SKEW_LIMIT_NEG)) lost_r <= 1'b1;
        // each side's entries leave numbered 0, 1, 2, ... in push order
        if (o_a_valid) out_count_a_r <= out_count_a_r + INDEX_ONE;
        if (o_b_valid) out_count_b_r <= out_count_b_r + INDEX_ONE;
      end
    end
  end

  // The monitor is armed only from the cycle after a run start on, so a run that has ended stays ended until
  // the next one (the state after reset is that of a run start, so a run may also begin right after reset).
  logic reset_prev_r;
  always_ff @(posedge i_clk) reset_prev_r <= !i_rst_n;
  always_comb begin
    if (!init_r && i_armed) assume (armed_prev_r || run_start_prev_r || reset_prev_r);
  end

  // Data: each side's cycle number i_magic_index (any value) is remembered at its push and must leave with
  // that number; so every entry, and both halves of every pair, carry the cycle the number says.
  logic [COUNT_W-1:0] push_count_a_r;
  logic [COUNT_W-1:0] push_count_b_r;
  logic               seen_a_r;
  logic               seen_b_r;
  logic [  WIDTH-1:0] seen_a_data_r;
  logic [  WIDTH-1:0] seen_b_data_r;
  logic               seen_a_viol_r;
  logic               seen_b_viol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      push_count_a_r <= '0;
      push_count_b_r <= '0;
      seen_a_r       <= 1'b0;
      seen_b_r       <= 1'b0;
    end else begin
      if (push_a) push_count_a_r <= push_count_a_r + INDEX_ONE;
      if (push_b) push_count_b_r <= push_count_b_r + INDEX_ONE;
      if (push_a && (push_count_a_r == i_magic_index)) seen_a_r <= 1'b1;
      if (push_b && (push_count_b_r == i_magic_index)) seen_b_r <= 1'b1;
    end
    if (push_a && (push_count_a_r == i_magic_index)) begin
      seen_a_data_r <= i_a_data;
      seen_a_viol_r <= i_a_viol;
    end
    if (push_b && (push_count_b_r == i_magic_index)) begin
      seen_b_data_r <= i_b_data;
      seen_b_viol_r <= i_b_viol;
    end
  end

  // where the watched entry sits while it waits in a FIFO (helpers only)
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  logic [COUNT_W-1:0] magic_off_a;
  logic [COUNT_W-1:0] magic_off_b;
  logic [  PTR_W-1:0] magic_slot_a;
  logic [  PTR_W-1:0] magic_slot_b;
  assign magic_off_a  = i_magic_index - u_dut.pop_count_a_r;
  assign magic_off_b  = i_magic_index - u_dut.pop_count_b_r;
  assign magic_slot_a = u_dut.rd_ptr_a_r + PTR_W'(magic_off_a);
  assign magic_slot_b = u_dut.rd_ptr_b_r + PTR_W'(magic_off_b);

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  logic signed [SKEW_W-1:0] dut_skew;
  logic signed [SKEW_W-1:0] dut_occ_diff;
  assign dut_skew     = o_skew_now;
  assign dut_occ_diff = SKEW_W'(u_dut.occ_a_r) - SKEW_W'(u_dut.occ_b_r);

  always_comb begin
    if (!init_r) begin
`ifdef PROPS_CONTROL
      // the unit's skew is count_A - count_B and its loss flag follows the skew rule
      p_skew_is_count_diff : assert (dut_skew == skew_r);
      p_lost_exact : assert (o_lost == lost_r);
      // |count_A - count_B| <= MAX_SKEW while aligned
      p_skew_bound : assert (o_lost || ((dut_skew <= SKEW_LIMIT_POS) && (dut_skew >= SKEW_LIMIT_NEG)));
      // FIFOs never overflow: every push is stored
      p_no_overflow_a : assert (!push_a || u_dut.write_a);
      p_no_overflow_b : assert (!push_b || u_dut.write_b);
      // no pair, so no mismatch-capable entry, from pops after the loss; those entries are marked lost
      p_no_pair_after_loss : assert (!(lost_prev_r && o_pair));
      p_lost_entry_marked : assert (!lost_prev_r || (o_lost_entry == o_valid));
      p_single_side_after_loss : assert (!(lost_prev_r && o_a_valid && o_b_valid));
      // pops: a pair whenever both sides wait while aligned; after the loss A first, else B
      p_pair_when_both_wait :
      assert (!(armed_prev_r && !lost_prev_r && !run_start_prev_r && (occ_a_prev_r != '0)
                && (occ_b_prev_r != '0)) || o_pair);
      p_drain_a_first :
      assert (!(armed_prev_r && lost_prev_r && !run_start_prev_r && (occ_a_prev_r != '0))
              || (o_a_valid && !o_b_valid));
      p_drain_b_when_a_empty :
      assert (!(armed_prev_r && lost_prev_r && !run_start_prev_r && (occ_a_prev_r == '0) && (occ_b_prev_r != '0))
              || (o_b_valid && !o_a_valid));
      // run end: nothing pushed or popped while not armed, so nothing leaves after an unarmed cycle, and
      // STARTED, ALIGN_LOST and the skew figures hold
      p_no_push_unarmed : assert (i_armed || (!u_dut.push_a && !u_dut.push_b));
      p_no_output_after_unarmed : assert (armed_prev_r || !o_valid);
      p_results_hold_unarmed :
      assert (armed_prev_r || run_start_prev_r
              || ((o_started_a == started_a_prev_r) && (o_started_b == started_b_prev_r) && (o_lost == lost_prev_r)
                  && (o_skew_now == skew_prev_r) && (o_skew_min == skew_min_prev_r)
                  && (o_skew_max == skew_max_prev_r) && !o_lost_event));
      // lost stays set until the next run start; the event marks its first cycle
      p_lost_sticky : assert (!(lost_prev_r && !run_start_prev_r) || o_lost);
      p_lost_event_first : assert (o_lost_event == (o_lost && !lost_prev_r));
`ifdef KIND_HELPERS
      // helpers: while aligned the occupancy difference is the skew; occupancy and pointers agree
      h_occ_diff_is_skew : assert (u_dut.lost_r || (dut_occ_diff == u_dut.skew_r));
      h_occ_a_bound : assert (u_dut.occ_a_r <= OCC_W'(FIFO_DEPTH));
      h_occ_b_bound : assert (u_dut.occ_b_r <= OCC_W'(FIFO_DEPTH));
      // after the loss A pops whenever it holds an entry, so it never grows past its size at the loss
      h_occ_a_lead_bound : assert (u_dut.occ_a_r <= OCC_W'(MAX_SKEW + 1));
      h_occ_b_aligned : assert (u_dut.lost_r || (u_dut.occ_b_r <= OCC_W'(MAX_SKEW + 1)));
      // after the loss the two sides together hold at most one entry more than the leading side did
      h_occ_total : assert ((SKEW_W'(u_dut.occ_a_r) + SKEW_W'(u_dut.occ_b_r)) <= SKEW_W'(MAX_SKEW + 2));
      h_started_a : assert (u_dut.started_a_r == started_a_r);
      h_started_b : assert (u_dut.started_b_r == started_b_r);
`endif
`endif
`ifdef PROPS_INDEX
      // every entry carries its side's own cycle number, in order; a pair joins equal numbers
      p_index_a : assert (!o_a_valid || (o_index == out_count_a_r));
      p_index_b : assert (!o_b_valid || (o_index == out_count_b_r));
      p_pair_both_sides : assert (!o_pair || (o_valid && o_a_valid && o_b_valid));
      p_valid_has_side : assert (o_valid == (o_a_valid || o_b_valid));
`ifdef KIND_HELPERS
      h_pop_count_a : assert (u_dut.pop_count_a_r == out_count_a_r + COUNT_W'(o_a_valid));
      h_pop_count_b : assert (u_dut.pop_count_b_r == out_count_b_r + COUNT_W'(o_b_valid));
      h_index_a : assert (!o_a_valid || (o_index + INDEX_ONE == u_dut.pop_count_a_r));
      h_index_b : assert (!o_b_valid || (o_index + INDEX_ONE == u_dut.pop_count_b_r));
      h_pairs_equal : assert (u_dut.lost_r || (u_dut.pop_count_a_r == u_dut.pop_count_b_r));
`endif
`endif
`ifdef PROPS_DATA
      p_data_a :
      assert (!(o_a_valid && (o_index == i_magic_index))
                         || (seen_a_r && (o_a_data == seen_a_data_r) && (o_viol_a == seen_a_viol_r)));
      p_data_b :
      assert (!(o_b_valid && (o_index == i_magic_index))
                         || (seen_b_r && (o_b_data == seen_b_data_r) && (o_viol_b == seen_b_viol_r)));
`ifdef KIND_HELPERS
      h_push_count_a : assert (push_count_a_r == u_dut.pop_count_a_r + COUNT_W'(u_dut.occ_a_r));
      h_push_count_b : assert (push_count_b_r == u_dut.pop_count_b_r + COUNT_W'(u_dut.occ_b_r));
      h_head_a :
      assert ((u_dut.occ_a_r == '0) || ((u_dut.head_a_r.data == u_dut.fifo_a_mem[u_dut.rd_ptr_a_r].data)
                         && (u_dut.head_a_r.viol == u_dut.fifo_a_mem[u_dut.rd_ptr_a_r].viol)));
      h_head_b :
      assert ((u_dut.occ_b_r == '0) || ((u_dut.head_b_r.data == u_dut.fifo_b_mem[u_dut.rd_ptr_b_r].data)
                         && (u_dut.head_b_r.viol == u_dut.fifo_b_mem[u_dut.rd_ptr_b_r].viol)));
      h_ptr_a : assert (PTR_W'(u_dut.wr_ptr_a_r - u_dut.rd_ptr_a_r) == PTR_W'(u_dut.occ_a_r));
      h_ptr_b : assert (PTR_W'(u_dut.wr_ptr_b_r - u_dut.rd_ptr_b_r) == PTR_W'(u_dut.occ_b_r));
      h_watched_a :
      assert (!(magic_off_a < COUNT_W'(u_dut.occ_a_r))
                            || (seen_a_r && (u_dut.fifo_a_mem[magic_slot_a].data == seen_a_data_r)
                                && (u_dut.fifo_a_mem[magic_slot_a].viol == seen_a_viol_r)));
      h_watched_b :
      assert (!(magic_off_b < COUNT_W'(u_dut.occ_b_r))
                            || (seen_b_r && (u_dut.fifo_b_mem[magic_slot_b].data == seen_b_data_r)
                                && (u_dut.fifo_b_mem[magic_slot_b].viol == seen_b_viol_r)));
`endif
      p_absent_side_zero : assert ((o_a_valid || (o_a_data == '0)) && (o_b_valid || (o_b_data == '0)));
`endif
    end
  end

  // Covers: the depth reaches a loss either way, a full leading FIFO, a pair at the skew limit and a drain.
  always_comb begin
    if (!init_r) begin
      c_pair : cover (o_pair);
      c_pair_at_limit_pos : cover (o_pair && (o_skew == SKEW_FIELD_W'(MAX_SKEW)));
      c_pair_at_limit_neg : cover (o_pair && (o_skew == SKEW_FIELD_W'(-MAX_SKEW)));
      c_leading_fifo_peak : cover (!o_lost && (u_dut.occ_a_r == OCC_W'(MAX_SKEW + 1)));
      c_lost_a_leads : cover (o_lost_event && (dut_skew > SKEW_LIMIT_POS));
      c_lost_b_leads : cover (o_lost_event && (dut_skew < SKEW_LIMIT_NEG));
      c_a_first_while_b_waits : cover (lost_prev_r && o_a_valid && (occ_b_prev_r != '0));
      c_lost_entry_b : cover (lost_prev_r && o_b_valid);
`ifdef PROPS_DATA
      c_watched_pair : cover (o_pair && (o_index == i_magic_index) && (i_magic_index == COUNT_W'(MAX_SKEW)));
`endif
      c_drained : cover (lost_prev_r && o_b_valid && (u_dut.occ_a_r == '0) && (u_dut.occ_b_r == '0));
      // a run that ends with entries still waiting, which are then discarded
      c_run_end_with_entries : cover (armed_prev_r && !i_armed && !i_run_start && (u_dut.occ_a_r != '0));
    end
  end

endmodule
