// kestrel_busdec cycle decoder: follows the MREQ/IORQ request strobes, classifies each bus cycle, counts its CLK
// edges and wait states, runs the protocol checks, makes state records and keeps the 33-bit timestamp.
module busdec_cycle
  import busdec_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // from the front end
    input  pins_t                                     i_pins,
    input  logic       [    DATA_W-1:0]               i_data_dly,
    // configuration and commands
    input  logic       [ TIMEOUT_W-1:0]               i_timeout,
    input  logic                                      i_ts_load,
    input  logic       [      TS_W-1:0]               i_ts_value,
    input  logic                                      i_clear_counters,
    // records
    output logic                                      o_rec_valid,
    output record_t                                   o_rec,
    // events and status
    output logic       [NUM_CAUSES-1:0]               o_viol_pulse,
    output logic                                      o_halt_pulse,
    output logic                                      o_reset_pulse,
    output logic                                      o_stopped,
    output logic       [ NUM_STATE-1:0]               o_levels,
    output logic       [      TS_W-1:0]               o_timestamp,
    output logic       [NUM_CAUSES-1:0][VCOUNT_W-1:0] o_viol_count,
    output cyc_state_e                                o_state
);

  localparam int unsigned STAMP_W = TS_W + 1;  // timestamp with EPOCH on top
  localparam logic [COUNT8_W-1:0] COUNT8_MAX = '1;
  localparam logic [TIMEOUT_W-1:0] SINCE_MAX = '1;
  localparam logic [VCOUNT_W-1:0] VCOUNT_MAX = '1;

  // ------------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------------
  cyc_state_e                                state_r;
  cyc_state_e                                state_nxt;
  logic                                      clk_prev_r;
  // the cycle in progress
  logic       [    ADDR_W-1:0]               addr_r;
  logic       [    ADDR_W-1:0]               addr_nxt;
  logic       [   STAMP_W-1:0]               start_ts_r;
  logic       [   STAMP_W-1:0]               start_ts_nxt;
  logic                                      busak_start_r;
  logic                                      busak_start_nxt;
  logic                                      m1_seen_r;
  logic                                      m1_seen_nxt;
  logic                                      rd_seen_r;
  logic                                      rd_seen_nxt;
  logic                                      wr_seen_r;
  logic                                      wr_seen_nxt;
  logic                                      rfsh_seen_r;
  logic                                      rfsh_seen_nxt;
  logic                                      edges_seen_r;
  logic                                      edges_seen_nxt;
  logic       [  COUNT8_W-1:0]               tstates_r;
  logic       [  COUNT8_W-1:0]               tstates_nxt;
  logic       [  COUNT8_W-1:0]               waits_r;
  logic       [  COUNT8_W-1:0]               waits_nxt;
  // protocol checks
  logic                                      rdwr_prev_r;
  logic                                      both_prev_r;
  logic                                      wr_prev_r;
  logic       [    DATA_W-1:0]               data_prev_r;
  logic       [ TIMEOUT_W-1:0]               since_r;
  logic       [ TIMEOUT_W-1:0]               since_nxt;
  logic                                      stopped_r;
  logic                                      stopped_nxt;
  logic       [NUM_CAUSES-1:0]               viol_pend_r;
  logic       [NUM_CAUSES-1:0]               viol_pend_nxt;
  logic       [NUM_CAUSES-1:0][VCOUNT_W-1:0] viol_count_r;
  logic       [NUM_CAUSES-1:0][VCOUNT_W-1:0] viol_count_nxt;
  // state records
  logic       [ NUM_STATE-1:0]               levels_prev_r;
  logic       [ NUM_STATE-1:0]               spend_r;
  logic       [ NUM_STATE-1:0]               spend_nxt;
  logic       [   STAMP_W-1:0]               spend_ts_r;
  logic       [   STAMP_W-1:0]               spend_ts_nxt;
  // timestamp
  logic       [   STAMP_W-1:0]               ts_r;
  logic       [   STAMP_W-1:0]               ts_nxt;
  // outputs
  logic                                      rec_valid_r;
  logic                                      rec_valid_nxt;
  record_t                                   rec_r;
  record_t                                   rec_nxt;
  logic       [NUM_CAUSES-1:0]               viol_pulse_r;
  logic                                      halt_pulse_r;
  logic                                      reset_pulse_r;

  // ------------------------------------------------------------------------------------------------
  // Strobes and CLK edges of this cycle
  // ------------------------------------------------------------------------------------------------
  logic                                      req;
  logic                                      clk_rise;
  logic                                      clk_fall;
  logic                                      clk_edge;
  logic                                      ending;
  assign req      = i_pins.mreq || i_pins.iorq;
  assign clk_rise = i_pins.clk && !clk_prev_r;
  assign clk_fall = !i_pins.clk && clk_prev_r;
  assign clk_edge = clk_rise || clk_fall;
  assign ending   = (state_r != CYC_IDLE) && !req;

  function automatic logic [COUNT8_W-1:0] sat_inc8(input logic [COUNT8_W-1:0] value, input logic inc);
    return (inc && (value != COUNT8_MAX)) ? value + COUNT8_W'(1) : value;
  endfunction

  // ------------------------------------------------------------------------------------------------
  // Cycle state machine
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    state_nxt       = state_r;
    addr_nxt        = addr_r;
    start_ts_nxt    = start_ts_r;
    busak_start_nxt = busak_start_r;
    m1_seen_nxt     = m1_seen_r;
    rd_seen_nxt     = rd_seen_r;
    wr_seen_nxt     = wr_seen_r;
    rfsh_seen_nxt   = rfsh_seen_r;
    edges_seen_nxt  = edges_seen_r;
    tstates_nxt     = tstates_r;
    waits_nxt       = waits_r;
    case (state_r)
      CYC_IDLE: begin
        if (req) begin
          state_nxt       = i_pins.mreq ? CYC_MEM : CYC_IO;
          addr_nxt        = i_pins.addr;
          start_ts_nxt    = ts_r;
          busak_start_nxt = i_pins.busak;
          m1_seen_nxt     = i_pins.m1;
          rd_seen_nxt     = i_pins.rd;
          wr_seen_nxt     = i_pins.wr;
          rfsh_seen_nxt   = i_pins.rfsh;
          edges_seen_nxt  = clk_edge;
          tstates_nxt     = COUNT8_W'(clk_rise);
          waits_nxt       = COUNT8_W'(clk_fall && i_pins.wait_req);
        end
      end
      default: begin  // a cycle in progress (MEM or IO)
        if (req) begin
          m1_seen_nxt    = m1_seen_r || i_pins.m1;
          rd_seen_nxt    = rd_seen_r || i_pins.rd;
          wr_seen_nxt    = wr_seen_r || i_pins.wr;
          rfsh_seen_nxt  = rfsh_seen_r || i_pins.rfsh;
          edges_seen_nxt = edges_seen_r || clk_edge;
          tstates_nxt    = sat_inc8(tstates_r, clk_rise);
          waits_nxt      = sat_inc8(waits_r, clk_fall && i_pins.wait_req);
        end else begin
          state_nxt = CYC_IDLE;
        end
      end
    endcase
  end

  // Cycle type from the strobe that began the cycle and the strobes seen while it lasted. M1 is tested before
  // RFSH: RFSH falls and a fetch's MREQ rises after the same CLK edge (T3), in either order, while M1 is high
  // through the whole refresh.
  cycle_type_e cycle_type;
  always_comb begin
    if (state_r == CYC_MEM) begin
      if (m1_seen_r) begin
        cycle_type = TYPE_FETCH;
      end else if (rfsh_seen_r) begin
        cycle_type = TYPE_REFRESH;
      end else if (rd_seen_r) begin
        cycle_type = TYPE_MEM_RD;
      end else if (wr_seen_r) begin
        cycle_type = TYPE_MEM_WR;
      end else begin
        cycle_type = TYPE_OTHER;
      end
    end else begin
      if (m1_seen_r) begin
        cycle_type = TYPE_INTA;
      end else if (rd_seen_r) begin
        cycle_type = TYPE_IO_RD;
      end else if (wr_seen_r) begin
        cycle_type = TYPE_IO_WR;
      end else begin
        cycle_type = TYPE_OTHER;
      end
    end
  end

  logic is_prefix;
  assign is_prefix = (cycle_type == TYPE_FETCH) &&
      ((i_data_dly == PREFIX_CB) || (i_data_dly == PREFIX_DD) ||
       (i_data_dly == PREFIX_ED) || (i_data_dly == PREFIX_FD));

  // ------------------------------------------------------------------------------------------------
  // Protocol checks
  // ------------------------------------------------------------------------------------------------
  logic                  rdwr_now;
  logic                  both_now;
  logic [NUM_CAUSES-1:0] detect;
  logic [   TIMEOUT_W:0] since_plus_one;

  assign rdwr_now       = i_pins.rd && i_pins.wr;
  assign both_now       = i_pins.mreq && i_pins.iorq && !i_pins.m1;
  assign since_plus_one = {1'b0, since_r} + (TIMEOUT_W + 1)'(1);

  always_comb begin
    detect                   = '0;
    detect[CAUSE_RD_WR]      = rdwr_now && !rdwr_prev_r;
    detect[CAUSE_REQ_BOTH]   = both_now && !both_prev_r;
    detect[CAUSE_NO_CLK]     = ending && !edges_seen_r;
    detect[CAUSE_WDATA]      = i_pins.wr && wr_prev_r && (i_pins.data != data_prev_r);
    detect[CAUSE_CLOCK_STOP] = !clk_edge && !stopped_r && (since_plus_one >= {1'b0, i_timeout});
  end

  always_comb begin
    if (clk_edge) begin
      since_nxt = '0;
    end else if (since_r != SINCE_MAX) begin
      since_nxt = since_r + TIMEOUT_W'(1);
    end else begin
      since_nxt = since_r;
    end
    if (detect[CAUSE_CLOCK_STOP]) begin
      stopped_nxt = 1'b1;
    end else if (clk_edge) begin
      stopped_nxt = 1'b0;
    end else begin
      stopped_nxt = stopped_r;
    end
  end

  always_comb begin
    for (int cause = 0; cause < NUM_CAUSES; cause++) begin
      if (i_clear_counters) begin
        viol_count_nxt[cause] = '0;
      end else if (detect[cause] && (viol_count_r[cause] != VCOUNT_MAX)) begin
        viol_count_nxt[cause] = viol_count_r[cause] + VCOUNT_W'(1);
      end else begin
        viol_count_nxt[cause] = viol_count_r[cause];
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // State vector, records and the timestamp
  // ------------------------------------------------------------------------------------------------
  logic [NUM_STATE-1:0] levels;
  logic [NUM_STATE-1:0] changed;
  logic [NUM_STATE-1:0] spend_all;
  logic                 state_rec;

  always_comb begin
    levels             = '0;
    levels[ST_HALT]    = i_pins.halt;
    levels[ST_BUSAK]   = i_pins.busak;
    levels[ST_RESET]   = i_pins.reset;
    levels[ST_INT]     = i_pins.intr;
    levels[ST_NMI]     = i_pins.nmi;
    levels[ST_CLKSTOP] = stopped_r;
  end
  assign changed   = levels ^ levels_prev_r;
  assign spend_all = spend_r | changed;
  // A bus record has the output register this cycle; a state change then waits one cycle in spend_r.
  assign state_rec = !ending && (spend_all != '0);

  always_comb begin
    spend_nxt    = spend_r;
    spend_ts_nxt = spend_ts_r;
    if (ending) begin
      if (changed != '0) begin
        spend_nxt = spend_all;
        if (spend_r == '0) begin
          spend_ts_nxt = ts_r;
        end
      end
    end else begin
      spend_nxt = '0;
    end
  end

  always_comb begin
    rec_valid_nxt = ending || state_rec;
    rec_nxt       = '0;
    if (ending) begin
      rec_nxt.timestamp                        = start_ts_r[TS_W-1:0];
      rec_nxt.epoch                            = start_ts_r[TS_W];
      rec_nxt.info[INFO_ADDR_LSB+:ADDR_W]      = addr_r;
      rec_nxt.info[INFO_DATA_LSB+:DATA_W]      = i_data_dly;
      rec_nxt.info[INFO_TSTATES_LSB+:COUNT8_W] = tstates_r;
      rec_nxt.ctype                            = cycle_type;
      rec_nxt.kind                             = KIND_BUS;
      rec_nxt.prefix                           = is_prefix;
      rec_nxt.busak                            = busak_start_r;
      rec_nxt.viol                             = viol_pend_r | detect;
      rec_nxt.waits                            = waits_r;
    end else if (state_rec) begin
      rec_nxt.timestamp                         = (spend_r != '0) ? spend_ts_r[TS_W-1:0] : ts_r[TS_W-1:0];
      rec_nxt.epoch                             = (spend_r != '0) ? spend_ts_r[TS_W] : ts_r[TS_W];
      rec_nxt.info[INFO_LEVELS_LSB+:NUM_STATE]  = levels;
      rec_nxt.info[INFO_CHANGED_LSB+:NUM_STATE] = spend_all;
      rec_nxt.kind                              = KIND_STATE;
      rec_nxt.viol                              = viol_pend_r | detect;
    end
  end
  // Causes wait for the next record; the record that carries them clears them.
  assign viol_pend_nxt = rec_valid_nxt ? '0 : (viol_pend_r | detect);
  assign ts_nxt        = i_ts_load ? {1'b0, i_ts_value} : ts_r + STAMP_W'(1);

  // ------------------------------------------------------------------------------------------------
  // Flops: control state reset; the cycle's captured fields are qualified by the state
  // ------------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= CYC_IDLE;
      clk_prev_r    <= 1'b0;
      rdwr_prev_r   <= 1'b0;
      both_prev_r   <= 1'b0;
      wr_prev_r     <= 1'b0;
      data_prev_r   <= '0;
      since_r       <= '0;
      stopped_r     <= 1'b0;
      viol_pend_r   <= '0;
      viol_count_r  <= '0;
      levels_prev_r <= '0;
      spend_r       <= '0;
      spend_ts_r    <= '0;
      ts_r          <= '0;
      rec_valid_r   <= 1'b0;
      rec_r         <= '0;
      viol_pulse_r  <= '0;
      halt_pulse_r  <= 1'b0;
      reset_pulse_r <= 1'b0;
      m1_seen_r     <= 1'b0;
      rd_seen_r     <= 1'b0;
      wr_seen_r     <= 1'b0;
      rfsh_seen_r   <= 1'b0;
      edges_seen_r  <= 1'b0;
      tstates_r     <= '0;
      waits_r       <= '0;
    end else begin
      state_r       <= state_nxt;
      clk_prev_r    <= i_pins.clk;
      rdwr_prev_r   <= rdwr_now;
      both_prev_r   <= both_now;
      wr_prev_r     <= i_pins.wr;
      data_prev_r   <= i_pins.data;
      since_r       <= since_nxt;
      stopped_r     <= stopped_nxt;
      viol_pend_r   <= viol_pend_nxt;
      viol_count_r  <= viol_count_nxt;
      levels_prev_r <= levels;
      spend_r       <= spend_nxt;
      spend_ts_r    <= spend_ts_nxt;
      ts_r          <= ts_nxt;
      rec_valid_r   <= rec_valid_nxt;
      rec_r         <= rec_nxt;
      viol_pulse_r  <= detect;
      halt_pulse_r  <= changed[ST_HALT] && levels[ST_HALT];
      reset_pulse_r <= changed[ST_RESET] && levels[ST_RESET];
      m1_seen_r     <= m1_seen_nxt;
      rd_seen_r     <= rd_seen_nxt;
      wr_seen_r     <= wr_seen_nxt;
      rfsh_seen_r   <= rfsh_seen_nxt;
      edges_seen_r  <= edges_seen_nxt;
      tstates_r     <= tstates_nxt;
      waits_r       <= waits_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r        <= addr_nxt;
    start_ts_r    <= start_ts_nxt;
    busak_start_r <= busak_start_nxt;
  end

  assign o_rec_valid   = rec_valid_r;
  assign o_rec         = rec_r;
  assign o_viol_pulse  = viol_pulse_r;
  assign o_halt_pulse  = halt_pulse_r;
  assign o_reset_pulse = reset_pulse_r;
  assign o_stopped     = stopped_r;
  assign o_levels      = levels;
  assign o_timestamp   = ts_r[TS_W-1:0];
  assign o_viol_count  = viol_count_r;
  assign o_state       = state_r;

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Legal transitions only: the state is encoded, and MEM and IO never turn into each other.
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {CYC_IDLE, CYC_MEM, CYC_IO});
  a_mem_not_to_io :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CYC_MEM |=> state_r != CYC_IO);
  a_io_not_to_mem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CYC_IO |=> state_r != CYC_MEM);
  a_idle_leaves_on_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CYC_IDLE) |=> (state_r != CYC_IDLE) == $past(
      req
  ));
  // One bus record per strobe pair: a trailing edge always gives one, and a bus record comes from nothing else.
  a_record_at_trailing_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ending |=> rec_valid_r && (rec_r.kind == KIND_BUS));
  a_bus_record_only_at_trailing_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ending |=> !(rec_valid_r && (rec_r.kind == KIND_BUS)));
  // A state change waits for a bus record at most one cycle.
  a_state_change_waits_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spend_r != '0) |-> !ending);
  a_state_record_has_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid_r && (rec_r.kind == KIND_STATE) |-> rec_r.info[INFO_CHANGED_LSB+:NUM_STATE] != '0);
  // Counts saturate instead of wrapping.
  a_tstates_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != CYC_IDLE) && req && (tstates_r == COUNT8_MAX) |=> tstates_r == COUNT8_MAX);
  a_waits_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != CYC_IDLE) && req && (waits_r == COUNT8_MAX) |=> waits_r == COUNT8_MAX);
  a_stopped_needs_no_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(stopped_r) |-> $past(!clk_edge));
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {rec_valid_r, viol_pulse_r, halt_pulse_r, reset_pulse_r, state_r}
  ));

  // Test-plan cover points.
  for (genvar code = 0; code < NUM_TYPES; code++) begin : g_cover_type
    c_cycle_type :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ending && (cycle_type == cycle_type_e'(code)));
  end
  for (genvar cause = 0; cause < NUM_CAUSES; cause++) begin : g_cover_cause
    c_cause :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) detect[cause]);
  end
  c_wait_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ending && (waits_r != '0));
  c_state_record_delayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_rec && (spend_r != '0));
  c_tstates_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ending && (tstates_r == COUNT8_MAX));
`endif

endmodule
