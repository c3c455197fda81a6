// Proof harness for km_pin_frontend: accepted bus cycles are at least 2 x FILTER_LEN core cycles apart, the
// rate the skew aligner's FIFO bound relies on. Pins are free; the configuration is legal and static while armed.
module km_pin_frontend_props
  import km_pkg::*;
#(
    parameter int unsigned WIDTH      = 1,
    parameter int unsigned FILTER_LEN = 2,
    parameter int unsigned MAX_PERIOD = 15
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_bus_clk,
    input logic [   WIDTH-1:0] i_pins,
    input logic                i_run_start,
    input logic                i_armed,
    input logic                i_falling,
    input logic [PERIOD_W-1:0] i_min_period,
    input logic [PERIOD_W-1:0] i_max_period,
    input logic                i_clear_counters
);

  localparam int unsigned RATE_GAP = 2 * FILTER_LEN;
  localparam int unsigned GAP_W = $clog2(RATE_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_ONE = GAP_W'(1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(RATE_GAP);
  localparam logic [PERIOD_W-1:0] PERIOD_LEGAL_MIN = PERIOD_W'(2);
  localparam logic [PERIOD_W-1:0] PERIOD_LEGAL_MAX = PERIOD_W'(MAX_PERIOD);

  logic                o_accept;
  logic                o_accept_viol;
  logic [   WIDTH-1:0] o_pins;
  logic                o_viol;
  logic                o_timeout;
  logic                o_locked;
  logic [ COUNT_W-1:0] o_cycle_count;
  logic [VCOUNT_W-1:0] o_viol_count;
  logic [ COUNT_W-1:0] o_timeout_cycles;

  km_pin_frontend #(
      .WIDTH     (WIDTH),
      .FILTER_LEN(FILTER_LEN),
      .MAX_PERIOD(MAX_PERIOD)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_clk       (i_bus_clk),
      .i_pins          (i_pins),
      .i_run_start     (i_run_start),
      .i_armed         (i_armed),
      .i_falling       (i_falling),
      .i_min_period    (i_min_period),
      .i_max_period    (i_max_period),
      .i_clear_counters(i_clear_counters),
      .o_accept        (o_accept),
      .o_accept_viol   (o_accept_viol),
      .o_pins          (o_pins),
      .o_viol          (o_viol),
      .o_timeout       (o_timeout),
      .o_locked        (o_locked),
      .o_cycle_count   (o_cycle_count),
      .o_viol_count    (o_viol_count),
      .o_timeout_cycles(o_timeout_cycles)
  );

  // Environment: reset in step 0, legal configuration, static while armed.
  logic                init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic                falling_prev_r;
  logic [PERIOD_W-1:0] min_prev_r;
  logic [PERIOD_W-1:0] max_prev_r;

  always_ff @(posedge i_clk) begin
    init_r         <= 1'b0;
    falling_prev_r <= i_falling;
    min_prev_r     <= i_min_period;
    max_prev_r     <= i_max_period;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume ((i_min_period >= PERIOD_LEGAL_MIN) && (i_min_period <= PERIOD_LEGAL_MAX));
    assume ((i_max_period >= PERIOD_LEGAL_MIN) && (i_max_period <= PERIOD_LEGAL_MAX));
    if (!init_r && i_armed) begin
      assume (i_falling == falling_prev_r);
      assume (i_min_period == min_prev_r);
      assume (i_max_period == max_prev_r);
    end
  end

  // Cycles since the last accept, over runs too (the aligner sees the stream across arms).
  logic             accept_seen_r;
  logic [GAP_W-1:0] since_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_seen_r  <= 1'b0;
      since_accept_r <= GAP_FULL;
    end else if (o_accept) begin
      accept_seen_r  <= 1'b1;
      since_accept_r <= GAP_ONE;
    end else if (since_accept_r != GAP_FULL) begin
      since_accept_r <= since_accept_r + GAP_ONE;
    end
  end

  always_comb begin
    if (!init_r) begin
      p_accept_rate : assert (!(o_accept && accept_seen_r) || (since_accept_r == GAP_FULL));
      c_accepts_at_rate : cover (o_accept && accept_seen_r && (since_accept_r == GAP_FULL));
    end
  end

endmodule
