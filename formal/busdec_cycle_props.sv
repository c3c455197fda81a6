// Proof harness for busdec_cycle: a reference of the specification's cycle state table (IDLE, MEM, IO). Only
// the table's transitions occur, and there is exactly one bus record per request strobe pair, output at the
// edge after its trailing-edge cycle and at no other time, with its type, address, data and saturating
// counts.
module busdec_cycle_props
  import busdec_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PINS_W-1:0] i_pins_bits,
    input logic [   DATA_W-1:0] i_data_dly,
    input logic [TIMEOUT_W-1:0] i_timeout,
    input logic                 i_ts_load,
    input logic [     TS_W-1:0] i_ts_value,
    input logic                 i_clear_counters
);

  localparam int unsigned PAIR_W = 3;  // strobe pairs opened and records seen, modulo 8
  localparam logic [COUNT8_W-1:0] COUNT8_MAX = '1;

  pins_t                                     pins;
  logic                                      o_rec_valid;
  record_t                                   o_rec;
  logic       [NUM_CAUSES-1:0]               o_viol_pulse;
  logic                                      o_halt_pulse;
  logic                                      o_reset_pulse;
  logic                                      o_stopped;
  logic       [ NUM_STATE-1:0]               o_levels;
  logic       [      TS_W-1:0]               o_timestamp;
  logic       [NUM_CAUSES-1:0][VCOUNT_W-1:0] o_viol_count;
  cyc_state_e                                o_state;

  assign pins = pins_t'(i_pins_bits);

  busdec_cycle u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pins          (pins),
      .i_data_dly      (i_data_dly),
      .i_timeout       (i_timeout),
      .i_ts_load       (i_ts_load),
      .i_ts_value      (i_ts_value),
      .i_clear_counters(i_clear_counters),
      .o_rec_valid     (o_rec_valid),
      .o_rec           (o_rec),
      .o_viol_pulse    (o_viol_pulse),
      .o_halt_pulse    (o_halt_pulse),
      .o_reset_pulse   (o_reset_pulse),
      .o_stopped       (o_stopped),
      .o_levels        (o_levels),
      .o_timestamp     (o_timestamp),
      .o_viol_count    (o_viol_count),
      .o_state         (o_state)
  );

  // ------------------------------------------------------------------------------------------------
  // Environment: reset in step 0 only. The pins are free: no property here depends on the bus timing.
  // ------------------------------------------------------------------------------------------------
  logic init_r = 1'b1;  // formal only: marks step 0, the reset cycle

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // ------------------------------------------------------------------------------------------------
  // Reference from the specification's state table and cycle-type table
  // ------------------------------------------------------------------------------------------------
  cyc_state_e                 ref_state_r;
  logic                       ref_clk_prev_r;
  logic                       ref_m1_r;
  logic                       ref_rd_r;
  logic                       ref_wr_r;
  logic                       ref_rfsh_r;
  logic        [  ADDR_W-1:0] ref_addr_r;
  logic        [COUNT8_W-1:0] ref_tstates_r;
  logic        [COUNT8_W-1:0] ref_waits_r;
  logic        [  PAIR_W-1:0] ref_opened_r;
  logic        [  PAIR_W-1:0] ref_recorded_r;
  logic                       ref_req;
  logic                       ref_rise;
  logic                       ref_fall;
  logic                       ref_lead;
  logic                       ref_trail;
  logic                       bus_out;
  cycle_type_e                ref_type;
  // the previous cycle, for the checks one edge later
  logic                       past_valid_r;
  logic                       prev_trail_r;
  cyc_state_e                 prev_state_r;
  cycle_type_e                prev_type_r;
  logic        [  ADDR_W-1:0] prev_addr_r;
  logic        [  DATA_W-1:0] prev_data_r;
  logic        [COUNT8_W-1:0] prev_tstates_r;
  logic        [COUNT8_W-1:0] prev_waits_r;

  assign ref_req   = pins.mreq || pins.iorq;
  assign ref_rise  = pins.clk && !ref_clk_prev_r;
  assign ref_fall  = !pins.clk && ref_clk_prev_r;
  assign ref_lead  = (ref_state_r == CYC_IDLE) && ref_req;
  assign ref_trail = (ref_state_r != CYC_IDLE) && !ref_req;
  assign bus_out   = o_rec_valid && (o_rec.kind == KIND_BUS);

  // First row that applies, from the strobe that began the cycle and the strobes seen while it lasted.
  always_comb begin
    ref_type = TYPE_OTHER;
    if (ref_state_r == CYC_MEM) begin
      if (ref_m1_r) ref_type = TYPE_FETCH;
      else if (ref_rfsh_r) ref_type = TYPE_REFRESH;
      else if (ref_rd_r) ref_type = TYPE_MEM_RD;
      else if (ref_wr_r) ref_type = TYPE_MEM_WR;
    end else begin
      if (ref_m1_r) ref_type = TYPE_INTA;
      else if (ref_rd_r) ref_type = TYPE_IO_RD;
      else if (ref_wr_r) ref_type = TYPE_IO_WR;
    end
  end

  function automatic logic [COUNT8_W-1:0] ref_sat(input logic [COUNT8_W-1:0] value, input logic inc);
    return (inc && (value != COUNT8_MAX)) ? value + COUNT8_W'(1) : value;
  endfunction

  always_ff @(posedge i_clk) begin
    init_r         <= 1'b0;
    past_valid_r   <= !init_r;
    prev_state_r   <= ref_state_r;
    prev_type_r    <= ref_type;
    prev_addr_r    <= ref_addr_r;
    prev_data_r    <= i_data_dly;
    prev_tstates_r <= ref_tstates_r;
    prev_waits_r   <= ref_waits_r;
    if (!i_rst_n) begin
      ref_state_r    <= CYC_IDLE;
      ref_clk_prev_r <= 1'b0;
      ref_opened_r   <= '0;
      ref_recorded_r <= '0;
      prev_trail_r   <= 1'b0;
      ref_m1_r       <= 1'b0;
      ref_rd_r       <= 1'b0;
      ref_wr_r       <= 1'b0;
      ref_rfsh_r     <= 1'b0;
      ref_addr_r     <= '0;
      ref_tstates_r  <= '0;
      ref_waits_r    <= '0;
    end else begin
      ref_clk_prev_r <= pins.clk;
      prev_trail_r   <= ref_trail;
      if (ref_lead) begin
        ref_opened_r <= ref_opened_r + PAIR_W'(1);
      end
      if (bus_out) begin
        ref_recorded_r <= ref_recorded_r + PAIR_W'(1);
      end
      if (ref_lead) begin
        ref_state_r   <= pins.mreq ? CYC_MEM : CYC_IO;
        ref_addr_r    <= pins.addr;
        ref_m1_r      <= pins.m1;
        ref_rd_r      <= pins.rd;
        ref_wr_r      <= pins.wr;
        ref_rfsh_r    <= pins.rfsh;
        ref_tstates_r <= COUNT8_W'(ref_rise);
        ref_waits_r   <= COUNT8_W'(ref_fall && pins.wait_req);
      end else if (ref_trail) begin
        ref_state_r <= CYC_IDLE;
      end else if (ref_state_r != CYC_IDLE) begin
        ref_m1_r      <= ref_m1_r || pins.m1;
        ref_rd_r      <= ref_rd_r || pins.rd;
        ref_wr_r      <= ref_wr_r || pins.wr;
        ref_rfsh_r    <= ref_rfsh_r || pins.rfsh;
        ref_tstates_r <= ref_sat(ref_tstates_r, ref_rise);
        ref_waits_r   <= ref_sat(ref_waits_r, ref_fall && pins.wait_req);
      end
    end
  end

  // ------------------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      // the state machine: encoded states only, and exactly the table's transitions
      p_state_legal : assert (o_state inside {CYC_IDLE, CYC_MEM, CYC_IO});
      p_state_table : assert (o_state == ref_state_r);
      if (past_valid_r) begin
        p_mem_io_exclusive :
        assert (!((prev_state_r == CYC_MEM) && (o_state == CYC_IO)) &&
                                     !((prev_state_r == CYC_IO) && (o_state == CYC_MEM)));
        // a bus record exactly at the edge after a trailing-edge cycle
        p_record_at_trailing_edge : assert (!prev_trail_r || bus_out);
        p_bus_record_only_at_trailing_edge : assert (prev_trail_r || !bus_out);
        // the record carries its cycle: type by the table, address at s, data at e, the counts
        if (prev_trail_r) begin
          p_record_type : assert (o_rec.ctype == prev_type_r);
          p_record_address : assert (o_rec.info[INFO_ADDR_LSB+:ADDR_W] == prev_addr_r);
          p_record_data : assert (o_rec.info[INFO_DATA_LSB+:DATA_W] == prev_data_r);
          p_record_tstates : assert (o_rec.info[INFO_TSTATES_LSB+:COUNT8_W] == prev_tstates_r);
          p_record_waits : assert (o_rec.waits == prev_waits_r);
        end
      end
      // one record per strobe pair: every pair opened has its record, or is still open
      p_one_record_per_pair :
      assert (PAIR_W'(ref_opened_r - ref_recorded_r - PAIR_W'(bus_out)) == PAIR_W'(ref_state_r != CYC_IDLE));
    end
  end

