// kestrel-meter results: the per-channel result bank, written in one cycle per result, and the AXI4-Stream
// record of each result behind a FIFO of whole records. A record that finds the FIFO full is dropped and counted;
// the stream never holds up the measurement.
module meter_result
  import meter_pkg::*;
#(
    parameter int unsigned CHANNELS   = 4,
    parameter int unsigned FIFO_DEPTH = 4
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  logic                               i_clear_counters,
    input  logic                               i_res_valid,
    input  result_t                            i_res,
    // AXI4-Stream master
    output logic                               o_axis_tvalid,
    input  logic                               i_axis_tready,
    output logic    [              BEAT_W-1:0] o_axis_tdata,
    output logic                               o_axis_tlast,
    // to the register file
    output bank_t   [            CHANNELS-1:0] o_banks,
    output logic    [             COUNT_W-1:0] o_dropped_count,
    output logic                               o_drop,
    output logic    [$clog2(FIFO_DEPTH+1)-1:0] o_fifo_count
);

  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(REC_BEATS - 1);

  // ------------------------------------------------------------------------------------------------
  // Record assembly (beat k is bits 32k+31:32k)
  // ------------------------------------------------------------------------------------------------
  logic [REC_BEATS-1:0][BEAT_W-1:0] record;
  logic [   BEAT_W-1:0]             header;

  always_comb begin
    header = '0;
    header[REC_HDR_CHANNEL_LSB+:CHAN_W] = i_res.channel;
    header[REC_HDR_FLAGS_LSB+:NUM_FLAGS] =
        result_flags(i_res.gate.sq_over, i_res.gate.oor, i_res.mean_sat, i_res.duty_sat, i_res.freq_sat);
    header[REC_HDR_BEATS_LSB+:8] = 8'(REC_BEATS);
    header[REC_HDR_TAG_LSB+:8] = REC_TAG;
    record = '0;
    record[REC_HEADER] = header;
    record[REC_GATE_NUMBER] = i_res.gate.gate_number;
    record[REC_PERIOD_COUNT] = i_res.gate.period_count;
    record[REC_SUM_PERIOD_LO] = i_res.gate.sum_period[BEAT_W-1:0];
    record[REC_SUM_PERIOD_HI] = BEAT_W'(i_res.gate.sum_period[SUM_W-1:BEAT_W]);
    record[REC_SUM_HIGH_LO] = i_res.gate.sum_high[BEAT_W-1:0];
    record[REC_SUM_HIGH_HI] = BEAT_W'(i_res.gate.sum_high[SUM_W-1:BEAT_W]);
    record[REC_SUM_SQ_LO] = i_res.gate.sum_sq[BEAT_W-1:0];
    record[REC_SUM_SQ_HI] = i_res.gate.sum_sq[SUMSQ_W-1:BEAT_W];
    record[REC_MIN_PERIOD] = i_res.gate.min_period;
    record[REC_MAX_PERIOD] = i_res.gate.max_period;
    record[REC_MIN_HIGH] = i_res.gate.min_high;
    record[REC_MAX_HIGH] = i_res.gate.max_high;
    record[REC_MEAN_LO] = i_res.mean[BEAT_W-1:0];
    record[REC_DUTY_MEAN_HI] = {i_res.duty, i_res.mean[MEAN_W-1:BEAT_W]};
    record[REC_FREQ] = i_res.freq;
  end

  // ------------------------------------------------------------------------------------------------
  // Result bank: every field of one channel and its result count change at the same edge
  // ------------------------------------------------------------------------------------------------
  logic accept;
  bank_t [CHANNELS-1:0] bank_r;

  // A result in the start cycle belongs to the run that START ends, so it is discarded.
  assign accept = i_res_valid && !i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      bank_r <= '0;
    end else begin
      for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
        if (accept && (i_res.channel == CHAN_W'(chan))) begin
          bank_r[chan].result       <= i_res;
          bank_r[chan].result_count <= bank_r[chan].result_count + COUNT_W'(1);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // FIFO of whole records and the stream
  // ------------------------------------------------------------------------------------------------
  logic [    RECORD_W-1:0] head;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    fifo_empty;
  logic                    fifo_full;
  logic                    push;
  logic                    pop;
  logic                    drop;
  logic                    beat_accept;
  logic [  BEAT_IDX_W-1:0] beat_r;
  logic [     COUNT_W-1:0] dropped_count_r;

  // Full is judged at the start of the cycle: a record leaving in the same cycle does not make room.
  assign push        = accept && !fifo_full;
  assign drop        = accept && fifo_full;
  assign beat_accept = o_axis_tvalid && i_axis_tready;
  assign pop         = beat_accept && (beat_r == LAST_BEAT);

  meter_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (record),
      .i_pop  (pop),
      .o_head (head),
      .o_count(fifo_count),
      .o_empty(fifo_empty),
      .o_full (fifo_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r          <= '0;
      dropped_count_r <= '0;
    end else begin
      if (beat_accept) begin
        beat_r <= beat_r + BEAT_IDX_W'(1);
      end
      if (i_start || i_clear_counters) begin
        dropped_count_r <= '0;
      end else if (drop && !(&dropped_count_r)) begin
        dropped_count_r <= dropped_count_r + COUNT_W'(1);
      end
    end
  end

  assign o_axis_tvalid   = !fifo_empty;
  assign o_axis_tdata    = head[beat_r*BEAT_W+:BEAT_W];
  assign o_axis_tlast    = beat_r == LAST_BEAT;
  assign o_banks         = bank_r;
  assign o_dropped_count = dropped_count_r;
  assign o_drop          = drop;
  assign o_fifo_count    = fifo_count;

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // AXI4-Stream: once offered, a beat stays offered and unchanged until it is taken.
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready |=> $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));
  // The FIFO never overflows: a record is pushed only into a free slot, else it is dropped.
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);
  a_fifo_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH));
  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> fifo_full && i_res_valid);
  // A beat count mid-record means a record is there.
  a_beat_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r != '0 |-> !fifo_empty);
  a_channel_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> int'(i_res.channel) < CHANNELS);
  // Test-plan cover points
  c_record_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_drop);
  c_beat_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready);
  c_tlast_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop);
`endif

endmodule
