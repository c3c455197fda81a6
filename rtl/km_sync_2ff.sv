// kestrel-match synchronizer wrapper: two flops per bit for asynchronous inputs (board pins, trigger input).
// Each bit is independent: the bits of a bus are not guaranteed to resolve in the same cycle.
module km_sync_2ff
  import km_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  // meta_r is the only flop that sees the asynchronous input; the path into it is the timing exception.
  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
      sync_r <= '0;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

`ifndef SYNTHESIS
  // The output is the first stage one cycle later.
  a_second_stage_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_sync == $past(meta_r));
`endif

endmodule
