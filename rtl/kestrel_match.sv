// kestrel-match top level: lockstep compare monitor for an original board (side A) and a replica (side B).
// Pins -> front end -> strobe sampler -> skew aligner -> comparator -> capture ring -> AXI4-Stream readout,
// under AXI4-Lite control. One clock; the board pins and i_trig_in are the only asynchronous inputs.
module kestrel_match
  import km_pkg::*;
#(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned FILTER_LEN  = 3,
    parameter int unsigned MIN_PERIOD  = 8,
    parameter int unsigned MAX_PERIOD  = 4096,
    parameter int unsigned MAX_SKEW    = 4,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned AXIL_ADDR_W = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // side A, the original board
    input  logic                   i_a_bus_clk,
    input  logic [      WIDTH-1:0] i_a_pins,
    // side B, the replica
    input  logic                   i_b_bus_clk,
    input  logic [      WIDTH-1:0] i_b_pins,
    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    output logic                   o_axil_awready,
    input  logic                   i_axil_wvalid,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_wready,
    output logic                   o_axil_bvalid,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_bready,
    input  logic                   i_axil_arvalid,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_arready,
    output logic                   o_axil_rvalid,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    input  logic                   i_axil_rready,
    // AXI4-Stream master: the capture trace, four beats per record
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [           31:0] o_axis_tdata,
    output logic                   o_axis_tlast,
    // events
    output logic                   o_irq,
    output logic                   o_trigger,
    input  logic                   i_trig_in
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ------------------------------------------------------------------------------------------------
  // Register file <-> datapath
  // ------------------------------------------------------------------------------------------------
  cfg_t                           cfg;
  results_t                       results;
  logic                           cmd_arm;
  logic                           cmd_disarm;
  logic                           cmd_sw_trigger;
  logic                           cmd_clear_counters;
  logic        [  NUM_EVENTS-1:0] events_clear;
  logic        [  NUM_EVENTS-1:0] irq_enable;

  // monitor control
  mon_state_e                     mon_state;
  logic                           run_start;
  logic                           armed;
  logic                           trigger_now;
  logic        [     STAMP_W-1:0] stamp;
  logic        [  NUM_EVENTS-1:0] events;
  logic        [  NUM_CAUSES-1:0] trig_cause;
  logic        [     COUNT_W-1:0] trig_index;
  logic                           trig_in_sync;

  // front ends
  logic                           a_accept;
  logic                           a_accept_viol;
  logic        [       WIDTH-1:0] a_filt_pins;
  logic                           a_viol;
  logic                           a_timeout;
  logic                           a_locked;
  logic        [     COUNT_W-1:0] a_cycle_count;
  logic        [    VCOUNT_W-1:0] a_viol_count;
  logic        [     COUNT_W-1:0] a_timeout_cycles;
  logic                           b_accept;
  logic                           b_accept_viol;
  logic        [       WIDTH-1:0] b_filt_pins;
  logic                           b_viol;
  logic                           b_timeout;
  logic                           b_locked;
  logic        [     COUNT_W-1:0] b_cycle_count;
  logic        [    VCOUNT_W-1:0] b_viol_count;
  logic        [     COUNT_W-1:0] b_timeout_cycles;

  // strobe samplers
  logic                           a_cyc_valid;
  logic        [       WIDTH-1:0] a_cyc_data;
  logic        [     STAMP_W-1:0] a_cyc_stamp;
  logic                           a_cyc_viol;
  logic                           b_cyc_valid;
  logic        [       WIDTH-1:0] b_cyc_data;
  logic        [     STAMP_W-1:0] b_cyc_stamp;
  logic                           b_cyc_viol;

  // skew aligner
  logic                           al_valid;
  logic                           al_pair;
  logic                           al_a_valid;
  logic                           al_b_valid;
  logic        [       WIDTH-1:0] al_a_data;
  logic        [       WIDTH-1:0] al_b_data;
  logic        [     COUNT_W-1:0] al_index;
  logic        [SKEW_FIELD_W-1:0] al_skew;
  logic        [     DELTA_W-1:0] al_delta;
  logic                           al_viol_a;
  logic                           al_viol_b;
  logic                           al_lost_entry;
  logic                           al_started_a;
  logic                           al_started_b;
  logic                           al_lost;
  logic                           al_lost_event;
  logic        [      SKEW_W-1:0] al_skew_now;
  logic        [      SKEW_W-1:0] al_skew_min;
  logic        [      SKEW_W-1:0] al_skew_max;

  // comparator
  logic                           rec_valid;
  logic        [    RECORD_W-1:0] rec_data;
  logic                           rec_mismatch;
  logic                           rec_align_lost;
  logic        [     COUNT_W-1:0] div_index;
  logic        [      DATA_W-1:0] div_a;
  logic        [      DATA_W-1:0] div_b;
  logic        [      DATA_W-1:0] div_diff;
  logic        [     COUNT_W-1:0] pair_count;
  logic        [     COUNT_W-1:0] run_pair_count;
  logic        [     COUNT_W-1:0] mismatch_count;

  // capture controller, RAM and readout
  logic                           ram_ce;
  logic                           ram_we;
  logic        [      ADDR_W-1:0] ram_addr;
  logic        [    RECORD_W-1:0] ram_wdata;
  logic        [    RECORD_W-1:0] ram_rdata;
  logic                           rd_req;
  logic                           rd_grant;
  logic                           rd_avail;
  logic                           cap_triggered;
  logic                           cap_done;
  logic                           cap_done_pulse;
  logic                           cap_capturing;
  end_reason_e                    cap_end_reason;
  logic        [            15:0] cap_pre_count;
  logic        [  POST_LEN_W-1:0] cap_post_count;
  logic                           readout_busy;

  // ------------------------------------------------------------------------------------------------
  // Side A and side B: pins to bus cycles
  // ------------------------------------------------------------------------------------------------
  km_pin_frontend #(
      .WIDTH     (WIDTH),
      .FILTER_LEN(FILTER_LEN),
      .MAX_PERIOD(MAX_PERIOD)
  ) u_frontend_a (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_clk       (i_a_bus_clk),
      .i_pins          (i_a_pins),
      .i_run_start     (run_start),
      .i_armed         (armed),
      .i_falling       (cfg.falling_a),
      .i_min_period    (cfg.min_period),
      .i_max_period    (cfg.max_period),
      .i_clear_counters(cmd_clear_counters),
      .o_accept        (a_accept),
      .o_accept_viol   (a_accept_viol),
      .o_pins          (a_filt_pins),
      .o_viol          (a_viol),
      .o_timeout       (a_timeout),
      .o_locked        (a_locked),
      .o_cycle_count   (a_cycle_count),
      .o_viol_count    (a_viol_count),
      .o_timeout_cycles(a_timeout_cycles)
  );

  km_pin_frontend #(
      .WIDTH     (WIDTH),
      .FILTER_LEN(FILTER_LEN),
      .MAX_PERIOD(MAX_PERIOD)
  ) u_frontend_b (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_clk       (i_b_bus_clk),
      .i_pins          (i_b_pins),
      .i_run_start     (run_start),
      .i_armed         (armed),
      .i_falling       (cfg.falling_b),
      .i_min_period    (cfg.min_period),
      .i_max_period    (cfg.max_period),
      .i_clear_counters(cmd_clear_counters),
      .o_accept        (b_accept),
      .o_accept_viol   (b_accept_viol),
      .o_pins          (b_filt_pins),
      .o_viol          (b_viol),
      .o_timeout       (b_timeout),
      .o_locked        (b_locked),
      .o_cycle_count   (b_cycle_count),
      .o_viol_count    (b_viol_count),
      .o_timeout_cycles(b_timeout_cycles)
  );

  km_strobe_sampler #(
      .WIDTH(WIDTH)
  ) u_sampler_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (run_start),
      .i_armed      (armed),
      .i_offset     (cfg.offset_a),
      .i_accept     (a_accept),
      .i_accept_viol(a_accept_viol),
      .i_pins       (a_filt_pins),
      .i_stamp      (stamp),
      .o_valid      (a_cyc_valid),
      .o_data       (a_cyc_data),
      .o_stamp      (a_cyc_stamp),
      .o_viol       (a_cyc_viol)
  );

  km_strobe_sampler #(
      .WIDTH(WIDTH)
  ) u_sampler_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (run_start),
      .i_armed      (armed),
      .i_offset     (cfg.offset_b),
      .i_accept     (b_accept),
      .i_accept_viol(b_accept_viol),
      .i_pins       (b_filt_pins),
      .i_stamp      (stamp),
      .o_valid      (b_cyc_valid),
      .o_data       (b_cyc_data),
      .o_stamp      (b_cyc_stamp),
      .o_viol       (b_cyc_viol)
  );

  // ------------------------------------------------------------------------------------------------
  // Pairing and comparison
  // ------------------------------------------------------------------------------------------------
  km_skew_aligner #(
      .WIDTH   (WIDTH),
      .MAX_SKEW(MAX_SKEW)
  ) u_aligner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (run_start),
      .i_armed      (armed),
      .i_start_mask (cfg.start_mask[WIDTH-1:0]),
      .i_start_value(cfg.start_value[WIDTH-1:0]),
      .i_a_valid    (a_cyc_valid),
      .i_a_data     (a_cyc_data),
      .i_a_stamp    (a_cyc_stamp),
      .i_a_viol     (a_cyc_viol),
      .i_b_valid    (b_cyc_valid),
      .i_b_data     (b_cyc_data),
      .i_b_stamp    (b_cyc_stamp),
      .i_b_viol     (b_cyc_viol),
      .o_valid      (al_valid),
      .o_pair       (al_pair),
      .o_a_valid    (al_a_valid),
      .o_b_valid    (al_b_valid),
      .o_a_data     (al_a_data),
      .o_b_data     (al_b_data),
      .o_index      (al_index),
      .o_skew       (al_skew),
      .o_delta      (al_delta),
      .o_viol_a     (al_viol_a),
      .o_viol_b     (al_viol_b),
      .o_lost_entry (al_lost_entry),
      .o_started_a  (al_started_a),
      .o_started_b  (al_started_b),
      .o_lost       (al_lost),
      .o_lost_event (al_lost_event),
      .o_skew_now   (al_skew_now),
      .o_skew_min   (al_skew_min),
      .o_skew_max   (al_skew_max)
  );

  km_comparator #(
      .WIDTH(WIDTH)
  ) u_comparator (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_start     (run_start),
      .i_armed         (armed),
      .i_clear_counters(cmd_clear_counters),
      .i_dc_mask       (cfg.dc_mask[WIDTH-1:0]),
      .i_cond_qmask    (cfg.cond_qmask),
      .i_cond_qvalue   (cfg.cond_qvalue),
      .i_cond_dcmask   (cfg.cond_dcmask),
      .i_valid         (al_valid),
      .i_pair          (al_pair),
      .i_a_valid       (al_a_valid),
      .i_b_valid       (al_b_valid),
      .i_a_data        (al_a_data),
      .i_b_data        (al_b_data),
      .i_index         (al_index),
      .i_skew          (al_skew),
      .i_delta         (al_delta),
      .i_viol_a        (al_viol_a),
      .i_viol_b        (al_viol_b),
      .i_lost_entry    (al_lost_entry),
      .o_rec_valid     (rec_valid),
      .o_record        (rec_data),
      .o_mismatch      (rec_mismatch),
      .o_align_lost    (rec_align_lost),
      .o_div_index     (div_index),
      .o_div_a         (div_a),
      .o_div_b         (div_b),
      .o_div_diff      (div_diff),
      .o_pair_count    (pair_count),
      .o_run_pair_count(run_pair_count),
      .o_mismatch_count(mismatch_count)
  );

  // ------------------------------------------------------------------------------------------------
  // Control, capture and readout
  // ------------------------------------------------------------------------------------------------
  km_sync_2ff #(
      .WIDTH(1)
  ) u_trig_in_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_trig_in),
      .o_sync (trig_in_sync)
  );

  km_monitor_ctrl u_monitor (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_arm       (cmd_arm),
      .i_cmd_disarm    (cmd_disarm),
      .i_cmd_sw_trigger(cmd_sw_trigger),
      .i_trig_enable   (cfg.trig_enable),
      .i_trig_ext      (trig_in_sync),
      .i_rec_valid     (rec_valid),
      .i_rec_mismatch  (rec_mismatch),
      .i_rec_align_lost(rec_align_lost),
      .i_run_pair_count(run_pair_count),
      .i_lost_event    (al_lost_event),
      .i_timeout_a     (a_timeout),
      .i_timeout_b     (b_timeout),
      .i_viol_a        (a_viol),
      .i_viol_b        (b_viol),
      .i_cap_done      (cap_done_pulse),
      .i_cap_end_reason(cap_end_reason),
      .i_events_clear  (events_clear),
      .i_irq_enable    (irq_enable),
      .o_state         (mon_state),
      .o_run_start     (run_start),
      .o_armed         (armed),
      .o_trigger_now   (trigger_now),
      .o_trigger       (o_trigger),
      .o_events        (events),
      .o_irq           (o_irq),
      .o_trig_cause    (trig_cause),
      .o_trig_index    (trig_index),
      .o_stamp         (stamp)
  );

  km_capture_ctrl #(
      .DEPTH(DEPTH)
  ) u_capture (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run_start (run_start),
      .i_armed     (armed),
      .i_trigger   (trigger_now),
      .i_timeout   (a_timeout | b_timeout),
      .i_disarm    (cmd_disarm),
      .i_pre_trig  (cfg.pre_trig),
      .i_post_len  (cfg.post_len),
      .i_rec_valid (rec_valid),
      .i_record    (rec_data),
      .i_rd_req    (rd_req),
      .o_rd_grant  (rd_grant),
      .o_rd_avail  (rd_avail),
      .o_ram_ce    (ram_ce),
      .o_ram_we    (ram_we),
      .o_ram_addr  (ram_addr),
      .o_ram_wdata (ram_wdata),
      .o_triggered (cap_triggered),
      .o_capturing (cap_capturing),
      .o_done      (cap_done),
      .o_done_pulse(cap_done_pulse),
      .o_end_reason(cap_end_reason),
      .o_pre_count (cap_pre_count),
      .o_post_count(cap_post_count)
  );

  km_ram_1rw #(
      .DEPTH (DEPTH),
      .DATA_W(RECORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  km_stream_out u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run_start  (run_start),
      .i_triggered  (cap_triggered),
      .i_done       (cap_done),
      .i_rd_avail   (rd_avail),
      .o_rd_req     (rd_req),
      .i_rd_grant   (rd_grant),
      .i_rd_data    (ram_rdata),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tlast (o_axis_tlast),
      .o_busy       (readout_busy)
  );

  // ------------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------------
  always_comb begin
    results                  = '0;
    results.state            = mon_state;
    results.started_a        = al_started_a;
    results.started_b        = al_started_b;
    results.align_lost       = al_lost;
    results.triggered        = o_trigger;
    results.capturing        = cap_capturing;
    results.readout_busy     = readout_busy;
    results.locked_a         = a_locked;
    results.locked_b         = b_locked;
    results.events           = events;
    results.div_index        = div_index;
    results.div_a            = div_a;
    results.div_b            = div_b;
    results.div_diff         = div_diff;
    results.pair_count       = pair_count;
    results.mismatch_count   = mismatch_count;
    results.cycles_a         = a_cycle_count;
    results.cycles_b         = b_cycle_count;
    results.viol_count_a     = a_viol_count;
    results.viol_count_b     = b_viol_count;
    results.skew_now         = al_skew_now;
    results.skew_min         = al_skew_min;
    results.skew_max         = al_skew_max;
    results.timeout_a_cycles = a_timeout_cycles;
    results.timeout_b_cycles = b_timeout_cycles;
    results.trig_cause       = trig_cause;
    results.trig_index       = trig_index;
    results.pre_count        = cap_pre_count;
    results.post_count       = cap_post_count;
    results.end_reason       = cap_end_reason;
  end

  km_axil_regs #(
      .WIDTH      (WIDTH),
      .FILTER_LEN (FILTER_LEN),
      .MIN_PERIOD (MIN_PERIOD),
      .MAX_PERIOD (MAX_PERIOD),
      .MAX_SKEW   (MAX_SKEW),
      .DEPTH      (DEPTH),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_axil_awvalid      (i_axil_awvalid),
      .i_axil_awaddr       (i_axil_awaddr),
      .i_axil_awprot       (i_axil_awprot),
      .o_axil_awready      (o_axil_awready),
      .i_axil_wvalid       (i_axil_wvalid),
      .i_axil_wdata        (i_axil_wdata),
      .i_axil_wstrb        (i_axil_wstrb),
      .o_axil_wready       (o_axil_wready),
      .o_axil_bvalid       (o_axil_bvalid),
      .o_axil_bresp        (o_axil_bresp),
      .i_axil_bready       (i_axil_bready),
      .i_axil_arvalid      (i_axil_arvalid),
      .i_axil_araddr       (i_axil_araddr),
      .i_axil_arprot       (i_axil_arprot),
      .o_axil_arready      (o_axil_arready),
      .o_axil_rvalid       (o_axil_rvalid),
      .o_axil_rdata        (o_axil_rdata),
      .o_axil_rresp        (o_axil_rresp),
      .i_axil_rready       (i_axil_rready),
      .i_results           (results),
      .o_cfg               (cfg),
      .o_cmd_arm           (cmd_arm),
      .o_cmd_disarm        (cmd_disarm),
      .o_cmd_sw_trigger    (cmd_sw_trigger),
      .o_cmd_clear_counters(cmd_clear_counters),
      .o_events_clear      (events_clear),
      .o_irq_enable        (irq_enable)
  );

  // ------------------------------------------------------------------------------------------------
  // Top-level invariants
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The stream only carries a capture that has triggered since the last arm.
  a_stream_after_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid |-> cap_triggered);
  // o_trigger and the TRIGGERED state agree once the trigger has been taken.
  a_trigger_only_when_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mon_state == MON_TRIGGERED) |-> o_trigger);
`endif

endmodule
