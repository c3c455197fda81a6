// kestrel-match top-level reference model, written from the specification alone (not from the RTL).
// One step() per core clock edge predicts state, events, o_trigger, o_irq, every register and the stream
// packet; pipelines are modelled cycle by cycle where the specification gives cycles, as queues elsewhere.
package km_ref_pkg;
  import km_pkg::*;

  typedef bit [RECORD_W-1:0] rec_t;

  localparam int unsigned SIDE_A = 0;
  localparam int unsigned SIDE_B = 1;
  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned PIN_VEC_W = DATA_W + 1;  // data pins plus the bus clock at the top bit
  localparam int unsigned CLK_BIT = DATA_W;
  localparam int unsigned MAX_FILTER_LEN = 8;
  localparam int unsigned SHIFT_LINE_LEN = 15;

  typedef enum int {
    Q_OFF,
    Q_WAIT,
    Q_LOCKED,
    Q_STOPPED
  } qual_state_e;

  // one bus cycle waiting in an aligner FIFO
  typedef struct {
    bit [DATA_W-1:0]  data;
    bit [STAMP_W-1:0] stamp;
    bit               viol;
    int               stored_skew;
    longint           strobe_cycle;
  } fifo_entry_t;

  // aligner output entry, and the same entry in the first comparator stage
  typedef struct {
    bit                    valid;
    bit                    pair;
    bit                    a_valid;
    bit                    b_valid;
    bit [DATA_W-1:0]       a_data;
    bit [DATA_W-1:0]       b_data;
    bit [COUNT_W-1:0]      index;
    bit [SKEW_FIELD_W-1:0] skew;
    bit [DELTA_W-1:0]      delta;
    bit                    viol_a;
    bit                    viol_b;
    bit                    lost_entry;
    longint                later_strobe;
    bit                    mismatch;
    bit                    masked_diff;
    bit [DATA_W-1:0]       diff;
  } entry_t;

  class km_ref_model;
    // ---- parameters
    int unsigned p_width;
    int unsigned p_filter_len;
    int unsigned p_min_period;
    int unsigned p_max_period;
    int unsigned p_max_skew;
    int unsigned p_depth;
    bit [DATA_W-1:0] width_mask;
    int unsigned fifo_depth;

    // ---- reader assumption for overflow prediction
    bit reader_stalled;

    // ---- predictions, valid after step() of the current edge
    longint unsigned cycle;
    mon_state_e state;
    bit trigger;
    bit irq;
    bit [NUM_EVENTS-1:0] events;
    rec_t pkt[$];
    bit pkt_final;
    longint unsigned later_strobe_cycle[$];
    longint trigger_cycle;
    bit model_error;
    string model_error_msg;

    // ---- extra outputs (beyond the agreed API)
    // read_care_mask: bits of the last read() whose value the model stands behind
    bit [31:0] read_care_mask;
    // write_exact: 0 if the last write()'s response depended on READOUT_BUSY the model could not know
    bit write_exact;
    longint unsigned num_records_streamed;
    // what the last run end discarded: aligner FIFO entries, and pairs that were already formed or could
    // have been formed from both FIFOs (the bench reports them to show the end fell on work in flight)
    int unsigned discarded_entries;
    int unsigned discarded_pairs;
    bit counted_at_end;  // a pair record left the comparator in the last armed cycle (and was counted)

    // ---- register file
    bit cfg_falling[NUM_SIDES];
    bit [OFFSET_W-1:0] cfg_offset[NUM_SIDES];
    bit [PERIOD_W-1:0] cfg_min_period;
    bit [PERIOD_W-1:0] cfg_max_period;
    bit [DATA_W-1:0] cfg_dc_mask;
    bit [DATA_W-1:0] cfg_cond_qmask[NUM_COND];
    bit [DATA_W-1:0] cfg_cond_qvalue[NUM_COND];
    bit [DATA_W-1:0] cfg_cond_dcmask[NUM_COND];
    bit [DATA_W-1:0] cfg_start_mask;
    bit [DATA_W-1:0] cfg_start_value;
    bit [NUM_CAUSES-1:0] cfg_trig_enable;
    bit [15:0] cfg_pre_trig;
    bit [POST_LEN_W-1:0] cfg_post_len;
    bit [NUM_EVENTS-1:0] irq_enable;
    // command pulses of the current cycle (set by write() after the commit edge, consumed by the next step())
    bit cmd_arm;
    bit cmd_disarm;
    bit cmd_sw_trigger;
    bit cmd_clear_counters;
    // what the register file saw in the cycle before the current edge: the cycle a write is decided in
    bit snap_armed;
    bit snap_busy;
    bit snap_busy_known;
    bit [NUM_EVENTS-1:0] events_set_now;
    // spec, Monitor control: a W1C write is a clear pulse in the cycle that begins at its commit edge
    bit [NUM_EVENTS-1:0] events_clear_pending;
    // spec, Skew aligner: the ALIGN_LOST event follows the lost pulse, one cycle after the losing push
    bit lost_event_prev;
    // spec, Capture buffer: the end is reported the cycle after the ending cycle; IDLE and CAPTURE_DONE follow
    bit cap_end_pending;
    end_reason_e cap_end_pending_reason;
    bit capture_closed;

    // ---- pin front end
    bit [PIN_VEC_W-1:0] sync_first[NUM_SIDES];
    bit [PIN_VEC_W-1:0] sync_out[NUM_SIDES];
    bit [PIN_VEC_W-1:0] filt_hist[NUM_SIDES][MAX_FILTER_LEN];
    bit [PIN_VEC_W-1:0] filt_level[NUM_SIDES];
    bit prev_clk_level[NUM_SIDES];
    qual_state_e qstate[NUM_SIDES];
    int unsigned qcount[NUM_SIDES];
    bit viol_pending[NUM_SIDES];
    bit [COUNT_W-1:0] cycles_cnt[NUM_SIDES];
    bit [VCOUNT_W-1:0] viol_cnt[NUM_SIDES];
    bit timeout_seen[NUM_SIDES];
    bit [COUNT_W-1:0] timeout_cycles[NUM_SIDES];

    // ---- strobe samplers (bit k of the line: accept pulse of k cycles ago)
    bit [SHIFT_LINE_LEN:1] line_accept[NUM_SIDES];
    bit [SHIFT_LINE_LEN:1] line_viol[NUM_SIDES];
    bit [STAMP_W-1:0] stamp;
    bit samp_valid[NUM_SIDES];
    bit [DATA_W-1:0] samp_data[NUM_SIDES];
    bit [STAMP_W-1:0] samp_stamp[NUM_SIDES];
    bit samp_viol[NUM_SIDES];
    longint samp_strobe_cycle[NUM_SIDES];

    // ---- skew aligner
    bit started[NUM_SIDES];
    fifo_entry_t fifo[NUM_SIDES][$];
    int skew_now;
    int skew_min;
    int skew_max;
    bit align_lost;
    bit [COUNT_W-1:0] pop_count[NUM_SIDES];
    entry_t al_out;

    // ---- comparator
    entry_t cmp_stage;
    entry_t rec_out;  // the record leaving the comparator in the current cycle
    bit div_latched;
    bit [COUNT_W-1:0] div_index;
    bit [DATA_W-1:0] div_a;
    bit [DATA_W-1:0] div_b;
    bit [DATA_W-1:0] div_diff;
    bit [COUNT_W-1:0] pair_cnt;
    bit [COUNT_W-1:0] mismatch_cnt;
    // spec, Monitor control: TRIG_INDEX counts the pair records since the arm; CLEAR_COUNTERS clears
    // PAIR_COUNT but does not renumber the pairs, so this count is cleared in the arm cycle only
    bit [COUNT_W-1:0] run_pair_cnt;

    // ---- monitor control
    bit trig_sync_first;
    bit trig_sync_out;
    bit trig_sync_prev;
    bit [NUM_CAUSES-1:0] trig_cause;
    bit [COUNT_W-1:0] trig_index;
    bit lost_record_seen;

    // ---- capture and readout
    rec_t pre_q[$];
    bit trig_rec_pending;
    bit [15:0] pre_count;
    bit [POST_LEN_W-1:0] post_count;
    end_reason_e end_reason;
    bit busy;
    bit busy_known;
    bit prev_armed;

    function new(int unsigned width = 32, int unsigned filter_len = 3, int unsigned min_period = 8,
                 int unsigned max_period = 4096, int unsigned max_skew = 4, int unsigned depth = 256);
      p_width = width;
      p_filter_len = filter_len;
      p_min_period = min_period;
      p_max_period = max_period;
      p_max_skew = max_skew;
      p_depth = depth;
      width_mask = (width >= DATA_W) ? '1 : DATA_W'((64'd1 << width) - 1);
      fifo_depth = 1;
      while (fifo_depth < max_skew + 1) fifo_depth *= 2;
      reader_stalled = 0;
      discarded_entries = 0;
      discarded_pairs = 0;
      counted_at_end = 0;
      cycle = 0;
      model_error = 0;
      model_error_msg = "";
      if (width < 1 || width > DATA_W || filter_len < 2 || filter_len > MAX_FILTER_LEN || max_skew < 1 ||
          max_skew > 7 || depth < 4 || depth > 256 || (depth & (depth - 1)) != 0 || max_period > 4096)
        flag_error($sformatf(
                   "parameters out of the specified range (width %0d filter %0d skew %0d depth %0d)",
                   width,
                   filter_len,
                   max_skew,
                   depth
                   ));
      reset_all();
    endfunction

    // ============================================================================================
    // helpers
    // ============================================================================================
    function void flag_error(string msg);
      if (!model_error) model_error_msg = msg;
      model_error = 1;
    endfunction

    static function bit [31:0] sat_inc32(bit [31:0] value);
      return (value == '1) ? value : value + 1;
    endfunction

    static function bit [15:0] sat_inc16(bit [15:0] value);
      return (value == '1) ? value : value + 1;
    endfunction

    static function int clamp(int value, int lo, int hi);
      if (value < lo) return lo;
      if (value > hi) return hi;
      return value;
    endfunction

    static function bit [31:0] strb_mask(bit [3:0] strb);
      bit [31:0] mask;
      for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
      return mask;
    endfunction

    function bit is_armed();
      return state == MON_ARMED || state == MON_TRIGGERED;
    endfunction

    function bit [31:0] params_value();
      return {11'd0, 5'($clog2(p_depth)), 4'(p_max_skew), 4'(p_filter_len), 8'(p_width)};
    endfunction

    function bit [31:0] status_value();
      bit [31:0] value = '0;
      value[ST_STATE_LSB+:2] = state;
      value[ST_STARTED_A]    = started[SIDE_A];
      value[ST_STARTED_B]    = started[SIDE_B];
      value[ST_ALIGN_LOST]   = align_lost;
      value[ST_TRIGGERED]    = trigger;
      value[ST_CAPTURING]    = is_armed();
      value[ST_READOUT_BUSY] = busy;
      value[ST_LOCKED_A]     = qstate[SIDE_A] == Q_LOCKED;
      value[ST_LOCKED_B]     = qstate[SIDE_B] == Q_LOCKED;
      return value;
    endfunction

    // per-run state of every unit: cleared in the arm cycle (and by reset)
    function void clear_run_state();
      for (int s = 0; s < NUM_SIDES; s++) begin
        qstate[s] = Q_WAIT;
        qcount[s] = 1;
        viol_pending[s] = 0;
        cycles_cnt[s] = '0;
        viol_cnt[s] = '0;
        timeout_seen[s] = 0;
        timeout_cycles[s] = '0;
        line_accept[s] = '0;
        line_viol[s] = '0;
        samp_valid[s] = 0;
        started[s] = 0;
        fifo[s].delete();
        pop_count[s] = '0;
      end
      skew_now = 0;
      skew_min = 0;
      skew_max = 0;
      align_lost = 0;
      al_out = '{default: 0};
      cmp_stage = '{default: 0};
      rec_out = '{default: 0};
      div_latched = 0;
      div_index = '0;
      div_a = '0;
      div_b = '0;
      div_diff = '0;
      pair_cnt = '0;
      mismatch_cnt = '0;
      run_pair_cnt = '0;
      trig_cause = '0;
      trig_index = '0;
      lost_record_seen = 0;
      trigger = 0;
      events = '0;
      events_clear_pending = '0;
      lost_event_prev = 0;
      cap_end_pending = 0;
      cap_end_pending_reason = END_NONE;
      capture_closed = 0;
      pre_q.delete();
      pkt.delete();
      pkt_final = 0;
      later_strobe_cycle.delete();
      trigger_cycle = -1;
      trig_rec_pending = 0;
      pre_count = '0;
      post_count = '0;
      end_reason = END_NONE;
      num_records_streamed = 0;
    endfunction

    function void reset_all();
      clear_run_state();
      for (int s = 0; s < NUM_SIDES; s++) begin
        qstate[s] = Q_OFF;
        qcount[s] = 0;
        sync_first[s] = '0;
        sync_out[s] = '0;
        for (int k = 0; k < MAX_FILTER_LEN; k++) filt_hist[s][k] = '0;
        filt_level[s] = '0;
        prev_clk_level[s] = 0;
        cfg_falling[s] = 0;
        cfg_offset[s] = '0;
        samp_data[s] = '0;
        samp_stamp[s] = '0;
        samp_viol[s] = 0;
        samp_strobe_cycle[s] = 0;
      end
      cfg_min_period = PERIOD_W'(p_min_period);
      cfg_max_period = PERIOD_W'(p_max_period);
      cfg_dc_mask = '0;
      for (int k = 0; k < NUM_COND; k++) begin
        cfg_cond_qmask[k]  = '0;
        cfg_cond_qvalue[k] = '0;
        cfg_cond_dcmask[k] = '0;
      end
      cfg_start_mask = '0;
      cfg_start_value = '0;
      cfg_trig_enable = TRIG_ENABLE_RESET;
      cfg_pre_trig = 16'(p_depth / 2);
      cfg_post_len = POST_LEN_W'(p_depth / 2);
      irq_enable = '0;
      cmd_arm = 0;
      cmd_disarm = 0;
      cmd_sw_trigger = 0;
      cmd_clear_counters = 0;
      snap_armed = 0;
      snap_busy = 0;
      snap_busy_known = 1;
      events_set_now = '0;
      state = MON_IDLE;
      irq = 0;
      stamp = '0;
      trig_sync_first = 0;
      trig_sync_out = 0;
      trig_sync_prev = 0;
      busy = 0;
      busy_known = 1;
      prev_armed = 0;
      read_care_mask = '1;
      write_exact = 1;
    endfunction

    // ============================================================================================
    // AXI4-Lite read: the register value of the cycle before this edge (called before step()). Register
    // access timing: a read whose AR handshake is at edge n returns the value of cycle n, so the bench calls
    // this at edge n+1, where RVALID rises.
    // ============================================================================================
    function bit [1:0] read(bit [7:0] addr, output bit [31:0] data);
      bit [7:0] offset = {addr[7:2], 2'b00};
      data = '0;
      read_care_mask = '1;
      if (offset >= REG_COND_BASE && offset < REG_COND_BASE + NUM_COND * REG_COND_STRIDE) begin
        int k = (offset - REG_COND_BASE) / REG_COND_STRIDE;
        case ((offset - REG_COND_BASE) % REG_COND_STRIDE)
          0: data = cfg_cond_qmask[k];
          4: data = cfg_cond_qvalue[k];
          default: data = cfg_cond_dcmask[k];
        endcase
        return RESP_OKAY;
      end
      case (offset)
        REG_ID: data = ID_VALUE;
        REG_PARAMS: data = params_value();
        REG_CMD: data = '0;
        REG_STATUS: begin
          data = status_value();
          if (!busy_known) read_care_mask[ST_READOUT_BUSY] = 0;
          // the qualifier's LOCKED state may still show in the first cycle after the run stops
          if (!is_armed() && prev_armed) begin
            read_care_mask[ST_LOCKED_A] = 0;
            read_care_mask[ST_LOCKED_B] = 0;
          end
        end
        REG_EVENTS: data = events;
        REG_IRQ_ENABLE: data = irq_enable;
        REG_EDGE_CFG: begin
          data[EDGE_FALLING_A] = cfg_falling[SIDE_A];
          data[EDGE_FALLING_B] = cfg_falling[SIDE_B];
          data[EDGE_OFFSET_A_LSB+:OFFSET_W] = cfg_offset[SIDE_A];
          data[EDGE_OFFSET_B_LSB+:OFFSET_W] = cfg_offset[SIDE_B];
        end
        REG_MIN_PERIOD: data = cfg_min_period;
        REG_MAX_PERIOD: data = cfg_max_period;
        REG_DC_MASK: data = cfg_dc_mask;
        REG_START_MASK: data = cfg_start_mask;
        REG_START_VALUE: data = cfg_start_value;
        REG_TRIG_ENABLE: data = cfg_trig_enable;
        REG_PRE_TRIG: data = cfg_pre_trig;
        REG_POST_LEN: data = cfg_post_len;
        REG_DIV_INDEX: data = div_index;
        REG_DIV_A: data = div_a;
        REG_DIV_B: data = div_b;
        REG_DIV_DIFF: data = div_diff;
        REG_PAIR_COUNT: data = pair_cnt;
        REG_MISMATCH_COUNT: data = mismatch_cnt;
        REG_CYCLES_A: data = cycles_cnt[SIDE_A];
        REG_CYCLES_B: data = cycles_cnt[SIDE_B];
        REG_VIOL_COUNT_A: data = viol_cnt[SIDE_A];
        REG_VIOL_COUNT_B: data = viol_cnt[SIDE_B];
        REG_SKEW: data = {8'd0, 8'(skew_max), 8'(skew_min), 8'(skew_now)};
        REG_TIMEOUT_A_CYCLES: data = timeout_cycles[SIDE_A];
        REG_TIMEOUT_B_CYCLES: data = timeout_cycles[SIDE_B];
        REG_TRIG_CAUSE: data = trig_cause;
        REG_TRIG_INDEX: data = trig_index;
        REG_PRE_COUNT: data = pre_count;
        REG_POST_COUNT: data = post_count;
        REG_END_REASON: data = end_reason;
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction

    // ============================================================================================
    // AXI4-Lite write committed at this edge (called after step()): fields hold the new value in this
    // cycle, CMD bits are pulses in this cycle. Decisions use what the register file saw in the cycle
    // before the edge. Register access timing: a write whose later AW/W handshake is at edge n is decided
    // in cycle n and commits at edge n+1 (where BVALID rises), so the bench calls this at edge n+1.
    // ============================================================================================
    function bit [1:0] write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [ 7:0] offset = {addr[7:2], 2'b00};
      bit [31:0] mask = strb_mask(strb);
      bit [31:0] merged;
      write_exact = 1;
      case (offset)
        REG_CMD: begin
          bit [3:0] bits;
          if (!strb[0]) return RESP_OKAY;
          bits = data[3:0];
          if (bits[CMD_ARM] && bits[CMD_DISARM]) return RESP_SLVERR;
          if (bits[CMD_ARM] && snap_armed) return RESP_SLVERR;
          // spec, Monitor control: with MIN_PERIOD above MAX_PERIOD no edge could be accepted
          if (bits[CMD_ARM] && cfg_min_period > cfg_max_period) return RESP_SLVERR;
          if (bits[CMD_ARM] && !snap_busy_known) write_exact = 0;
          if (bits[CMD_ARM] && snap_busy) return RESP_SLVERR;
          cmd_arm = bits[CMD_ARM];
          cmd_disarm = bits[CMD_DISARM];
          cmd_sw_trigger = bits[CMD_SW_TRIGGER];
          cmd_clear_counters = bits[CMD_CLEAR_COUNTERS];
          return RESP_OKAY;
        end
        REG_EVENTS: begin
          events_clear_pending = NUM_EVENTS'(data & mask);
          return RESP_OKAY;
        end
        REG_IRQ_ENABLE: begin
          merged = (32'(irq_enable) & ~mask) | (data & mask);
          irq_enable = NUM_EVENTS'(merged);
          update_irq();
          return RESP_OKAY;
        end
        default: ;
      endcase
      if (!is_cfg_offset(offset)) return RESP_SLVERR;  // read-only or unmapped
      if (snap_armed) return RESP_SLVERR;
      begin
        bit [31:0] old_value;
        void'(read(offset, old_value));
        read_care_mask = '1;
        merged = (old_value & ~mask) | (data & mask);
      end
      if (offset >= REG_COND_BASE && offset < REG_COND_BASE + NUM_COND * REG_COND_STRIDE) begin
        int k = (offset - REG_COND_BASE) / REG_COND_STRIDE;
        case ((offset - REG_COND_BASE) % REG_COND_STRIDE)
          0: cfg_cond_qmask[k] = merged & width_mask;
          4: cfg_cond_qvalue[k] = merged & width_mask;
          default: cfg_cond_dcmask[k] = merged & width_mask;
        endcase
        return RESP_OKAY;
      end
      case (offset)
        REG_EDGE_CFG: begin
          cfg_falling[SIDE_A] = merged[EDGE_FALLING_A];
          cfg_falling[SIDE_B] = merged[EDGE_FALLING_B];
          cfg_offset[SIDE_A]  = merged[EDGE_OFFSET_A_LSB+:OFFSET_W];
          cfg_offset[SIDE_B]  = merged[EDGE_OFFSET_B_LSB+:OFFSET_W];
        end
        REG_MIN_PERIOD, REG_MAX_PERIOD: begin
          bit [PERIOD_W-1:0] field = merged[PERIOD_W-1:0];
          if (field < 2 || field > p_max_period) return RESP_SLVERR;
          if (offset == REG_MIN_PERIOD) cfg_min_period = field;
          else cfg_max_period = field;
        end
        REG_DC_MASK: cfg_dc_mask = merged & width_mask;
        REG_START_MASK: cfg_start_mask = merged & width_mask;
        REG_START_VALUE: cfg_start_value = merged & width_mask;
        REG_TRIG_ENABLE: cfg_trig_enable = merged[NUM_CAUSES-1:0];
        REG_PRE_TRIG: begin
          if (merged[15:0] > p_depth - 1) return RESP_SLVERR;
          cfg_pre_trig = merged[15:0];
        end
        REG_POST_LEN: cfg_post_len = merged[POST_LEN_W-1:0];
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction

    static function bit is_cfg_offset(bit [7:0] offset);
      return (offset >= REG_EDGE_CFG && offset <= REG_START_VALUE + 4) ||
          offset inside {REG_TRIG_ENABLE, REG_PRE_TRIG, REG_POST_LEN};
    endfunction

    function void update_irq();
      irq = |(events & irq_enable);
    endfunction

    // bench: the first beat of a record was accepted on the stream
    function void note_record_streamed();
      num_records_streamed++;
      if (num_records_streamed > pkt.size())
        flag_error(
            $sformatf(
            "cycle %0d: %0d records streamed but only %0d written", cycle, num_records_streamed, pkt.size()));
    endfunction

    // bench (optional, extra): the TLAST beat was accepted at the edge of the last step(); makes
    // READOUT_BUSY and the ARM response exact. Without it, READOUT_BUSY is left out of read_care_mask once the
    // last record's first beat went out.
    function void note_tlast_accepted();
      busy = 0;
      busy_known = 1;
    endfunction

    // ============================================================================================
    // one rising edge of i_clk
    // ============================================================================================
    function void step(bit rst_n, bit a_bus_clk, bit [31:0] a_pins, bit b_bus_clk, bit [31:0] b_pins,
                       bit trig_in);
      bit                           armed;
      bit                           run_start;
      bit                           accept           [NUM_SIDES];
      bit                           accept_viol      [NUM_SIDES];
      bit                           viol_pulse       [NUM_SIDES];
      bit                           timeout_pulse    [NUM_SIDES];
      bit                           timeout_any;
      bit          [NUM_CAUSES-1:0] causes;
      bit          [NUM_CAUSES-1:0] fired;
      bit                           trigger_now;
      bit                           cap_end;
      end_reason_e                  cap_reason;
      bit                           lost_event;
      bit                           rec_mismatch_now;
      bit          [NUM_EVENTS-1:0] ev_set;
      mon_state_e                   state_nxt;
      bit                           last_record_pair;

      cycle++;
      if (!rst_n) begin
        reset_all();
        return;
      end
      armed = is_armed();
      run_start = cmd_arm;
      snap_armed = armed || run_start;
      snap_busy = busy;
      snap_busy_known = busy_known;
      prev_armed = armed;

      // ---------------- edge qualifier (pulses of the current cycle) ----------------
      for (int s = 0; s < NUM_SIDES; s++) begin
        bit clk_level = filt_level[s][CLK_BIT];
        bit active = !cfg_falling[s];
        bit edge_now = (clk_level != prev_clk_level[s]) && (clk_level == active);
        accept[s] = 0;
        accept_viol[s] = 0;
        viol_pulse[s] = 0;
        timeout_pulse[s] = 0;
        if (run_start) begin
          // arm cycle: not armed yet, so no pulses; every per-run counter restarts
          qstate[s] = Q_WAIT;
          qcount[s] = 1;
          viol_pending[s] = 0;
          cycles_cnt[s] = '0;
          viol_cnt[s] = '0;
          timeout_seen[s] = 0;
          timeout_cycles[s] = '0;
          continue;
        end
        if (!armed) begin
          qstate[s] = Q_OFF;
          if (cmd_clear_counters) viol_cnt[s] = '0;
          continue;
        end
        case (qstate[s])
          Q_WAIT, Q_LOCKED: begin
            if (edge_now && qstate[s] == Q_WAIT) begin
              qstate[s] = Q_LOCKED;
              qcount[s] = 1;
            end else if (edge_now && qcount[s] < cfg_min_period) begin
              viol_pulse[s] = 1;
              qcount[s]++;
            end else if (edge_now && qcount[s] <= cfg_max_period) begin
              accept[s] = 1;
              qcount[s] = 1;
            end else if (edge_now) begin
              // only with MIN_PERIOD > MAX_PERIOD, which ARM refuses
              flag_error($sformatf(
                         "cycle %0d: armed with MIN_PERIOD %0d above MAX_PERIOD %0d",
                         cycle,
                         cfg_min_period,
                         cfg_max_period
                         ));
              qcount[s] = 1;
            end else if (qcount[s] >= cfg_max_period) begin
              timeout_pulse[s] = 1;
              qstate[s] = Q_STOPPED;
            end else begin
              qcount[s]++;
            end
          end
          Q_STOPPED: begin
            if (edge_now) begin
              qstate[s] = Q_LOCKED;
              qcount[s] = 1;
            end
          end
          default: begin
            // armed without a preceding arm cycle cannot happen; keep the side idle
          end
        endcase
        if (accept[s]) begin
          accept_viol[s]  = viol_pending[s];
          viol_pending[s] = 0;
          cycles_cnt[s]   = sat_inc32(cycles_cnt[s]);
        end
        // spec, Edge qualifier: a violation in the cycle of the clear pulse is counted after the clear
        if (cmd_clear_counters) viol_cnt[s] = '0;
        if (viol_pulse[s]) begin
          viol_pending[s] = 1;
          viol_cnt[s] = sat_inc16(viol_cnt[s]);
        end
        if (timeout_pulse[s] && !timeout_seen[s]) begin
          timeout_seen[s]   = 1;
          timeout_cycles[s] = cycles_cnt[s];  // no accept in a timeout cycle, so this is the count so far
        end
      end
      timeout_any = timeout_pulse[SIDE_A] || timeout_pulse[SIDE_B];

      // ---------------- trigger decision (monitor control) ----------------
      causes = '0;
      causes[CAUSE_MISMATCH] = rec_out.valid && rec_out.mismatch;
      causes[CAUSE_ALIGN_LOST] = rec_out.valid && rec_out.lost_entry && !lost_record_seen;
      causes[CAUSE_TIMEOUT] = timeout_any;
      causes[CAUSE_VIOLATION] = viol_pulse[SIDE_A] || viol_pulse[SIDE_B];
      causes[CAUSE_SOFTWARE] = cmd_sw_trigger;
      causes[CAUSE_EXTERNAL] = trig_sync_out && !trig_sync_prev;
      fired = causes & cfg_trig_enable;
      trigger_now = (state == MON_ARMED) && !cmd_disarm && (fired != 0);
      // spec, Run end: a record leaving the comparator after the last armed cycle is discarded
      rec_mismatch_now = armed && rec_out.valid && rec_out.mismatch;

      // ---------------- capture ring ----------------
      cap_end = 0;
      cap_reason = END_NONE;
      if (state == MON_ARMED && !cmd_disarm && !trigger_now) begin
        if (rec_out.valid && cfg_pre_trig != 0) begin
          pre_q.push_back(build_record(rec_out, 0));
          if (pre_q.size() > cfg_pre_trig) void'(pre_q.pop_front());
        end
      end else if (trigger_now) begin
        trigger_cycle = longint'(cycle - 1);
        pkt = pre_q;
        pre_q.delete();
        pre_count = 16'(pkt.size());
        if (timeout_any) begin
          cap_end = 1;
          cap_reason = END_TIMEOUT;
        end else if (cfg_post_len == 0) begin
          cap_end = 1;
          cap_reason = END_POST_LEN;
        end else if (rec_out.valid) begin
          pkt.push_back(build_record(rec_out, 1));
          post_count = 1;
          if (cfg_post_len == 1) begin
            cap_end = 1;
            cap_reason = END_POST_LEN;
          end
        end else begin
          trig_rec_pending = 1;
        end
      end else if (state == MON_TRIGGERED && !capture_closed) begin
        if (timeout_any) begin
          cap_end = 1;
          cap_reason = END_TIMEOUT;
        end else if (cmd_disarm) begin
          cap_end = 1;
          cap_reason = END_DISARM;
        end else if (rec_out.valid) begin
          if (capture_would_overflow()) begin
            cap_end = 1;
            cap_reason = END_OVERFLOW;
          end else begin
            pkt.push_back(build_record(rec_out, trig_rec_pending));
            trig_rec_pending = 0;
            post_count = post_count + 1;
            if (post_count == cfg_post_len) begin
              cap_end = 1;
              cap_reason = END_POST_LEN;
            end
          end
        end
      end
      if (rec_out.valid && rec_out.lost_entry) lost_record_seen = 1;

      // ---------------- monitor state, o_trigger, cause latch ----------------
      state_nxt = state;
      case (state)
        MON_IDLE: if (run_start) state_nxt = MON_ARMED;
        MON_ARMED: begin
          if (cmd_disarm) state_nxt = MON_IDLE;
          else if (trigger_now) state_nxt = MON_TRIGGERED;
        end
        default:  if (cap_end_pending) state_nxt = MON_IDLE;
      endcase
      if (trigger_now) begin
        trigger = 1;
        trig_cause = fired;
        trig_index = run_pair_cnt;
        busy = 1;
        busy_known = 1;
      end
      if (cap_end) begin
        capture_closed = 1;
        end_reason = cap_reason;
        pkt_final = 1;
        if (pkt.size() == 0) begin
          busy = 0;
          busy_known = 1;
        end
      end
      if (busy && pkt_final && num_records_streamed >= pkt.size()) busy_known = 0;

      // ---------------- comparator: record of the current cycle, then the two stages ----------------
      // spec, Run end: from the first IDLE cycle the comparator counts and latches nothing
      last_record_pair = armed && rec_out.valid && rec_out.pair;
      if (armed && rec_out.valid && rec_out.pair) begin
        pair_cnt = sat_inc32(pair_cnt);
        run_pair_cnt = sat_inc32(run_pair_cnt);
        if (rec_out.mismatch) begin
          mismatch_cnt = sat_inc32(mismatch_cnt);
          later_strobe_cycle.push_back(longint'(rec_out.later_strobe));
          if (!div_latched) begin
            div_latched = 1;
            div_index = rec_out.index;
            div_a = rec_out.a_data;
            div_b = rec_out.b_data;
            div_diff = rec_out.diff;
          end
        end
      end
      if (cmd_clear_counters) begin
        pair_cnt = '0;
        mismatch_cnt = '0;
      end
      rec_out = cmp_stage;
      cmp_stage = compare(al_out);

      // ---------------- skew aligner ----------------
      lost_event = 0;
      al_out = '{default: 0};
      if (armed) align_step(lost_event);

      // ---------------- events and interrupt ----------------
      ev_set = '0;
      ev_set[EV_DIVERGED] = rec_mismatch_now;
      // a loss pushed in the last armed cycle pulses in the first IDLE cycle: after the run end, no event
      ev_set[EV_ALIGN_LOST] = lost_event_prev && armed;
      lost_event_prev = lost_event;
      ev_set[EV_TIMEOUT_A] = timeout_pulse[SIDE_A];
      ev_set[EV_TIMEOUT_B] = timeout_pulse[SIDE_B];
      ev_set[EV_VIOL_A] = viol_pulse[SIDE_A];
      ev_set[EV_VIOL_B] = viol_pulse[SIDE_B];
      ev_set[EV_TRIGGERED] = trigger_now;
      ev_set[EV_CAPTURE_DONE] = cap_end_pending;
      ev_set[EV_OVERFLOW] = cap_end_pending && cap_end_pending_reason == END_OVERFLOW;
      cap_end_pending = cap_end;
      cap_end_pending_reason = cap_reason;
      events = (events & ~events_clear_pending) | ev_set;
      events_clear_pending = '0;
      events_set_now = ev_set;

      // ---------------- strobe samplers ----------------
      for (int s = 0; s < NUM_SIDES; s++) begin
        int unsigned offset = cfg_offset[s];
        bit strobe = (offset == 0) ? accept[s] : line_accept[s][offset];
        bit strobe_viol = (offset == 0) ? accept_viol[s] : line_viol[s][offset];
        samp_valid[s] = strobe && armed;
        if (strobe) begin
          samp_data[s] = filt_level[s][DATA_W-1:0] & width_mask;
          samp_stamp[s] = stamp;
          samp_viol[s] = strobe_viol;
          samp_strobe_cycle[s] = longint'(cycle - 1);
        end
        line_accept[s] = {line_accept[s][SHIFT_LINE_LEN-1:1], accept[s]};
        line_viol[s]   = {line_viol[s][SHIFT_LINE_LEN-1:1], accept_viol[s]};
      end

      // ---------------- synchronizers and glitch filters ----------------
      for (int s = 0; s < NUM_SIDES; s++) begin
        bit [PIN_VEC_W-1:0] all_one = sync_out[s];
        bit [PIN_VEC_W-1:0] all_zero = ~sync_out[s];
        for (int k = 0; k < p_filter_len - 1; k++) begin
          all_one &= filt_hist[s][k];
          all_zero &= ~filt_hist[s][k];
        end
        prev_clk_level[s] = filt_level[s][CLK_BIT];
        filt_level[s] = (filt_level[s] | all_one) & ~all_zero;
        for (int k = p_filter_len - 2; k > 0; k--) filt_hist[s][k] = filt_hist[s][k-1];
        filt_hist[s][0] = sync_out[s];
        sync_out[s] = sync_first[s];
      end
      sync_first[SIDE_A] = {a_bus_clk, a_pins & width_mask};
      sync_first[SIDE_B] = {b_bus_clk, b_pins & width_mask};
      trig_sync_prev = trig_sync_out;
      trig_sync_out = trig_sync_first;
      trig_sync_first = trig_in;
      stamp = stamp + 1;

      // ---------------- arm cycle: every unit clears its per-run state ----------------
      if (run_start) begin
        clear_run_state();
        for (int s = 0; s < NUM_SIDES; s++) begin
          qstate[s] = Q_WAIT;
          qcount[s] = 1;
        end
        events_set_now = '0;
      end
      // spec, Run end: entries left in the aligner FIFOs and the comparator stages are discarded
      if (state_nxt == MON_IDLE && armed) begin
        counted_at_end = last_record_pair;
        discard_in_flight();
      end
      state = state_nxt;
      update_irq();
      cmd_arm = 0;
      cmd_disarm = 0;
      cmd_sw_trigger = 0;
      cmd_clear_counters = 0;
    endfunction

    // the run ends: nothing in flight in the datapath ever reaches a result, a record or an event
    function void discard_in_flight();
      int unsigned waiting_pairs;
      waiting_pairs = (fifo[SIDE_A].size() < fifo[SIDE_B].size()) ? fifo[SIDE_A].size() : fifo[SIDE_B].size();
      discarded_entries = fifo[SIDE_A].size() + fifo[SIDE_B].size();
      discarded_pairs = (align_lost ? 0 : waiting_pairs) + int'(al_out.valid && al_out.pair) +
          int'(cmp_stage.valid && cmp_stage.pair) + int'(rec_out.valid && rec_out.pair);
      for (int s = 0; s < NUM_SIDES; s++) begin
        samp_valid[s]  = 0;
        line_accept[s] = '0;
        line_viol[s]   = '0;
        fifo[s].delete();
      end
      al_out = '{default: 0};
      cmp_stage = '{default: 0};
      rec_out = '{default: 0};
      lost_event_prev = 0;
    endfunction

    // overflow stop: a write that would overwrite a record the readout has not fetched
    function bit capture_would_overflow();
      int unsigned fetched;
      if (!reader_stalled) begin
        if (pkt.size() >= num_records_streamed + p_depth - 2)
          flag_error($sformatf(
                     "cycle %0d: %0d records unread; the readout does not keep up (reader_stalled=0)",
                     cycle,
                     pkt.size() - num_records_streamed
                     ));
        return 0;
      end
      fetched = (pkt.size() < 2) ? pkt.size() : 2;
      if (pkt.size() >= p_depth && trigger_cycle >= 0 && longint'(cycle) - trigger_cycle < 8)
        flag_error($sformatf(
                   "cycle %0d: ring full within 8 cycles of the trigger; fetch timing unknown", cycle));
      return pkt.size() - fetched >= p_depth;
    endfunction

    // one cycle of the skew aligner (only called while armed)
    function void align_step(output bit lost_event);
      bit              push      [NUM_SIDES];
      bit [DATA_W-1:0] start_cmp;
      int              skew_nxt;
      lost_event = 0;
      // pop, from the FIFO state at the start of the cycle
      if (!align_lost) begin
        if (fifo[SIDE_A].size() != 0 && fifo[SIDE_B].size() != 0) begin
          fifo_entry_t ea = fifo[SIDE_A].pop_front();
          fifo_entry_t eb = fifo[SIDE_B].pop_front();
          int pair_skew = (ea.stored_skew <= 0) ? ea.stored_skew : eb.stored_skew;
          bit [STAMP_W-1:0] stamp_diff = eb.stamp - ea.stamp;  // modulo 2^24
          int stamp_delta = int'($signed(stamp_diff));
          al_out.valid = 1;
          al_out.pair = 1;
          al_out.a_valid = 1;
          al_out.b_valid = 1;
          al_out.a_data = ea.data;
          al_out.b_data = eb.data;
          al_out.index = pop_count[SIDE_A];
          al_out.skew = SKEW_FIELD_W'(clamp(pair_skew, -8, 7));
          al_out.delta = DELTA_W'(clamp(stamp_delta, -32768, 32767));
          al_out.viol_a = ea.viol;
          al_out.viol_b = eb.viol;
          al_out.later_strobe = (ea.strobe_cycle > eb.strobe_cycle) ? ea.strobe_cycle : eb.strobe_cycle;
          if (pop_count[SIDE_A] != pop_count[SIDE_B])
            flag_error(
                $sformatf(
                "cycle %0d: pair of A cycle %0d with B cycle %0d", cycle, pop_count[SIDE_A], pop_count[SIDE_B]
                ));
          pop_count[SIDE_A]++;
          pop_count[SIDE_B]++;
        end
      end else begin
        int side = -1;
        if (fifo[SIDE_A].size() != 0) side = SIDE_A;
        else if (fifo[SIDE_B].size() != 0) side = SIDE_B;
        if (side >= 0) begin
          fifo_entry_t entry = fifo[side].pop_front();
          al_out.valid = 1;
          al_out.lost_entry = 1;
          al_out.index = pop_count[side];
          al_out.skew = SKEW_FIELD_W'(clamp(entry.stored_skew, -8, 7));
          al_out.later_strobe = entry.strobe_cycle;
          if (side == SIDE_A) begin
            al_out.a_valid = 1;
            al_out.a_data  = entry.data;
            al_out.viol_a  = entry.viol;
          end else begin
            al_out.b_valid = 1;
            al_out.b_data  = entry.data;
            al_out.viol_b  = entry.viol;
          end
          pop_count[side]++;
        end
      end
      // pushes of this cycle's bus cycles, then the skew once for the cycle
      start_cmp = cfg_start_value & cfg_start_mask;
      for (int s = 0; s < NUM_SIDES; s++) begin
        push[s] = samp_valid[s] && (started[s] || ((samp_data[s] & cfg_start_mask) == start_cmp));
      end
      skew_nxt = clamp(skew_now + int'(push[SIDE_A]) - int'(push[SIDE_B]), -127, 127);
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (push[s]) begin
          fifo_entry_t entry;
          entry.data = samp_data[s];
          entry.stamp = samp_stamp[s];
          entry.viol = samp_viol[s];
          entry.stored_skew = skew_nxt;
          entry.strobe_cycle = samp_strobe_cycle[s];
          fifo[s].push_back(entry);
          started[s] = 1;
          if (fifo[s].size() > fifo_depth)
            flag_error($sformatf(
                       "cycle %0d: aligner FIFO %0d holds %0d entries (depth %0d)",
                       cycle,
                       s,
                       fifo[s].size(),
                       fifo_depth
                       ));
        end
      end
      if (!align_lost && (skew_nxt > int'(p_max_skew) || skew_nxt < -int'(p_max_skew))) begin
        align_lost = 1;
        lost_event = 1;
      end
      skew_now = skew_nxt;
      if (skew_nxt < skew_min) skew_min = skew_nxt;
      if (skew_nxt > skew_max) skew_max = skew_nxt;
    endfunction

    // first comparator stage: effective mask and mismatch of an aligner entry
    function entry_t compare(entry_t entry);
      entry_t              result = entry;
      bit     [DATA_W-1:0] dont_care = cfg_dc_mask;
      bit     [DATA_W-1:0] raw_diff;
      if (!entry.valid) return result;
      for (int k = 0; k < NUM_COND; k++)
      if ((entry.a_data & cfg_cond_qmask[k]) == (cfg_cond_qvalue[k] & cfg_cond_qmask[k]))
        dont_care |= cfg_cond_dcmask[k];
      raw_diff = (entry.a_data ^ entry.b_data) & width_mask;
      result.diff = raw_diff & ~dont_care;
      result.mismatch = entry.pair && (result.diff != 0);
      result.masked_diff = entry.pair && (raw_diff != 0) && (result.diff == 0);
      if (!entry.pair) result.diff = '0;
      return result;
    endfunction

    // the 128-bit record of a comparator output entry (km_pkg positions)
    static function rec_t build_record(entry_t entry, bit trigger_flag);
      rec_t        rec = '0;
      bit   [31:0] flags = '0;
      rec[REC_A_LSB+:DATA_W] = entry.a_data;
      rec[REC_B_LSB+:DATA_W] = entry.b_data;
      rec[REC_STAMP_LSB+:COUNT_W] = entry.index;
      flags[FLAG_A_VALID] = entry.a_valid;
      flags[FLAG_B_VALID] = entry.b_valid;
      flags[FLAG_MISMATCH] = entry.mismatch;
      flags[FLAG_TRIGGER] = trigger_flag;
      flags[FLAG_ALIGN_LOST] = entry.lost_entry;
      flags[FLAG_VIOL_A] = entry.viol_a;
      flags[FLAG_VIOL_B] = entry.viol_b;
      flags[FLAG_MASKED_DIFF] = entry.masked_diff;
      flags[FLAG_SKEW_LSB+:SKEW_FIELD_W] = entry.skew;
      flags[FLAG_DELTA_LSB+:DELTA_W] = entry.delta;
      rec[REC_FLAGS_LSB+:32] = flags;
      return rec;
    endfunction

    function string describe_record(rec_t r);
      bit    [31:0] flags = r[REC_FLAGS_LSB+:32];
      string        text;
      text = $sformatf("A=%08h B=%08h idx=%0d", r[REC_A_LSB+:DATA_W], r[REC_B_LSB+:DATA_W],
                       r[REC_STAMP_LSB+:COUNT_W]);
      text = {text, $sformatf(" av=%0b bv=%0b", flags[FLAG_A_VALID], flags[FLAG_B_VALID])};
      if (flags[FLAG_MISMATCH]) text = {text, " MISMATCH"};
      if (flags[FLAG_TRIGGER]) text = {text, " TRIGGER"};
      if (flags[FLAG_ALIGN_LOST]) text = {text, " ALIGN_LOST"};
      if (flags[FLAG_VIOL_A]) text = {text, " VIOL_A"};
      if (flags[FLAG_VIOL_B]) text = {text, " VIOL_B"};
      if (flags[FLAG_MASKED_DIFF]) text = {text, " MASKED_DIFF"};
      text = {
        text,
        $sformatf(
            " skew=%0d delta=%0d",
            $signed(
                flags[FLAG_SKEW_LSB+:SKEW_FIELD_W]
            ),
            $signed(
                flags[FLAG_DELTA_LSB+:DELTA_W]
            )
        )
      };
      if (flags[19:16] != 0) text = {text, $sformatf(" reserved=%h", flags[19:16])};
      return text;
    endfunction
  endclass
endpackage
