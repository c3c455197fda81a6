// kestrel-meter AXI4-Lite register file: identification, commands and run state, events, configuration and the
// per-channel result banks. AW and W are held in one-entry skid registers and paired; the write takes effect at
// the edge that completes the later handshake. Configuration is refused while running, so it is static then.
module meter_regs
  import meter_pkg::*;
#(
    parameter int unsigned CHANNELS    = 4,
    parameter int unsigned FILTER_LEN  = 2,
    parameter int unsigned CLK_HZ      = 400_000_000,
    parameter int unsigned FIFO_DEPTH  = 4,
    parameter int unsigned AXIL_ADDR_W = 12
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // AXI4-Lite slave
    input  logic                                    i_axil_awvalid,
    input  logic         [         AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic         [                     2:0] i_axil_awprot,
    output logic                                    o_axil_awready,
    input  logic                                    i_axil_wvalid,
    input  logic         [              BEAT_W-1:0] i_axil_wdata,
    input  logic         [            BEAT_W/8-1:0] i_axil_wstrb,
    output logic                                    o_axil_wready,
    output logic                                    o_axil_bvalid,
    output logic         [                     1:0] o_axil_bresp,
    input  logic                                    i_axil_bready,
    input  logic                                    i_axil_arvalid,
    input  logic         [         AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic         [                     2:0] i_axil_arprot,
    output logic                                    o_axil_arready,
    output logic                                    o_axil_rvalid,
    output logic         [              BEAT_W-1:0] o_axil_rdata,
    output logic         [                     1:0] o_axil_rresp,
    input  logic                                    i_axil_rready,
    // datapath status and results
    input  chan_status_t [            CHANNELS-1:0] i_status,
    input  bank_t        [            CHANNELS-1:0] i_banks,
    input  logic         [             COUNT_W-1:0] i_dropped_count,
    input  logic                                    i_divider_busy,
    input  logic         [$clog2(FIFO_DEPTH+1)-1:0] i_fifo_count,
    // event sources (pulses)
    input  logic                                    i_ev_result,
    input  logic         [            CHANNELS-1:0] i_ev_stuck,
    input  logic         [            CHANNELS-1:0] i_ev_oor,
    input  logic         [            CHANNELS-1:0] i_ev_overrun,
    input  logic                                    i_ev_dropped,
    // control
    output cfg_t                                    o_cfg,
    output logic                                    o_start,
    output logic                                    o_stop,
    output logic                                    o_clear_counters,
    output logic                                    o_running,
    output logic                                    o_irq
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STRB_W = BEAT_W / BYTE_W;
  localparam int unsigned WORD_LSB = 2;  // byte lanes inside one 32-bit register
  localparam int unsigned BANK_SEL_W = MAP_W - BANK_W;  // offset bits above a bank
  localparam int unsigned CMD_BYTE = 0;  // every CMD bit sits in byte lane 0
  localparam logic [BANK_SEL_W-1:0] FIRST_BANK = BANK_SEL_W'(BANK_BASE / BANK_STRIDE);
  localparam logic [MAX_CHANNELS-1:0] CHAN_MASK = MAX_CHANNELS'((1 << CHANNELS) - 1);
  localparam logic [GATE_TIME_W-1:0] GATE_TIME_RESET = GATE_TIME_W'((CLK_HZ / 1000 > 0) ? CLK_HZ / 1000 : 1);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'((CLK_HZ / 100 > 0) ? CLK_HZ / 100 : 1);
  localparam logic [BEAT_W-1:0] PARAMS_VALUE = (BEAT_W'(CHANNELS) << PARAM_CHANNELS_LSB) |
      (BEAT_W'(FILTER_LEN) << PARAM_FILTER_LSB) | (BEAT_W'(FIFO_DEPTH) << PARAM_FIFO_LSB);

  // One bit wider than the bus so the window size fits even for the narrowest legal address.
  function automatic logic in_window(input logic [AXIL_ADDR_W-1:0] addr);
    return (AXIL_ADDR_W + 1)'(addr) < (AXIL_ADDR_W + 1)'(2 ** MAP_W);
  endfunction

  // The register offset of an address: its low MAP_W bits with the byte-lane bits cleared. The bits above
  // the map only decide the window.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MAP_W-1:0] reg_offset(input logic [AXIL_ADDR_W-1:0] addr);
    return {addr[MAP_W-1:WORD_LSB], WORD_LSB'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One register of a channel bank: {mapped, value}.
  function automatic logic [BEAT_W:0] bank_read(input bank_t bank, input chan_status_t status,
                                                input logic [BANK_W-1:0] offset);
    logic [BEAT_W-1:0] value;
    logic              mapped;
    value  = '0;
    mapped = 1'b1;
    unique case (offset)
      BK_RESULT_COUNT: value = bank.result_count;
      BK_GATE_NUMBER: value = bank.result.gate.gate_number;
      BK_PERIOD_COUNT: value = bank.result.gate.period_count;
      BK_SUM_PERIOD_LO: value = bank.result.gate.sum_period[BEAT_W-1:0];
      BK_SUM_PERIOD_HI: value = BEAT_W'(bank.result.gate.sum_period[SUM_W-1:BEAT_W]);
      BK_SUM_HIGH_LO: value = bank.result.gate.sum_high[BEAT_W-1:0];
      BK_SUM_HIGH_HI: value = BEAT_W'(bank.result.gate.sum_high[SUM_W-1:BEAT_W]);
      BK_SUM_SQ_LO: value = bank.result.gate.sum_sq[BEAT_W-1:0];
      BK_SUM_SQ_HI: value = bank.result.gate.sum_sq[SUMSQ_W-1:BEAT_W];
      BK_MIN_PERIOD: value = bank.result.gate.min_period;
      BK_MAX_PERIOD: value = bank.result.gate.max_period;
      BK_MIN_HIGH: value = bank.result.gate.min_high;
      BK_MAX_HIGH: value = bank.result.gate.max_high;
      BK_MEAN_LO: value = bank.result.mean[BEAT_W-1:0];
      BK_MEAN_HI: value = BEAT_W'(bank.result.mean[MEAN_W-1:BEAT_W]);
      BK_DUTY: value = BEAT_W'(bank.result.duty);
      BK_FREQ: value = bank.result.freq;
      BK_FLAGS:
      value = BEAT_W'(result_flags(
          bank.result.gate.sq_over,
          bank.result.gate.oor,
          bank.result.mean_sat,
          bank.result.duty_sat,
          bank.result.freq_sat
      ));
      BK_CH_STATUS: begin
        value[CHST_STATE_LSB+:2] = status.state;
        value[CHST_LEVEL]        = status.level;
        value[CHST_STUCK_LEVEL]  = status.stuck_level;
        value[CHST_PENDING]      = status.pending;
      end
      BK_OOR_COUNT: value = status.oor_count;
      BK_OVERRUN_COUNT: value = status.overrun_count;
      BK_STUCK_COUNT: value = status.stuck_count;
      default: mapped = 1'b0;
    endcase
    return {mapped, value};
  endfunction

  // ------------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------------
  logic                   aw_held_r;
  logic                   aw_held_nxt;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_nxt;
  logic                   w_held_r;
  logic                   w_held_nxt;
  logic [     BEAT_W-1:0] w_data_r;
  logic [     BEAT_W-1:0] w_data_nxt;
  logic [     STRB_W-1:0] w_strb_r;
  logic [     STRB_W-1:0] w_strb_nxt;
  logic                   bvalid_r;
  logic                   bvalid_nxt;
  logic [            1:0] bresp_r;
  logic [            1:0] bresp_nxt;
  logic                   rvalid_r;
  logic                   rvalid_nxt;
  logic [     BEAT_W-1:0] rdata_r;
  logic [     BEAT_W-1:0] rdata_nxt;
  logic [            1:0] rresp_r;
  logic [            1:0] rresp_nxt;
  cfg_t                   cfg_r;
  cfg_t                   cfg_nxt;
  logic [ NUM_EVENTS-1:0] irq_enable_r;
  logic [ NUM_EVENTS-1:0] irq_enable_nxt;
  logic [ NUM_EVENTS-1:0] events_r;
  logic [ NUM_EVENTS-1:0] events_nxt;
  logic [ NUM_EVENTS-1:0] events_clear_r;
  logic [ NUM_EVENTS-1:0] events_clear_nxt;
  logic                   running_r;
  logic                   cmd_start_r;
  logic                   cmd_start_nxt;
  logic                   cmd_stop_r;
  logic                   cmd_stop_nxt;
  logic                   cmd_clear_r;
  logic                   cmd_clear_nxt;

  // ------------------------------------------------------------------------------------------------
  // Register values: the global registers and the held value of each writable one
  // ------------------------------------------------------------------------------------------------
  logic [     BEAT_W-1:0] status_value;

  always_comb begin
    status_value                  = '0;
    status_value[ST_RUNNING]      = running_r;
    status_value[ST_DIVIDER_BUSY] = i_divider_busy;
    status_value[ST_STREAM_BUSY]  = i_fifo_count != '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      status_value[ST_STUCK_LSB+chan]   = i_status[chan].state == CH_STUCK;
      status_value[ST_PENDING_LSB+chan] = i_status[chan].pending;
      status_value[ST_LEVEL_LSB+chan]   = i_status[chan].level;
    end
  end

  // Held value of a writable register (the old value of a byte-merged write); 0 for the others.
  function automatic logic [BEAT_W-1:0] held_value(input logic [MAP_W-1:0] offset, input cfg_t cfg,
                                                   input logic [NUM_EVENTS-1:0] irq_enable);
    logic [BEAT_W-1:0] value;
    value = '0;
    unique case (offset)
      REG_IRQ_ENABLE:   value = BEAT_W'(irq_enable);
      REG_GATE_MODE:    value = BEAT_W'(cfg.gate_mode);
      REG_GATE_PERIODS: value = BEAT_W'(cfg.gate_periods);
      REG_GATE_TIME:    value = BEAT_W'(cfg.gate_time);
      REG_TIMEOUT:      value = BEAT_W'(cfg.timeout);
      REG_LOW_LIMIT:    value = cfg.low_limit;
      REG_HIGH_LIMIT:   value = cfg.high_limit;
      REG_CH_ENABLE:    value = BEAT_W'(cfg.ch_enable);
      default:          value = '0;
    endcase
    return value;
  endfunction

  // ------------------------------------------------------------------------------------------------
  // Write channel: AW and W skid registers, decode and checks on the byte-merged value
  // ------------------------------------------------------------------------------------------------
  logic                      aw_handshake;
  logic                      w_handshake;
  logic                      wr_fire;
  logic [   AXIL_ADDR_W-1:0] wr_addr;
  logic [        BEAT_W-1:0] wr_data;
  logic [        STRB_W-1:0] wr_strb;
  logic [        BEAT_W-1:0] wr_lane_mask;
  logic [         MAP_W-1:0] wr_offset;
  logic                      wr_in_window;
  logic                      wr_is_cfg;
  logic [        BEAT_W-1:0] wr_merged;
  logic [GATE_PERIODS_W-1:0] wr_gate_periods;
  logic                      wr_legal;
  logic                      cmd_start_bit;
  logic                      cmd_stop_bit;
  logic                      cmd_clear_bit;
  logic                      wr_ok;
  logic                      wr_commit;

  // A channel is accepted only into an empty holding register and never while a response waits, which keeps
  // exactly one write outstanding.
  assign o_axil_awready = !aw_held_r && !bvalid_r;
  assign o_axil_wready  = !w_held_r && !bvalid_r;
  assign aw_handshake   = i_axil_awvalid && o_axil_awready;
  assign w_handshake    = i_axil_wvalid && o_axil_wready;
  assign wr_fire        = (aw_held_r || aw_handshake) && (w_held_r || w_handshake);
  assign wr_addr        = aw_held_r ? aw_addr_r : i_axil_awaddr;
  assign wr_data        = w_held_r ? w_data_r : i_axil_wdata;
  assign wr_strb        = w_held_r ? w_strb_r : i_axil_wstrb;
  assign wr_offset      = reg_offset(wr_addr);
  assign wr_in_window   = in_window(wr_addr);

  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      wr_lane_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{wr_strb[lane]}};
    end
  end

  assign wr_merged = (held_value(wr_offset, cfg_r, irq_enable_r) & ~wr_lane_mask) | (wr_data & wr_lane_mask);
  assign wr_gate_periods = wr_merged[GATE_PERIODS_W-1:0];
  assign cmd_start_bit = wr_data[CMD_START] && wr_strb[CMD_BYTE];
  assign cmd_stop_bit = wr_data[CMD_STOP] && wr_strb[CMD_BYTE];
  assign cmd_clear_bit = wr_data[CMD_CLEAR_COUNTERS] && wr_strb[CMD_BYTE];

  always_comb begin
    wr_is_cfg = 1'b0;
    wr_legal  = 1'b1;
    unique case (wr_offset)
      REG_GATE_MODE, REG_LOW_LIMIT, REG_HIGH_LIMIT, REG_CH_ENABLE: wr_is_cfg = 1'b1;
      REG_GATE_PERIODS: begin
        wr_is_cfg = 1'b1;
        wr_legal  = (wr_gate_periods != '0) && (wr_gate_periods <= GATE_PERIODS_MAX);
      end
      REG_GATE_TIME: begin
        wr_is_cfg = 1'b1;
        wr_legal  = wr_merged[GATE_TIME_W-1:0] != '0;
      end
      REG_TIMEOUT: begin
        wr_is_cfg = 1'b1;
        wr_legal  = wr_merged[TIMEOUT_W-1:0] != '0;
      end
      default: begin
        wr_is_cfg = 1'b0;
        wr_legal  = 1'b1;
      end
    endcase
  end

  always_comb begin
    wr_ok = 1'b0;
    if (!wr_in_window) begin
      wr_ok = 1'b0;
    end else if (wr_is_cfg) begin
      wr_ok = !running_r && wr_legal;
    end else if (wr_offset == REG_CMD) begin
      // START is refused while running; the whole command word goes with it.
      wr_ok = !(cmd_start_bit && cmd_stop_bit) && !(cmd_start_bit && running_r);
    end else if ((wr_offset == REG_EVENTS) || (wr_offset == REG_IRQ_ENABLE)) begin
      wr_ok = 1'b1;
    end
  end

  assign wr_commit = wr_fire && wr_ok;

  always_comb begin
    aw_held_nxt = aw_held_r;
    aw_addr_nxt = aw_addr_r;
    w_held_nxt  = w_held_r;
    w_data_nxt  = w_data_r;
    w_strb_nxt  = w_strb_r;
    if (wr_fire) begin
      aw_held_nxt = 1'b0;
      w_held_nxt  = 1'b0;
    end else begin
      if (aw_handshake) begin
        aw_held_nxt = 1'b1;
        aw_addr_nxt = i_axil_awaddr;
      end
      if (w_handshake) begin
        w_held_nxt = 1'b1;
        w_data_nxt = i_axil_wdata;
        w_strb_nxt = i_axil_wstrb;
      end
    end
  end

  always_comb begin
    bvalid_nxt = bvalid_r;
    bresp_nxt  = bresp_r;
    if (bvalid_r && i_axil_bready) begin
      bvalid_nxt = 1'b0;
    end
    if (wr_fire) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = wr_ok ? RESP_OKAY : RESP_SLVERR;
    end
  end

  always_comb begin
    cfg_nxt          = cfg_r;
    irq_enable_nxt   = irq_enable_r;
    cmd_start_nxt    = 1'b0;
    cmd_stop_nxt     = 1'b0;
    cmd_clear_nxt    = 1'b0;
    events_clear_nxt = '0;
    if (wr_commit) begin
      unique case (wr_offset)
        REG_CMD: begin
          cmd_start_nxt = cmd_start_bit;
          cmd_stop_nxt  = cmd_stop_bit;
          cmd_clear_nxt = cmd_clear_bit;
        end
        REG_EVENTS:       events_clear_nxt = wr_data[NUM_EVENTS-1:0] & wr_lane_mask[NUM_EVENTS-1:0];
        REG_IRQ_ENABLE:   irq_enable_nxt = wr_merged[NUM_EVENTS-1:0];
        REG_GATE_MODE:    cfg_nxt.gate_mode = wr_merged[0];
        REG_GATE_PERIODS: cfg_nxt.gate_periods = wr_gate_periods;
        REG_GATE_TIME:    cfg_nxt.gate_time = wr_merged[GATE_TIME_W-1:0];
        REG_TIMEOUT:      cfg_nxt.timeout = wr_merged[TIMEOUT_W-1:0];
        REG_LOW_LIMIT:    cfg_nxt.low_limit = wr_merged;
        REG_HIGH_LIMIT:   cfg_nxt.high_limit = wr_merged;
        REG_CH_ENABLE:    cfg_nxt.ch_enable = wr_merged[MAX_CHANNELS-1:0] & CHAN_MASK;
        default:          cfg_nxt = cfg_r;
      endcase
    end
  end

  // Events: a set wins over a clear in the same cycle; START clears them all.
  logic [NUM_EVENTS-1:0] event_sources;
  always_comb begin
    event_sources                  = '0;
    event_sources[EV_RESULT]       = i_ev_result;
    event_sources[EV_STUCK]        = |i_ev_stuck;
    event_sources[EV_OUT_OF_RANGE] = |i_ev_oor;
    event_sources[EV_OVERRUN]      = |i_ev_overrun;
    event_sources[EV_DROPPED]      = i_ev_dropped;
    events_nxt                     = cmd_start_r ? '0 : ((events_r & ~events_clear_r) | event_sources);
  end

  // ------------------------------------------------------------------------------------------------
  // Read channel: the value of the handshake cycle is registered and held until RREADY
  // ------------------------------------------------------------------------------------------------
  logic                  ar_handshake;
  logic [     MAP_W-1:0] rd_offset;
  logic [BANK_SEL_W-1:0] rd_bank_sel;
  logic                  rd_mapped;
  logic [    BEAT_W-1:0] rd_value;

  assign o_axil_arready = !rvalid_r;
  assign ar_handshake   = i_axil_arvalid && o_axil_arready;
  assign rd_offset      = reg_offset(i_axil_araddr);
  assign rd_bank_sel    = rd_offset[MAP_W-1:BANK_W];

  always_comb begin
    logic [BEAT_W:0] bank_word;
    bank_word = '0;
    rd_mapped = 1'b0;
    rd_value  = '0;
    if (!in_window(i_axil_araddr)) begin
      rd_mapped = 1'b0;
    end else if (rd_offset < BANK_BASE) begin
      rd_mapped = 1'b1;
      unique case (rd_offset)
        REG_ID: rd_value = ID_VALUE;
        REG_PARAMS: rd_value = PARAMS_VALUE;
        REG_CMD: rd_value = '0;
        REG_STATUS: rd_value = status_value;
        REG_EVENTS: rd_value = BEAT_W'(events_r);
        REG_CLK_HZ: rd_value = BEAT_W'(CLK_HZ);
        REG_DROPPED_COUNT: rd_value = i_dropped_count;
        REG_IRQ_ENABLE, REG_GATE_MODE, REG_GATE_PERIODS, REG_GATE_TIME, REG_TIMEOUT, REG_LOW_LIMIT,
            REG_HIGH_LIMIT, REG_CH_ENABLE:
        rd_value = held_value(rd_offset, cfg_r, irq_enable_r);
        default: rd_mapped = 1'b0;
      endcase
    end else begin
      for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
        if (rd_bank_sel == FIRST_BANK + BANK_SEL_W'(chan)) begin
          bank_word = bank_read(i_banks[chan], i_status[chan], rd_offset[BANK_W-1:0]);
          rd_mapped = bank_word[BEAT_W];
          rd_value  = bank_word[BEAT_W-1:0];
        end
      end
    end
  end

  always_comb begin
    rvalid_nxt = rvalid_r;
    rdata_nxt  = rdata_r;
    rresp_nxt  = rresp_r;
    if (rvalid_r && i_axil_rready) begin
      rvalid_nxt = 1'b0;
    end
    if (ar_handshake) begin
      rvalid_nxt = 1'b1;
      rdata_nxt  = rd_mapped ? rd_value : '0;
      rresp_nxt  = rd_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Flops
  // ------------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r          <= 1'b0;
      aw_addr_r          <= '0;
      w_held_r           <= 1'b0;
      w_data_r           <= '0;
      w_strb_r           <= '0;
      bvalid_r           <= 1'b0;
      bresp_r            <= RESP_OKAY;
      rvalid_r           <= 1'b0;
      rdata_r            <= '0;
      rresp_r            <= RESP_OKAY;
      cfg_r              <= '0;
      cfg_r.gate_periods <= GATE_PERIODS_W'(1);
      cfg_r.gate_time    <= GATE_TIME_RESET;
      cfg_r.timeout      <= TIMEOUT_RESET;
      cfg_r.high_limit   <= '1;
      cfg_r.ch_enable    <= CHAN_MASK;
      irq_enable_r       <= '0;
      events_r           <= '0;
      events_clear_r     <= '0;
      running_r          <= 1'b0;
      cmd_start_r        <= 1'b0;
      cmd_stop_r         <= 1'b0;
      cmd_clear_r        <= 1'b0;
    end else begin
      aw_held_r      <= aw_held_nxt;
      aw_addr_r      <= aw_addr_nxt;
      w_held_r       <= w_held_nxt;
      w_data_r       <= w_data_nxt;
      w_strb_r       <= w_strb_nxt;
      bvalid_r       <= bvalid_nxt;
      bresp_r        <= bresp_nxt;
      rvalid_r       <= rvalid_nxt;
      rdata_r        <= rdata_nxt;
      rresp_r        <= rresp_nxt;
      cfg_r          <= cfg_nxt;
      irq_enable_r   <= irq_enable_nxt;
      events_r       <= events_nxt;
      events_clear_r <= events_clear_nxt;
      // Running from the cycle after the start cycle up to and including the stop cycle.
      if (cmd_start_r) begin
        running_r <= 1'b1;
      end else if (cmd_stop_r) begin
        running_r <= 1'b0;
      end
      cmd_start_r <= cmd_start_nxt;
      cmd_stop_r  <= cmd_stop_nxt;
      cmd_clear_r <= cmd_clear_nxt;
    end
  end

  assign o_axil_bvalid    = bvalid_r;
  assign o_axil_bresp     = bresp_r;
  assign o_axil_rvalid    = rvalid_r;
  assign o_axil_rdata     = rdata_r;
  assign o_axil_rresp     = rresp_r;
  assign o_cfg            = cfg_r;
  assign o_start          = cmd_start_r;
  assign o_stop           = cmd_stop_r;
  assign o_clear_counters = cmd_clear_r;
  assign o_running        = running_r;
  assign o_irq            = |(events_r & irq_enable_r);

  // AxPROT carries no meaning for this slave; address bits above the map only decide the window.
  logic unused_inputs;
  assign unused_inputs = ^{i_axil_awprot, i_axil_arprot};

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Responses are held, unchanged, until the master takes them.
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rresp
  ) && $stable(
      o_axil_rdata
  ));
  // A response appears only for a completed request.
  a_bvalid_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_axil_bvalid ##1 o_axil_bvalid |-> $past(
      wr_fire
  ));
  a_rvalid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_axil_rvalid ##1 o_axil_rvalid |-> $past(
      ar_handshake
  ));
  // At most one write and one read outstanding.
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !bvalid_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_handshake |-> !rvalid_r);
  a_holding_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(aw_held_r && w_held_r));
  // Commands reach the datapath only in a legal combination; START only when not running.
  a_start_not_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start && o_stop));
  a_start_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> !running_r);
  // Configuration never moves while running.
  a_cfg_static_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |=> $stable(o_cfg));
  // Checked fields stay inside their legal ranges.
  a_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cfg.gate_periods != '0) && (o_cfg.gate_periods <= GATE_PERIODS_MAX) && (o_cfg.gate_time != '0) &&
    (o_cfg.timeout != '0) && ((o_cfg.ch_enable & ~CHAN_MASK) == '0));
`endif

endmodule
