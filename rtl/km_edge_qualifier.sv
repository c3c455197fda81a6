// kestrel-match bus-clock edge qualifier: turns filtered bus-clock edges into accepted bus cycles.
// A period counter measures core cycles since the reference edge; edges inside [MIN, MAX] are accepted,
// early edges are violations that keep the reference, and MAX cycles without an edge is a timeout.
module km_edge_qualifier
  import km_pkg::*;
#(
    parameter int unsigned MAX_PERIOD = 4096
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_run_start,
    input  logic                i_armed,
    input  logic                i_level,
    input  logic                i_falling,
    input  logic [PERIOD_W-1:0] i_min_period,
    input  logic [PERIOD_W-1:0] i_max_period,
    input  logic                i_clear_counters,
    output logic                o_accept,
    output logic                o_accept_viol,
    output logic                o_viol,
    output logic                o_timeout,
    output logic                o_locked,
    output logic [ COUNT_W-1:0] o_cycle_count,
    output logic [VCOUNT_W-1:0] o_viol_count,
    output logic [ COUNT_W-1:0] o_timeout_cycles
);

  if (MAX_PERIOD < 2 || MAX_PERIOD >= (1 << PERIOD_W)) begin : g_bad_max_period
    $error("km_edge_qualifier: MAX_PERIOD must be 2..2**PERIOD_W-1");
  end

  // OFF: not armed. WAIT: armed, no reference yet. LOCKED: reference set. STOPPED: timed out, no reference.
  typedef enum logic [1:0] {
    QUAL_OFF     = 2'd0,
    QUAL_WAIT    = 2'd1,
    QUAL_LOCKED  = 2'd2,
    QUAL_STOPPED = 2'd3
  } qual_state_e;

  localparam logic [PERIOD_W-1:0] COUNT_START = PERIOD_W'(1);
  localparam logic [COUNT_W-1:0] CYCLE_COUNT_FULL = '1;
  localparam logic [VCOUNT_W-1:0] VIOL_COUNT_FULL = '1;

  qual_state_e                state_r;
  qual_state_e                state_nxt;
  logic        [PERIOD_W-1:0] count_r;
  logic        [PERIOD_W-1:0] count_nxt;
  logic        [PERIOD_W-1:0] count_step;
  logic                       level_prev_r;
  logic                       edge_now;
  logic                       count_below_min;
  logic                       count_below_max;
  logic                       accept;
  logic                       violation;
  logic                       timeout;
  logic        [ COUNT_W-1:0] cycle_count_r;
  logic        [ COUNT_W-1:0] cycle_count_nxt;
  logic        [VCOUNT_W-1:0] viol_count_r;
  logic        [VCOUNT_W-1:0] viol_count_nxt;
  logic                       viol_pending_r;
  logic                       viol_pending_nxt;
  logic                       timeout_seen_r;
  logic                       timeout_seen_nxt;
  logic        [ COUNT_W-1:0] timeout_cycles_r;
  logic        [ COUNT_W-1:0] timeout_cycles_nxt;

  // The previous-level register runs in every cycle, so an edge in the first armed cycle is seen.
  assign edge_now        = (i_level != level_prev_r) && (i_level == !i_falling);
  assign count_below_min = count_r < i_min_period;
  assign count_below_max = count_r < i_max_period;
  // Saturating at MAX keeps the counter in range even when MIN > MAX makes an edge at MAX a violation.
  assign count_step      = count_below_max ? count_r + COUNT_START : count_r;

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    accept    = 1'b0;
    violation = 1'b0;
    timeout   = 1'b0;
    if (i_run_start) begin
      state_nxt = QUAL_WAIT;
      count_nxt = COUNT_START;
    end else if (!i_armed) begin
      state_nxt = QUAL_OFF;
    end else begin
      unique case (state_r)
        QUAL_WAIT: begin
          if (edge_now) begin
            state_nxt = QUAL_LOCKED;
            count_nxt = COUNT_START;
          end else if (count_below_max) begin
            count_nxt = count_step;
          end else begin
            timeout   = 1'b1;
            state_nxt = QUAL_STOPPED;
          end
        end
        QUAL_LOCKED: begin
          // No edge is ever late here: the count stops at MAX, where a timeout leaves LOCKED, and MAX is
          // static while armed (a_count_in_range, proven as helper h_count_range).
          if (edge_now && count_below_min) begin
            violation = 1'b1;
            count_nxt = count_step;
          end else if (edge_now) begin
            accept    = 1'b1;
            count_nxt = COUNT_START;
          end else if (count_below_max) begin
            count_nxt = count_step;
          end else begin
            timeout   = 1'b1;
            state_nxt = QUAL_STOPPED;
          end
        end
        QUAL_STOPPED: begin
          if (edge_now) begin
            state_nxt = QUAL_LOCKED;
            count_nxt = COUNT_START;
          end
        end
        QUAL_OFF: begin
          state_nxt = QUAL_OFF;
        end
      endcase
    end
  end

  // Per-run statistics and the violation flag that travels with the next accepted cycle.
  always_comb begin
    cycle_count_nxt    = cycle_count_r;
    viol_count_nxt     = viol_count_r;
    viol_pending_nxt   = viol_pending_r;
    timeout_seen_nxt   = timeout_seen_r;
    timeout_cycles_nxt = timeout_cycles_r;
    if (i_run_start) begin
      cycle_count_nxt    = '0;
      viol_count_nxt     = '0;
      viol_pending_nxt   = 1'b0;
      timeout_seen_nxt   = 1'b0;
      timeout_cycles_nxt = '0;
    end else begin
      if (accept && (cycle_count_r != CYCLE_COUNT_FULL)) begin
        cycle_count_nxt = cycle_count_r + COUNT_W'(1);
      end
      // A violation in the clearing cycle is counted after the clear.
      if (i_clear_counters) begin
        viol_count_nxt = VCOUNT_W'(violation);
      end else if (violation && (viol_count_r != VIOL_COUNT_FULL)) begin
        viol_count_nxt = viol_count_r + VCOUNT_W'(1);
      end
      if (violation) begin
        viol_pending_nxt = 1'b1;
      end else if (accept) begin
        viol_pending_nxt = 1'b0;
      end
      if (timeout && !timeout_seen_r) begin
        timeout_seen_nxt   = 1'b1;
        timeout_cycles_nxt = cycle_count_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= QUAL_OFF;
      count_r          <= '0;
      level_prev_r     <= 1'b0;
      cycle_count_r    <= '0;
      viol_count_r     <= '0;
      viol_pending_r   <= 1'b0;
      timeout_seen_r   <= 1'b0;
      timeout_cycles_r <= '0;
    end else begin
      state_r          <= state_nxt;
      count_r          <= count_nxt;
      level_prev_r     <= i_level;
      cycle_count_r    <= cycle_count_nxt;
      viol_count_r     <= viol_count_nxt;
      viol_pending_r   <= viol_pending_nxt;
      timeout_seen_r   <= timeout_seen_nxt;
      timeout_cycles_r <= timeout_cycles_nxt;
    end
  end

  // Pulses come from registered state in the edge cycle itself, so an offset-0 strobe latches that cycle.
  // They are only raised in armed cycles other than the arm cycle (see the next-state logic).
  assign o_accept         = accept;
  assign o_accept_viol    = accept && viol_pending_r;
  assign o_viol           = violation;
  assign o_timeout        = timeout;
  assign o_locked         = state_r == QUAL_LOCKED;
  assign o_cycle_count    = cycle_count_r;
  assign o_viol_count     = viol_count_r;
  assign o_timeout_cycles = timeout_cycles_r;

