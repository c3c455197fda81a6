// Reference model of the bus-clock edge qualifier, written from the specification (Pin front end, Edge
// qualifier): states OFF/WAIT/LOCKED/STOPPED, period counter, accept/violation/timeout pulses and counters.
package eq_model_pkg;

  typedef enum int {
    Q_OFF,
    Q_WAIT,
    Q_LOCKED,
    Q_STOPPED
  } q_state_e;

  localparam longint unsigned CYCLE_COUNT_MAX = 64'hFFFF_FFFF;
  localparam longint unsigned VIOL_COUNT_MAX = 64'hFFFF;

  class eq_model;
    // registers
    q_state_e state;
    int unsigned count;
    bit prev_level;
    longint unsigned cycle_count;
    longint unsigned viol_count;
    longint unsigned viol_total;  // unsaturated, for the saturation check
    longint unsigned timeout_cycles;
    bit timed_out;
    bit viol_since_accept;
    // the previous armed cycle's clear pulse and violation, for the clear-timing scenarios
    bit last_clear;
    bit last_viol;
    // combinational outputs of the current cycle (eval)
    bit is_edge;
    bit accept;
    bit accept_viol;
    bit viol;
    bit timeout;
    // scenario coverage
    longint unsigned cov_accept_at_min;
    longint unsigned cov_accept_at_max;
    longint unsigned cov_viol_at_min_m1;
    longint unsigned cov_timeout_wait;
    longint unsigned cov_timeout_locked;
    longint unsigned cov_ref_after_arm;
    longint unsigned cov_ref_after_timeout;
    longint unsigned cov_accept_viol;
    longint unsigned cov_accept_falling;
    longint unsigned cov_run_start_locked;
    longint unsigned cov_clear_nonzero;
    longint unsigned cov_viol_saturated;
    longint unsigned cov_clear_with_viol;
    longint unsigned cov_clear_before_viol;
    longint unsigned cov_clear_after_viol;
    longint unsigned cov_clear_viol_saturated;
    longint unsigned accepts;
    longint unsigned viols;
    longint unsigned timeouts;

    function new();
      reset();
      cov_accept_at_min = 0;
      cov_accept_at_max = 0;
      cov_viol_at_min_m1 = 0;
      cov_timeout_wait = 0;
      cov_timeout_locked = 0;
      cov_ref_after_arm = 0;
      cov_ref_after_timeout = 0;
      cov_accept_viol = 0;
      cov_accept_falling = 0;
      cov_run_start_locked = 0;
      cov_clear_nonzero = 0;
      cov_viol_saturated = 0;
      cov_clear_with_viol = 0;
      cov_clear_before_viol = 0;
      cov_clear_after_viol = 0;
      cov_clear_viol_saturated = 0;
      accepts = 0;
      viols = 0;
      timeouts = 0;
    endfunction

    function void reset();
      state = Q_OFF;
      count = 0;
      prev_level = 1'b0;
      cycle_count = 0;
      viol_count = 0;
      viol_total = 0;
      timeout_cycles = 0;
      timed_out = 1'b0;
      viol_since_accept = 1'b0;
      last_clear = 1'b0;
      last_viol = 1'b0;
      is_edge = 1'b0;
      accept = 1'b0;
      accept_viol = 1'b0;
      viol = 1'b0;
      timeout = 1'b0;
    endfunction

    // Pulses of the current cycle from the registers and this cycle's inputs.
    function void eval(bit run_start, bit armed, bit level, bit falling, int unsigned min_period,
                       int unsigned max_period);
      bit active_level = !falling;
      is_edge = (level != prev_level) && (level == active_level);
      accept = 1'b0;
      viol = 1'b0;
      timeout = 1'b0;
      accept_viol = viol_since_accept;
      if (run_start || !armed) return;
      case (state)
        Q_WAIT:  if (!is_edge && count == max_period) timeout = 1'b1;
        Q_LOCKED: begin
          if (is_edge) begin
            if (count < min_period) viol = 1'b1;
            else accept = 1'b1;
          end else if (count == max_period) begin
            timeout = 1'b1;
          end
        end
        default: ;
      endcase
    endfunction

    // One rising clock edge with the inputs of the cycle before it.
    function void step(bit rst_n, bit run_start, bit armed, bit level, bit falling, int unsigned min_period,
                       int unsigned max_period, bit clear_counters);
      if (!rst_n) begin
        reset();
        return;
      end
      eval(run_start, armed, level, falling, min_period, max_period);
      if (run_start) begin
        if (state == Q_LOCKED) cov_run_start_locked++;
        state = Q_WAIT;
        count = 1;
        cycle_count = 0;
        viol_count = 0;
        viol_total = 0;
        timeout_cycles = 0;
        timed_out = 1'b0;
        viol_since_accept = 1'b0;
        last_clear = 1'b0;
        last_viol = 1'b0;
      end else if (!armed) begin
        state = Q_OFF;
        if (clear_counters) viol_count = 0;
        last_clear = 1'b0;
        last_viol  = 1'b0;
      end else begin
        case (state)
          Q_WAIT: begin
            if (is_edge) begin
              state = Q_LOCKED;
              count = 1;
              cov_ref_after_arm++;
            end else if (count == max_period) begin
              state = Q_STOPPED;
              cov_timeout_wait++;
            end else begin
              count++;
            end
          end
          Q_LOCKED: begin
            if (is_edge) begin
              if (count < min_period) begin
                if (count == min_period - 1) cov_viol_at_min_m1++;
                count++;
              end else begin
                if (count == min_period) cov_accept_at_min++;
                if (count == max_period) cov_accept_at_max++;
                if (viol_since_accept) cov_accept_viol++;
                if (falling) cov_accept_falling++;
                count = 1;
              end
            end else if (count == max_period) begin
              state = Q_STOPPED;
              cov_timeout_locked++;
            end else begin
              count++;
            end
          end
          Q_STOPPED: begin
            if (is_edge) begin
              state = Q_LOCKED;
              count = 1;
              cov_ref_after_timeout++;
            end
          end
          default: ;
        endcase
        if (accept) begin
          accepts++;
          if (cycle_count < CYCLE_COUNT_MAX) cycle_count++;
          viol_since_accept = 1'b0;
        end
        // CLEAR_COUNTERS acts first: a violation in the cycle of the clear pulse is counted after the clear
        if (clear_counters) begin
          if (viol_count != 0) cov_clear_nonzero++;
          if (viol) cov_clear_with_viol++;
          if (viol && viol_count == VIOL_COUNT_MAX) cov_clear_viol_saturated++;
          if (last_viol) cov_clear_after_viol++;
          viol_count = 0;
        end
        if (viol) begin
          viols++;
          viol_total++;
          if (last_clear) cov_clear_before_viol++;
          if (viol_count < VIOL_COUNT_MAX) viol_count++;
          else cov_viol_saturated++;
          viol_since_accept = 1'b1;
        end
        if (timeout) begin
          timeouts++;
          if (!timed_out) timeout_cycles = cycle_count;
          timed_out = 1'b1;
        end
        last_clear = clear_counters;
        last_viol  = viol;
      end
      prev_level = level;
    endfunction
  endclass

endpackage
