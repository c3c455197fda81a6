// Reference model of the skew aligner, written from the specification (Skew aligner): start pattern, per-side
// FIFOs, saturating skew counter, loss of alignment, pair / single-side pops and the registered output entry;
// and the run end (Monitor control): while not armed nothing is pushed or popped, the FIFO entries are
// discarded, and STARTED, ALIGN_LOST and SKEW hold.
package al_model_pkg;
  import km_pkg::*;

  localparam int SKEW_LIMIT = 127;
  localparam int FIELD_MIN = -8;
  localparam int FIELD_MAX = 7;
  localparam int DELTA_MIN = -32768;
  localparam int DELTA_MAX = 32767;

  typedef struct {
    bit [DATA_W-1:0]  data;
    bit [STAMP_W-1:0] stamp;
    bit               viol;
    int               skew;
  } al_entry_t;

  class al_model;
    int unsigned max_skew;
    int unsigned width;
    al_entry_t fifo_a[$];
    al_entry_t fifo_b[$];
    int skew;
    int skew_min;
    int skew_max;
    bit lost;
    bit started_a;
    bit started_b;
    longint unsigned popped_a;
    longint unsigned popped_b;
    // registered output entry and pulses
    bit valid;
    bit pair;
    bit a_valid;
    bit b_valid;
    bit [DATA_W-1:0] a_data;
    bit [DATA_W-1:0] b_data;
    longint unsigned index;
    int skew_field;
    int delta;
    bit viol_a;
    bit viol_b;
    bit lost_entry;
    bit lost_event;
    // coverage
    longint unsigned pairs;
    longint unsigned singles_a;
    longint unsigned singles_b;
    longint unsigned losses;
    longint unsigned both_push;
    longint unsigned delta_sat_pos;
    longint unsigned delta_sat_neg;
    longint unsigned field_sat;
    longint unsigned skew_sat;
    longint unsigned max_occupancy;
    longint unsigned ends_with_entries;  // run ends with entries left in a FIFO

    function new(int unsigned max_skew_arg, int unsigned width_arg);
      max_skew = max_skew_arg;
      width = width_arg;
      reset();
      pairs = 0;
      singles_a = 0;
      singles_b = 0;
      losses = 0;
      both_push = 0;
      delta_sat_pos = 0;
      delta_sat_neg = 0;
      field_sat = 0;
      skew_sat = 0;
      max_occupancy = 0;
      ends_with_entries = 0;
    endfunction

    function void clear_run();
      fifo_a.delete();
      fifo_b.delete();
      skew = 0;
      skew_min = 0;
      skew_max = 0;
      lost = 1'b0;
      started_a = 1'b0;
      started_b = 1'b0;
      popped_a = 0;
      popped_b = 0;
    endfunction

    function void clear_output();
      valid = 1'b0;
      pair = 1'b0;
      a_valid = 1'b0;
      b_valid = 1'b0;
      a_data = '0;
      b_data = '0;
      index = 0;
      skew_field = 0;
      delta = 0;
      viol_a = 1'b0;
      viol_b = 1'b0;
      lost_entry = 1'b0;
    endfunction

    function void reset();
      clear_run();
      clear_output();
      lost_event = 1'b0;
    endfunction

    function int saturate(int value, int low, int high);
      return (value < low) ? low : ((value > high) ? high : value);
    endfunction

    function int field_of(int stored_skew);
      if (stored_skew < FIELD_MIN || stored_skew > FIELD_MAX) field_sat++;
      return saturate(stored_skew, FIELD_MIN, FIELD_MAX);
    endfunction

    function int delta_of(bit [STAMP_W-1:0] stamp_a, bit [STAMP_W-1:0] stamp_b);
      bit [STAMP_W-1:0] diff = stamp_b - stamp_a;
      int signed_diff = int'($signed(diff));
      if (signed_diff > DELTA_MAX) delta_sat_pos++;
      if (signed_diff < DELTA_MIN) delta_sat_neg++;
      return saturate(signed_diff, DELTA_MIN, DELTA_MAX);
    endfunction

    function bit [DATA_W-1:0] pin_mask();
      return (width >= DATA_W) ? '1 : ((DATA_W'(1) << width) - 1);
    endfunction

    function void step(bit rst_n, bit run_start, bit armed, bit [DATA_W-1:0] start_mask,
                       bit [DATA_W-1:0] start_value, bit a_push_in, bit [DATA_W-1:0] a_data_in,
                       bit [STAMP_W-1:0] a_stamp_in, bit a_viol_in, bit b_push_in, bit [DATA_W-1:0] b_data_in,
                       bit [STAMP_W-1:0] b_stamp_in, bit b_viol_in);
      bit was_lost;
      bit push_a;
      bit push_b;
      int skew_next;
      al_entry_t entry_a;
      al_entry_t entry_b;
      bit [DATA_W-1:0] mask;
      if (!rst_n) begin
        reset();
        return;
      end
      was_lost = lost;
      mask = start_mask & pin_mask();
      // pop, decided from the state at the start of the cycle; presented from the next cycle
      clear_output();
      if (armed && !run_start) begin
        if (!lost) begin
          if (fifo_a.size() > 0 && fifo_b.size() > 0) begin
            entry_a = fifo_a.pop_front();
            entry_b = fifo_b.pop_front();
            valid = 1'b1;
            pair = 1'b1;
            a_valid = 1'b1;
            b_valid = 1'b1;
            a_data = entry_a.data;
            b_data = entry_b.data;
            index = popped_a;
            skew_field = field_of((entry_a.skew <= 0) ? entry_a.skew : entry_b.skew);
            delta = delta_of(entry_a.stamp, entry_b.stamp);
            viol_a = entry_a.viol;
            viol_b = entry_b.viol;
            popped_a++;
            popped_b++;
            pairs++;
          end
        end else if (fifo_a.size() > 0) begin
          entry_a = fifo_a.pop_front();
          valid = 1'b1;
          a_valid = 1'b1;
          a_data = entry_a.data;
          index = popped_a;
          skew_field = field_of(entry_a.skew);
          viol_a = entry_a.viol;
          lost_entry = 1'b1;
          popped_a++;
          singles_a++;
        end else if (fifo_b.size() > 0) begin
          entry_b = fifo_b.pop_front();
          valid = 1'b1;
          b_valid = 1'b1;
          b_data = entry_b.data;
          index = popped_b;
          skew_field = field_of(entry_b.skew);
          viol_b = entry_b.viol;
          lost_entry = 1'b1;
          popped_b++;
          singles_b++;
        end
      end
      if (run_start) begin
        clear_run();
        clear_output();
      end else if (armed) begin
        // push, after the start pattern
        push_a = a_push_in && (started_a || ((a_data_in & mask) == (start_value & mask)));
        push_b = b_push_in && (started_b || ((b_data_in & mask) == (start_value & mask)));
        if (push_a && push_b) both_push++;
        skew_next = skew + int'(push_a) - int'(push_b);
        if (skew_next > SKEW_LIMIT || skew_next < -SKEW_LIMIT) skew_sat++;
        skew_next = saturate(skew_next, -SKEW_LIMIT, SKEW_LIMIT);
        if (push_a) begin
          entry_a.data  = a_data_in & pin_mask();
          entry_a.stamp = a_stamp_in;
          entry_a.viol  = a_viol_in;
          entry_a.skew  = skew_next;
          fifo_a.push_back(entry_a);
          started_a = 1'b1;
        end
        if (push_b) begin
          entry_b.data  = b_data_in & pin_mask();
          entry_b.stamp = b_stamp_in;
          entry_b.viol  = b_viol_in;
          entry_b.skew  = skew_next;
          fifo_b.push_back(entry_b);
          started_b = 1'b1;
        end
        if (!lost && (skew_next > int'(max_skew) || skew_next < -int'(max_skew))) begin
          lost = 1'b1;
          losses++;
        end
        skew = skew_next;
        if (skew < skew_min) skew_min = skew;
        if (skew > skew_max) skew_max = skew;
        if (!lost && fifo_a.size() > max_occupancy) max_occupancy = fifo_a.size();
        if (!lost && fifo_b.size() > max_occupancy) max_occupancy = fifo_b.size();
      end else begin
        // not armed: the run has ended; what is left in the FIFOs is discarded
        if (fifo_a.size() > 0 || fifo_b.size() > 0) ends_with_entries++;
        fifo_a.delete();
        fifo_b.delete();
      end
      lost_event = lost && !was_lost;
    endfunction
  endclass

endpackage
