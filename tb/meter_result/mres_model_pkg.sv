// Reference model of the meter result unit, written from the meter specification (Results and stream): the
// result banks, the 16-beat record of the record format table, the FIFO of whole records with its drop rule,
// DROPPED_COUNT, and the stream offering beat b of the oldest record.
package mres_model_pkg;
  import meter_pkg::*;

  localparam int unsigned MODEL_BEATS = 16;

  typedef bit [31:0] record_t[MODEL_BEATS];

  // The record of one result, beat by beat as the specification's record format table lists it.
  function automatic record_t build_record(input result_t res);
    record_t record;
    bit [7:0] flags;
    flags = {3'b000, res.freq_sat, res.duty_sat, res.mean_sat, res.gate.oor, res.gate.sq_over};
    record[0] = {8'h4D, 8'd16, flags, 8'(res.channel)};
    record[1] = res.gate.gate_number;
    record[2] = res.gate.period_count;
    record[3] = res.gate.sum_period[31:0];
    record[4] = {16'd0, res.gate.sum_period[47:32]};
    record[5] = res.gate.sum_high[31:0];
    record[6] = {16'd0, res.gate.sum_high[47:32]};
    record[7] = res.gate.sum_sq[31:0];
    record[8] = res.gate.sum_sq[63:32];
    record[9] = res.gate.min_period;
    record[10] = res.gate.max_period;
    record[11] = res.gate.min_high;
    record[12] = res.gate.max_high;
    record[13] = res.mean[31:0];
    record[14] = {res.duty, res.mean[47:32]};
    record[15] = res.freq;
    return record;
  endfunction

  class mres_model;
    int unsigned channels;
    int unsigned fifo_depth;
    result_t bank_result[];
    bit [31:0] bank_count[];
    record_t fifo[$];
    int unsigned beat;
    bit [31:0] dropped_count;
    // what the last edge did, for the bench's measurements
    bit pushed_into_empty;
    bit dropped;
    bit bank_written;
    int unsigned bank_channel;

    function new(int unsigned channels_arg, int unsigned fifo_depth_arg);
      channels = channels_arg;
      fifo_depth = fifo_depth_arg;
      bank_result = new[channels];
      bank_count = new[channels];
      reset();
    endfunction

    function void clear_banks();
      for (int channel = 0; channel < int'(channels); channel++) begin
        bank_result[channel] = '0;
        bank_count[channel]  = 0;
      end
    endfunction

    function void reset();
      clear_banks();
      fifo.delete();
      beat = 0;
      dropped_count = 0;
    endfunction

    function bit tvalid();
      return fifo.size() != 0;
    endfunction

    function bit [31:0] tdata();
      return fifo[0][beat];
    endfunction

    function bit tlast();
      return beat == MODEL_BEATS - 1;
    endfunction

    // drop pulse of a cycle: a result finds FIFO_DEPTH records held (the one in its last beat included)
    function bit drop(bit res_valid);
      return res_valid && fifo.size() >= fifo_depth;
    endfunction

    // One clock edge with the inputs of the cycle before it (the result must not be valid in a start cycle:
    // the divider discards it).
    function void step(bit rst_n, bit start, bit clear_counters, bit res_valid, result_t res, bit tready);
      bit full_before;
      bit empty_before;
      pushed_into_empty = 1'b0;
      dropped = 1'b0;
      bank_written = 1'b0;
      if (!rst_n) begin
        reset();
        return;
      end
      full_before  = fifo.size() >= fifo_depth;
      empty_before = fifo.size() == 0;
      if (res_valid) begin
        bank_result[res.channel] = res;
        bank_count[res.channel]++;
        bank_written = 1'b1;
        bank_channel = res.channel;
      end
      if (tvalid() && tready) begin
        if (beat == MODEL_BEATS - 1) begin
          void'(fifo.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (res_valid) begin
        if (!full_before) begin
          pushed_into_empty = empty_before;
          fifo.push_back(build_record(res));
        end else begin
          dropped = 1'b1;
          if (dropped_count != 32'hFFFF_FFFF) dropped_count++;
        end
      end
      if (start) clear_banks();
      if (start || clear_counters) dropped_count = 0;
    endfunction
  endclass

endpackage
