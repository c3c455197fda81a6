// kestrel-match skew aligner: pairs bus cycle n of side A with cycle n of side B through one small FIFO per
// side, tolerating up to MAX_SKEW cycles of lead or lag. Beyond that, alignment is lost for the rest of the
// run and both FIFOs drain as single-side entries (A first). Push in cycle t, pop in t+1, output in t+2.
module km_skew_aligner
  import km_pkg::*;
#(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned MAX_SKEW = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_run_start,
    input  logic                    i_armed,
    input  logic [       WIDTH-1:0] i_start_mask,
    input  logic [       WIDTH-1:0] i_start_value,
    input  logic                    i_a_valid,
    input  logic [       WIDTH-1:0] i_a_data,
    input  logic [     STAMP_W-1:0] i_a_stamp,
    input  logic                    i_a_viol,
    input  logic                    i_b_valid,
    input  logic [       WIDTH-1:0] i_b_data,
    input  logic [     STAMP_W-1:0] i_b_stamp,
    input  logic                    i_b_viol,
    output logic                    o_valid,
    output logic                    o_pair,
    output logic                    o_a_valid,
    output logic                    o_b_valid,
    output logic [       WIDTH-1:0] o_a_data,
    output logic [       WIDTH-1:0] o_b_data,
    output logic [     COUNT_W-1:0] o_index,
    output logic [SKEW_FIELD_W-1:0] o_skew,
    output logic [     DELTA_W-1:0] o_delta,
    output logic                    o_viol_a,
    output logic                    o_viol_b,
    output logic                    o_lost_entry,
    output logic                    o_started_a,
    output logic                    o_started_b,
    output logic                    o_lost,
    output logic                    o_lost_event,
    output logic [      SKEW_W-1:0] o_skew_now,
    output logic [      SKEW_W-1:0] o_skew_min,
    output logic [      SKEW_W-1:0] o_skew_max
);

  // While aligned the leading side holds at most MAX_SKEW+1 entries; a power of two lets the pointers wrap
  // freely.
  localparam int unsigned FIFO_DEPTH = 2 ** $clog2(MAX_SKEW + 1);
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned OCC_W = PTR_W + 1;
  localparam logic [OCC_W-1:0] OCC_EMPTY = '0;
  localparam logic [OCC_W-1:0] OCC_ONE = OCC_W'(1);
  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(FIFO_DEPTH);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);
  localparam logic [COUNT_W-1:0] INDEX_ONE = COUNT_W'(1);

  // skew counter saturates symmetrically at +/-127
  localparam logic signed [SKEW_W-1:0] SKEW_ZERO = '0;
  localparam logic signed [SKEW_W-1:0] SKEW_ONE = SKEW_W'(1);
  localparam logic signed [SKEW_W-1:0] SKEW_SAT_MAX = SKEW_W'((2 ** (SKEW_W - 1)) - 1);
  localparam logic signed [SKEW_W-1:0] SKEW_SAT_MIN = -SKEW_SAT_MAX;
  localparam logic signed [SKEW_W-1:0] SKEW_LIMIT_POS = SKEW_W'(MAX_SKEW);
  localparam logic signed [SKEW_W-1:0] SKEW_LIMIT_NEG = -SKEW_LIMIT_POS;
  // record skew field: signed SKEW_FIELD_W bits
  localparam logic signed [SKEW_W-1:0] FIELD_MAX = SKEW_W'((2 ** (SKEW_FIELD_W - 1)) - 1);
  localparam logic signed [SKEW_W-1:0] FIELD_MIN = -(FIELD_MAX + SKEW_ONE);
  // record delta field: signed DELTA_W bits
  localparam logic [DELTA_W-1:0] DELTA_POS_SAT = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam logic [DELTA_W-1:0] DELTA_NEG_SAT = {1'b1, {(DELTA_W - 1) {1'b0}}};
  localparam int unsigned DELTA_CHECK_W = STAMP_W - DELTA_W + 1;  // bits that must agree to fit DELTA_W

  typedef struct packed {
    logic [WIDTH-1:0]         data;
    logic [STAMP_W-1:0]       stamp;
    logic                     viol;
    logic signed [SKEW_W-1:0] skew;   // skew just after this entry's push
  } entry_t;

  // Saturate the 8-bit skew to the record's 4-bit signed field.
  function automatic logic [SKEW_FIELD_W-1:0] sat_skew_field(input logic signed [SKEW_W-1:0] skew);
    logic [SKEW_FIELD_W-1:0] field;
    if (skew > FIELD_MAX) field = FIELD_MAX[SKEW_FIELD_W-1:0];
    else if (skew < FIELD_MIN) field = FIELD_MIN[SKEW_FIELD_W-1:0];
    else field = skew[SKEW_FIELD_W-1:0];
    return field;
  endfunction

  // Strobe-time delta B - A modulo 2^STAMP_W read as signed, saturated to DELTA_W bits. The range check only
  // looks at whether the top bits agree, so no second carry chain follows the subtract.
  function automatic logic [DELTA_W-1:0] sat_delta(input logic [STAMP_W-1:0] stamp_a,
                                                   input logic [STAMP_W-1:0] stamp_b);
    logic [STAMP_W-1:0] diff;
    logic [DELTA_CHECK_W-1:0] top;
    logic [DELTA_W-1:0] delta;
    diff = stamp_b - stamp_a;
    top  = diff[STAMP_W-1:DELTA_W-1];
    if ((top == '0) || (top == '1)) delta = diff[DELTA_W-1:0];
    else if (diff[STAMP_W-1]) delta = DELTA_NEG_SAT;
    else delta = DELTA_POS_SAT;
    return delta;
  endfunction

  // ------------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------------
  logic                           started_a_r;
  logic                           started_b_r;
  logic                           lost_r;
  logic                           lost_event_r;
  logic signed [      SKEW_W-1:0] skew_r;
  logic signed [      SKEW_W-1:0] skew_min_r;
  logic signed [      SKEW_W-1:0] skew_max_r;
  // FIFO A and FIFO B: occupancy counters, pointers, storage and a registered copy of the head entry so the
  // pop stage starts from flops instead of the storage read mux
  logic        [       OCC_W-1:0] occ_a_r;
  logic        [       OCC_W-1:0] occ_b_r;
  logic        [       PTR_W-1:0] rd_ptr_a_r;
  logic        [       PTR_W-1:0] rd_ptr_b_r;
  logic        [       PTR_W-1:0] wr_ptr_a_r;
  logic        [       PTR_W-1:0] wr_ptr_b_r;
  entry_t                         fifo_a_mem         [FIFO_DEPTH];
  entry_t                         fifo_b_mem         [FIFO_DEPTH];
  entry_t                         head_a_r;
  entry_t                         head_b_r;
  logic        [     COUNT_W-1:0] pop_count_a_r;
  logic        [     COUNT_W-1:0] pop_count_b_r;
  // registered output entry
  logic                           out_valid_r;
  logic                           out_pair_r;
  logic                           out_a_valid_r;
  logic                           out_b_valid_r;
  logic        [       WIDTH-1:0] out_a_data_r;
  logic        [       WIDTH-1:0] out_b_data_r;
  logic        [     COUNT_W-1:0] out_index_r;
  logic        [SKEW_FIELD_W-1:0] out_skew_r;
  logic        [     DELTA_W-1:0] out_delta_r;
  logic                           out_viol_a_r;
  logic                           out_viol_b_r;
  logic                           out_lost_entry_r;

  // next state
  logic                           started_a_nxt;
  logic                           started_b_nxt;
  logic                           lost_nxt;
  logic                           lost_event_nxt;
  logic signed [      SKEW_W-1:0] skew_nxt;
  logic signed [      SKEW_W-1:0] skew_min_nxt;
  logic signed [      SKEW_W-1:0] skew_max_nxt;
  logic        [       OCC_W-1:0] occ_a_nxt;
  logic        [       OCC_W-1:0] occ_b_nxt;
  logic        [       PTR_W-1:0] rd_ptr_a_nxt;
  logic        [       PTR_W-1:0] rd_ptr_b_nxt;
  logic        [       PTR_W-1:0] wr_ptr_a_nxt;
  logic        [       PTR_W-1:0] wr_ptr_b_nxt;
  entry_t                         head_a_nxt;
  entry_t                         head_b_nxt;
  logic        [     COUNT_W-1:0] pop_count_a_nxt;
  logic        [     COUNT_W-1:0] pop_count_b_nxt;
  logic                           out_valid_nxt;
  logic                           out_pair_nxt;
  logic                           out_a_valid_nxt;
  logic                           out_b_valid_nxt;
  logic        [       WIDTH-1:0] out_a_data_nxt;
  logic        [       WIDTH-1:0] out_b_data_nxt;
  logic        [     COUNT_W-1:0] out_index_nxt;
  logic        [SKEW_FIELD_W-1:0] out_skew_nxt;
  logic        [     DELTA_W-1:0] out_delta_nxt;
  logic                           out_viol_a_nxt;
  logic                           out_viol_b_nxt;
  logic                           out_lost_entry_nxt;

  // push side
  logic                           start_match_a;
  logic                           start_match_b;
  logic                           push_a;
  logic                           push_b;
  logic                           write_a;
  logic                           write_b;
  entry_t                         push_entry_a;
  entry_t                         push_entry_b;
  logic                           skew_beyond;
  logic                           lose_now;
  // pop side, decided from the state at the start of the cycle
  logic                           nonempty_a;
  logic                           nonempty_b;
  logic                           pop_pair;
  logic                           pop_a;
  logic                           pop_b;
  logic signed [      SKEW_W-1:0] pair_skew;

  // ------------------------------------------------------------------------------------------------
  // Start pattern and pushes. Nothing enters while not armed; the arm cycle itself only clears.
  // ------------------------------------------------------------------------------------------------
  assign start_match_a = ((i_a_data ^ i_start_value) & i_start_mask) == '0;
  assign start_match_b = ((i_b_data ^ i_start_value) & i_start_mask) == '0;
  assign push_a        = i_armed && !i_run_start && i_a_valid && (started_a_r || start_match_a);
  assign push_b        = i_armed && !i_run_start && i_b_valid && (started_b_r || start_match_b);

  // Skew = count_A - count_B after this cycle's pushes, saturating.
  always_comb begin
    skew_nxt = skew_r;
    if (push_a && !push_b && (skew_r != SKEW_SAT_MAX)) skew_nxt = skew_r + SKEW_ONE;
    else if (push_b && !push_a && (skew_r != SKEW_SAT_MIN)) skew_nxt = skew_r - SKEW_ONE;
    if (i_run_start) skew_nxt = '0;
  end

  // The skew moves by one at most per cycle, so while aligned the first step past MAX_SKEW is the one that
  // reaches |skew| = MAX_SKEW+1: that push loses alignment and is still stored.
  assign skew_beyond = (skew_nxt > SKEW_LIMIT_POS) || (skew_nxt < SKEW_LIMIT_NEG);
  assign lose_now = !lost_r && skew_beyond;

  always_comb begin
    push_entry_a.data  = i_a_data;
    push_entry_a.stamp = i_a_stamp;
    push_entry_a.viol  = i_a_viol;
    push_entry_a.skew  = skew_nxt;
    push_entry_b.data  = i_b_data;
    push_entry_b.stamp = i_b_stamp;
    push_entry_b.viol  = i_b_viol;
    push_entry_b.skew  = skew_nxt;
  end

  // ------------------------------------------------------------------------------------------------
  // Pops: aligned -> a pair when both heads are present; lost -> A first, else B. Only while armed: at the
  // run end the entries still waiting are discarded (they never leave, and the next arm cycle empties the
  // FIFOs), so the results are final from the first idle cycle.
  // ------------------------------------------------------------------------------------------------
  assign nonempty_a = occ_a_r != OCC_EMPTY;
  assign nonempty_b = occ_b_r != OCC_EMPTY;
  assign pop_pair   = i_armed && !lost_r && nonempty_a && nonempty_b;
  assign pop_a      = pop_pair || (i_armed && lost_r && nonempty_a);
  assign pop_b      = pop_pair || (i_armed && lost_r && !nonempty_a && nonempty_b);

  // A storage write only happens with room. While aligned a full FIFO always pops in the same cycle (the
  // other side then holds an entry), so a refused push can only follow a loss with an over-rate input; the
  // assertion below reports it.
  assign write_a    = push_a && ((occ_a_r != OCC_FULL) || pop_a);
  assign write_b    = push_b && ((occ_b_r != OCC_FULL) || pop_b);

  // The pair's skew is the one stored by the later of its two pushes.
  assign pair_skew  = (head_a_r.skew <= SKEW_ZERO) ? head_a_r.skew : head_b_r.skew;

  always_comb begin
    occ_a_nxt    = occ_a_r + OCC_W'(write_a) - OCC_W'(pop_a);
    occ_b_nxt    = occ_b_r + OCC_W'(write_b) - OCC_W'(pop_b);
    wr_ptr_a_nxt = wr_ptr_a_r + PTR_W'(write_a);
    wr_ptr_b_nxt = wr_ptr_b_r + PTR_W'(write_b);
    rd_ptr_a_nxt = rd_ptr_a_r + PTR_W'(pop_a);
    rd_ptr_b_nxt = rd_ptr_b_r + PTR_W'(pop_b);

    // head copy: the incoming entry when it becomes the only one, the next stored entry after a pop
    head_a_nxt   = head_a_r;
    if (write_a && ((occ_a_r == OCC_EMPTY) || (pop_a && (occ_a_r == OCC_ONE)))) head_a_nxt = push_entry_a;
    else if (pop_a) head_a_nxt = fifo_a_mem[rd_ptr_a_r+PTR_ONE];
    head_b_nxt = head_b_r;
    if (write_b && ((occ_b_r == OCC_EMPTY) || (pop_b && (occ_b_r == OCC_ONE)))) head_b_nxt = push_entry_b;
    else if (pop_b) head_b_nxt = fifo_b_mem[rd_ptr_b_r+PTR_ONE];

    // a side's cycle number is the count of its entries popped before it; wraps like a cycle stamp
    pop_count_a_nxt    = pop_count_a_r + COUNT_W'(pop_a);
    pop_count_b_nxt    = pop_count_b_r + COUNT_W'(pop_b);

    out_valid_nxt      = pop_a || pop_b;
    out_pair_nxt       = pop_pair;
    out_a_valid_nxt    = pop_a;
    out_b_valid_nxt    = pop_b;
    out_a_data_nxt     = pop_a ? head_a_r.data : '0;
    out_b_data_nxt     = pop_b ? head_b_r.data : '0;
    out_index_nxt      = pop_a ? pop_count_a_r : (pop_b ? pop_count_b_r : '0);
    out_viol_a_nxt     = pop_a && head_a_r.viol;
    out_viol_b_nxt     = pop_b && head_b_r.viol;
    out_lost_entry_nxt = (pop_a || pop_b) && lost_r;
    if (pop_pair) out_skew_nxt = sat_skew_field(pair_skew);
    else if (pop_a) out_skew_nxt = sat_skew_field(head_a_r.skew);
    else if (pop_b) out_skew_nxt = sat_skew_field(head_b_r.skew);
    else out_skew_nxt = '0;
    out_delta_nxt = pop_pair ? sat_delta(head_a_r.stamp, head_b_r.stamp) : '0;

    started_a_nxt = started_a_r || push_a;
    started_b_nxt = started_b_r || push_b;
    lost_nxt = lost_r || lose_now;
    lost_event_nxt = lose_now;
    skew_min_nxt = (skew_nxt < skew_min_r) ? skew_nxt : skew_min_r;
    skew_max_nxt = (skew_nxt > skew_max_r) ? skew_nxt : skew_max_r;

    // The arm cycle starts a new run from empty FIFOs and zero counts.
    if (i_run_start) begin
      occ_a_nxt          = '0;
      occ_b_nxt          = '0;
      wr_ptr_a_nxt       = '0;
      wr_ptr_b_nxt       = '0;
      rd_ptr_a_nxt       = '0;
      rd_ptr_b_nxt       = '0;
      pop_count_a_nxt    = '0;
      pop_count_b_nxt    = '0;
      out_valid_nxt      = 1'b0;
      out_pair_nxt       = 1'b0;
      out_a_valid_nxt    = 1'b0;
      out_b_valid_nxt    = 1'b0;
      out_a_data_nxt     = '0;
      out_b_data_nxt     = '0;
      out_index_nxt      = '0;
      out_skew_nxt       = '0;
      out_delta_nxt      = '0;
      out_viol_a_nxt     = 1'b0;
      out_viol_b_nxt     = 1'b0;
      out_lost_entry_nxt = 1'b0;
      started_a_nxt      = 1'b0;
      started_b_nxt      = 1'b0;
      lost_nxt           = 1'b0;
      lost_event_nxt     = 1'b0;
      skew_min_nxt       = '0;
      skew_max_nxt       = '0;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_a_r          <= '0;
      occ_b_r          <= '0;
      wr_ptr_a_r       <= '0;
      wr_ptr_b_r       <= '0;
      rd_ptr_a_r       <= '0;
      rd_ptr_b_r       <= '0;
      pop_count_a_r    <= '0;
      pop_count_b_r    <= '0;
      out_valid_r      <= 1'b0;
      out_pair_r       <= 1'b0;
      out_a_valid_r    <= 1'b0;
      out_b_valid_r    <= 1'b0;
      out_a_data_r     <= '0;
      out_b_data_r     <= '0;
      out_index_r      <= '0;
      out_skew_r       <= '0;
      out_delta_r      <= '0;
      out_viol_a_r     <= 1'b0;
      out_viol_b_r     <= 1'b0;
      out_lost_entry_r <= 1'b0;
      started_a_r      <= 1'b0;
      started_b_r      <= 1'b0;
      lost_r           <= 1'b0;
      lost_event_r     <= 1'b0;
      skew_r           <= '0;
      skew_min_r       <= '0;
      skew_max_r       <= '0;
    end else begin
      occ_a_r          <= occ_a_nxt;
      occ_b_r          <= occ_b_nxt;
      wr_ptr_a_r       <= wr_ptr_a_nxt;
      wr_ptr_b_r       <= wr_ptr_b_nxt;
      rd_ptr_a_r       <= rd_ptr_a_nxt;
      rd_ptr_b_r       <= rd_ptr_b_nxt;
      pop_count_a_r    <= pop_count_a_nxt;
      pop_count_b_r    <= pop_count_b_nxt;
      out_valid_r      <= out_valid_nxt;
      out_pair_r       <= out_pair_nxt;
      out_a_valid_r    <= out_a_valid_nxt;
      out_b_valid_r    <= out_b_valid_nxt;
      out_a_data_r     <= out_a_data_nxt;
      out_b_data_r     <= out_b_data_nxt;
      out_index_r      <= out_index_nxt;
      out_skew_r       <= out_skew_nxt;
      out_delta_r      <= out_delta_nxt;
      out_viol_a_r     <= out_viol_a_nxt;
      out_viol_b_r     <= out_viol_b_nxt;
      out_lost_entry_r <= out_lost_entry_nxt;
      started_a_r      <= started_a_nxt;
      started_b_r      <= started_b_nxt;
      lost_r           <= lost_nxt;
      lost_event_r     <= lost_event_nxt;
      skew_r           <= skew_nxt;
      skew_min_r       <= skew_min_nxt;
      skew_max_r       <= skew_max_nxt;
    end
  end

  // FIFO storage and head copies are data path: only meaningful under the occupancy counters, not reset.
  always_ff @(posedge i_clk) begin
    if (write_a) fifo_a_mem[wr_ptr_a_r] <= push_entry_a;
    if (write_b) fifo_b_mem[wr_ptr_b_r] <= push_entry_b;
    head_a_r <= head_a_nxt;
    head_b_r <= head_b_nxt;
  end

  assign o_valid      = out_valid_r;
  assign o_pair       = out_pair_r;
  assign o_a_valid    = out_a_valid_r;
  assign o_b_valid    = out_b_valid_r;
  assign o_a_data     = out_a_data_r;
  assign o_b_data     = out_b_data_r;
  assign o_index      = out_index_r;
  assign o_skew       = out_skew_r;
  assign o_delta      = out_delta_r;
  assign o_viol_a     = out_viol_a_r;
  assign o_viol_b     = out_viol_b_r;
  assign o_lost_entry = out_lost_entry_r;
  assign o_started_a  = started_a_r;
  assign o_started_b  = started_b_r;
  assign o_lost       = lost_r;
  assign o_lost_event = lost_event_r;
  assign o_skew_now   = skew_r;
  assign o_skew_min   = skew_min_r;
  assign o_skew_max   = skew_max_r;

  // ------------------------------------------------------------------------------------------------
  // Invariants
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic signed [ SKEW_W-1:0] sva_occ_diff;
  logic        [COUNT_W-1:0] sva_next_pair_index_r;

  assign sva_occ_diff = SKEW_W'(occ_a_r) - SKEW_W'(occ_b_r);

  // expected index of the next pair: pairs are numbered 0, 1, 2, ... within a run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sva_next_pair_index_r <= '0;
    else if (i_run_start) sva_next_pair_index_r <= '0;
    else if (out_valid_r && out_pair_r) sva_next_pair_index_r <= out_index_r + INDEX_ONE;
  end

  // while aligned the skew stays within the tolerance
  a_skew_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !lost_r |-> ((skew_r <= SKEW_LIMIT_POS) && (skew_r >= SKEW_LIMIT_NEG)));
  // pointer helper: while aligned every pop is a pair, so the occupancy difference is the skew
  a_occ_diff_is_skew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lost_r |-> (sva_occ_diff == skew_r));
  a_occ_a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_a_r <= OCC_FULL);
  a_occ_b_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_b_r <= OCC_FULL);
  a_ptr_a_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_ptr_a_r - rd_ptr_a_r) == occ_a_r[PTR_W-1:0]);
  a_ptr_b_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_ptr_b_r - rd_ptr_b_r) == occ_b_r[PTR_W-1:0]);
  // no push into a full FIFO, no pop from an empty one
  a_no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_a |-> ((occ_a_r != OCC_FULL) || pop_a));
  a_no_overflow_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_b |-> ((occ_b_r != OCC_FULL) || pop_b));
  a_no_underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_a |-> nonempty_a);
  a_no_underflow_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_b |-> nonempty_b);
  // the registered head is the stored head entry
  a_head_a_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nonempty_a |-> (head_a_r == fifo_a_mem[rd_ptr_a_r]));
  a_head_b_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nonempty_b |-> (head_b_r == fifo_b_mem[rd_ptr_b_r]));
  // pairs join equal cycle numbers and leave in index order
  a_pair_same_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_pair |-> (pop_count_a_r == pop_count_b_r));
  a_pair_index_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_valid_r && out_pair_r) |-> (out_index_r == sva_next_pair_index_r));
  // after the loss no pair (and so no mismatch) is produced
  a_no_pair_pop_when_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r |-> !pop_pair);
  a_no_pair_out_when_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r |=> !out_pair_r);
  a_pair_not_lost_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_pair_r |-> !out_lost_entry_r);
  // lost is sticky until the next run start; the event marks its first cycle
  a_lost_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lost_r && !i_run_start) |=> lost_r);
  a_lost_event_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_event_r == (lost_r && !$past(lost_r)));
  a_started_a_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (started_a_r && !i_run_start) |=> started_a_r);
  a_started_b_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (started_b_r && !i_run_start) |=> started_b_r);
  a_no_push_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed |-> (!push_a && !push_b));
  // output flags agree with each other
  a_pair_both_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair |-> (o_valid && o_a_valid && o_b_valid));
  a_valid_has_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_a_valid || o_b_valid));
  a_single_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !o_pair) |-> (o_a_valid != o_b_valid));
  a_single_no_delta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pair |-> (o_delta == '0));
  a_skew_min_max_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skew_min_r <= skew_r) && (skew_r <= skew_max_r) && (skew_min_r <= SKEW_ZERO) &&
    (skew_max_r >= SKEW_ZERO));
  // pops: a pair whenever both sides wait while aligned; after the loss A first, else B
  a_pair_when_both_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && !i_run_start && !lost_r && nonempty_a && nonempty_b |=> o_pair);
  a_drain_a_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && !i_run_start && lost_r && nonempty_a |=> o_a_valid && !o_b_valid);
  a_drain_b_when_a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && !i_run_start && lost_r && !nonempty_a && nonempty_b |=> o_b_valid && !o_a_valid);
  // Run end: from the first idle cycle nothing is pushed or popped, nothing leaves after the entry popped in
  // the last armed cycle, and STARTED, ALIGN_LOST and the skew figures hold until the next arm cycle.
  a_no_pop_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed |-> (!pop_a && !pop_b));
  a_no_output_after_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed |=> !o_valid);
  a_results_hold_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed && !i_run_start |=> $stable(
      started_a_r
  ) && $stable(
      started_b_r
  ) && $stable(
      lost_r
  ) && $stable(
      skew_r
  ) && $stable(
      skew_min_r
  ) && $stable(
      skew_max_r
  ) && !lost_event_r);
  // entries that leave after the loss are single-side and marked as lost entries
  a_lost_entry_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lost_r |=> (o_lost_entry == o_valid) && !(o_a_valid && o_b_valid));
  // every entry carries its own side's cycle number
  a_index_a_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_a_valid |-> (o_index + INDEX_ONE) == pop_count_a_r);
  a_index_b_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_b_valid |-> (o_index + INDEX_ONE) == pop_count_b_r);
  // Test-plan cover points: skew of exactly MAX_SKEW either way while aligned, then the loss either way.
  c_skew_max_a_leads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !lost_r && (skew_r == SKEW_LIMIT_POS));
  c_skew_max_b_leads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !lost_r && (skew_r == SKEW_LIMIT_NEG));
  c_lost_a_leads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lose_now && (skew_nxt > SKEW_ZERO));
  c_lost_b_leads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lose_now && (skew_nxt < SKEW_ZERO));
  c_drain_after_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost_r && nonempty_a && nonempty_b);
`endif

endmodule
