// Reference model of the signature analyzer's front end, from the specification: two-flop synchronizer and
// FILTER_LEN glitch filter per input, edge select, STOP from START, the control delay line (1 + D) and the
// data delay line (1 + N), exact in every cycle of a configuration change. Bit layout of the model's words:
// 0 clock, 1 START, 2 STOP, 3 qualifier, data from 4 up.
package sfe_model_pkg;

  localparam int unsigned B_CLK = 0;
  localparam int unsigned B_START = 1;
  localparam int unsigned B_STOP = 2;
  localparam int unsigned B_QUAL = 3;
  localparam int unsigned B_DATA = 4;
  localparam int unsigned WORD_W = 36;
  localparam int unsigned HIST = 12;

  typedef bit [WORD_W-1:0] sfe_word_t;

  typedef struct {
    bit clk_falling;
    bit start_falling;
    bit stop_falling;
    bit stop_from_start;
    int offset;  // -8..+7
  } sfe_cfg_t;

  typedef struct {
    bit clk_edge;
    bit start_edge;
    bit stop_edge;
    bit qual;
    bit [31:0] data;
  } sfe_out_t;

  class sfe_model;
    int unsigned channels;
    int unsigned filter_len;
    sfe_word_t sync_first;
    sfe_word_t sync_out;
    sfe_word_t history[$];  // FILTER_LEN-1 earlier synchronizer outputs, newest first
    sfe_word_t filtered[HIST];  // filtered[j] = F(t - j)
    // Edge pulses as formed in their own cycle (polarity and STOP source of that cycle), then delayed: after
    // the step into cycle t, index j holds the pulse of cycle t-1-j.
    bit clk_pulses[HIST];
    bit start_pulses[HIST];
    bit stop_pulses[HIST];
    sfe_out_t out;

    function new(int unsigned channels_arg, int unsigned filter_len_arg);
      channels   = channels_arg;
      filter_len = filter_len_arg;
      reset();
    endfunction

    function void reset();
      sync_first = '0;
      sync_out   = '0;
      history.delete();
      repeat (filter_len - 1) history.push_back('0);
      foreach (filtered[j]) filtered[j] = '0;
      foreach (clk_pulses[j]) begin
        clk_pulses[j]   = 1'b0;
        start_pulses[j] = 1'b0;
        stop_pulses[j]  = 1'b0;
      end
      out = '{default: 0};
    endfunction

    static function bit edge_of(bit level_now, bit level_before, bit falling);
      return (level_now != level_before) && (level_now == !falling);
    endfunction

    // The edge at the end of a cycle: pin is the value the first synchronizer flop captures at that edge, cfg
    // the configuration of the cycle before it. Afterwards out holds the outputs of the new cycle.
    function void step(sfe_word_t pin, bit rst_n, sfe_cfg_t cfg);
      sfe_word_t all_ones, all_zeros, new_level;
      int unsigned delay_ctrl, delay_data;
      if (!rst_n) begin
        reset();
        return;
      end
      all_ones  = sync_out;
      all_zeros = ~sync_out;
      foreach (history[j]) begin
        all_ones &= history[j];
        all_zeros &= ~history[j];
      end
      new_level = (filtered[0] & ~(all_ones | all_zeros)) | all_ones;
      history.push_front(sync_out);
      void'(history.pop_back());
      sync_out   = sync_first;
      sync_first = pin;
      for (int j = HIST - 1; j > 0; j--) filtered[j] = filtered[j-1];
      filtered[0] = new_level;
      delay_ctrl  = (cfg.offset > 0) ? cfg.offset : 0;
      delay_data  = (cfg.offset < 0) ? -cfg.offset : 0;
      // the pulses of cycle t-1, formed from F(t-1) and F(t-2) with the edge select of cycle t-1
      for (int j = HIST - 1; j > 0; j--) begin
        clk_pulses[j]   = clk_pulses[j-1];
        start_pulses[j] = start_pulses[j-1];
        stop_pulses[j]  = stop_pulses[j-1];
      end
      clk_pulses[0]   = edge_of(filtered[1][B_CLK], filtered[2][B_CLK], cfg.clk_falling);
      start_pulses[0] = edge_of(filtered[1][B_START], filtered[2][B_START], cfg.start_falling);
      if (cfg.stop_from_start)
        stop_pulses[0] = edge_of(filtered[1][B_START], filtered[2][B_START], cfg.stop_falling);
      else stop_pulses[0] = edge_of(filtered[1][B_STOP], filtered[2][B_STOP], cfg.stop_falling);
      // outputs of the new cycle t (registers, loaded with the taps of cycle t-1): edges of cycle t-1-D,
      // qualifier F(t-1-D), data F(t-1-N)
      out.clk_edge = clk_pulses[delay_ctrl];
      out.start_edge = start_pulses[delay_ctrl];
      out.stop_edge = stop_pulses[delay_ctrl];
      out.qual = filtered[1+delay_ctrl][B_QUAL];
      out.data = 32'(filtered[1+delay_data] >> B_DATA);
      if (channels < 32) out.data &= (32'd1 << channels) - 1;
    endfunction
  endclass

endpackage
