// Reference model of the capture ring and its readout order, written from the specification (Capture buffer,
// Stream readout): which records are kept, PRE_COUNT, POST_COUNT, END_REASON and the expected trace.
package cs_model_pkg;
  import km_pkg::*;

  typedef enum int {
    PH_IDLE,     // no run since reset
    PH_PRE,      // armed, not triggered
    PH_POST,     // triggered, capture open
    PH_ENDED,    // triggered capture ended
    PH_DISARMED  // disarmed before any trigger
  } phase_e;

  localparam int unsigned TRIGGER_BIT = REC_FLAGS_LSB + FLAG_TRIGGER;
  localparam int unsigned ID_LSB = REC_STAMP_LSB;  // the bench tags each record in beat 2

  class cs_model;
    int unsigned         depth;
    int unsigned         pre_trig;
    int unsigned         post_len;
    phase_e              phase;
    // records written before the trigger, newest last (the ring holds the last depth of them)
    bit          [127:0] pre_hist                                                                  [$];
    // every record kept by the capture in readout order: pre-trigger part, then post-trigger records
    bit          [127:0] kept_q                                                                    [$];
    // records that must still appear on the SRAM write port, in order, and their presentation cycle
    bit          [127:0] write_q                                                                   [$];
    int unsigned         write_cycle_q                                                             [$];
    int unsigned         fetch_idx;  // next kept record to be fetched by the readout
    int unsigned         sent_idx;  // next kept record to be sent on the stream
    int unsigned         pre_kept;
    int unsigned         post_written;
    end_reason_e         end_reason;
    end_reason_e         end_reason_alt;  // second legal reason when two ends coincide
    int unsigned         end_cycle;
    int unsigned         trig_cycle;
    bit                  triggered;
    int unsigned         trig_record_count;  // runs whose trigger record came in the trigger cycle
    string               errs                                                                      [$];

    function new(int unsigned ring_depth);
      depth = ring_depth;
      phase = PH_IDLE;
      clear_run();
    endfunction

    function void clear_run();
      pre_hist.delete();
      kept_q.delete();
      write_q.delete();
      write_cycle_q.delete();
      fetch_idx = 0;
      sent_idx = 0;
      pre_kept = 0;
      post_written = 0;
      end_reason = END_NONE;
      end_reason_alt = END_NONE;
      end_cycle = 0;
      trig_cycle = 0;
      triggered = 0;
    endfunction

    function void reset();
      clear_run();
      phase = PH_IDLE;
    endfunction

    function int unsigned unread();
      return kept_q.size() - fetch_idx;
    endfunction

    function void end_capture(int unsigned cycle, end_reason_e reason, end_reason_e alt);
      phase = PH_ENDED;
      end_reason = reason;
      end_reason_alt = alt;
      end_cycle = cycle;
    endfunction

    // a post-trigger record presented in this cycle (the trigger record is the first)
    function void post_record(int unsigned cycle, bit [127:0] record);
      bit [127:0] rec = record;
      // a write into a slot not yet fetched is refused: the ring is full of unread records
      if (unread() == depth) begin
        end_capture(cycle, END_OVERFLOW, END_OVERFLOW);
        return;
      end
      if (post_written == 0) rec[TRIGGER_BIT] = 1'b1;
      kept_q.push_back(rec);
      write_q.push_back(rec);
      write_cycle_q.push_back(cycle);
      post_written++;
      if (post_written == post_len) end_capture(cycle, END_POST_LEN, END_POST_LEN);
    endfunction

    // One cycle of inputs (the values held between two edges); grant is the readout fetch of this cycle.
    function void step(int unsigned cycle, bit run_start, bit armed, bit trigger, bit timeout, bit disarm,
                       bit rec_valid, bit [127:0] record, bit grant);
      if (run_start) begin
        clear_run();
        phase = PH_PRE;
        return;
      end
      case (phase)
        PH_PRE: begin
          if (armed && disarm) begin
            phase = PH_DISARMED;
            write_q.delete();
            write_cycle_q.delete();
          end else if (armed && trigger) begin
            triggered  = 1;
            trig_cycle = cycle;
            pre_kept   = (pre_trig < pre_hist.size()) ? pre_trig : pre_hist.size();
            for (int k = pre_hist.size() - pre_kept; k < pre_hist.size(); k++) kept_q.push_back(pre_hist[k]);
            if (timeout && post_len == 0) end_capture(cycle, END_TIMEOUT, END_POST_LEN);
            else if (timeout) end_capture(cycle, END_TIMEOUT, END_TIMEOUT);
            else if (post_len == 0) end_capture(cycle, END_POST_LEN, END_POST_LEN);
            else begin
              phase = PH_POST;
              if (rec_valid) begin
                trig_record_count++;
                post_record(cycle, record);
              end
            end
          end else if (armed && rec_valid) begin
            pre_hist.push_back(record);
            if (pre_hist.size() > depth) void'(pre_hist.pop_front());
            write_q.push_back(record);
            write_cycle_q.push_back(cycle);
          end
        end
        PH_POST: begin
          if (timeout) end_capture(cycle, END_TIMEOUT, END_TIMEOUT);
          else if (disarm) end_capture(cycle, END_DISARM, END_DISARM);
          else if (rec_valid) post_record(cycle, record);
        end
        default: ;
      endcase
      if (grant) begin
        if (!triggered || unread() == 0)
          errs.push_back($sformatf(
                         "cycle %0d: read granted with no unread record (kept %0d fetched %0d)",
                         cycle,
                         kept_q.size(),
                         fetch_idx
                         ));
        else fetch_idx++;
      end
    endfunction
  endclass

endpackage
