// Proof harness for meter_fifo: a queue reference of the specification (push written if not full, pop leaves
// the head if not empty). The FIFO never overflows (a push while full is not taken, the occupancy never
// exceeds DEPTH), the flags follow the count, and the head is always the oldest entry (data order).
module meter_fifo_props #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] o_head;
  logic [COUNT_W-1:0] o_count;
  logic               o_empty;
  logic               o_full;

  meter_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_head (o_head),
      .o_count(o_count),
      .o_empty(o_empty),
      .o_full (o_full)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0. Pushes while full and pops while empty are allowed here, to show
  // that the FIFO ignores them (the writer's own rule is checked in the writer, not here).
  // ------------------------------------------------------------------------------------------------
  logic init_r = 1'b1;  // formal only: marks step 0, the reset cycle

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification: the live entries oldest first, and their number
  // ------------------------------------------------------------------------------------------------
  logic [  WIDTH-1:0] ref_entry_r          [DEPTH];
  logic [COUNT_W-1:0] ref_count_r;
  logic               ref_push_taken;
  logic               ref_pop_taken;
  logic [COUNT_W-1:0] ref_count_after_pop;
  logic               past_valid_r;
  logic               prev_full_push_r;
  logic               prev_full_push_pop_r;
  logic [  WIDTH-1:0] prev_head_r;

  assign ref_push_taken = i_push && (ref_count_r != COUNT_FULL);
  assign ref_pop_taken = i_pop && (ref_count_r != '0);
  assign ref_count_after_pop = ref_count_r - (ref_pop_taken ? COUNT_ONE : '0);

  always_ff @(posedge i_clk) begin
    init_r               <= 1'b0;
    past_valid_r         <= !init_r;
    prev_full_push_r     <= o_full && i_push && !i_pop;
    prev_full_push_pop_r <= o_full && i_push && i_pop;
    prev_head_r          <= o_head;
    if (!i_rst_n) begin
      ref_count_r <= '0;
    end else begin
      ref_count_r <= ref_count_after_pop + (ref_push_taken ? COUNT_ONE : '0);
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (ref_push_taken && (COUNT_W'(slot) == ref_count_after_pop)) begin
          ref_entry_r[slot] <= i_data;
        end else if (ref_pop_taken) begin
          ref_entry_r[slot] <= (slot + 1 < DEPTH) ? ref_entry_r[(slot+1)%DEPTH] : ref_entry_r[slot];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // never overflows: occupancy within DEPTH, and exactly the reference's count
      p_count_bounded : assert (o_count <= COUNT_FULL);
      p_count : assert (o_count == ref_count_r);
      p_full : assert (o_full == (ref_count_r == COUNT_FULL));
      p_empty : assert (o_empty == (ref_count_r == '0));
      // no write accepted when full: the count stays at DEPTH (one less with a pop) and the head is kept
      if (past_valid_r) begin
        p_full_push_ignored : assert (!prev_full_push_r || (o_full && (o_head == prev_head_r)));
        p_full_push_pop_ignored : assert (!prev_full_push_pop_r || (o_count == COUNT_FULL - COUNT_ONE));
      end
      // data order: the head is the oldest live entry
      p_head_oldest : assert (o_empty || (o_head == ref_entry_r[0]));
    end
  end

`ifdef KIND_HELPERS
  // Helpers: the pointers agree with the count, and each live entry sits in its slot from the read pointer.
  logic [PTR_W-1:0] live_slot[DEPTH];
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    assign live_slot[slot] = u_dut.rd_ptr_r + PTR_W'(slot);
    always_comb begin
      if (!init_r) begin
        h_entry :
        assert (!(COUNT_W'(slot) < ref_count_r) || (u_dut.entry_r[live_slot[slot]] == ref_entry_r[slot]));
      end
    end
  end
  always_comb begin
    if (!init_r) begin
      h_count_range : assert (ref_count_r <= COUNT_FULL);
      h_pointers : assert (PTR_W'(u_dut.wr_ptr_r - u_dut.rd_ptr_r) == PTR_W'(ref_count_r));
    end
  end
`endif

  // Covers: full, a push refused while full, a simultaneous push and pop, drained after full.
  logic was_full_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) was_full_r <= 1'b0;
    else if (o_full) was_full_r <= 1'b1;
  end
  always_comb begin
    if (!init_r) begin
      c_full : cover (o_full);
      c_full_push : cover (o_full && i_push && !i_pop);
      c_push_pop : cover (i_push && i_pop && !o_empty && !o_full);
      c_drained_after_full : cover (was_full_r && o_empty);
      c_pop_empty : cover (o_empty && i_pop);
    end
  end

endmodule
