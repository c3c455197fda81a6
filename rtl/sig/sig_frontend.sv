// kestrel_sig front end: synchronizer and glitch filter on every probe, edge select for clock, START and STOP,
// and the two delay lines that place the data sample from 8 samples before to 7 after the filtered clock edge.
module sig_frontend
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS   = 16,
    parameter int unsigned FILTER_LEN = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // board probes, asynchronous
    input  logic                       i_sa_clk,
    input  logic                       i_sa_start,
    input  logic                       i_sa_stop,
    input  logic                       i_sa_qual,
    input  logic        [CHANNELS-1:0] i_sa_data,
    // configuration
    input  logic                       i_clk_falling,
    input  logic                       i_start_falling,
    input  logic                       i_stop_falling,
    input  logic                       i_stop_from_start,
    input  logic signed [OFFSET_W-1:0] i_sample_offset,
    // to the gate and the LFSR bank
    output logic                       o_clk_edge,
    output logic                       o_start_edge,
    output logic                       o_stop_edge,
    output logic                       o_qual,
    output logic        [CHANNELS-1:0] o_sample_data
);

  localparam int unsigned PROBES = NUM_CTRL_IN + CHANNELS;
  localparam int unsigned CTRL_LINE_W = 4;  // clock edge, START edge, STOP edge, qualifier level
  localparam int unsigned LINE_CLK = 0;
  localparam int unsigned LINE_START = 1;
  localparam int unsigned LINE_STOP = 2;
  localparam int unsigned LINE_QUAL = 3;
  localparam int unsigned CTRL_STAGES = EDGE_DELAY_MAX;
  localparam int unsigned TAP_W = $clog2(DATA_HIST + 1);

  if (CHANNELS < 1 || CHANNELS > MAX_CHANNELS) begin : g_bad_channels
    $error("sig_frontend: CHANNELS must be 1..32");
  end

  // ------------------------------------------------------------------------------------------------
  // Synchronizers and glitch filters, one bit per probe
  // ------------------------------------------------------------------------------------------------
  logic [PROBES-1:0] probes_async;
  logic [PROBES-1:0] probes_sync;
  logic [PROBES-1:0] probes_level;

  assign probes_async[IN_CLK]                = i_sa_clk;
  assign probes_async[IN_START]              = i_sa_start;
  assign probes_async[IN_STOP]               = i_sa_stop;
  assign probes_async[IN_QUAL]               = i_sa_qual;
  assign probes_async[NUM_CTRL_IN+:CHANNELS] = i_sa_data;

  km_sync_2ff #(
      .WIDTH(PROBES)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(probes_async),
      .o_sync (probes_sync)
  );

  km_glitch_filter #(
      .PINS      (PROBES),
      .FILTER_LEN(FILTER_LEN)
  ) u_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(probes_sync),
      .o_level (probes_level)
  );

  // ------------------------------------------------------------------------------------------------
  // Edge select on the filtered control levels
  // ------------------------------------------------------------------------------------------------
  logic                clk_level;
  logic                start_level;
  logic                stop_level;
  logic                qual_level;
  logic [CHANNELS-1:0] data_level;
  logic                stop_src_level;
  logic                stop_src_prev;
  logic                clk_prev_r;
  logic                start_prev_r;
  logic                stop_prev_r;
  logic                clk_edge_now;
  logic                start_edge_now;
  logic                stop_edge_now;

  assign clk_level      = probes_level[IN_CLK];
  assign start_level    = probes_level[IN_START];
  assign stop_level     = probes_level[IN_STOP];
  assign qual_level     = probes_level[IN_QUAL];
  assign data_level     = probes_level[NUM_CTRL_IN+:CHANNELS];

  // With STOP taken from the START probe, both edges come from one filtered level, so START and STOP on the
  // same edge always fall in the same cycle.
  assign stop_src_level = i_stop_from_start ? start_level : stop_level;
  assign stop_src_prev  = i_stop_from_start ? start_prev_r : stop_prev_r;

  assign clk_edge_now   = (clk_level != clk_prev_r) && (clk_level == !i_clk_falling);
  assign start_edge_now = (start_level != start_prev_r) && (start_level == !i_start_falling);
  assign stop_edge_now  = (stop_src_level != stop_src_prev) && (stop_src_level == !i_stop_falling);

  // ------------------------------------------------------------------------------------------------
  // Delay lines. Control: stage k holds the pulses and qualifier of k+1 cycles ago; tap 0 is this cycle's,
  // tap k is stage k-1. Data: history stage k holds the filtered word of k cycles ago (tap 0 is the filter
  // output itself). Both outputs are registers loaded from the tap selected in the cycle before, so the
  // configuration never reaches the gate combinationally; the output register is the "1" of 1 + D and 1 + N.
  // ------------------------------------------------------------------------------------------------
  logic [CTRL_STAGES-1:0][CTRL_LINE_W-1:0] ctrl_line_r;
  logic [  CTRL_STAGES:0][CTRL_LINE_W-1:0] ctrl_taps;
  logic [  DATA_HIST-1:0][   CHANNELS-1:0] data_hist_r;
  logic [    DATA_HIST:0][   CHANNELS-1:0] data_taps;
  logic [CTRL_LINE_W-1:0]                  ctrl_now;
  logic [   OFFSET_W-2:0]                  ctrl_delay;  // D = max(offset, 0), 0..7
  logic [      TAP_W-1:0]                  data_tap;  // N = max(-offset, 0), 0..8
  logic [CTRL_LINE_W-1:0]                  ctrl_nxt;
  logic [CTRL_LINE_W-1:0]                  ctrl_r;
  logic [   CHANNELS-1:0]                  sample_nxt;
  logic [   CHANNELS-1:0]                  sample_r;

  assign ctrl_now[LINE_CLK]   = clk_edge_now;
  assign ctrl_now[LINE_START] = start_edge_now;
  assign ctrl_now[LINE_STOP]  = stop_edge_now;
  assign ctrl_now[LINE_QUAL]  = qual_level;

  always_comb begin
    if (i_sample_offset < 0) begin
      ctrl_delay = '0;
      data_tap   = TAP_W'(-int'(i_sample_offset));
    end else begin
      ctrl_delay = i_sample_offset[OFFSET_W-2:0];
      data_tap   = '0;
    end
  end

  assign ctrl_taps[0] = ctrl_now;
  for (genvar stage = 1; stage <= CTRL_STAGES; stage++) begin : g_ctrl_tap
    assign ctrl_taps[stage] = ctrl_line_r[stage-1];
  end

  assign data_taps[0] = data_level;
  for (genvar stage = 1; stage <= DATA_HIST; stage++) begin : g_tap
    assign data_taps[stage] = data_hist_r[stage-1];
  end

  assign ctrl_nxt   = ctrl_taps[ctrl_delay];
  assign sample_nxt = data_taps[data_tap];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_prev_r   <= 1'b0;
      start_prev_r <= 1'b0;
      stop_prev_r  <= 1'b0;
      ctrl_line_r  <= '0;
      ctrl_r       <= '0;
      data_hist_r  <= '0;
      sample_r     <= '0;
    end else begin
      clk_prev_r     <= clk_level;
      start_prev_r   <= start_level;
      stop_prev_r    <= stop_level;
      ctrl_line_r[0] <= ctrl_now;
      for (int stage = 1; stage < CTRL_STAGES; stage++) begin
        ctrl_line_r[stage] <= ctrl_line_r[stage-1];
      end
      ctrl_r         <= ctrl_nxt;
      data_hist_r[0] <= data_level;
      for (int stage = 1; stage < DATA_HIST; stage++) begin
        data_hist_r[stage] <= data_hist_r[stage-1];
      end
      sample_r <= sample_nxt;
    end
  end

  assign o_clk_edge    = ctrl_r[LINE_CLK];
  assign o_start_edge  = ctrl_r[LINE_START];
  assign o_stop_edge   = ctrl_r[LINE_STOP];
  assign o_qual        = ctrl_r[LINE_QUAL];
  assign o_sample_data = sample_r;