`ifdef KIND_HELPERS
  // Helpers (each from an induction step trace that began with the unit's cycle registers and the
  // reference's apart): while a cycle is open, its seen flags, address and counts equal the reference's.
  always_comb begin
    if (!init_r && (ref_state_r != CYC_IDLE)) begin
      h_seen :
      assert ({u_dut.m1_seen_r, u_dut.rd_seen_r, u_dut.wr_seen_r, u_dut.rfsh_seen_r} ==
                       {ref_m1_r, ref_rd_r, ref_wr_r, ref_rfsh_r});
      h_addr : assert (u_dut.addr_r == ref_addr_r);
      h_counts : assert ((u_dut.tstates_r == ref_tstates_r) && (u_dut.waits_r == ref_waits_r));
    end
  end
`endif

  // Covers: every cycle type ends (a fetch also with RFSH seen), a wait state, a count saturating,
  // back-to-back cycles.
  always_comb begin
    if (!init_r) begin
      c_fetch : cover (ref_trail && (ref_type == TYPE_FETCH) && (ref_tstates_r == COUNT8_W'(2)));
      c_fetch_rfsh_seen : cover (ref_trail && (ref_type == TYPE_FETCH) && ref_rfsh_r);
      c_refresh : cover (ref_trail && (ref_type == TYPE_REFRESH));
      c_mem_wr : cover (ref_trail && (ref_type == TYPE_MEM_WR));
      c_io_rd : cover (ref_trail && (ref_type == TYPE_IO_RD));
      c_inta : cover (ref_trail && (ref_type == TYPE_INTA));
      c_other : cover (ref_trail && (ref_type == TYPE_OTHER));
      c_wait : cover (ref_trail && (ref_waits_r != '0));
      c_pairs : cover (ref_trail && (ref_opened_r == PAIR_W'(3)));
      c_lead_after_record : cover (bus_out && ref_lead);
    end
  end

endmodule
