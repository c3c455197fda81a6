// Reference model of the busdec cycle decoder, written from the specification (Cycle decoder, Protocol
// checks, State records, Timestamp): step() once per core clock edge, with the inputs of the cycle it ends.
package bdcy_model_pkg;
  import busdec_pkg::*;

  localparam int unsigned TS_FULL_W = TS_W + 1;  // TIMESTAMP and EPOCH
  localparam int unsigned COUNT8_MAX = (1 << COUNT8_W) - 1;
  localparam int unsigned VCOUNT_MAX = (1 << VCOUNT_W) - 1;
  localparam int unsigned SINCE_MAX = (1 << TIMEOUT_W) - 1;

  class bdcy_model;
    // registers, values of the current cycle
    cyc_state_e                   state;
    bit                           clk_prev;
    bit          [    ADDR_W-1:0] addr;
    bit          [ TS_FULL_W-1:0] start_ts;
    bit                           start_busak;
    bit                           seen_m1;
    bit                           seen_rd;
    bit                           seen_wr;
    bit                           seen_rfsh;
    int unsigned                  t_states;
    int unsigned                  waits;
    bit                           edges_seen;
    bit          [ TS_FULL_W-1:0] ts;
    bit                           stopped;
    int unsigned                  since;
    bit          [ NUM_STATE-1:0] s_prev;
    bit          [ NUM_STATE-1:0] pend;
    bit          [ TS_FULL_W-1:0] pend_time;
    bit          [NUM_CAUSES-1:0] viol_pend;
    bit                           rd_wr_prev;
    bit                           req_both_prev;
    bit                           wr_prev;
    bit          [    DATA_W-1:0] data_prev;
    int unsigned                  viol_count         [NUM_CAUSES];
    // registered outputs
    bit                           rec_valid;
    record_t                      rec;
    bit          [NUM_CAUSES-1:0] viol_pulse;
    bit                           halt_pulse;
    bit                           reset_pulse;
    // what the last step did, for the benches' coverage counts
    bit          [NUM_CAUSES-1:0] last_detect;
    bit                           last_delayed_state;

    function new();
      reset();
    endfunction

    function void reset();
      state         = CYC_IDLE;
      clk_prev      = 0;
      addr          = '0;
      start_ts      = '0;
      start_busak   = 0;
      seen_m1       = 0;
      seen_rd       = 0;
      seen_wr       = 0;
      seen_rfsh     = 0;
      t_states      = 0;
      waits         = 0;
      edges_seen    = 0;
      ts            = '0;
      stopped       = 0;
      since         = 0;
      s_prev        = '0;
      pend          = '0;
      pend_time     = '0;
      viol_pend     = '0;
      rd_wr_prev    = 0;
      req_both_prev = 0;
      wr_prev       = 0;
      data_prev     = '0;
      foreach (viol_count[k]) viol_count[k] = 0;
      rec_valid          = 0;
      rec                = '0;
      viol_pulse         = '0;
      halt_pulse         = 0;
      reset_pulse        = 0;
      last_detect        = '0;
      last_delayed_state = 0;
    endfunction

    // S of the current cycle for pins P
    function bit [NUM_STATE-1:0] levels(input pins_t pins);
      bit [NUM_STATE-1:0] s;
      s[ST_HALT]    = pins.halt;
      s[ST_BUSAK]   = pins.busak;
      s[ST_RESET]   = pins.reset;
      s[ST_INT]     = pins.intr;
      s[ST_NMI]     = pins.nmi;
      s[ST_CLKSTOP] = stopped;
      return s;
    endfunction

    // Cycle type table, first row that applies: in a MEM cycle M1 before RFSH
    function cycle_type_e cycle_type();
      if (state == CYC_MEM) begin
        if (seen_m1) return TYPE_FETCH;
        if (seen_rfsh) return TYPE_REFRESH;
        if (seen_rd) return TYPE_MEM_RD;
        if (seen_wr) return TYPE_MEM_WR;
      end else begin
        if (seen_m1) return TYPE_INTA;
        if (seen_rd) return TYPE_IO_RD;
        if (seen_wr) return TYPE_IO_WR;
      end
      return TYPE_OTHER;
    endfunction

    static function int unsigned sat(int unsigned value, int unsigned max_value);
      return (value > max_value) ? max_value : value;
    endfunction

    // One edge: pins and inputs of the cycle it ends; afterwards the members hold the next cycle's values.
    function void step(input bit rst_n, input pins_t pins, input bit [DATA_W-1:0] data_dly,
                       input bit [TIMEOUT_W-1:0] timeout, input bit ts_load, input bit [TS_W-1:0] ts_value,
                       input bit clear_counters);
      bit                          req;
      bit                          rise;
      bit                          fall;
      bit                          clk_edge;
      bit                          trailing;
      bit         [NUM_CAUSES-1:0] detect;
      bit         [ NUM_STATE-1:0] s_now;
      bit         [ NUM_STATE-1:0] chg;
      bit                          rd_wr_now;
      bit                          req_both_now;
      record_t                     out;
      bit                          out_valid;
      cyc_state_e                  state_nxt;
      if (!rst_n) begin
        reset();
        return;
      end
      req                      = pins.mreq | pins.iorq;
      rise                     = pins.clk & !clk_prev;
      fall                     = !pins.clk & clk_prev;
      clk_edge                 = rise | fall;
      trailing                 = (state != CYC_IDLE) && !req;
      // protocol checks
      rd_wr_now                = pins.rd & pins.wr;
      req_both_now             = pins.mreq & pins.iorq & !pins.m1;
      detect                   = '0;
      detect[CAUSE_RD_WR]      = rd_wr_now & !rd_wr_prev;
      detect[CAUSE_REQ_BOTH]   = req_both_now & !req_both_prev;
      detect[CAUSE_NO_CLK]     = trailing & !edges_seen;
      detect[CAUSE_WDATA]      = wr_prev & pins.wr & (pins.data != data_prev);
      detect[CAUSE_CLOCK_STOP] = !clk_edge && (since + 1 >= timeout) && !stopped;
      last_detect              = detect;
      // state vector
      s_now                    = levels(pins);
      chg                      = s_now ^ s_prev;
      // output record of this edge
      out_valid                = 0;
      out                      = '0;
      last_delayed_state       = 0;
      if (trailing) begin
        out_valid = 1;
        out.timestamp = start_ts[TS_W-1:0];
        out.epoch = start_ts[TS_W];
        out.info[INFO_ADDR_LSB+:ADDR_W] = addr;
        out.info[INFO_DATA_LSB+:DATA_W] = data_dly;
        out.info[INFO_TSTATES_LSB+:COUNT8_W] = COUNT8_W'(t_states);
        out.waits = COUNT8_W'(waits);
        out.ctype = cycle_type();
        out.kind = KIND_BUS;
        out.prefix = (out.ctype == TYPE_FETCH) &&
            (data_dly == PREFIX_CB || data_dly == PREFIX_DD || data_dly == PREFIX_ED || data_dly == PREFIX_FD);
        out.busak = start_busak;
        if (chg != 0) begin
          if (pend == 0) pend_time = ts;
          pend |= chg;
        end
      end else if ((pend | chg) != 0) begin
        out_valid = 1;
        out.kind = KIND_STATE;
        out.info[INFO_LEVELS_LSB+:NUM_STATE] = s_now;
        out.info[INFO_CHANGED_LSB+:NUM_STATE] = pend | chg;
        out.timestamp = (pend != 0) ? pend_time[TS_W-1:0] : ts[TS_W-1:0];
        out.epoch = (pend != 0) ? pend_time[TS_W] : ts[TS_W];
        last_delayed_state = (pend != 0);
        pend = '0;
      end
      if (out_valid) begin
        out.viol  = viol_pend | detect;
        viol_pend = '0;
      end else begin
        viol_pend |= detect;
      end
      // counters
      for (int k = 0; k < NUM_CAUSES; k++) begin
        if (clear_counters) viol_count[k] = 0;
        else if (detect[k]) viol_count[k] = sat(viol_count[k] + 1, VCOUNT_MAX);
      end
      // cycle state machine
      state_nxt = state;
      if (state == CYC_IDLE) begin
        if (req) begin
          state_nxt   = pins.mreq ? CYC_MEM : CYC_IO;
          addr        = pins.addr;
          start_ts    = ts;
          start_busak = pins.busak;
          seen_m1     = pins.m1;
          seen_rd     = pins.rd;
          seen_wr     = pins.wr;
          seen_rfsh   = pins.rfsh;
          t_states    = rise;
          waits       = fall & pins.wait_req;
          edges_seen  = clk_edge;
        end
      end else if (req) begin
        seen_m1 |= pins.m1;
        seen_rd |= pins.rd;
        seen_wr |= pins.wr;
        seen_rfsh |= pins.rfsh;
        t_states = sat(t_states + rise, COUNT8_MAX);
        waits    = sat(waits + (fall & pins.wait_req), COUNT8_MAX);
        edges_seen |= clk_edge;
      end else begin
        state_nxt = CYC_IDLE;
      end
      state = state_nxt;
      // clock watch
      if (detect[CAUSE_CLOCK_STOP]) stopped = 1;
      else if (clk_edge) stopped = 0;
      since         = clk_edge ? 0 : sat(since + 1, SINCE_MAX);
      // registered outputs and history
      halt_pulse    = s_now[ST_HALT] & !s_prev[ST_HALT];
      reset_pulse   = s_now[ST_RESET] & !s_prev[ST_RESET];
      viol_pulse    = detect;
      rec_valid     = out_valid;
      rec           = out;
      s_prev        = s_now;
      rd_wr_prev    = rd_wr_now;
      req_both_prev = req_both_now;
      wr_prev       = pins.wr;
      data_prev     = pins.data;
      clk_prev      = pins.clk;
      ts            = ts_load ? {1'b0, ts_value} : ts + 1;
    endfunction
  endclass

endpackage
