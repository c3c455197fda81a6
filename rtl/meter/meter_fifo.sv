// kestrel-meter FIFO of whole entries in flops, first word fall-through: the head is readable while not empty.
// The writer checks o_full itself (the result unit drops a record that finds it full); a push while full or a
// pop while empty is ignored here and flagged by an assertion.
module meter_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_head,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic                       o_empty,
    output logic                       o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("meter_fifo: DEPTH must be a power of two, at least 2");
  end

  logic [  DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          push_ok;
  logic                          pop_ok;

  assign o_empty = count_r == '0;
  assign o_full  = count_r == COUNT_W'(DEPTH);
  assign push_ok = i_push && !o_full;
  assign pop_ok  = i_pop && !o_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push_ok) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (pop_ok) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_r + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  // Entry storage is data only; the count says which entries are live.
  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      entry_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_head  = entry_r[rd_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  // Never overflows: the occupancy stays within DEPTH, and the writer never pushes into a full FIFO.
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full));
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty));
  // The pointers and the count agree.
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  // The head does not change unless it is popped (an entry is written only into a free slot).
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_empty && !i_pop |=> $stable(o_head));
  // A push into a full FIFO is not taken: the count stays (DEPTH - 1 with a pop) and the head is kept.
  a_full_push_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full && i_push && !i_pop |=> o_full && $stable(
      o_head
  ));
  a_full_push_pop_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_full && i_push && i_pop |=> o_count == COUNT_W'(DEPTH - 1));
  // Order and occupancy against a shadow queue of the accepted entries: the count is the accepted pushes less
  // the accepted pops since reset, and the head is the oldest entry.
  logic        [WIDTH-1:0] shadow_q     [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_count;
  // Room and contents are judged on the occupancy before the edge: a push into a full FIFO is ignored even
  // with a pop in the same cycle.
  always_ff @(posedge i_clk) begin
    bit push_room;
    bit pop_entry;
    if (!i_rst_n) begin
      shadow_q.delete();
    end else begin
      push_room = shadow_q.size() < DEPTH;
      pop_entry = shadow_q.size() > 0;
      if (i_pop && pop_entry) begin
        void'(shadow_q.pop_front());
      end
      if (i_push && push_room) begin
        shadow_q.push_back(i_data);
      end
    end
  end
  always_comb begin
    shadow_count = shadow_q.size();
    shadow_head  = (shadow_q.size() > 0) ? shadow_q[0] : '0;
  end
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == int'(shadow_count));
  a_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_empty |-> o_head == shadow_head);
`endif

endmodule
