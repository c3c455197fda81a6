// Reference model of the glitch filter, written from the specification (Pin front end, Glitch filter).
// FILTER_LEN samples (the current one and FILTER_LEN-1 history flops); the level follows only a full agreement.
package gf_model_pkg;

  class gf_model;
    int unsigned filter_len;
    int unsigned pins;
    bit [63:0] history[];  // per history stage, one bit per pin; stage 0 is the previous sample
    bit [63:0] level;

    function new(int unsigned filter_len_arg, int unsigned pins_arg);
      filter_len = filter_len_arg;
      pins = pins_arg;
      history = new[filter_len - 1];
      reset();
    endfunction

    function void reset();
      foreach (history[stage]) history[stage] = '0;
      level = '0;
    endfunction

    // One rising clock edge with the sample presented in the cycle before it.
    function void step(bit rst_n, bit [63:0] sample);
      bit [63:0] all_ones;
      bit [63:0] all_zeros;
      if (!rst_n) begin
        reset();
        return;
      end
      all_ones  = sample;
      all_zeros = ~sample;
      foreach (history[stage]) begin
        all_ones &= history[stage];
        all_zeros &= ~history[stage];
      end
      level = (level & ~(all_ones | all_zeros)) | all_ones;
      for (int stage = int'(filter_len) - 2; stage > 0; stage--) history[stage] = history[stage-1];
      history[0] = sample;
      level &= pin_mask();
    endfunction

    function bit [63:0] pin_mask();
      return (pins >= 64) ? '1 : ((64'd1 << pins) - 1);
    endfunction
  endclass

endpackage
