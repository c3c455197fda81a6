// Proof harness for km_strobe_sampler: within a run, bus cycles leave at least 2 x FILTER_LEN core cycles
// apart when accepts arrive that far apart (the pin front end's proven rate); the offset is static while armed.
module km_strobe_sampler_props
  import km_pkg::*;
#(
    parameter int unsigned WIDTH      = 1,
    parameter int unsigned FILTER_LEN = 2
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_run_start,
    input logic                i_armed,
    input logic [OFFSET_W-1:0] i_offset,
    input logic                i_accept,
    input logic                i_accept_viol,
    input logic [   WIDTH-1:0] i_pins,
    input logic [ STAMP_W-1:0] i_stamp
);

  localparam int unsigned RATE_GAP = 2 * FILTER_LEN;
  localparam int unsigned GAP_W = $clog2(RATE_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_ONE = GAP_W'(1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(RATE_GAP);

  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [STAMP_W-1:0] o_stamp;
  logic               o_viol;

  km_strobe_sampler #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (i_run_start),
      .i_armed      (i_armed),
      .i_offset     (i_offset),
      .i_accept     (i_accept),
      .i_accept_viol(i_accept_viol),
      .i_pins       (i_pins),
      .i_stamp      (i_stamp),
      .o_valid      (o_valid),
      .o_data       (o_data),
      .o_stamp      (o_stamp),
      .o_viol       (o_viol)
  );

  // Environment: reset in step 0, armed only after a run start, offset static while armed, accepts at least
  // 2 x FILTER_LEN apart.
  logic                init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic [OFFSET_W-1:0] offset_prev_r;
  logic                armed_prev_r;
  logic                run_start_prev_r;
  logic [   GAP_W-1:0] since_accept_r;
  logic [   GAP_W-1:0] since_valid_r;

  always_ff @(posedge i_clk) begin
    init_r           <= 1'b0;
    offset_prev_r    <= i_offset;
    armed_prev_r     <= i_armed;
    run_start_prev_r <= i_run_start;
    if (!i_rst_n) begin
      since_accept_r <= GAP_FULL;
    end else if (i_accept) begin
      since_accept_r <= GAP_ONE;
    end else if (since_accept_r != GAP_FULL) begin
      since_accept_r <= since_accept_r + GAP_ONE;
    end
    // bus cycles counted per run
    if (!i_rst_n || i_run_start) begin
      since_valid_r <= GAP_FULL;
    end else if (o_valid) begin
      since_valid_r <= GAP_ONE;
    end else if (since_valid_r != GAP_FULL) begin
      since_valid_r <= since_valid_r + GAP_ONE;
    end
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    if (!init_r && i_armed) assume (i_offset == offset_prev_r);
    // the monitor is armed only from the cycle after a run start on
    if (!init_r && i_armed) assume (armed_prev_r || run_start_prev_r);
    if (!init_r) assume (!i_accept || (since_accept_r == GAP_FULL));
  end

  always_comb begin
    if (!init_r) begin
      p_valid_rate : assert (!o_valid || (since_valid_r == GAP_FULL));
      p_valid_armed : assert (!o_valid || i_armed);
      c_valids_at_rate :
      cover (o_valid && (since_valid_r == GAP_FULL) && (i_offset == OFFSET_W'(RATE_GAP + 1)));
    end
  end

endmodule