`ifndef SYNTHESIS
  // An accepted cycle always has a legal period.
  a_accept_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_accept |-> (count_r >= i_min_period) && (count_r <= i_max_period));
  // At most one of accept, violation and timeout in any cycle.
  a_pulses_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_accept, o_viol, o_timeout}));
  // Timeout exactly when the side is counting, reaches MAX and sees no edge.
  a_timeout_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timeout == (i_armed && !i_run_start && ((state_r == QUAL_WAIT) || (state_r == QUAL_LOCKED))
                  && (count_r == i_max_period) && !edge_now));
  // Nothing is reported while not armed, nor in the arm cycle.
  a_no_pulse_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_armed || i_run_start |-> !o_accept && !o_viol && !o_timeout);
  // While counting, the period counter stays within 1..MAX.
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && ((state_r == QUAL_WAIT) || (state_r == QUAL_LOCKED))
    |-> (count_r <= i_max_period) && (count_r != '0));
  // Accepts and violations need a reference and an edge; a violation has a short period.
  a_accept_needs_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> (state_r == QUAL_LOCKED) && edge_now);
  a_viol_is_short_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_viol |-> (state_r == QUAL_LOCKED) && edge_now && count_below_min);
  a_viol_flag_with_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept_viol |-> o_accept);
  // After a timeout there is no reference until the next edge.
  a_timeout_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout |=> state_r == QUAL_STOPPED);
  a_accept_restarts_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |=> count_r == COUNT_START);
  // The accepted-cycle count moves only on an accept and saturates (an accept is never in the arm cycle).
  logic               cycles_step;
  logic               cycles_hold;
  logic [COUNT_W-1:0] cycles_up;
  assign cycles_step = o_accept && (cycle_count_r != CYCLE_COUNT_FULL);
  assign cycles_hold = !i_run_start && !cycles_step;
  assign cycles_up   = cycle_count_r + COUNT_W'(1);
  a_cycle_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_step |=> cycle_count_r == $past(cycles_up));
  a_cycle_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_hold |=> $stable(cycle_count_r));
  // The arm cycle starts a clean run.
  a_run_start_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_start |=> (state_r == QUAL_WAIT) && (count_r == COUNT_START) && (cycle_count_r == '0)
                    && (viol_count_r == '0) && !viol_pending_r && !timeout_seen_r
                    && (timeout_cycles_r == '0));
  // Two accepted edges of a run are at least MIN apart.
  logic [PERIOD_W:0] sva_since_accept_r;
  logic              sva_accept_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      sva_accept_seen_r  <= 1'b0;
      sva_since_accept_r <= '0;
    end else if (o_accept) begin
      sva_accept_seen_r  <= 1'b1;
      sva_since_accept_r <= (PERIOD_W + 1)'(1);
    end else if (sva_since_accept_r != '1) begin
      sva_since_accept_r <= sva_since_accept_r + 1'b1;
    end
  end
  a_accept_gap_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_accept && sva_accept_seen_r |-> sva_since_accept_r >= {1'b0, i_min_period});
  // The converse of a_accept_in_range and a_viol_is_short_edge.
  a_accept_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && !i_run_start && (state_r == QUAL_LOCKED) && edge_now && !count_below_min
    && (count_r <= i_max_period) |-> o_accept);
  a_viol_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_armed && !i_run_start && (state_r == QUAL_LOCKED) && edge_now && count_below_min |-> o_viol);
  // Violation count: a clear pulse outside the arm cycle restarts it at that cycle's own violation (counted
  // after the clear); with no clear and no arm it counts each violation and saturates. The arm cycle's clear
  // is in a_run_start_clears. Previous-cycle values, none from a reset cycle.
  logic                sva_viol_restart_r;
  logic                sva_viol_counting_r;
  logic [VCOUNT_W-1:0] sva_viol_cleared_r;
  logic [VCOUNT_W-1:0] sva_viol_up_r;
  always_ff @(posedge i_clk) begin
    sva_viol_restart_r <= i_rst_n && i_clear_counters && !i_run_start;
    sva_viol_counting_r <= i_rst_n && !i_clear_counters && !i_run_start;
    sva_viol_cleared_r <= VCOUNT_W'(o_viol);
    sva_viol_up_r <= (viol_count_r == VIOL_COUNT_FULL) ? viol_count_r : viol_count_r + VCOUNT_W'(o_viol);
  end
  a_viol_count_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_viol_restart_r |-> viol_count_r == sva_viol_cleared_r);
  a_viol_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_viol_counting_r |-> viol_count_r == sva_viol_up_r);
`endif

endmodule
