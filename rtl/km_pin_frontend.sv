// kestrel-match pin front end, one per side: synchronizers and glitch filters on the bus clock and every
// data pin, then the edge qualifier on the filtered bus clock. Clock and data share one filter bank, so
// they keep the same latency and their relative timing.
module km_pin_frontend
  import km_pkg::*;
#(
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned FILTER_LEN = 3,
    parameter int unsigned MAX_PERIOD = 4096
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_bus_clk,
    input  logic [   WIDTH-1:0] i_pins,
    input  logic                i_run_start,
    input  logic                i_armed,
    input  logic                i_falling,
    input  logic [PERIOD_W-1:0] i_min_period,
    input  logic [PERIOD_W-1:0] i_max_period,
    input  logic                i_clear_counters,
    output logic                o_accept,
    output logic                o_accept_viol,
    output logic [   WIDTH-1:0] o_pins,
    output logic                o_viol,
    output logic                o_timeout,
    output logic                o_locked,
    output logic [ COUNT_W-1:0] o_cycle_count,
    output logic [VCOUNT_W-1:0] o_viol_count,
    output logic [ COUNT_W-1:0] o_timeout_cycles
);

  localparam int unsigned PINS = WIDTH + 1;
  localparam int unsigned BUS_CLK_BIT = WIDTH;  // the bus clock sits above the data pins

  logic [PINS-1:0] raw_pins;
  logic [PINS-1:0] sync_pins;
  logic [PINS-1:0] filt_pins;

  assign raw_pins = {i_bus_clk, i_pins};

  km_sync_2ff #(
      .WIDTH(PINS)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(raw_pins),
      .o_sync (sync_pins)
  );

  km_glitch_filter #(
      .PINS      (PINS),
      .FILTER_LEN(FILTER_LEN)
  ) u_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(sync_pins),
      .o_level (filt_pins)
  );

  km_edge_qualifier #(
      .MAX_PERIOD(MAX_PERIOD)
  ) u_qualifier (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_start     (i_run_start),
      .i_armed         (i_armed),
      .i_level         (filt_pins[BUS_CLK_BIT]),
      .i_falling       (i_falling),
      .i_min_period    (i_min_period),
      .i_max_period    (i_max_period),
      .i_clear_counters(i_clear_counters),
      .o_accept        (o_accept),
      .o_accept_viol   (o_accept_viol),
      .o_viol          (o_viol),
      .o_timeout       (o_timeout),
      .o_locked        (o_locked),
      .o_cycle_count   (o_cycle_count),
      .o_viol_count    (o_viol_count),
      .o_timeout_cycles(o_timeout_cycles)
  );

  assign o_pins = filt_pins[WIDTH-1:0];

`ifndef SYNTHESIS
  // An accepted cycle is a change of the filtered bus clock to the active level.
  a_accept_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> $changed(filt_pins[BUS_CLK_BIT]));
  a_accept_active_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> filt_pins[BUS_CLK_BIT] == !i_falling);
`endif

endmodule
