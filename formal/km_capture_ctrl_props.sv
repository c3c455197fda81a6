// Proof harness for km_capture_ctrl: the harness marks which ring slots hold unread records (the pre-trigger
// part from the trigger on, then every post-trigger write) from the specification and the SRAM port alone, and
// checks that no write reaches an unread slot, that reads fetch unread slots oldest first, and the ring order.
module km_capture_ctrl_props
  import km_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_run_start,
    input logic                  i_armed,
    input logic                  i_trigger,
    input logic                  i_timeout,
    input logic                  i_disarm,
    input logic [          15:0] i_pre_trig,
    input logic [POST_LEN_W-1:0] i_post_len,
    input logic                  i_rec_valid,
    input logic [  RECORD_W-1:0] i_record,
    input logic                  i_rd_req
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = ADDR_W + 1;
  localparam logic [ADDR_W-1:0] ADDR_ONE = ADDR_W'(1);
  localparam logic [HELD_W-1:0] HELD_ONE = HELD_W'(1);
  localparam logic [15:0] PRE_TRIG_LEGAL_MAX = 16'(DEPTH - 1);
  localparam logic [1:0] CAP_PRE_CODE = 2'd1;  // encoding of the unit's PRE state, for a helper only

  logic                         o_rd_grant;
  logic                         o_rd_avail;
  logic                         o_ram_ce;
  logic                         o_ram_we;
  logic        [    ADDR_W-1:0] o_ram_addr;
  logic        [  RECORD_W-1:0] o_ram_wdata;
  logic                         o_triggered;
  logic                         o_capturing;
  logic                         o_done;
  logic                         o_done_pulse;
  end_reason_e                  o_end_reason;
  logic        [          15:0] o_pre_count;
  logic        [POST_LEN_W-1:0] o_post_count;

  km_capture_ctrl #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run_start (i_run_start),
      .i_armed     (i_armed),
      .i_trigger   (i_trigger),
      .i_timeout   (i_timeout),
      .i_disarm    (i_disarm),
      .i_pre_trig  (i_pre_trig),
      .i_post_len  (i_post_len),
      .i_rec_valid (i_rec_valid),
      .i_record    (i_record),
      .i_rd_req    (i_rd_req),
      .o_rd_grant  (o_rd_grant),
      .o_rd_avail  (o_rd_avail),
      .o_ram_ce    (o_ram_ce),
      .o_ram_we    (o_ram_we),
      .o_ram_addr  (o_ram_addr),
      .o_ram_wdata (o_ram_wdata),
      .o_triggered (o_triggered),
      .o_capturing (o_capturing),
      .o_done      (o_done),
      .o_done_pulse(o_done_pulse),
      .o_end_reason(o_end_reason),
      .o_pre_count (o_pre_count),
      .o_post_count(o_post_count)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0; PRE_TRIG legal; PRE_TRIG and POST_LEN static while armed; the trigger,
  // timeout, disarm, records and read requests are free.
  // ------------------------------------------------------------------------------------------------
  logic                  init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic [          15:0] pre_trig_prev_r;
  logic [POST_LEN_W-1:0] post_len_prev_r;

  always_ff @(posedge i_clk) begin
    init_r          <= 1'b0;
    pre_trig_prev_r <= i_pre_trig;
    post_len_prev_r <= i_post_len;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (i_pre_trig <= PRE_TRIG_LEGAL_MAX);
    if (!init_r && i_armed) begin
      assume (i_pre_trig == pre_trig_prev_r);
      assume (i_post_len == post_len_prev_r);
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Reference: the pre-trigger phase, the write pointer, the records held before the trigger
  // (min(PRE_TRIG, written)), the unread slots and the read pointer.
  // ------------------------------------------------------------------------------------------------
  logic              pre_r;
  logic              trigger_cycle;
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [HELD_W-1:0] held_r;
  logic [ DEPTH-1:0] unread_r;
  logic [ DEPTH-1:0] unread_pre;
  logic [ DEPTH-1:0] unread_nxt;
  logic [HELD_W-1:0] unread_count;

  assign trigger_cycle = pre_r && !i_run_start && i_armed && !i_disarm && i_trigger;

  always_comb begin
    // in the trigger cycle the held records become the pre-trigger part
    unread_pre = unread_r;
    if (trigger_cycle) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (HELD_W'(ADDR_W'(wr_ptr_r - ADDR_W'(slot))) <= held_r && (ADDR_W'(wr_ptr_r - ADDR_W'(slot)) != '0))
          unread_pre[slot] = 1'b1;
      end
    end
    unread_nxt = unread_pre;
    if (o_rd_grant) unread_nxt[o_ram_addr] = 1'b0;
    if (o_ram_we && (trigger_cycle || o_triggered)) unread_nxt[o_ram_addr] = 1'b1;
  end

  always_comb begin
    unread_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) unread_count = unread_count + HELD_W'(unread_r[slot]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_r    <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      held_r   <= '0;
      unread_r <= '0;
    end else if (i_run_start) begin
      pre_r    <= 1'b1;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      held_r   <= '0;
      unread_r <= '0;
    end else begin
      if (!i_armed || i_disarm || i_trigger) pre_r <= 1'b0;
      if (o_ram_we) wr_ptr_r <= wr_ptr_r + ADDR_ONE;
      if (pre_r && !trigger_cycle && o_ram_we && (held_r < HELD_W'(i_pre_trig))) held_r <= held_r + HELD_ONE;
      if (trigger_cycle) rd_ptr_r <= wr_ptr_r - ADDR_W'(held_r) + ADDR_W'(o_rd_grant);
      else if (o_rd_grant) rd_ptr_r <= rd_ptr_r + ADDR_ONE;
      unread_r <= unread_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // all pre-trigger records stay intact: from the trigger on no write reaches an unread slot
      p_no_write_on_unread : assert (!(o_ram_we && (trigger_cycle || o_triggered) && unread_pre[o_ram_addr]));
      // records are written in ring order; before the trigger every presented record is written
      p_write_ring_order : assert (!o_ram_we || (o_ram_addr == wr_ptr_r));
      p_pre_writes_all :
      assert (!(pre_r && !i_run_start && i_armed && !i_disarm && !i_trigger && i_rec_valid) || o_ram_we);
      // reads fetch unread records only, oldest first, never with a write
      p_read_unread : assert (!o_rd_grant || unread_r[o_ram_addr]);
      p_read_oldest_first : assert (!(o_rd_grant && o_triggered) || (o_ram_addr == rd_ptr_r));
      p_read_after_trigger : assert (!o_rd_grant || o_triggered);
      p_port_exclusive : assert (!(o_ram_we && o_rd_grant));
      p_ram_ce : assert (o_ram_ce == (o_ram_we || o_rd_grant));
      // the readout sees exactly the unread records
      p_rd_avail : assert (o_rd_avail == (unread_r != '0));
      // writes only while the capture is open, and before the trigger only while armed
      p_writes_only_open : assert (!o_ram_we || o_capturing);
      p_pre_writes_armed : assert (!(o_ram_we && !o_triggered) || i_armed);
      p_done_not_capturing : assert (!(o_done && o_capturing));
`ifdef KIND_HELPERS
      h_wr_ptr : assert (!(pre_r || o_triggered) || (u_dut.wr_ptr_r == wr_ptr_r));
      h_held : assert (!pre_r || (HELD_W'(u_dut.held_r) == held_r));
      h_held_bound : assert (!(pre_r && i_armed) || (held_r <= HELD_W'(i_pre_trig)));
      h_pre_state : assert (pre_r == (u_dut.state_r == CAP_PRE_CODE));
      h_unread_count : assert (!o_triggered || (u_dut.unread_r == unread_count));
      h_rd_ptr : assert (!o_triggered || (u_dut.rd_ptr_r == rd_ptr_r));
      // helper: the write pointer is just past the unread run
      h_ring : assert (!o_triggered || (ADDR_W'(wr_ptr_r - rd_ptr_r) == ADDR_W'(unread_count)));
      h_no_unread_before_trigger : assert (o_triggered || (unread_r == '0));
`endif
    end
  end

`ifdef KIND_HELPERS
  // helper: from the trigger on the unread slots are the run of unread_count slots from the read pointer
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_unread_range
    always_comb begin
      if (!init_r && o_triggered) begin
        h_unread_range :
        assert (unread_r[slot] == (HELD_W'(ADDR_W'(ADDR_W'(slot) - rd_ptr_r)) < unread_count));
      end
    end
  end
`endif

  // Covers: a full pre-trigger part, a wrap after the trigger, an overflow stop, a POST_LEN end, a read.
  always_comb begin
    if (!init_r) begin
      c_full_pre_part : cover (trigger_cycle && (held_r == HELD_W'(DEPTH - 1)));
      c_ring_full : cover (o_triggered && (unread_r == '1));
      c_overflow_end : cover (o_done_pulse && (o_end_reason == END_OVERFLOW));
      c_post_len_end : cover (o_done_pulse && (o_end_reason == END_POST_LEN) && (o_post_count > 16'd2));
      c_read_pre_part : cover (o_rd_grant && (o_pre_count != '0));
      c_wrap_after_trigger : cover (o_ram_we && o_triggered && (o_ram_addr == '0) && (o_pre_count != '0));
    end
  end

endmodule
