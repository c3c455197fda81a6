// kestrel-match capture ring: a pre/post-trigger trace of records in one single-port SRAM.
// Before the trigger the ring overwrites its oldest record freely; from the trigger on every unread record is
// protected, and the capture ends on POST_LEN, overflow, timeout or disarm. Capture writes own the SRAM port;
// readout reads take the cycles without a write.
module km_capture_ctrl
  import km_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_run_start,
    input  logic                            i_armed,
    input  logic                            i_trigger,
    input  logic                            i_timeout,
    input  logic                            i_disarm,
    input  logic        [             15:0] i_pre_trig,
    input  logic        [   POST_LEN_W-1:0] i_post_len,
    input  logic                            i_rec_valid,
    input  logic        [     RECORD_W-1:0] i_record,
    input  logic                            i_rd_req,
    output logic                            o_rd_grant,
    output logic                            o_rd_avail,
    output logic                            o_ram_ce,
    output logic                            o_ram_we,
    output logic        [$clog2(DEPTH)-1:0] o_ram_addr,
    output logic        [     RECORD_W-1:0] o_ram_wdata,
    output logic                            o_triggered,
    output logic                            o_capturing,
    output logic                            o_done,
    output logic                            o_done_pulse,
    output end_reason_e                     o_end_reason,
    output logic        [             15:0] o_pre_count,
    output logic        [   POST_LEN_W-1:0] o_post_count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned UNREAD_W = ADDR_W + 1;  // unread records, 0..DEPTH
  localparam int unsigned PRE_TRIG_W = 16;  // PRE_TRIG and PRE_COUNT register fields
  localparam logic [UNREAD_W-1:0] UNREAD_FULL = UNREAD_W'(DEPTH);
  // PRE_TRIG is at most DEPTH-1 so the trigger record always fits; the held count never exceeds that either.
  localparam logic [ADDR_W-1:0] HELD_MAX = ADDR_W'(DEPTH - 1);
  localparam int unsigned TRIGGER_BIT = REC_FLAGS_LSB + FLAG_TRIGGER;

  // PRE: armed, before the trigger. POST: triggered, still writing. DONE: ended after a trigger, readout drains.
  // IDLE: no capture (after reset, or closed by a disarm before the trigger).
  typedef enum logic [1:0] {
    CAP_IDLE = 2'd0,
    CAP_PRE  = 2'd1,
    CAP_POST = 2'd2,
    CAP_DONE = 2'd3
  } cap_state_e;

  cap_state_e                   state_r;
  cap_state_e                   state_nxt;
  logic        [    ADDR_W-1:0] wr_ptr_r;
  logic        [    ADDR_W-1:0] wr_ptr_nxt;
  logic        [    ADDR_W-1:0] rd_ptr_r;
  logic        [    ADDR_W-1:0] rd_ptr_nxt;
  logic        [  UNREAD_W-1:0] unread_r;
  logic        [  UNREAD_W-1:0] unread_nxt;
  logic        [    ADDR_W-1:0] held_r;
  logic        [    ADDR_W-1:0] held_nxt;
  logic        [PRE_TRIG_W-1:0] pre_count_r;
  logic        [PRE_TRIG_W-1:0] pre_count_nxt;
  logic        [POST_LEN_W-1:0] post_count_r;
  logic        [POST_LEN_W-1:0] post_count_nxt;
  end_reason_e                  end_reason_r;
  end_reason_e                  end_reason_nxt;
  logic                         done_pulse_r;
  logic                         done_pulse_nxt;

  logic                         write_en;
  logic                         trigger_flag;
  logic                         read_grant;
  logic                         triggered;
  logic                         ring_full;
  logic                         held_at_limit;
  logic                         post_len_zero;
  logic                         post_last;
  logic        [POST_LEN_W-1:0] post_len_m1;
  logic        [  RECORD_W-1:0] write_record;

  assign triggered = (state_r == CAP_POST) || (state_r == CAP_DONE);
  assign ring_full = (unread_r == UNREAD_FULL);
  assign held_at_limit = (PRE_TRIG_W'(held_r) >= i_pre_trig) || (held_r == HELD_MAX);
  assign post_len_zero = (i_post_len == '0);
  assign post_len_m1 = i_post_len - 1'b1;
  // The record being written now is the POST_LEN-th post-trigger record.
  assign post_last = (post_count_r == post_len_m1);

  always_comb begin
    state_nxt      = state_r;
    wr_ptr_nxt     = wr_ptr_r;
    rd_ptr_nxt     = rd_ptr_r;
    unread_nxt     = unread_r;
    held_nxt       = held_r;
    pre_count_nxt  = pre_count_r;
    post_count_nxt = post_count_r;
    end_reason_nxt = end_reason_r;
    write_en       = 1'b0;
    trigger_flag   = 1'b0;
    read_grant     = 1'b0;
    if (i_run_start) begin
      state_nxt      = CAP_PRE;
      wr_ptr_nxt     = '0;
      rd_ptr_nxt     = '0;
      unread_nxt     = '0;
      held_nxt       = '0;
      pre_count_nxt  = '0;
      post_count_nxt = '0;
      end_reason_nxt = END_NONE;
    end else begin
      unique case (state_r)
        CAP_PRE: begin
          if (!i_armed || i_disarm) begin
            // Disarmed before a trigger: the run closes without a capture to read out.
            state_nxt = CAP_IDLE;
          end else if (i_trigger) begin
            // The last held records become the pre-trigger part, read from their oldest.
            pre_count_nxt = PRE_TRIG_W'(held_r);
            rd_ptr_nxt    = wr_ptr_r - held_r;
            unread_nxt    = UNREAD_W'(held_r);
            if (i_timeout) begin
              // A timeout-caused trigger: the bus stopped, so only the pre-trigger part is kept.
              state_nxt      = CAP_DONE;
              end_reason_nxt = END_TIMEOUT;
            end else if (post_len_zero) begin
              state_nxt      = CAP_DONE;
              end_reason_nxt = END_POST_LEN;
            end else begin
              state_nxt = CAP_POST;
              if (i_rec_valid) begin
                write_en       = i_rst_n;
                trigger_flag   = 1'b1;
                wr_ptr_nxt     = wr_ptr_r + 1'b1;
                unread_nxt     = UNREAD_W'(held_r) + 1'b1;
                post_count_nxt = post_count_r + 1'b1;
                if (post_last) begin
                  state_nxt      = CAP_DONE;
                  end_reason_nxt = END_POST_LEN;
                end
              end
            end
          end else if (i_rec_valid) begin
            // Pre-trigger: overwrite the oldest record freely.
            write_en   = i_rst_n;
            wr_ptr_nxt = wr_ptr_r + 1'b1;
            if (!held_at_limit) begin
              held_nxt = held_r + 1'b1;
            end
          end
        end
        CAP_POST: begin
          // A timeout or disarm ends the capture before the record of the same cycle is written.
          if (i_timeout) begin
            state_nxt      = CAP_DONE;
            end_reason_nxt = END_TIMEOUT;
          end else if (i_disarm) begin
            state_nxt      = CAP_DONE;
            end_reason_nxt = END_DISARM;
          end else if (i_rec_valid) begin
            if (ring_full) begin
              // The next slot still holds an unread record: keep it and stop.
              state_nxt      = CAP_DONE;
              end_reason_nxt = END_OVERFLOW;
            end else begin
              write_en       = i_rst_n;
              trigger_flag   = (post_count_r == '0);
              wr_ptr_nxt     = wr_ptr_r + 1'b1;
              unread_nxt     = unread_r + 1'b1;
              post_count_nxt = post_count_r + 1'b1;
              if (post_last) begin
                state_nxt      = CAP_DONE;
                end_reason_nxt = END_POST_LEN;
              end
            end
          end
        end
        default: begin
        end
      endcase
      // Readout reads take the SRAM port only in cycles without a capture write.
      if (i_rst_n && i_rd_req && triggered && (unread_r != '0) && !write_en) begin
        read_grant = 1'b1;
        rd_ptr_nxt = rd_ptr_r + 1'b1;
        unread_nxt = unread_r - 1'b1;
      end
    end
  end

  // Done is a level from the cycle after the end; the pulse marks its first cycle.
  assign done_pulse_nxt = (state_nxt == CAP_DONE) && (state_r != CAP_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= CAP_IDLE;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      unread_r     <= '0;
      held_r       <= '0;
      pre_count_r  <= '0;
      post_count_r <= '0;
      end_reason_r <= END_NONE;
      done_pulse_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      unread_r     <= unread_nxt;
      held_r       <= held_nxt;
      pre_count_r  <= pre_count_nxt;
      post_count_r <= post_count_nxt;
      end_reason_r <= end_reason_nxt;
      done_pulse_r <= done_pulse_nxt;
    end
  end

  always_comb begin
    write_record              = i_record;
    write_record[TRIGGER_BIT] = trigger_flag;
  end

  // The reset term in write_en and read_grant keeps the SRAM deselected while the controller is in reset.
  assign o_ram_ce     = write_en || read_grant;
  assign o_ram_we     = write_en;
  assign o_ram_addr   = write_en ? wr_ptr_r : rd_ptr_r;
  assign o_ram_wdata  = write_record;
  assign o_rd_grant   = read_grant;
  assign o_rd_avail   = (unread_r != '0);
  assign o_triggered  = triggered;
  assign o_capturing  = (state_r == CAP_PRE) || (state_r == CAP_POST);
  assign o_done       = (state_r == CAP_DONE);
  assign o_done_pulse = done_pulse_r;
  assign o_end_reason = end_reason_r;
  assign o_pre_count  = pre_count_r;
  assign o_post_count = post_count_r;

`ifndef SYNTHESIS
  // The port is shared: a capture write and a readout read never use it in the same cycle.
  a_no_write_and_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ram_we && o_rd_grant));
  a_unread_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unread_r <= UNREAD_FULL);
  // A full ring is never written: that write would overwrite an unread record.
  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_we |-> !ring_full);
  a_grant_needs_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_grant |-> (unread_r != '0) && triggered);
  // From the trigger on, the unread records are exactly the slots from the read pointer to the write pointer,
  // so the write slot never holds an unread (pre-trigger or not yet fetched) record.
  a_ring_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    triggered |-> (ADDR_W'(wr_ptr_r - rd_ptr_r) == unread_r[ADDR_W-1:0]));
  a_write_outside_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we && triggered |-> (ADDR_W'(wr_ptr_r - rd_ptr_r) == unread_r[ADDR_W-1:0]) && !ring_full);
  // POST_LEN is static while the capture is open and in the cycle its end is reported.
  a_post_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_capturing || o_done_pulse) |-> (post_count_r <= i_post_len));
  a_done_not_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_capturing);
  a_write_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_we |-> o_capturing && i_armed);
  // The held count never passes PRE_TRIG (static while armed).
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_PRE) |-> (PRE_TRIG_W'(held_r) <= i_pre_trig));
  a_done_pulse_in_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse |-> o_done && (o_end_reason != END_NONE));
  a_ram_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_ce == (o_ram_we || o_rd_grant));
  // Before the trigger every presented record is written.
  a_pre_writes_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_PRE) && !i_run_start && i_armed && !i_disarm && !i_trigger && i_rec_valid |-> o_ram_we);
  // Reads fetch from the read pointer, the oldest unread record.
  a_read_at_rd_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_grant |-> (o_ram_addr == rd_ptr_r));
  // Test-plan cover points: a trigger in the first armed cycle, a post-trigger write that wraps the ring,
  // the overflow stop, and each other way a capture ends.
  c_trigger_first_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start ##1 i_trigger);
  c_post_write_wraps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_POST) && write_en && (wr_ptr_r == HELD_MAX));
  c_overflow_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse && (o_end_reason == END_OVERFLOW));
  c_end_post_len :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse && (o_end_reason == END_POST_LEN));
  c_end_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse && (o_end_reason == END_TIMEOUT));
  c_end_disarm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse && (o_end_reason == END_DISARM));
`endif

endmodule
