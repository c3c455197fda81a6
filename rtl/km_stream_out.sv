// kestrel-match stream readout: fetches capture records oldest first and sends each as four AXI4-Stream beats,
// record bits 31:0 first. It holds at most two records (one being sent, one fetched ahead) and holds back the
// last beat of the newest record until it is known whether another record follows, so TLAST marks the true end.
module km_stream_out
  import km_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_run_start,
    input  logic                i_triggered,
    input  logic                i_done,
    input  logic                i_rd_avail,
    output logic                o_rd_req,
    input  logic                i_rd_grant,
    input  logic [RECORD_W-1:0] i_rd_data,
    output logic                o_axis_tvalid,
    input  logic                i_axis_tready,
    output logic [  BEAT_W-1:0] o_axis_tdata,
    output logic                o_axis_tlast,
    output logic                o_busy
);

  localparam int unsigned SLOTS = 2;  // the record being sent and one fetched ahead
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned FILL_W = $clog2(SLOTS + 1);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(SLOTS);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_RECORD);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS_PER_RECORD - 1);

  logic [  RECORD_W-1:0] slot_r            [SLOTS];
  logic [    SLOT_W-1:0] wr_slot_r;
  logic [    SLOT_W-1:0] wr_slot_nxt;
  logic [    SLOT_W-1:0] rd_slot_r;
  logic [    SLOT_W-1:0] rd_slot_nxt;
  logic [    FILL_W-1:0] stored_r;
  logic [    FILL_W-1:0] stored_nxt;
  logic                  fetch_pending_r;
  logic                  fetch_pending_nxt;
  logic [BEAT_IDX_W-1:0] beat_r;
  logic [BEAT_IDX_W-1:0] beat_nxt;

  logic [    FILL_W-1:0] occupied;
  logic                  more_follow;
  logic                  at_last_beat;
  logic                  head_valid;
  logic                  tvalid;
  logic                  beat_accept;
  logic                  record_sent;
  logic [  RECORD_W-1:0] head_record;

  // A fetched-ahead record occupies its slot from its read grant on.
  assign occupied = stored_r + FILL_W'(fetch_pending_r);
  // Another record follows the head if one is buffered, on its way from the SRAM, or still unread in the ring.
  assign more_follow = (stored_r == FILL_FULL) || fetch_pending_r || i_rd_avail;
  assign head_valid = (stored_r != '0);
  assign at_last_beat = (beat_r == LAST_BEAT);
  // The last beat waits until the capture says whether it is the last record; the reset term drops the
  // stream in the first reset cycle.
  assign tvalid = i_rst_n && head_valid && (!at_last_beat || more_follow || i_done);
  assign beat_accept = tvalid && i_axis_tready;
  assign record_sent = beat_accept && at_last_beat;
  assign head_record = slot_r[rd_slot_r];

  always_comb begin
    wr_slot_nxt       = wr_slot_r;
    rd_slot_nxt       = rd_slot_r;
    stored_nxt        = stored_r;
    fetch_pending_nxt = 1'b0;
    beat_nxt          = beat_r;
    if (!i_run_start) begin
      fetch_pending_nxt = i_rd_grant;
      stored_nxt        = stored_r + FILL_W'(fetch_pending_r) - FILL_W'(record_sent);
      if (fetch_pending_r) begin
        wr_slot_nxt = wr_slot_r + 1'b1;
      end
      if (record_sent) begin
        rd_slot_nxt = rd_slot_r + 1'b1;
      end
      if (beat_accept) begin
        beat_nxt = beat_r + 1'b1;
      end
    end else begin
      // A new run starts from an empty readout.
      wr_slot_nxt = '0;
      rd_slot_nxt = '0;
      stored_nxt  = '0;
      beat_nxt    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r       <= '0;
      rd_slot_r       <= '0;
      stored_r        <= '0;
      fetch_pending_r <= 1'b0;
      beat_r          <= '0;
    end else begin
      wr_slot_r       <= wr_slot_nxt;
      rd_slot_r       <= rd_slot_nxt;
      stored_r        <= stored_nxt;
      fetch_pending_r <= fetch_pending_nxt;
      beat_r          <= beat_nxt;
    end
  end

  // Record buffer: data path, no reset. The SRAM word is valid the cycle after the grant.
  always_ff @(posedge i_clk) begin
    if (fetch_pending_r) begin
      slot_r[wr_slot_r] <= i_rd_data;
    end
  end

  // Fetch from registered state only, so TREADY never reaches the SRAM port in the same cycle.
  assign o_rd_req = i_rst_n && i_triggered && i_rd_avail && !i_run_start && (occupied < FILL_FULL);
  assign o_axis_tvalid = tvalid;
  assign o_axis_tdata = head_record[BEAT_W*beat_r+:BEAT_W];
  assign o_axis_tlast = tvalid && at_last_beat && !more_follow;
  // Busy from the trigger until nothing is left to send after the capture ended.
  assign o_busy = i_triggered && !(i_done && (stored_r == '0) && !fetch_pending_r && !i_rd_avail);

`ifndef SYNTHESIS
  // AXI4-Stream: a beat offered is held unchanged until it is taken.
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready && !i_run_start |=>
      o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));
  // Never fetch into a full buffer: a grant needs a request and a free slot.
  a_no_fetch_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req && (occupied < FILL_FULL));
  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= FILL_FULL);
  a_tlast_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tlast |-> i_done && o_axis_tvalid);
  a_stream_only_triggered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid |-> i_triggered && o_busy);
  a_fetch_only_triggered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> i_triggered && i_rd_avail);
  // Test-plan cover points: a beat stalled by TREADY, and the final beat with TLAST.
  c_beat_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready);
  c_tlast_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tlast && i_axis_tready);
`endif

endmodule
