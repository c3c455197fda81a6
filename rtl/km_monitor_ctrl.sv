// kestrel-match monitor control: arm / trigger / end sequencing, trigger cause and index, sticky events.
// The trigger decision is combinational so the capture marks the trigger record in the cycle it is presented;
// everything visible to software (state, o_trigger, events, cause, index) is registered.
module km_monitor_ctrl
  import km_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // commands from the register file, one-cycle pulses
    input  logic                         i_cmd_arm,
    input  logic                         i_cmd_disarm,
    input  logic                         i_cmd_sw_trigger,
    input  logic        [NUM_CAUSES-1:0] i_trig_enable,
    input  logic                         i_trig_ext,
    // comparator output record
    input  logic                         i_rec_valid,
    input  logic                         i_rec_mismatch,
    input  logic                         i_rec_align_lost,
    // pair records since the arm (not cleared by CLEAR_COUNTERS)
    input  logic        [   COUNT_W-1:0] i_run_pair_count,
    // front ends and aligner
    input  logic                         i_lost_event,
    input  logic                         i_timeout_a,
    input  logic                         i_timeout_b,
    input  logic                         i_viol_a,
    input  logic                         i_viol_b,
    // capture
    input  logic                         i_cap_done,
    input  end_reason_e                  i_cap_end_reason,
    // events
    input  logic        [NUM_EVENTS-1:0] i_events_clear,
    input  logic        [NUM_EVENTS-1:0] i_irq_enable,
    output mon_state_e                   o_state,
    output logic                         o_run_start,
    output logic                         o_armed,
    output logic                         o_trigger_now,
    output logic                         o_trigger,
    output logic        [NUM_EVENTS-1:0] o_events,
    output logic                         o_irq,
    output logic        [NUM_CAUSES-1:0] o_trig_cause,
    output logic        [   COUNT_W-1:0] o_trig_index,
    output logic        [   STAMP_W-1:0] o_stamp
);

  mon_state_e                  state_r;
  mon_state_e                  state_nxt;
  logic                        trigger_r;
  logic                        trigger_nxt;
  logic       [NUM_CAUSES-1:0] trig_cause_r;
  logic       [NUM_CAUSES-1:0] trig_cause_nxt;
  logic       [   COUNT_W-1:0] trig_index_r;
  logic       [   COUNT_W-1:0] trig_index_nxt;
  logic       [NUM_EVENTS-1:0] events_r;
  logic       [NUM_EVENTS-1:0] events_nxt;
  logic                        trig_ext_prev_r;
  logic                        align_lost_seen_r;
  logic                        align_lost_seen_nxt;
  logic       [   STAMP_W-1:0] stamp_r;

  logic                        run_start;
  logic                        rec_mismatch;
  logic                        rec_align_lost;
  logic       [NUM_CAUSES-1:0] causes;
  logic       [NUM_CAUSES-1:0] causes_enabled;
  logic                        trigger_now;
  logic                        capture_done;
  logic       [NUM_EVENTS-1:0] event_set;

  // The register file refuses ARM unless the monitor is idle; the state check keeps the unit safe alone.
  assign run_start      = i_cmd_arm && (state_r == MON_IDLE);
  assign rec_mismatch   = i_rec_valid && i_rec_mismatch;
  assign rec_align_lost = i_rec_valid && i_rec_align_lost;

  // ------------------------------------------------------------------------------------------------
  // Trigger causes and decision
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    causes                   = '0;
    causes[CAUSE_MISMATCH]   = rec_mismatch;
    causes[CAUSE_ALIGN_LOST] = rec_align_lost && !align_lost_seen_r;
    causes[CAUSE_TIMEOUT]    = i_timeout_a || i_timeout_b;
    causes[CAUSE_VIOLATION]  = i_viol_a || i_viol_b;
    causes[CAUSE_SOFTWARE]   = i_cmd_sw_trigger;
    causes[CAUSE_EXTERNAL]   = i_trig_ext && !trig_ext_prev_r;
  end

  assign causes_enabled = causes & i_trig_enable;
  assign trigger_now    = (state_r == MON_ARMED) && !i_cmd_disarm && (causes_enabled != '0);
  // A capture's end only counts after a trigger of this run; its registered done pulse comes at the
  // earliest in the cycle after the trigger cycle, when the state is TRIGGERED.
  assign capture_done   = i_cap_done && trigger_r;

  // Only the first ALIGN_LOST record of a run is a trigger cause; every later record carries the flag too.
  always_comb begin
    align_lost_seen_nxt = align_lost_seen_r || rec_align_lost;
    if (run_start) begin
      align_lost_seen_nxt = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      MON_IDLE: begin
        if (run_start) begin
          state_nxt = MON_ARMED;
        end
      end
      MON_ARMED: begin
        if (i_cmd_disarm) begin
          state_nxt = MON_IDLE;
        end else if (trigger_now) begin
          // The capture reports its end at the earliest in the cycle after the trigger (a_no_done_armed).
          state_nxt = MON_TRIGGERED;
        end
      end
      MON_TRIGGERED: begin
        if (capture_done) begin
          state_nxt = MON_IDLE;
        end
      end
      default: begin
        state_nxt = MON_IDLE;
      end
    endcase
  end

  always_comb begin
    trigger_nxt    = trigger_r;
    trig_cause_nxt = trig_cause_r;
    trig_index_nxt = trig_index_r;
    if (run_start) begin
      trigger_nxt    = 1'b0;
      trig_cause_nxt = '0;
      trig_index_nxt = '0;
    end else if (trigger_now) begin
      trigger_nxt    = 1'b1;
      trig_cause_nxt = causes_enabled;
      trig_index_nxt = i_run_pair_count;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Sticky events: a set wins over a clear in the same cycle; ARM clears them all
  // ------------------------------------------------------------------------------------------------
  // The datapath events are final at the run end: in IDLE neither is set, which drops the ALIGN_LOST pulse
  // of a losing push in the last armed cycle (it arrives in the first IDLE cycle).
  always_comb begin
    event_set                  = '0;
    event_set[EV_DIVERGED]     = rec_mismatch && (state_r != MON_IDLE);
    event_set[EV_ALIGN_LOST]   = i_lost_event && (state_r != MON_IDLE);
    event_set[EV_TIMEOUT_A]    = i_timeout_a;
    event_set[EV_TIMEOUT_B]    = i_timeout_b;
    event_set[EV_VIOL_A]       = i_viol_a;
    event_set[EV_VIOL_B]       = i_viol_b;
    event_set[EV_TRIGGERED]    = trigger_now;
    event_set[EV_CAPTURE_DONE] = capture_done;
    event_set[EV_OVERFLOW]     = capture_done && (i_cap_end_reason == END_OVERFLOW);
  end

  always_comb begin
    events_nxt = (events_r & ~i_events_clear) | event_set;
    if (run_start) begin
      events_nxt = '0;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Flops
  // ------------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= MON_IDLE;
      trigger_r         <= 1'b0;
      trig_cause_r      <= '0;
      trig_index_r      <= '0;
      events_r          <= '0;
      trig_ext_prev_r   <= 1'b0;
      align_lost_seen_r <= 1'b0;
      stamp_r           <= '0;
    end else begin
      state_r           <= state_nxt;
      trigger_r         <= trigger_nxt;
      trig_cause_r      <= trig_cause_nxt;
      trig_index_r      <= trig_index_nxt;
      events_r          <= events_nxt;
      trig_ext_prev_r   <= i_trig_ext;
      align_lost_seen_r <= align_lost_seen_nxt;
      stamp_r           <= stamp_r + STAMP_W'(1);
    end
  end

  assign o_state       = state_r;
  assign o_run_start   = run_start;
  assign o_armed       = state_r != MON_IDLE;
  assign o_trigger_now = trigger_now;
  assign o_trigger     = trigger_r;
  assign o_events      = events_r;
  assign o_irq         = (events_r & i_irq_enable) != '0;
  assign o_trig_cause  = trig_cause_r;
  assign o_trig_index  = trig_index_r;
  assign o_stamp       = stamp_r;

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == MON_IDLE) || (state_r == MON_ARMED) || (state_r == MON_TRIGGERED));
  a_run_start_from_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |-> (state_r == MON_IDLE));
  a_armed_after_run_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |=> (state_r == MON_ARMED));
  a_trigger_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_now |-> (state_r == MON_ARMED));
  a_trigger_now_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_now |-> (causes_enabled != '0));
  // o_trigger rises only after a trigger and stays high until the next run start.
  a_trigger_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_trigger ##1 o_trigger |-> $past(trigger_now));
  a_trigger_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger && !run_start |=> o_trigger);
  a_trigger_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |=> !o_trigger);
  a_trigger_not_before_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == MON_ARMED) |-> !o_trigger);
  a_triggered_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == MON_TRIGGERED) |-> o_trigger);
  a_cause_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger |-> (trig_cause_r != '0));
  a_cause_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger && !run_start |=> $stable(
      trig_cause_r
  ) && $stable(
      trig_index_r
  ));
  a_events_cleared_by_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |=> (events_r == '0));
  // Outside the arm cycle an event stays set unless cleared, and a source sets it even against a clear.
  a_event_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_start |=> (events_r & $past(
      events_r & ~i_events_clear
  )) == $past(
      events_r & ~i_events_clear
  ));
  a_event_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_start |=> (events_r & $past(
      event_set
  )) == $past(
      event_set
  ));
  a_triggered_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_now |=> events_r[EV_TRIGGERED]);
  // The capture's done pulse never comes before the state is TRIGGERED, so a trigger and the end of its
  // capture are never in one cycle.
  a_no_done_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == MON_ARMED) |-> !i_cap_done);
  // Run end: no datapath event is set from the first IDLE cycle on.
  a_no_datapath_event_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == MON_IDLE) |-> !event_set[EV_DIVERGED] && !event_set[EV_ALIGN_LOST]);
  a_stamp_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (stamp_r == $past(
      stamp_r
  ) + STAMP_W'(1)));
`endif

endmodule
