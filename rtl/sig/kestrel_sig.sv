// kestrel_sig top: field-service signature analyzer with CHANNELS LFSRs over a START/STOP gated window of board
// clocks; front end, gate control, LFSR bank, results and the AXI4-Lite register file.
module kestrel_sig
  import sig_pkg::*;
#(
    parameter int unsigned CHANNELS    = 16,
    parameter int unsigned FILTER_LEN  = 3,
    parameter int unsigned GATE_W      = 32,
    parameter int unsigned AXIL_ADDR_W = 9
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // board probes, asynchronous
    input  logic                   i_sa_clk,
    input  logic                   i_sa_start,
    input  logic                   i_sa_stop,
    input  logic                   i_sa_qual,
    input  logic [   CHANNELS-1:0] i_sa_data,
    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    output logic                   o_axil_awready,
    input  logic                   i_axil_wvalid,
    input  logic [      REG_W-1:0] i_axil_wdata,
    input  logic [    REG_W/8-1:0] i_axil_wstrb,
    output logic                   o_axil_wready,
    output logic                   o_axil_bvalid,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_bready,
    input  logic                   i_axil_arvalid,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_arready,
    output logic                   o_axil_rvalid,
    output logic [      REG_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    input  logic                   i_axil_rready,
    // events
    output logic                   o_irq,
    output logic                   o_gate
);

  if (CHANNELS < 1 || CHANNELS > MAX_CHANNELS) begin : g_bad_channels
    $error("kestrel_sig: CHANNELS must be 1..32");
  end

  // configuration and commands from the register file
  logic                                      clk_falling;
  logic                                      start_falling;
  logic                                      stop_falling;
  logic                                      stop_from_start;
  logic                                      qual_enable;
  logic                                      qual_low;
  logic signed [    OFFSET_W-1:0]            sample_offset;
  logic        [ MIN_CLOCK_W-1:0]            min_clock;
  logic        [      GATE_W-1:0]            max_gate;
  logic        [    CHANNELS-1:0]            cmp_enable;
  logic        [    CHANNELS-1:0][SIG_W-1:0] ref_sig;
  logic        [       SEL_W-1:0]            channel_sel;
  logic                                      run_single;
  logic                                      run_cont;
  logic                                      stop_run;
  logic                                      clear;

  // front end
  logic                                      clk_edge;
  logic                                      start_edge;
  logic                                      stop_edge;
  logic                                      qual;
  logic        [    CHANNELS-1:0]            sample_data;

  // gate
  gate_state_e                               gate_state;
  logic                                      continuous;
  logic                                      gate_open_state;
  logic                                      gate_opens;
  logic                                      take;
  logic                                      close;
  logic                                      timeout;
  logic                                      fast;
  logic        [      GATE_W-1:0]            clk_count;
  logic        [      GATE_W-1:0]            gate_len;

  // LFSR bank and results
  logic        [    CHANNELS-1:0][SIG_W-1:0] lfsr_signature;
  logic        [    CHANNELS-1:0][SIG_W-1:0] res_signature;
  logic        [      GATE_W-1:0]            res_clk_count;
  logic        [      GATE_W-1:0]            res_gate_len;
  logic        [    CHANNELS-1:0]            res_mismatch;
  logic        [    CHANNELS-1:0]            res_unstable;
  logic        [GATE_COUNT_W-1:0]            res_gate_count;
  logic        [FAST_COUNT_W-1:0]            res_fast_count;
  logic                                      res_prev_valid;
  logic        [       SIG_W-1:0]            res_sel_signature;
  logic        [       REG_W-1:0]            res_sel_ascii;
  logic        [  NUM_EVENTS-1:0]            events;

  sig_frontend #(
      .CHANNELS  (CHANNELS),
      .FILTER_LEN(FILTER_LEN)
  ) u_frontend (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sa_clk         (i_sa_clk),
      .i_sa_start       (i_sa_start),
      .i_sa_stop        (i_sa_stop),
      .i_sa_qual        (i_sa_qual),
      .i_sa_data        (i_sa_data),
      .i_clk_falling    (clk_falling),
      .i_start_falling  (start_falling),
      .i_stop_falling   (stop_falling),
      .i_stop_from_start(stop_from_start),
      .i_sample_offset  (sample_offset),
      .o_clk_edge       (clk_edge),
      .o_start_edge     (start_edge),
      .o_stop_edge      (stop_edge),
      .o_qual           (qual),
      .o_sample_data    (sample_data)
  );

  sig_gate #(
      .GATE_W(GATE_W)
  ) u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clk_edge   (clk_edge),
      .i_start_edge (start_edge),
      .i_stop_edge  (stop_edge),
      .i_qual       (qual),
      .i_qual_enable(qual_enable),
      .i_qual_low   (qual_low),
      .i_min_clock  (min_clock),
      .i_max_gate   (max_gate),
      .i_run_single (run_single),
      .i_run_cont   (run_cont),
      .i_stop_run   (stop_run),
      .o_state      (gate_state),
      .o_continuous (continuous),
      .o_gate       (gate_open_state),
      .o_open       (gate_opens),
      .o_take       (take),
      .o_close      (close),
      .o_timeout    (timeout),
      .o_fast       (fast),
      .o_clk_count  (clk_count),
      .o_gate_len   (gate_len)
  );

  sig_lfsr #(
      .CHANNELS(CHANNELS)
  ) u_lfsr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (gate_opens),
      .i_shift    (take),
      .i_data     (sample_data),
      .o_signature(lfsr_signature)
  );

  sig_result #(
      .CHANNELS(CHANNELS),
      .GATE_W  (GATE_W)
  ) u_result (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_close        (close),
      .i_timeout      (timeout),
      .i_fast         (fast),
      .i_clk_count    (clk_count),
      .i_gate_len     (gate_len),
      .i_run          (run_single || run_cont),
      .i_clear        (clear),
      .i_signature    (lfsr_signature),
      .i_ref_sig      (ref_sig),
      .i_cmp_enable   (cmp_enable),
      .i_channel_sel  (channel_sel),
      .o_signature    (res_signature),
      .o_clk_count    (res_clk_count),
      .o_gate_len     (res_gate_len),
      .o_mismatch     (res_mismatch),
      .o_unstable     (res_unstable),
      .o_gate_count   (res_gate_count),
      .o_fast_count   (res_fast_count),
      .o_prev_valid   (res_prev_valid),
      .o_sel_signature(res_sel_signature),
      .o_sel_ascii    (res_sel_ascii),
      .o_events       (events)
  );

  sig_regs #(
      .CHANNELS   (CHANNELS),
      .FILTER_LEN (FILTER_LEN),
      .GATE_W     (GATE_W),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .o_axil_awready   (o_axil_awready),
      .i_axil_wvalid    (i_axil_wvalid),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_wready    (o_axil_wready),
      .o_axil_bvalid    (o_axil_bvalid),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_bready    (i_axil_bready),
      .i_axil_arvalid   (i_axil_arvalid),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_arready   (o_axil_arready),
      .o_axil_rvalid    (o_axil_rvalid),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .i_axil_rready    (i_axil_rready),
      .i_state          (gate_state),
      .i_continuous     (continuous),
      .i_gate           (gate_open_state),
      .i_events         (events),
      .i_signature      (res_signature),
      .i_clk_count      (res_clk_count),
      .i_gate_len       (res_gate_len),
      .i_mismatch       (res_mismatch),
      .i_unstable       (res_unstable),
      .i_gate_count     (res_gate_count),
      .i_fast_count     (res_fast_count),
      .i_prev_valid     (res_prev_valid),
      .i_sel_signature  (res_sel_signature),
      .i_sel_ascii      (res_sel_ascii),
      .o_clk_falling    (clk_falling),
      .o_start_falling  (start_falling),
      .o_stop_falling   (stop_falling),
      .o_stop_from_start(stop_from_start),
      .o_qual_enable    (qual_enable),
      .o_qual_low       (qual_low),
      .o_sample_offset  (sample_offset),
      .o_min_clock      (min_clock),
      .o_max_gate       (max_gate),
      .o_cmp_enable     (cmp_enable),
      .o_ref_sig        (ref_sig),
      .o_channel_sel    (channel_sel),
      .o_run_single     (run_single),
      .o_run_cont       (run_cont),
      .o_stop_run       (stop_run),
      .o_clear          (clear),
      .o_irq            (o_irq)
  );

  assign o_gate = gate_open_state;

`ifndef SYNTHESIS
  // No signature without a START then a STOP: results move only at a close, and a close needs an open gate.
  a_close_from_open_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |-> gate_state == GATE_OPEN && stop_edge);
  a_results_only_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !close |=> $stable(res_signature));
  // A taken edge shifts only inside an open or opening gate.
  a_take_inside_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (gate_state == GATE_OPEN) || (gate_state == GATE_WAIT_START && gate_opens));
  // The interrupt is the OR of the enabled events, so it is high whenever GATE_DONE is pending and enabled.
  c_gate_done_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_irq && $past(close));
`endif

endmodule
