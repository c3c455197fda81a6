// Reference model of the signature analyzer's front end, from the specification: two-flop synchronizer and
// FILTER_LEN glitch filter per input, edge select, STOP from START, the control delay line (1 + D) and the
// data delay line (1 + N). Bit layout of the model's words: 0 clock, 1 START, 2 STOP, 3 qualifier, data from
// 4 up.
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
      delay_ctrl = (cfg.offset > 0) ? cfg.offset : 0;
      delay_data = (cfg.offset < 0) ? -cfg.offset : 0;
      // outputs of the new cycle t: edges of cycle t-1-D, qualifier F(t-1-D), data F(t-1-N)
      out.clk_edge = edge_of(filtered[1+delay_ctrl][B_CLK], filtered[2+delay_ctrl][B_CLK], cfg.clk_falling);
      out.start_edge =
          edge_of(filtered[1+delay_ctrl][B_START], filtered[2+delay_ctrl][B_START], cfg.start_falling);
      if (cfg.stop_from_start)
        out.stop_edge = edge_of(
            filtered[1+delay_ctrl][B_START], filtered[2+delay_ctrl][B_START], cfg.stop_falling
        );
      else
        out.stop_edge = edge_of(
            filtered[1+delay_ctrl][B_STOP], filtered[2+delay_ctrl][B_STOP], cfg.stop_falling
        );
      out.qual = filtered[1+delay_ctrl][B_QUAL];
      out.data = 32'(filtered[1+delay_data] >> B_DATA);
      if (channels < 32) out.data &= (32'd1 << channels) - 1;
    endfunction
  endclass

endpackage
