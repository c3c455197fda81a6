// Proof harness for meter_arbiter: the grant is the specification's round robin (first requester after the
// channel granted last, CHANNELS-1 after reset and clear), one-hot or zero, only to a requester and only when
// ready and not clearing, and a channel that keeps requesting sees at most CHANNELS-1 grants to others.
module meter_arbiter_props #(
    parameter int unsigned CHANNELS = 4
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_clear,
    input logic                i_ready,
    input logic [CHANNELS-1:0] i_request
);

  localparam int unsigned IDX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned PASSED_W = $clog2(CHANNELS + 1);
  localparam logic [PASSED_W-1:0] PASSED_ONE = PASSED_W'(1);
  localparam logic [PASSED_W-1:0] PASSED_LIMIT = PASSED_W'(CHANNELS - 1);

  logic [CHANNELS-1:0] o_grant;

  meter_arbiter #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_clear),
      .i_ready  (i_ready),
      .i_request(i_request),
      .o_grant  (o_grant)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0; requests, ready and clear are free
  // ------------------------------------------------------------------------------------------------
  logic init_r = 1'b1;  // formal only: marks step 0, the reset cycle

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification: the channel granted most recently and the round-robin choice
  // ------------------------------------------------------------------------------------------------
  localparam int unsigned WIDE_W = IDX_W + 2;  // holds last + offset and chan + CHANNELS, no wrap
  localparam logic [WIDE_W-1:0] WIDE_CHANNELS = WIDE_W'(CHANNELS);
  localparam logic [IDX_W-1:0] LAST_AT_START = IDX_W'(CHANNELS - 1);

  logic [   IDX_W-1:0] ref_last_r;
  logic [CHANNELS-1:0] ref_grant;
  logic [   IDX_W-1:0] ref_chosen;

  // channel number offset places after last, modulo CHANNELS
  function automatic logic [IDX_W-1:0] after(input logic [IDX_W-1:0] last, input int unsigned offset);
    logic [WIDE_W-1:0] sum;
    sum = WIDE_W'(last) + WIDE_W'(offset);
    return IDX_W'((sum >= WIDE_CHANNELS) ? sum - WIDE_CHANNELS : sum);
  endfunction

  // channels strictly between last and chan in the scan order
  function automatic logic [WIDE_W-1:0] ahead(input logic [IDX_W-1:0] last, input int unsigned chan);
    return (WIDE_W'(chan) > WIDE_W'(last)) ? WIDE_W'(chan) - WIDE_W'(last) - WIDE_W'(1)
                                           : WIDE_W'(chan) + WIDE_CHANNELS - WIDE_W'(last) - WIDE_W'(1);
  endfunction
  // grants to other channels seen by each channel while it kept requesting
  logic [PASSED_W-1:0] passed_r[CHANNELS];

  always_comb begin
    ref_grant  = '0;
    ref_chosen = ref_last_r;
    if (i_ready && !i_clear) begin
      for (int unsigned offset = CHANNELS; offset >= 1; offset--) begin
        if (i_request[after(ref_last_r, offset)]) begin
          ref_chosen = after(ref_last_r, offset);
        end
      end
      if (|i_request) begin
        ref_grant[ref_chosen] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || i_clear) begin
      ref_last_r <= LAST_AT_START;
    end else begin
      ref_last_r <= ref_chosen;
    end
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (!i_rst_n || i_clear || !i_request[chan] || o_grant[chan]) begin
        passed_r[chan] <= '0;
      end else if (|o_grant && (passed_r[chan] != '1)) begin
        passed_r[chan] <= passed_r[chan] + PASSED_ONE;
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      p_grant_round_robin : assert (o_grant == ref_grant);
      p_grant_onehot0 : assert ((o_grant & (o_grant - CHANNELS'(1))) == '0);
      p_grant_requested : assert ((o_grant & ~i_request) == '0);
      p_grant_when_ready : assert (!(|o_grant) || (i_ready && !i_clear));
      p_work_conserving : assert (!(i_ready && !i_clear && (|i_request)) || (|o_grant));
    end
  end

  // No starvation: a grant to another channel while this one waits is at most its (CHANNELS-1)-th, so a
  // channel that keeps requesting is granted by the CHANNELS-th grant.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_channel
    always_comb begin
      if (!init_r) begin
        p_no_starvation :
        assert (!(i_request[chan] && (|o_grant) && !o_grant[chan]) || (passed_r[chan] < PASSED_LIMIT));
`ifdef KIND_HELPERS
        // a waiting channel's passed grants plus the channels still ahead of it never exceed CHANNELS-1
        h_passed_ahead :
        assert (WIDE_W'(passed_r[chan]) + ahead(ref_last_r, chan) <= WIDE_CHANNELS - WIDE_W'(1));
`endif
      end
    end
  end

`ifdef KIND_HELPERS
  // Helpers: the pointer is a channel number and matches the reference.
  always_comb begin
    if (!init_r) begin
      h_last_range : assert (WIDE_W'(ref_last_r) < WIDE_CHANNELS);
      h_last : assert (u_dut.last_r == ref_last_r);
    end
  end
`endif

  // Covers: contention and a channel served last after CHANNELS-1 others.
  always_comb begin
    if (!init_r) begin
      c_contended : cover ((|o_grant) && ((i_request & (i_request - CHANNELS'(1))) != '0));
      c_served_last : cover (o_grant[0] && (passed_r[0] == PASSED_LIMIT));
      c_clear_pending : cover (i_clear && (|i_request));
    end
  end

endmodule
