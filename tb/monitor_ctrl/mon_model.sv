// Reference model of the monitor control, written from the specification (Monitor control): run state,
// trigger causes and their latch (TRIG_INDEX: the comparator's run pair count in the trigger cycle), sticky
// events with set-over-clear, interrupt and strobe time; from the run end (the first IDLE cycle) a record or
// an aligner loss sets no DIVERGED or ALIGN_LOST event.
package mon_model_pkg;
  import km_pkg::*;

  typedef struct {
    bit                  rst_n;
    bit                  cmd_arm;
    bit                  cmd_disarm;
    bit                  cmd_sw_trigger;
    bit [NUM_CAUSES-1:0] trig_enable;
    bit                  trig_ext;
    bit                  rec_valid;
    bit                  rec_mismatch;
    bit                  rec_align_lost;
    bit [31:0]           run_pair_count;  // the comparator's pair records since the arm
    bit                  lost_event;
    bit                  timeout_a;
    bit                  timeout_b;
    bit                  viol_a;
    bit                  viol_b;
    bit                  cap_done;
    end_reason_e         cap_end_reason;
    bit [NUM_EVENTS-1:0] events_clear;
    bit [NUM_EVENTS-1:0] irq_enable;
  } mon_in_t;

  class mon_model;
    mon_state_e                  state;
    bit                          ext_prev;
    bit         [NUM_EVENTS-1:0] events;
    bit         [NUM_CAUSES-1:0] trig_cause;
    bit         [          31:0] trig_index;
    bit                          trigger_r;
    bit         [          23:0] stamp;

    function void reset();
      state = MON_IDLE;
      ext_prev = 0;
      events = '0;
      trig_cause = '0;
      trig_index = '0;
      trigger_r = 0;
      stamp = '0;
    endfunction

    // causes that fire in this cycle, before the enables
    function bit [NUM_CAUSES-1:0] fired(mon_in_t in);
      bit [NUM_CAUSES-1:0] causes = '0;
      causes[CAUSE_MISMATCH] = in.rec_valid && in.rec_mismatch;
      causes[CAUSE_ALIGN_LOST] = in.rec_valid && in.rec_align_lost;
      causes[CAUSE_TIMEOUT] = in.timeout_a || in.timeout_b;
      causes[CAUSE_VIOLATION] = in.viol_a || in.viol_b;
      causes[CAUSE_SOFTWARE] = in.cmd_sw_trigger;
      causes[CAUSE_EXTERNAL] = in.trig_ext && !ext_prev;
      return causes;
    endfunction

    function bit run_start_now(mon_in_t in);
      return in.cmd_arm && state == MON_IDLE;
    endfunction

    function bit trigger_now(mon_in_t in);
      return state == MON_ARMED && !in.cmd_disarm && ((fired(in) & in.trig_enable) != 0);
    endfunction

    function bit irq(mon_in_t in);
      return (events & in.irq_enable) != 0;
    endfunction

    function void step(mon_in_t in);
      bit [NUM_EVENTS-1:0] set_now = '0;
      bit take = trigger_now(in);
      bit start = run_start_now(in);
      bit [NUM_CAUSES-1:0] causes = fired(in) & in.trig_enable;
      if (!in.rst_n) begin
        reset();
        return;
      end
      stamp = stamp + 1;
      ext_prev = in.trig_ext;
      set_now[EV_DIVERGED] = state != MON_IDLE && in.rec_valid && in.rec_mismatch;
      set_now[EV_ALIGN_LOST] = state != MON_IDLE && in.lost_event;
      set_now[EV_TIMEOUT_A] = in.timeout_a;
      set_now[EV_TIMEOUT_B] = in.timeout_b;
      set_now[EV_VIOL_A] = in.viol_a;
      set_now[EV_VIOL_B] = in.viol_b;
      set_now[EV_TRIGGERED] = take;
      set_now[EV_CAPTURE_DONE] = in.cap_done;
      set_now[EV_OVERFLOW] = in.cap_done && in.cap_end_reason == END_OVERFLOW;
      if (start) begin
        state = MON_ARMED;
        events = '0;
        trig_cause = '0;
        trig_index = '0;
        trigger_r = 0;
        return;
      end
      events = (events & ~in.events_clear) | set_now;
      case (state)
        MON_ARMED: begin
          if (in.cmd_disarm) state = MON_IDLE;
          else if (take) state = MON_TRIGGERED;
        end
        MON_TRIGGERED: if (in.cap_done) state = MON_IDLE;
        default: ;
      endcase
      if (take) begin
        trig_cause = causes;
        // pair records since the arm before this cycle; CLEAR_COUNTERS does not renumber them
        trig_index = in.run_pair_count;
        trigger_r  = 1;
      end
    endfunction
  endclass

endpackage
