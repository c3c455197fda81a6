// kestrel-meter round-robin arbiter: grants the first requester after the one granted last, so a requester
// that keeps requesting is served after at most CHANNELS-1 other grants. The grant is combinational.
module meter_arbiter
  import meter_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic                i_ready,
    input  logic [CHANNELS-1:0] i_request,
    output logic [CHANNELS-1:0] o_grant
);

  localparam int unsigned IDX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam logic [IDX_W-1:0] LAST_CHANNEL = IDX_W'(CHANNELS - 1);

  logic [IDX_W-1:0] last_r;
  logic [IDX_W-1:0] last_nxt;
  logic [CHANNELS-1:0] grant;

  // Scan from the channel after the last grant, wrapping once around.
  always_comb begin
    logic             found;
    logic [  IDX_W:0] candidate;
    logic [IDX_W-1:0] index;
    grant    = '0;
    last_nxt = last_r;
    found    = 1'b0;
    for (int unsigned offset = 1; offset <= CHANNELS; offset++) begin
      candidate = (IDX_W + 1)'(last_r) + (IDX_W + 1)'(offset);
      if (candidate >= (IDX_W + 1)'(CHANNELS)) begin
        candidate = candidate - (IDX_W + 1)'(CHANNELS);
      end
      index = candidate[IDX_W-1:0];
      if (!found && i_request[index]) begin
        found = 1'b1;
        if (i_ready && !i_clear) begin
          grant[index] = 1'b1;
          last_nxt     = index;
        end
      end
    end
    if (i_clear) begin
      last_nxt = LAST_CHANNEL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= LAST_CHANNEL;
    end else begin
      last_r <= last_nxt;
    end
  end

  assign o_grant = grant;

`ifndef SYNTHESIS
  // Grants other channels received while each channel was waiting; reset when it is granted or stops asking.
  int unsigned passed_r[CHANNELS];
  always_ff @(posedge i_clk) begin
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (!i_rst_n || i_clear || !i_request[chan] || o_grant[chan]) begin
        passed_r[chan] <= 0;
      end else if (|o_grant) begin
        passed_r[chan] <= passed_r[chan] + 1;
      end
    end
  end
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_grant |-> i_ready && !i_clear);
  // Work conserving: ready with a request always grants.
  a_grant_if_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready && !i_clear && |i_request |-> |o_grant);
  // The order itself: a shadow of the last grant, and the first requester in the order last+1 .. last+CHANNELS
  // (modulo CHANNELS), granted only when ready and not cleared.
  int unsigned                shadow_last_r;
  logic        [CHANNELS-1:0] expected_grant;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_last_r <= CHANNELS - 1;
    end else begin
      for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
        if (o_grant[chan]) begin
          shadow_last_r <= chan;
        end
      end
    end
  end
  always_comb begin
    logic [IDX_W-1:0] chan_index;
    expected_grant = '0;
    // Scanned from the far end, so the requester nearest after the last grant is the one that stays.
    for (int unsigned step = CHANNELS; step >= 1; step--) begin
      chan_index = IDX_W'((shadow_last_r + step) % CHANNELS);
      if (i_request[chan_index]) begin
        expected_grant             = '0;
        expected_grant[chan_index] = i_ready && !i_clear;
      end
    end
  end
  a_grant_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant == expected_grant);
  // No starvation: a waiting channel sees at most CHANNELS-1 grants to others before its own.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_no_starve
    a_no_starvation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_request[chan] && |o_grant && !o_grant[chan] |-> passed_r[chan] + 1 < CHANNELS);
  end
`endif

endmodule
