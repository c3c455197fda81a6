// Proof harness for km_edge_qualifier: a reference of the specification's state table, checked against the
// unit's pulses and violation count with immediate assertions. The environment keeps the configuration legal and static while armed.
module km_edge_qualifier_props
  import km_pkg::*;
#(
    parameter int unsigned MAX_PERIOD = 15
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_run_start,
    input logic                i_armed,
    input logic                i_level,
    input logic                i_falling,
    input logic [PERIOD_W-1:0] i_min_period,
    input logic [PERIOD_W-1:0] i_max_period,
    input logic                i_clear_counters
);

  localparam logic [PERIOD_W-1:0] PERIOD_ONE = PERIOD_W'(1);
  localparam logic [PERIOD_W-1:0] PERIOD_LEGAL_MIN = PERIOD_W'(2);
  localparam logic [PERIOD_W-1:0] PERIOD_LEGAL_MAX = PERIOD_W'(MAX_PERIOD);
  // cycles since the last accept, one bit wider than a period so it can pass MAX_PERIOD before saturating
  localparam int unsigned GAP_W = PERIOD_W + 1;
  localparam logic [GAP_W-1:0] GAP_ONE = GAP_W'(1);
  localparam logic [GAP_W-1:0] GAP_FULL = '1;
  localparam logic [VCOUNT_W-1:0] VIOL_COUNT_FULL = '1;
  // encoding of the unit's state enum, for the helper invariants only
  localparam logic [1:0] QUAL_OFF_CODE = 2'd0;
  localparam logic [1:0] QUAL_WAIT_CODE = 2'd1;
  localparam logic [1:0] QUAL_LOCKED_CODE = 2'd2;
  localparam logic [1:0] QUAL_STOPPED_CODE = 2'd3;

  logic                o_accept;
  logic                o_accept_viol;
  logic                o_viol;
  logic                o_timeout;
  logic                o_locked;
  logic [ COUNT_W-1:0] o_cycle_count;
  logic [VCOUNT_W-1:0] o_viol_count;
  logic [ COUNT_W-1:0] o_timeout_cycles;

  km_edge_qualifier #(
      .MAX_PERIOD(MAX_PERIOD)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_start     (i_run_start),
      .i_armed         (i_armed),
      .i_level         (i_level),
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

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0, legal and static configuration while armed
  // ------------------------------------------------------------------------------------------------
  logic                init_r = 1'b1;  // formal only: marks step 0, the reset cycle
  logic                past_valid_r;
  logic                falling_prev_r;
  logic [PERIOD_W-1:0] min_prev_r;
  logic [PERIOD_W-1:0] max_prev_r;

  always_ff @(posedge i_clk) begin
    init_r         <= 1'b0;
    past_valid_r   <= !init_r;
    falling_prev_r <= i_falling;
    min_prev_r     <= i_min_period;
    max_prev_r     <= i_max_period;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume ((i_min_period >= PERIOD_LEGAL_MIN) && (i_min_period <= PERIOD_LEGAL_MAX));
    assume ((i_max_period >= PERIOD_LEGAL_MIN) && (i_max_period <= PERIOD_LEGAL_MAX));
    // Configuration writes are refused while armed, and the arm cycle is not armed yet.
    if (!init_r && i_armed) begin
      assume (i_falling == falling_prev_r);
      assume (i_min_period == min_prev_r);
      assume (i_max_period == max_prev_r);
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification's state table: run (not OFF), counting (WAIT or LOCKED), locked,
  // and the cycles since the reference. Past MAX the counter holds at MAX, as the unit's does.
  // ------------------------------------------------------------------------------------------------
  logic                level_prev_r;
  logic                edge_now;
  logic                active;
  logic                run_r;
  logic                counting_r;
  logic                locked_r;
  logic [PERIOD_W-1:0] since_ref_r;
  logic [PERIOD_W-1:0] since_ref_up;
  logic                ref_accept;
  logic                ref_viol;
  logic                ref_timeout;
  logic                accept_seen_r;
  logic [   GAP_W-1:0] since_accept_r;
  // previous-cycle values for the violation count: reset, arm, clear pulse, the table's violation, the count
  logic                rst_n_prev_r;
  logic                run_start_prev_r;
  logic                clear_prev_r;
  logic                ref_viol_prev_r;
  logic [VCOUNT_W-1:0] viol_count_prev_r;
  logic [VCOUNT_W-1:0] viol_count_up;
  logic                clear_with_viol;

  assign edge_now = (i_level != level_prev_r) && (i_level == !i_falling);
  assign active = i_armed && !i_run_start && run_r;
  assign since_ref_up = (since_ref_r < i_max_period) ? since_ref_r + PERIOD_ONE : since_ref_r;
  assign ref_accept   = active && locked_r && edge_now && (since_ref_r >= i_min_period)
                        && (since_ref_r <= i_max_period);
  assign ref_viol = active && locked_r && edge_now && (since_ref_r < i_min_period);
  assign ref_timeout = active && counting_r && !edge_now && (since_ref_r == i_max_period);
  // the count's normal step: one more per violation, saturating at the all-ones value
  assign viol_count_up = (viol_count_prev_r == VIOL_COUNT_FULL) ? viol_count_prev_r
                         : viol_count_prev_r + VCOUNT_W'(ref_viol_prev_r);
  assign clear_with_viol = i_clear_counters && ref_viol && !i_run_start;

  always_ff @(posedge i_clk) begin
    rst_n_prev_r      <= i_rst_n;
    run_start_prev_r  <= i_run_start;
    clear_prev_r      <= i_clear_counters;
    ref_viol_prev_r   <= ref_viol;
    viol_count_prev_r <= o_viol_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_prev_r   <= 1'b0;
      run_r          <= 1'b0;
      counting_r     <= 1'b0;
      locked_r       <= 1'b0;
      since_ref_r    <= '0;
      accept_seen_r  <= 1'b0;
      since_accept_r <= '0;
    end else begin
      level_prev_r <= i_level;
      if (i_run_start) begin
        run_r       <= 1'b1;
        counting_r  <= 1'b1;
        locked_r    <= 1'b0;
        since_ref_r <= PERIOD_ONE;
      end else if (!i_armed) begin
        run_r <= 1'b0;
      end else if (run_r) begin
        if (edge_now && (!locked_r || ref_accept)) begin
          // first edge after arming or after a timeout, or an accepted edge: new reference
          counting_r  <= 1'b1;
          locked_r    <= 1'b1;
          since_ref_r <= PERIOD_ONE;
        end else if (ref_timeout) begin
          counting_r <= 1'b0;
          locked_r   <= 1'b0;
        end else if (counting_r) begin
          since_ref_r <= since_ref_up;
        end
      end
      // distance between accepted edges, measured from the unit's own pulses
      if (i_run_start) begin
        accept_seen_r  <= 1'b0;
        since_accept_r <= GAP_ONE;
      end else if (o_accept) begin
        accept_seen_r  <= 1'b1;
        since_accept_r <= GAP_ONE;
      end else if (since_accept_r != GAP_FULL) begin
        since_accept_r <= since_accept_r + GAP_ONE;
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // no cycle for a period outside [MIN, MAX]; accept exactly as the table says
      p_accept_in_range :
      assert (!o_accept || ((since_ref_r >= i_min_period) && (since_ref_r <= i_max_period)));
      p_accept_exact : assert (o_accept == ref_accept);
      // two accepted edges are at least MIN apart
      p_accept_gap : assert (!(o_accept && accept_seen_r) || (GAP_W'(i_min_period) <= since_accept_r));
      // timeout exactly when the counter reaches MAX without an edge, and only while counting
      p_timeout_exact : assert (o_timeout == ref_timeout);
      p_viol_exact : assert (o_viol == ref_viol);
      p_accept_viol_needs_accept : assert (!o_accept_viol || o_accept);
      p_pulses_exclusive : assert ((32'(o_accept) + 32'(o_viol) + 32'(o_timeout)) <= 32'd1);
      p_no_pulse_unarmed : assert (active || !(o_accept || o_viol || o_timeout));
      p_locked_exact : assert (o_locked == (run_r && locked_r));
      // violation count: zero after reset and after the arm cycle; after a clear pulse (not the arm cycle)
      // the violation of the clear's own cycle, counted after the clear; otherwise one more per violation,
      // saturating
      p_viol_count_reset : assert (rst_n_prev_r || (o_viol_count == '0));
      p_viol_count_arm : assert (!(rst_n_prev_r && run_start_prev_r) || (o_viol_count == '0));
      p_viol_count_clear :
      assert (!(rst_n_prev_r && !run_start_prev_r && clear_prev_r)
              || (o_viol_count == VCOUNT_W'(ref_viol_prev_r)));
      p_viol_count_step :
      assert (!(rst_n_prev_r && !run_start_prev_r && !clear_prev_r) || (o_viol_count == viol_count_up));
`ifdef KIND_HELPERS
      // helper invariants for k-induction: the unit's state and counter follow the reference
      h_level_prev : assert (u_dut.level_prev_r == level_prev_r);
      h_state_off : assert ((u_dut.state_r == QUAL_OFF_CODE) == !run_r);
      h_state_wait : assert ((u_dut.state_r == QUAL_WAIT_CODE) == (run_r && counting_r && !locked_r));
      h_state_locked : assert ((u_dut.state_r == QUAL_LOCKED_CODE) == (run_r && locked_r));
      h_state_stopped : assert ((u_dut.state_r == QUAL_STOPPED_CODE) == (run_r && !counting_r));
      h_locked_counts : assert (!locked_r || counting_r);
      h_count : assert (!(run_r && counting_r) || (u_dut.count_r == since_ref_r));
      h_count_range :
      assert (!(i_armed && run_r && counting_r) || ((since_ref_r >= PERIOD_ONE) && (since_ref_r <= i_max_period)));
      h_gap : assert (!(run_r && locked_r && accept_seen_r) || (since_accept_r >= GAP_W'(since_ref_r)));
`endif
    end
  end

  // Covers: each outcome of the table is reachable within the proof depth.
  always_comb begin
    if (!init_r) begin
      c_accept : cover (o_accept);
      c_accept_at_min : cover (o_accept && (since_ref_r == i_min_period));
      c_accept_at_max : cover (o_accept && (since_ref_r == i_max_period));
      c_second_accept : cover (o_accept && accept_seen_r);
      c_viol : cover (o_viol);
      c_accept_after_viol : cover (o_accept_viol);
      c_timeout : cover (o_timeout);
      c_relock_after_timeout : cover (run_r && !counting_r && edge_now && active);
      // a clear pulse in a violation's cycle, with violations already counted before it
      c_clear_with_viol : cover (clear_with_viol && (o_viol_count != '0));
      // and the cycle after it: the count restarted at one
      c_count_one_after_clear :
      cover (rst_n_prev_r && !run_start_prev_r && clear_prev_r && ref_viol_prev_r && (viol_count_prev_r != '0)
             && (o_viol_count == VCOUNT_W'(1)));
    end
  end

endmodule