`ifndef SYNTHESIS
  // Shadow pipelines of the filtered levels, written independently of the delay lines above: the outputs
  // must be the filtered edge of 1 + D cycles ago and the filtered data of 1 + N cycles ago.
  logic [EDGE_DELAY_MAX+1:0] clk_edge_hist_r;
  logic [EDGE_DELAY_MAX+1:0] stop_edge_hist_r;
  logic [DATA_HIST+1:0][CHANNELS-1:0] level_hist_r;
  logic [DATA_HIST+1:0] reset_hist_r;
  always_ff @(posedge i_clk) begin
    clk_edge_hist_r  <= {clk_edge_hist_r[EDGE_DELAY_MAX:0], clk_edge_now};
    stop_edge_hist_r <= {stop_edge_hist_r[EDGE_DELAY_MAX:0], stop_edge_now};
    level_hist_r     <= {level_hist_r[DATA_HIST:0], data_level};
    reset_hist_r     <= {reset_hist_r[DATA_HIST:0], !i_rst_n};
  end
  logic settled;
  assign settled = !(|reset_hist_r) && i_rst_n;
  // The control delay and the data tap follow the offset (loaded from the previous cycle's tap, so checked
  // while the offset holds).
  a_clk_edge_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $stable(
      i_sample_offset
  ) |-> o_clk_edge == clk_edge_hist_r[{1'b0, ctrl_delay}]);
  a_stop_edge_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $stable(
      i_sample_offset
  ) |-> o_stop_edge == stop_edge_hist_r[{1'b0, ctrl_delay}]);
  a_sample_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $stable(
      i_sample_offset
  ) |-> o_sample_data == level_hist_r[data_tap]);
  // The filter spaces same-polarity edges by at least 2 x FILTER_LEN cycles, so two clock pulses never
  // follow each other.
  a_clk_edges_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clk_edge_now |=> !clk_edge_now);
  // Same input and edge: the START and STOP pulses are identical.
  a_same_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop_from_start && (i_stop_falling == i_start_falling) |-> stop_edge_now == start_edge_now);
  c_positive_offset_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_clk_edge && (i_sample_offset == 4'sd7));
  c_negative_offset_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_clk_edge && (i_sample_offset == -4'sd8));
`endif

endmodule
