// kestrel-meter pipelined unsigned multiplier: four partial products of at most 16 x 16 bits, then the cross
// terms, then the low and high halves of the final sum in separate stages, so no stage holds more than one
// 16 x 16 multiply or one 33-bit carry chain. Operands in cycle c, product in cycle c+4; no stall.
module meter_mul
  import meter_pkg::*;
#(
    parameter int unsigned A_W = 24,
    parameter int unsigned B_W = 24
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_product
);

  localparam int unsigned HALF = 16;
  localparam int unsigned AH_W = A_W - HALF;
  localparam int unsigned BH_W = B_W - HALF;
  localparam int unsigned LL_W = 2 * HALF;
  localparam int unsigned LH_W = HALF + BH_W;
  localparam int unsigned HL_W = AH_W + HALF;
  localparam int unsigned HH_W = AH_W + BH_W;
  localparam int unsigned MID_W = ((LH_W > HL_W) ? LH_W : HL_W) + 1;
  localparam int unsigned MID_HI_W = MID_W - HALF;
  localparam int unsigned HI_W = A_W + B_W - LL_W;

  if (A_W < HALF + 1 || A_W > 2 * HALF || B_W < HALF + 1 || B_W > 2 * HALF) begin : g_bad_width
    $error("meter_mul: A_W and B_W must be 17..32");
  end

  logic [HALF-1:0] a_lo;
  logic [AH_W-1:0] a_hi;
  logic [HALF-1:0] b_lo;
  logic [BH_W-1:0] b_hi;

  assign a_lo = i_a[HALF-1:0];
  assign a_hi = i_a[A_W-1:HALF];
  assign b_lo = i_b[HALF-1:0];
  assign b_hi = i_b[B_W-1:HALF];

  // Stage 1: partial products
  logic [    LL_W-1:0] ll_r;
  logic [    LH_W-1:0] lh_r;
  logic [    HL_W-1:0] hl_r;
  logic [    HH_W-1:0] hh1_r;
  // Stage 2: cross terms summed
  logic [    LL_W-1:0] ll2_r;
  logic [   MID_W-1:0] mid_r;
  logic [    HH_W-1:0] hh2_r;
  // Stage 3: low 32 bits of the product and the carry out of them
  logic [    LL_W-1:0] low_r;
  logic                low_carry_r;
  logic [MID_HI_W-1:0] mid_hi_r;
  logic [    HH_W-1:0] hh3_r;
  // Stage 4: high bits
  logic [    HI_W-1:0] high_r;
  logic [    LL_W-1:0] low4_r;

  logic [   MID_W-1:0] mid_nxt;
  logic [      HALF:0] low_sum_nxt;
  logic [    HI_W-1:0] high_nxt;

  assign mid_nxt     = MID_W'(lh_r) + MID_W'(hl_r);
  assign low_sum_nxt = (HALF + 1)'(ll2_r[LL_W-1:HALF]) + (HALF + 1)'(mid_r[HALF-1:0]);
  assign high_nxt    = HI_W'(hh3_r) + HI_W'(mid_hi_r) + HI_W'(low_carry_r);

  // Datapath only: the stages carry no control, so they need no reset.
  always_ff @(posedge i_clk) begin
    ll_r        <= a_lo * b_lo;
    lh_r        <= a_lo * b_hi;
    hl_r        <= a_hi * b_lo;
    hh1_r       <= a_hi * b_hi;
    ll2_r       <= ll_r;
    mid_r       <= mid_nxt;
    hh2_r       <= hh1_r;
    low_r       <= {low_sum_nxt[HALF-1:0], ll2_r[HALF-1:0]};
    low_carry_r <= low_sum_nxt[HALF];
    mid_hi_r    <= mid_r[MID_W-1:HALF];
    hh3_r       <= hh2_r;
    high_r      <= high_nxt;
    low4_r      <= low_r;
  end

  assign o_product = {high_r, low4_r};

`ifndef SYNTHESIS
  // The product of the operands of four cycles ago, once four cycles out of reset. The reset only marks
  // the start of that history; the datapath itself has none.
  logic [MUL_LATENCY-1:0] history_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else begin
      history_r <= {history_r[MUL_LATENCY-2:0], 1'b1};
    end
  end
  a_product_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &history_r |-> o_product == (A_W + B_W)'($past(
      i_a, MUL_LATENCY
  )) * (A_W + B_W)'($past(
      i_b, MUL_LATENCY
  )));
`endif

endmodule
