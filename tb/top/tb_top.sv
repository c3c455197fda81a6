// kestrel-match top-level bench: board models for side A and B, the shared AXI4-Lite master with a bus
// observer, AXI4-Stream sink and the reference model, stepped on one core-cycle grid; the test is chosen by
// +test=NAME, the stimulus by +seed=N. The DUT parameters are the bench's: every size follows them.
module tb_top #(
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned FILTER_LEN = 3,
    parameter int unsigned MIN_PERIOD = 8,
    parameter int unsigned MAX_PERIOD = 4096,
    parameter int unsigned MAX_SKEW   = 4,
    parameter int unsigned DEPTH      = 256
);
  import km_pkg::*;
  import km_ref_pkg::*;
  import km_tb_pkg::*;
  import km_axil_master_pkg::*;

  localparam int unsigned AXIL_ADDR_W = 8;
  localparam int unsigned HALF_PERIOD = 1250;  // core clock 400 MHz, in the default 1 ps time unit
  localparam int unsigned SETTLE = 200;  // outputs read this long after the rising edge
  localparam int unsigned DRIVE_SETTLE = 100;  // handshakes sampled this long after the inputs change
  localparam int unsigned HIST_LEN = 256;  // cycles of output history kept for latency measurement
  localparam int unsigned FLAG_WINDOW = 20;  // a divergence not flagged this many cycles after its strobe fails
  // Pin roles of the bench's bus, from the top: start marker field, the "read phase" pin (bits float while it
  // is 0), one spare pin; from the bottom: static floating candidates, then conditional ones. Narrow buses
  // (WIDTH 8..31) keep the same roles with two-bit fields.
  localparam bit WIDE = WIDTH >= 32;
  localparam bit [31:0] WIDTH_MASK = WIDE ? 32'hFFFF_FFFF : 32'((64'd1 << WIDTH) - 1);
  localparam bit [31:0] START_MASK_STD = WIDE ? 32'hFF00_0000 : 32'(32'h3 << (WIDTH - 2));
  localparam bit [31:0] START_VALUE_STD = WIDE ? 32'hA500_0000 : 32'(32'h2 << (WIDTH - 2));
  localparam int unsigned PHASE_BIT = WIDE ? 23 : WIDTH - 3;
  localparam int unsigned FLOAT_STATIC_BITS = WIDE ? 8 : 2;  // static floating pins among bits 0..N-1
  localparam int unsigned FLOAT_COND_LSB = WIDE ? 8 : 2;
  localparam int unsigned FLOAT_COND_BITS = WIDE ? 8 : 2;
  localparam bit [31:0] SPARE_BIT = WIDE ? 32'h0010_0000 : 32'(32'h1 << (WIDTH - 4));  // never floats
  localparam bit [31:0] DIV_BIT_STD = WIDE ? 32'h0001_0000 : SPARE_BIT;
  localparam int unsigned DEFAULT_WATCHDOG = 900_000;
  // the shared master's timing in normal operation, and with no idle cycles and ready always high
  localparam int unsigned AXIL_MAX_GAP = 3;
  localparam int unsigned AXIL_READY_PERMILLE = 600;
  localparam int unsigned AXIL_ALWAYS_READY = 1000;
  localparam int unsigned AXIL_AW_W_GAP = 8;  // idle cycles allowed before W when a reset must fall between

  // ------------------------------------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------------------------------------
  bit clk;
  logic rst_n;
  logic a_bus_clk;
  logic [WIDTH-1:0] a_pins;
  logic b_bus_clk;
  logic [WIDTH-1:0] b_pins;
  km_axil_if axil_bus (.clk(clk));
  logic axis_tvalid;
  logic axis_tready;
  logic [31:0] axis_tdata;
  logic axis_tlast;
  logic irq;
  logic trigger;
  logic trig_in;

  kestrel_match #(
      .WIDTH      (WIDTH),
      .FILTER_LEN (FILTER_LEN),
      .MIN_PERIOD (MIN_PERIOD),
      .MAX_PERIOD (MAX_PERIOD),
      .MAX_SKEW   (MAX_SKEW),
      .DEPTH      (DEPTH),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_a_bus_clk   (a_bus_clk),
      .i_a_pins      (a_pins),
      .i_b_bus_clk   (b_bus_clk),
      .i_b_pins      (b_pins),
      .i_axil_awvalid(axil_bus.awvalid),
      .i_axil_awaddr (axil_bus.awaddr[AXIL_ADDR_W-1:0]),
      .i_axil_awprot (axil_bus.awprot),
      .o_axil_awready(axil_bus.awready),
      .i_axil_wvalid (axil_bus.wvalid),
      .i_axil_wdata  (axil_bus.wdata),
      .i_axil_wstrb  (axil_bus.wstrb),
      .o_axil_wready (axil_bus.wready),
      .o_axil_bvalid (axil_bus.bvalid),
      .o_axil_bresp  (axil_bus.bresp),
      .i_axil_bready (axil_bus.bready),
      .i_axil_arvalid(axil_bus.arvalid),
      .i_axil_araddr (axil_bus.araddr[AXIL_ADDR_W-1:0]),
      .i_axil_arprot (axil_bus.arprot),
      .o_axil_arready(axil_bus.arready),
      .o_axil_rvalid (axil_bus.rvalid),
      .o_axil_rdata  (axil_bus.rdata),
      .o_axil_rresp  (axil_bus.rresp),
      .i_axil_rready (axil_bus.rready),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (axis_tready),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tlast  (axis_tlast),
      .o_irq         (irq),
      .o_trigger     (trigger),
      .i_trig_in     (trig_in)
  );

  // ------------------------------------------------------------------------------------------------
  // Bench state
  // ------------------------------------------------------------------------------------------------
  km_ref_model model;
  km_seq seq;
  km_board board_a;
  km_board board_b;
  km_axil_master axi;
  km_axil_observer obs;
  int unsigned axil_calls;  // calls of the master in progress
  km_stream_sink sink;
  km_rng trng;  // test-level choices

  string test_name;
  int unsigned seed;
  longint cyc;
  longint watchdog_limit;
  bit seen_reset;
  int unsigned reset_req;  // cycles of reset still to drive
  bit random_pins_in_reset;
  bit trig_level;  // i_trig_in level the test asks for
  bit trig_on_perform;  // raise i_trig_in so that it is sampled at the commit edge of the next write
  longint trig_perform_cycle;
  bit [NUM_EVENTS-1:0] irq_en_shadow;
  mon_state_e prev_state;
  // what the pins carried at the coming edge (given to model.step)
  bit d_rst;
  bit d_a_clk;
  bit [31:0] d_a_pins;
  bit d_b_clk;
  bit [31:0] d_b_pins;
  bit d_trig;
  // output history for latency
  bit irq_hist[HIST_LEN];
  bit trig_hist[HIST_LEN];
  bit div_mode_hist[HIST_LEN];
  longint dut_trig_rise;
  // divergence latency bookkeeping
  typedef struct {
    longint lsc;
    bit     can_irq;
    bit     can_trig;
  } pend_t;
  pend_t pending[$];
  int unsigned lsc_seen;
  int latency_max;
  int unsigned div_measured;
  int unsigned div_unmeasured;
  int unsigned div_total;
  longint irq_rises[$];  // DUT DIVERGED interrupt rises not yet explained by a model divergence
  int unsigned false_div_irq;
  int unsigned false_div_reg;
  int unsigned out_mismatch;
  // independent record checks
  bit seq_check;
  bit [31:0] last_rdata;
  bit [31:0] skew_at_slip;
  bit trace_on;
  bit prev_a_clk;
  logic [1:0] last_resp;  // 'x when a reset ended the access
  logic [1:0] last_exp;

  // ------------------------------------------------------------------------------------------------
  // Core-cycle grid: inputs change after the falling edge, handshakes are sampled just before the
  // rising edge, the model steps right after it with exactly the values the DUT captured.
  // ------------------------------------------------------------------------------------------------
  task automatic clock_loop();
    forever begin
      clk = 1'b1;
      #(SETTLE);
      if (cyc >= 0) post_edge();
      #(HALF_PERIOD - SETTLE);
      clk = 1'b0;
      drive_bus_side();
      #(DRIVE_SETTLE);
      sample_pre_edge();
      drive_pins();
      #(HALF_PERIOD - DRIVE_SETTLE);
    end
  endtask

  function automatic axil_out_t axil_outs();
    axil_out_t outs;
    outs.awready = axil_bus.awready;
    outs.wready  = axil_bus.wready;
    outs.bvalid  = axil_bus.bvalid;
    outs.bresp   = axil_bus.bresp;
    outs.arready = axil_bus.arready;
    outs.rvalid  = axil_bus.rvalid;
    outs.rdata   = axil_bus.rdata;
    outs.rresp   = axil_bus.rresp;
    return outs;
  endfunction

  function automatic axil_in_t axil_ins();
    axil_in_t ins;
    ins.awvalid = axil_bus.awvalid;
    ins.awaddr  = axil_bus.awaddr[AXIL_ADDR_W-1:0];
    ins.wvalid  = axil_bus.wvalid;
    ins.wdata   = axil_bus.wdata;
    ins.wstrb   = axil_bus.wstrb;
    ins.bready  = axil_bus.bready;
    ins.arvalid = axil_bus.arvalid;
    ins.araddr  = axil_bus.araddr[AXIL_ADDR_W-1:0];
    ins.rready  = axil_bus.rready;
    return ins;
  endfunction

  function automatic void drive_bus_side();
    d_rst = !(reset_req > 0);
    if (reset_req > 0) reset_req--;
    // a reset drops every access of the master in flight
    if (!d_rst) axi.abort();
    sink.drive();
    rst_n       = d_rst;
    axis_tready = sink.tready;
  endfunction

  function automatic void sample_pre_edge();
    obs.sample(axil_ins(), axil_outs(), !d_rst);
    sink.sample(axis_tvalid, axis_tdata, axis_tlast, !d_rst);
  endfunction

  function automatic void drive_pins();
    board_a.tick();
    board_b.tick();
    d_a_clk  = board_a.clk_out;
    d_a_pins = board_a.pins_out;
    d_b_clk  = board_b.clk_out;
    d_b_pins = board_b.pins_out;
    if (!d_rst && random_pins_in_reset) begin
      d_a_clk  = trng.next();
      d_a_pins = trng.next();
      d_b_clk  = trng.next();
      d_b_pins = trng.next();
    end
    if (trig_on_perform && obs.commit_at_next_edge()) begin
      trig_level         = 1;
      trig_on_perform    = 0;
      trig_perform_cycle = cyc + 1;
    end
    d_trig    = trig_level;
    a_bus_clk = d_a_clk;
    a_pins    = d_a_pins;
    b_bus_clk = d_b_clk;
    b_pins    = d_b_pins;
    trig_in   = d_trig;
  endfunction

  function automatic bit div_mode();
    return irq_en_shadow == NUM_EVENTS'(1 << EV_DIVERGED);
  endfunction

  function automatic void post_edge();
    int unsigned slot;
    bit          stale;
    cyc++;
    km_log::cycle = cyc;
    if (d_rst) obs.edge_read(model);
    model.step(d_rst, d_a_clk, d_a_pins, d_b_clk, d_b_pins, d_trig);
    if (model.cycle != longint'(cyc)) km_log::fail($sformatf("model cycle %0d, bench %0d", model.cycle, cyc));
    if (d_rst) begin
      obs.edge_rest(model, cyc);
      irq_en_shadow = model.irq_enable;
      sink.edge_step(model);
      if (trace_on && obs.committed_now)
        $display(
            "trace %0d: write 0x%02h = 0x%08h strb %b committed, model resp %0d",
            cyc,
            obs.last_write.addr,
            obs.last_write.data,
            obs.last_write.strb,
            obs.last_write.exp_resp
        );
    end else begin
      obs.reset_state();
      seen_reset = 1;
      km_log::active = 1;
      sink.reset_stream();
      irq_en_shadow = '0;
      km_log::check(!axis_tvalid, "stream not dropped by reset (TVALID high after a reset edge)");
    end
    // a new run: the previous packet must be complete before the model accepted ARM
    if (model.state == MON_ARMED && prev_state == MON_IDLE) begin
      if (sink.rec_index > 0 || sink.beat_index > 0)
        km_log::check(sink.got_last && sink.beat_index == 0,
                      "ARM accepted while the previous packet was open");
      sink.new_packet();
    end
    if (trace_on && model.state != prev_state)
      $display("trace %0d: model state %0d, trigger cause 0x%02h", cyc, model.state, model.trig_cause);
    if (trace_on && d_a_clk && !prev_a_clk) $display("trace %0d: A clock pin rose at this edge", cyc);
    prev_a_clk = d_a_clk;
    prev_state = model.state;
    if (!seen_reset) return;
    // every cycle: o_trigger and o_irq against the model
    km_log::checks += 2;
    if (trigger !== model.trigger || irq !== model.irq) begin
      out_mismatch++;
      km_log::fail($sformatf(
                   "outputs: o_trigger %0d o_irq %0d, model %0d %0d (events model 0x%03h)",
                   trigger,
                   irq,
                   model.trigger,
                   model.irq,
                   model.events
                   ));
    end
    if (model.model_error) begin
      km_log::fail({"reference model: ", model.model_error_msg});
      model.model_error = 0;
    end
    slot = int'(cyc % HIST_LEN);
    irq_hist[slot] = irq;
    trig_hist[slot] = trigger;
    div_mode_hist[slot] = div_mode();
    if (trigger && !trig_hist[(slot+HIST_LEN-1)%HIST_LEN]) dut_trig_rise = cyc;
    // a rise in the cycle IRQ_ENABLE changes to DIVERGED alone shows an event set earlier, not a new one
    if (div_mode() && div_mode_hist[(slot+HIST_LEN-1)%HIST_LEN] && irq && !irq_hist[(slot+HIST_LEN-1)%HIST_LEN])
      irq_rises.push_back(cyc);
    track_divergences();
    if (cyc > watchdog_limit) begin
      km_log::fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, cyc));
      finish_test();
    end
  endfunction

  function automatic bit rose(bit hist[HIST_LEN], longint at);
    return hist[int'(at%HIST_LEN)] && !hist[int'((at+HIST_LEN-1)%HIST_LEN)];
  endfunction

  function automatic void consume_irq_rise(longint at);
    foreach (irq_rises[i]) begin
      if (irq_rises[i] == at) begin
        irq_rises.delete(i);
        return;
      end
    end
  endfunction

  // latency of every divergence the model predicts: later strobe to o_trigger / DIVERGED (o_irq) seen high
  function automatic void track_divergences();
    if (model.later_strobe_cycle.size() < lsc_seen) lsc_seen = 0;
    while (lsc_seen < model.later_strobe_cycle.size()) begin
      pend_t entry;
      entry.lsc = longint'(model.later_strobe_cycle[lsc_seen]);
      lsc_seen++;
      div_total++;
      if (cyc - entry.lsc >= HIST_LEN - 1 || entry.lsc > cyc) begin
        km_log::fail($sformatf("model divergence strobe cycle %0d out of range", entry.lsc));
        continue;
      end
      entry.can_irq  = div_mode_hist[int'(entry.lsc%HIST_LEN)] && !irq_hist[int'(entry.lsc%HIST_LEN)];
      entry.can_trig = !trig_hist[int'(entry.lsc%HIST_LEN)] && model.cfg_trig_enable[CAUSE_MISMATCH];
      pending.push_back(entry);
    end
    for (int i = 0; i < pending.size(); i++) begin
      longint found;
      found = -1;
      for (longint at = pending[i].lsc + 1; at <= cyc && found < 0; at++) begin
        if (pending[i].can_irq && rose(irq_hist, at)) begin
          found = at;
          consume_irq_rise(at);
        end else if (pending[i].can_trig && rose(trig_hist, at)) begin
          found = at;
        end
      end
      if (found >= 0 || cyc - pending[i].lsc > FLAG_WINDOW) begin
        if (found >= 0) begin
          int latency;
          latency = int'(found - pending[i].lsc);
          div_measured++;
          if (latency > latency_max) latency_max = latency;
          km_log::check(latency <= 8, $sformatf(
                        "divergence latency %0d cycles (later strobe %0d, flagged %0d), required <= 8",
                        latency,
                        pending[i].lsc,
                        found
                        ));
        end else if (pending[i].can_irq || pending[i].can_trig) begin
          div_measured++;
          latency_max = latency_max > FLAG_WINDOW ? latency_max : FLAG_WINDOW + 1;
          km_log::fail(
              $sformatf(
              "divergence (later strobe %0d) not flagged within %0d cycles", pending[i].lsc, FLAG_WINDOW));
        end else begin
          div_unmeasured++;
        end
        pending.delete(i);
        i--;
      end
    end
    // a DIVERGED interrupt rise no model divergence explains is a false divergence
    while (irq_rises.size() > 0 && cyc - irq_rises[0] > FLAG_WINDOW) begin
      bit explained;
      explained = 0;
      foreach (pending[i]) if (pending[i].lsc < irq_rises[0]) explained = 1;
      if (explained) break;
      false_div_irq++;
      km_log::fail($sformatf("DIVERGED interrupt at cycle %0d without a model divergence", irq_rises[0]));
      void'(irq_rises.pop_front());
    end
  endfunction

  // ------------------------------------------------------------------------------------------------
  // Test helpers
  // ------------------------------------------------------------------------------------------------
  function automatic void intent(bit ok, string msg);
    km_log::check(ok, {"test intent not met (stimulus or model): ", msg});
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // The shared master's timing: normal (random gaps, AW/W order and ready), or fast (no idle cycle, AW and W
  // together, ready always high) where a test needs an access at a cycle it chose.
  function automatic void axil_timing(bit fast);
    axi.max_gap        = fast ? 0 : AXIL_MAX_GAP;
    axi.ready_permille = fast ? AXIL_ALWAYS_READY : AXIL_READY_PERMILLE;
    axi.order          = fast ? AXIL_TOGETHER : AXIL_ORDER_RANDOM;
  endfunction

  // One write through the shared master. The observer has fed it to the model at its commit edge; op is
  // that record (null when a reset ended the write). The DUT's response is checked against the model by the
  // observer when it is taken. The call returns at the edge after the response edge, once the bench has
  // stepped the model past it. The master sets last_b_cycle only for a write it completed, and that edge
  // comes after the call's start.
  task automatic reg_write_op(bit [7:0] addr, bit [31:0] data, bit [3:0] strb, output km_axil_op op);
    logic   [1:0] resp;
    longint       start_cycle;
    axil_calls++;
    start_cycle = longint'(axi.cycle);
    axi.write_resp(32'(addr), data, strb, resp);
    @(posedge clk);
    axil_calls--;
    op        = null;
    last_resp = 2'bxx;
    last_exp  = 2'bxx;
    if (longint'(axi.last_b_cycle) <= start_cycle) return;
    last_resp = resp;
    op        = obs.last_write;
    km_log::check(op != null && op.addr == addr && op.data == data && op.strb == strb, $sformatf(
                  "AXI4-Lite: write 0x%02h = 0x%08h answered, its commit not seen on the bus", addr, data));
    if (op != null) last_exp = op.exp_resp;
  endtask

  task automatic reg_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    km_axil_op op;
    reg_write_op(addr, data, strb, op);
  endtask

  task automatic reg_read(bit [7:0] addr);
    km_axil_op op;
    logic [31:0] data;
    logic [1:0] resp;
    longint start_cycle;
    axil_calls++;
    start_cycle = longint'(axi.cycle);
    axi.read_resp(32'(addr), data, resp);
    @(posedge clk);
    axil_calls--;
    last_rdata = '0;
    last_resp  = 2'bxx;
    last_exp   = 2'bxx;
    if (longint'(axi.last_r_cycle) <= start_cycle) return;
    last_rdata = data;
    last_resp  = resp;
    op         = obs.last_read;
    km_log::check(op != null && op.addr == addr, $sformatf(
                  "AXI4-Lite: read 0x%02h answered without its address handshake seen on the bus", addr));
    if (op == null) return;
    last_exp = op.exp_resp;
    if (addr == REG_MISMATCH_COUNT && op.exp_resp == RESP_OKAY && data > op.exp_rdata && op.care_mask == '1)
    begin
      if (data - op.exp_rdata > false_div_reg) false_div_reg = data - op.exp_rdata;
    end
  endtask

  task automatic cmd(int unsigned bit_index);
    reg_write(REG_CMD, 32'(1 << bit_index));
  endtask

  task automatic do_reset(int unsigned cycles);
    reset_req = cycles;
    wait_cycles(cycles + 1);
  endtask

  task automatic wait_until_idle(int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (axil_calls > 0 || !obs.idle()) begin
      @(posedge clk);
      count++;
      if (count > max_cycles) begin
        km_log::fail("AXI master did not go idle");
        return;
      end
    end
  endtask

  // The register map in three groups, each listed once: configuration (refused while armed), results
  // (read-only), and the control registers that are neither.
  function automatic void cfg_registers(ref bit [7:0] regs[$]);
    regs = '{
        REG_EDGE_CFG,
        REG_MIN_PERIOD,
        REG_MAX_PERIOD,
        REG_DC_MASK,
        REG_START_MASK,
        REG_START_VALUE,
        REG_TRIG_ENABLE,
        REG_PRE_TRIG,
        REG_POST_LEN
    };
    for (int k = 0; k < 3 * NUM_COND; k++) regs.push_back(REG_COND_BASE + 8'(4 * k));
  endfunction

  function automatic void result_registers(ref bit [7:0] regs[$]);
    regs = '{
        REG_ID,
        REG_PARAMS,
        REG_STATUS,
        REG_DIV_INDEX,
        REG_DIV_A,
        REG_DIV_B,
        REG_DIV_DIFF,
        REG_PAIR_COUNT,
        REG_MISMATCH_COUNT,
        REG_CYCLES_A,
        REG_CYCLES_B,
        REG_VIOL_COUNT_A,
        REG_VIOL_COUNT_B,
        REG_SKEW,
        REG_TIMEOUT_A_CYCLES,
        REG_TIMEOUT_B_CYCLES,
        REG_TRIG_CAUSE,
        REG_TRIG_INDEX,
        REG_PRE_COUNT,
        REG_POST_COUNT,
        REG_END_REASON
    };
  endfunction

  // every register the map defines, compared with the model on read
  task automatic read_all_registers();
    bit [7:0] regs [$];
    bit [7:0] group[$];
    regs = '{REG_CMD, REG_EVENTS, REG_IRQ_ENABLE};
    cfg_registers(group);
    regs = {regs, group};
    result_registers(group);
    regs = {regs, group};
    foreach (regs[i]) reg_read(regs[i]);
  endtask

  function automatic bit [31:0] model_reg(bit [7:0] addr);
    bit [31:0] data;
    void'(model.read(addr, data));
    return data;
  endfunction

  // ------------------------------------------------------------------------------------------------
  // One capture run, described by a plain record of choices
  // ------------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned period;
    int unsigned offset_a;
    int unsigned offset_b;
    bit falling_a;
    bit falling_b;
    int unsigned ring_max;
    int unsigned glitch_permille;
    int unsigned glitch_max;
    bit glitch_isolated;
    bit [31:0] float_static;
    bit [31:0] float_cond;
    int skew;  // B lags A by this many bus cycles (negative: leads)
    int unsigned phase;  // sub-cycle part, samples
    int unsigned div_count;
    int unsigned div_first;  // bus cycles after the start marker
    int unsigned div_spacing;
    bit [31:0] div_bits;
    bit [31:0] dc_extra;  // don't-care bits that do not float
    bit arm_probe;  // after the capture ends with TREADY low: ARM must be refused
    int unsigned pre_trig;
    int unsigned post_len;
    bit [5:0] trig_enable;
    bit [8:0] irq_enable;
    int unsigned min_period;
    int unsigned max_period;
    bit use_start;
    int sw_trigger_after;  // bus cycles after the marker; -1: wait for the enabled causes
    int slip_after;  // bus cycles after the marker: the lagging side slips one more cycle; -1 none
    int unsigned clear_at_pairs;  // CLEAR_COUNTERS while ARMED once this many pair records left; 0 none
    bit sw_trigger_clear;  // the SW_TRIGGER write also carries CLEAR_COUNTERS
    bit clear_in_trigger;  // CLEAR_COUNTERS once more while TRIGGERED
    tready_mode_e tready_mode;
    int unsigned tready_permille;
    int unsigned tready_low_hold;  // TREADY_LOW: cycles to hold after the capture ends before draining
    bit reader_stalled;
    bit expect_clean;  // the model must see no divergence, violation, timeout or loss
    bit expect_div;  // the model must see the divergences and trigger on the first
    bit seq_check;
    int unsigned max_bus_cycles;
  } run_t;

  function automatic run_t default_run();
    run_t run;
    run.period           = 16;
    run.offset_a         = 3;
    run.offset_b         = 3;
    run.falling_a        = 0;
    run.falling_b        = 0;
    run.ring_max         = 0;
    run.glitch_permille  = 0;
    run.glitch_max       = FILTER_LEN - 1;
    run.glitch_isolated  = 0;
    run.float_static     = '0;
    run.float_cond       = '0;
    run.skew             = 0;
    run.phase            = 2;
    run.div_count        = 0;
    run.div_first        = 0;
    run.div_spacing      = 25;
    run.div_bits         = '0;
    run.dc_extra         = '0;
    run.arm_probe        = 0;
    run.pre_trig         = DEPTH / 2;
    run.post_len         = DEPTH / 2;
    run.trig_enable      = TRIG_ENABLE_RESET;
    run.irq_enable       = '0;
    run.min_period       = MIN_PERIOD;
    run.max_period       = MAX_PERIOD;
    run.use_start        = 1;
    run.sw_trigger_after = 100;
    run.slip_after       = -1;
    run.clear_at_pairs   = 0;
    run.sw_trigger_clear = 0;
    run.clear_in_trigger = 0;
    run.tready_mode      = TREADY_RANDOM;
    run.tready_permille  = 700;
    run.tready_low_hold  = 0;
    run.reader_stalled   = 0;
    run.expect_clean     = 0;
    run.expect_div       = 0;
    run.seq_check        = 0;
    run.max_bus_cycles   = 3000;
    return run;
  endfunction

  // floating bits: static ones in the low field, conditional ones (while PHASE_BIT is 0) in the next field
  function automatic void random_floats(ref run_t run);
    bit [31:0] cond_field;
    run.float_static = 32'(1 << trng.below(FLOAT_STATIC_BITS)) | 32'(1 << trng.below(FLOAT_STATIC_BITS));
    cond_field       = trng.next() & 32'((64'd1 << FLOAT_COND_BITS) - 1);
    run.float_cond   = (cond_field | 32'h1) << FLOAT_COND_LSB;
  endfunction

  // a pre-trigger length of the default DEPTH 256, scaled to this DEPTH (identity at 256)
  function automatic int unsigned pre_len(int unsigned at_depth_256);
    int unsigned scaled;
    scaled = at_depth_256 * DEPTH / 256;
    return scaled > DEPTH - 1 ? DEPTH - 1 : scaled;
  endfunction

  function automatic bit [31:0] random_div_bits(run_t run);
    bit [31:0] bits;
    bit [31:0] masked;
    masked = run.float_static | run.float_cond | START_MASK_STD | 32'(1 << PHASE_BIT);
    bits   = '0;
    while (bits == 0) bits = 32'(1 << trng.below(WIDTH)) & ~masked;
    if (trng.chance(300)) bits |= (trng.next() & ~masked);
    return bits & WIDTH_MASK;
  endfunction

  function automatic void setup_board(km_board board, run_t run, int unsigned offset, bit falling);
    board.offset            = offset;
    board.falling           = falling;
    board.ring_max          = run.ring_max;
    board.glitch_permille   = run.glitch_permille;
    board.glitch_max        = run.glitch_max;
    board.glitch_isolated   = run.glitch_isolated;
    board.float_mask        = run.float_static;
    board.cond_float_mask   = run.float_cond;
    board.phase_bit         = PHASE_BIT;
    board.phase_float_value = 0;
    board.stopped           = 0;
    board.stop_req          = 0;
    board.diverge_at.delete();
    board.directed.delete();
  endfunction

  // B lags A by skew bus cycles and a phase (leads for a negative skew): one side pauses while disarmed
  task automatic set_skew(int skew, int unsigned phase, int unsigned period);
    longint target;
    longint now;
    int     sign;
    if (board_a.period != period) board_a.set_period(period);
    if (board_b.period != period) board_b.set_period(period);
    sign = (skew > 0) ? 1 : ((skew < 0) ? -1 : 0);
    target = (sign == 0) ? longint'(phase) : longint'(skew) * longint'(period) - longint'(sign) * longint'(phase);
    now = board_a.local_time - board_b.local_time;
    if (target > now) board_b.pause_req = int'(target - now);
    else if (target < now) board_a.pause_req = int'(now - target);
    while (board_a.pause_req > 0 || board_a.pause_left > 0 || board_b.pause_req > 0 || board_b.pause_left > 0)
      @(posedge clk);
    intent(board_a.local_time - board_b.local_time == target, $sformatf(
           "skew set: boards %0d samples apart, wanted %0d", board_a.local_time - board_b.local_time, target
           ));
  endtask

  task automatic write_run_config(run_t run);
    bit [31:0] edge_cfg;
    edge_cfg = '0;
    edge_cfg[EDGE_FALLING_A] = run.falling_a;
    edge_cfg[EDGE_FALLING_B] = run.falling_b;
    edge_cfg[EDGE_OFFSET_A_LSB+:OFFSET_W] = OFFSET_W'(run.offset_a);
    edge_cfg[EDGE_OFFSET_B_LSB+:OFFSET_W] = OFFSET_W'(run.offset_b);
    reg_write(REG_EDGE_CFG, edge_cfg);
    reg_write(REG_MIN_PERIOD, run.min_period);
    reg_write(REG_MAX_PERIOD, run.max_period);
    reg_write(REG_DC_MASK, run.float_static | run.dc_extra);
    reg_write(REG_COND_BASE + 0, 32'(1 << PHASE_BIT));
    reg_write(REG_COND_BASE + 4, 32'h0);
    reg_write(REG_COND_BASE + 8, run.float_cond);
    for (int k = 1; k < NUM_COND; k++) begin
      reg_write(REG_COND_BASE + 8'(12 * k), 32'h0);
      reg_write(REG_COND_BASE + 8'(12 * k + 4), 32'h0);
      reg_write(REG_COND_BASE + 8'(12 * k + 8), 32'h0);
    end
    reg_write(REG_START_MASK, run.use_start ? START_MASK_STD : 32'h0);
    reg_write(REG_START_VALUE, START_VALUE_STD);
    reg_write(REG_TRIG_ENABLE, 32'(run.trig_enable));
    reg_write(REG_PRE_TRIG, run.pre_trig);
    reg_write(REG_POST_LEN, run.post_len);
    reg_write(REG_IRQ_ENABLE, 32'(run.irq_enable));
    reg_write(REG_EVENTS, 32'h1FF);
  endtask

  task automatic wait_bus_index(km_board board, longint index, int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (board.cur_index() < index && !(model.state == MON_IDLE && model.pkt_final)) begin
      @(posedge clk);
      count++;
      if (count > max_cycles) begin
        km_log::fail($sformatf("%s did not reach bus cycle %0d", board.name, index));
        return;
      end
    end
  endtask

  task automatic wait_trigger(int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (model.trigger_cycle < 0 && model.state != MON_TRIGGERED) begin
      @(posedge clk);
      count++;
      if (count > max_cycles) begin
        km_log::fail("no trigger within the wait");
        return;
      end
    end
  endtask

  task automatic wait_capture_end(int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (!(model.state == MON_IDLE && model.pkt_final)) begin
      @(posedge clk);
      count++;
      if (count > max_cycles) begin
        km_log::fail($sformatf("capture did not end (model state %0d)", model.state));
        return;
      end
    end
  endtask

  task automatic wait_stream_done(int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (!sink.complete(
        model
    )) begin
      @(posedge clk);
      count++;
      if (count > max_cycles) begin
        km_log::fail($sformatf(
                     "packet not streamed completely: %0d of %0d records, TLAST %0d",
                     sink.rec_index,
                     model.pkt.size(),
                     sink.got_last
                     ));
        return;
      end
    end
    // the readout goes idle once TLAST is accepted: let the next edge see it
    wait_cycles(2);
  endtask

  // the records as the boards drove them: A data is the sequence word, B the word with its divergence
  task automatic check_records_against_stimulus(run_t run);
    int unsigned checked;
    checked = 0;
    foreach (sink.received[i]) begin
      rec_t          rec;
      longint        index;
      bit     [31:0] word;
      bit     [31:0] care;
      rec   = sink.received[i];
      index = seq.marker + longint'(rec[REC_STAMP_LSB+:32]);
      if (trace_on) $display("  record %0d: %s", i, km_stream_sink::rec_str(rec));
      if (rec[REC_FLAGS_LSB+FLAG_A_VALID]) begin
        word = seq.word(index);
        care = ~(run.float_static | (word[PHASE_BIT] ? 32'h0 : run.float_cond));
        km_log::check(
            ((rec[REC_A_LSB+:32] ^ word) & care) == 0, $sformatf(
            "record %0d: A data 0x%08h, board A drove 0x%08h (care 0x%08h)", i, rec[REC_A_LSB+:32], word, care
            ));
        checked++;
      end
      if (rec[REC_FLAGS_LSB+FLAG_B_VALID]) begin
        word = seq.word(index);
        if (board_b.diverge_at.exists(index)) word ^= board_b.diverge_at[index];
        care = ~(run.float_static | (word[PHASE_BIT] ? 32'h0 : run.float_cond));
        km_log::check(
            ((rec[REC_B_LSB+:32] ^ word) & care) == 0, $sformatf(
            "record %0d: B data 0x%08h, board B drove 0x%08h (care 0x%08h)", i, rec[REC_B_LSB+:32], word, care
            ));
        checked++;
      end
      if (i > 0 && rec[REC_FLAGS_LSB+FLAG_A_VALID] && rec[REC_FLAGS_LSB+FLAG_B_VALID]) begin
        rec_t prev;
        prev = sink.received[i-1];
        if (prev[REC_FLAGS_LSB+FLAG_A_VALID] && prev[REC_FLAGS_LSB+FLAG_B_VALID])
          km_log::check(rec[REC_STAMP_LSB+:32] == prev[REC_STAMP_LSB+:32] + 1, $sformatf(
                        "pair records %0d/%0d not consecutive", i - 1, i));
      end
    end
    intent(checked > 0 || sink.received.size() == 0, "stimulus check ran");
  endtask

  function automatic int unsigned count_flag(int unsigned flag);
    int unsigned count;
    count = 0;
    foreach (model.pkt[i]) begin
      rec_t rec;
      rec = model.pkt[i];
      if (rec[REC_FLAGS_LSB+flag]) count++;
    end
    return count;
  endfunction

  // CLEAR_COUNTERS while ARMED, once the model counts that many pair records since the arm; PAIR_COUNT and
  // MISMATCH_COUNT are read on both sides of it (the observer matches each read with the model)
  int unsigned clear_armed_pairs;  // pair records since the arm that the clear took out of PAIR_COUNT
  int unsigned clear_armed_mismatches;  // MISMATCH_COUNT (model) just before the clear
  bit clear_triggered_done;  // a CLEAR_COUNTERS was performed while TRIGGERED

  task automatic clear_counters_armed(int unsigned pairs, int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (model.run_pair_cnt < pairs && model.state == MON_ARMED && count < max_cycles) begin
      @(posedge clk);
      count++;
    end
    intent(model.state == MON_ARMED && model.run_pair_cnt >= pairs, $sformatf(
           "ARMED with %0d pair records before the CLEAR_COUNTERS (model %0d)", pairs, model.run_pair_cnt));
    reg_read(REG_PAIR_COUNT);
    reg_read(REG_MISMATCH_COUNT);
    clear_armed_mismatches = model.mismatch_cnt;
    cmd(CMD_CLEAR_COUNTERS);
    // ARMED after the call returned, so ARMED at its commit edge too (nothing re-arms in between)
    intent(last_exp == RESP_OKAY && model.state == MON_ARMED, "CLEAR_COUNTERS performed while ARMED");
    clear_armed_pairs = model.run_pair_cnt - model.pair_cnt;
    reg_read(REG_PAIR_COUNT);
    reg_read(REG_MISMATCH_COUNT);
  endtask

  task automatic do_run(run_t run, string label);
    longint      marker;
    int unsigned bus_wait;
    int unsigned div_before;
    $display(
        "run %s: period %0d offsets %0d/%0d falling %0d/%0d skew %0d phase %0d ring %0d glitch %0d/%0d div %0d@%0d pre %0d post %0d trig 0x%02h tready %0d",
        label, run.period, run.offset_a, run.offset_b, run.falling_a, run.falling_b, run.skew, run.phase,
        run.ring_max, run.glitch_permille, run.glitch_max, run.div_count, run.div_first, run.pre_trig,
        run.post_len, run.trig_enable, run.tready_mode);
    bus_wait = run.max_bus_cycles * run.period;
    while (model.state != MON_IDLE) @(posedge clk);
    if (model.pkt.size() > 0) wait_stream_done(20 * DEPTH * BEATS_PER_RECORD);
    setup_board(board_a, run, run.offset_a, run.falling_a);
    setup_board(board_b, run, run.offset_b, run.falling_b);
    seq.start_mask      = run.use_start ? START_MASK_STD : 32'h0;
    seq.start_value     = START_VALUE_STD;
    seq.marker          = -1;
    sink.mode           = TREADY_RANDOM;
    sink.ready_permille = run.tready_mode == TREADY_RANDOM ? run.tready_permille : 700;
    set_skew(run.skew, run.phase, run.period);
    write_run_config(run);
    model.reader_stalled = run.reader_stalled;
    sink.mode = run.tready_mode;
    div_before = div_total;
    cmd(CMD_ARM);
    intent(last_exp == RESP_OKAY, "ARM accepted by the model");
    marker = (board_a.cur_index() > board_b.cur_index() ? board_a.cur_index() : board_b.cur_index()) + 3;
    seq.marker = marker;
    for (int j = 0; j < int'(run.div_count); j++)
      board_b.diverge_at[marker+run.div_first+j*run.div_spacing] = run.div_bits;
    clear_armed_pairs = 0;
    clear_triggered_done = 0;
    if (run.clear_at_pairs > 0) clear_counters_armed(run.clear_at_pairs, bus_wait);
    if (run.slip_after >= 0) begin
      wait_bus_index(board_a, marker + run.slip_after, bus_wait);
      reg_read(REG_SKEW);
      skew_at_slip = model_reg(REG_SKEW);
      if (run.skew > 0) board_b.pause_req = run.period;
      else board_a.pause_req = run.period;
    end
    if (run.sw_trigger_after >= 0) begin
      wait_bus_index(board_a, marker + run.sw_trigger_after, bus_wait);
      if (model.trigger_cycle < 0 && model.state == MON_ARMED)
        reg_write(REG_CMD,
                  32'(1 << CMD_SW_TRIGGER) | (run.sw_trigger_clear ? 32'(1 << CMD_CLEAR_COUNTERS) : 0));
    end
    wait_trigger(bus_wait);
    if (run.clear_in_trigger && model.state == MON_TRIGGERED) begin
      cmd(CMD_CLEAR_COUNTERS);
      // TRIGGERED after the call returned, so TRIGGERED at its commit edge too
      clear_triggered_done = last_exp == RESP_OKAY && model.state == MON_TRIGGERED;
      reg_read(REG_PAIR_COUNT);
      reg_read(REG_TRIG_INDEX);
    end
    wait_capture_end(bus_wait);
    if (run.tready_mode == TREADY_LOW) begin
      wait_cycles(run.tready_low_hold);
      if (run.arm_probe) begin
        cmd(CMD_ARM);
        intent(last_exp == RESP_SLVERR, "ARM refused while the readout holds records");
        reg_read(REG_STATUS);
        sink.ready_permille = 150;
        sink.mode = TREADY_RANDOM;
        wait_cycles(30);
        for (int count = 0; count < 400 && sink.rec_index == 0; count++) @(posedge clk);
        intent(sink.rec_index > 0 && !sink.got_last, "readout draining");
        cmd(CMD_ARM);
        intent(last_exp == RESP_SLVERR, "ARM refused while the readout drains");
        reg_read(REG_STATUS);
      end
      sink.mode = TREADY_RANDOM;
    end
    wait_stream_done(20 * DEPTH * BEATS_PER_RECORD + 8 * run.post_len);
    sink.mode = TREADY_RANDOM;
    model.reader_stalled = 0;
    wait_until_idle(2000);
    read_all_registers();
    if (run.seq_check) check_records_against_stimulus(run);
    if (run.expect_clean) begin
      intent(div_total == div_before, "no divergence in a clean run");
      intent(
          (model.events & NUM_EVENTS'((1 << EV_DIVERGED) | (1 << EV_ALIGN_LOST) | (1 << EV_TIMEOUT_A) |
                                          (1 << EV_TIMEOUT_B) | (1 << EV_VIOL_A) | (1 << EV_VIOL_B))) == 0,
          $sformatf("clean run: model events 0x%03h", model.events));
      intent(count_flag(FLAG_A_VALID) > 0, "clean run produced pair records");
    end
    if (run.expect_div) begin
      intent(div_total > div_before, "divergence seen by the model");
      intent(model_reg(REG_TRIG_CAUSE) == 32'(1 << CAUSE_MISMATCH), "trigger by the mismatch");
      intent(model_reg(REG_DIV_INDEX) == run.div_first, $sformatf(
             "first divergence index %0d, expected %0d", model_reg(REG_DIV_INDEX), run.div_first));
      intent(model_reg(REG_DIV_DIFF) == run.div_bits, "first divergence bits");
      intent(count_flag(FLAG_TRIGGER) == 1 && count_flag(FLAG_MISMATCH) >= 1, "trigger record and mismatch");
    end
  endtask

  // one process runs every capture run, so do_run exists once in the compiled bench
  run_t        run_q       [$];
  string       label_q     [$];
  int unsigned runs_posted;
  int unsigned runs_done;

  task automatic run_and_wait(run_t run, string label);
    run_q.push_back(run);
    label_q.push_back(label);
    runs_posted++;
    while (runs_done < runs_posted) @(posedge clk);
  endtask

  task automatic runner();
    forever begin
      while (run_q.size() == 0) @(posedge clk);
      do_run(run_q[0], label_q[0]);
      void'(run_q.pop_front());
      void'(label_q.pop_front());
      runs_done++;
    end
  endtask

  // ------------------------------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------------------------------
  // the match run: glitches of up to FILTER_LEN-1 samples on every pin, ringing, floating bits, each skew
  task automatic test_match();
    for (int skew = -int'(MAX_SKEW); skew <= int'(MAX_SKEW); skew++) begin
      run_t run;
      run = default_run();
      random_floats(run);
      run.ring_max         = 3;
      run.glitch_permille  = 120;
      run.offset_a         = trng.range(1, 5);
      run.offset_b         = trng.range(1, 5);
      run.skew             = skew;
      run.phase            = (skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
      run.pre_trig         = pre_len(trng.range(16, 160));
      run.post_len         = trng.range(16, 120);
      run.sw_trigger_after = 360 + trng.range(0, 40);
      run.irq_enable       = 9'h1FF;
      run.expect_clean     = 1;
      run.seq_check        = 1;
      run_and_wait(run, $sformatf("match skew %0d", skew));
    end
  endtask

  // The strobe offsets move B's strobes against A's by offset_b - offset_a samples. A lead or lag of the
  // strobes beyond MAX_SKEW bus periods loses alignment before anything else happens, so the phase takes up
  // what the offsets add beyond MAX_SKEW periods less a two-sample margin.
  function automatic void keep_strobes_in_window(ref run_t run);
    int sign;
    int strobe_lag;
    int limit;
    sign = (run.skew > 0) ? 1 : ((run.skew < 0) ? -1 : 0);
    strobe_lag = (sign == 0) ? int'(run.phase) : run.skew * int'(run.period) - sign * int'(run.phase);
    strobe_lag += int'(run.offset_b) - int'(run.offset_a);
    limit = int'(MAX_SKEW * run.period) - 2;
    if (sign > 0 && strobe_lag > limit) run.phase += strobe_lag - limit;
    if (sign < 0 && strobe_lag < -limit) run.phase += -limit - strobe_lag;
  endfunction

  // B diverges at a chosen cycle; every skew, several strobe offsets
  task automatic test_diverge();
    int unsigned offsets[8][2] = '{
        '{0, 0},
        '{3, 5},
        '{7, 2},
        '{12, 12},
        '{15, 1},
        '{2, 9},
        '{5, 5},
        '{10, 4}
    };
    for (int skew = -int'(MAX_SKEW); skew <= int'(MAX_SKEW); skew++) begin
      run_t run;
      int   pick;
      run = default_run();
      random_floats(run);
      pick                = (skew + int'(MAX_SKEW) + int'(seed)) % 8;
      run.offset_a        = offsets[pick][0];
      run.offset_b        = offsets[pick][1];
      run.ring_max        = (run.offset_a < 6 && run.offset_b < 6) ? 2 : 0;
      run.glitch_permille = 60;
      run.skew            = skew;
      run.phase           = (skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
      keep_strobes_in_window(run);
      run.div_count        = 4;
      run.div_first        = trng.range(5, 150);
      run.div_spacing      = trng.range(12, 30);
      run.div_bits         = random_div_bits(run);
      run.pre_trig         = pre_len(trng.range(0, 200));
      run.post_len         = trng.range(run.div_spacing * 4, 200);
      run.sw_trigger_after = -1;
      run.irq_enable       = 9'(1 << EV_DIVERGED);
      run.expect_div       = 1;
      run.seq_check        = 1;
      run_and_wait(run, $sformatf("diverge skew %0d offsets %0d/%0d", skew, run.offset_a, run.offset_b));
    end
  endtask

  // random runs on the seed
  task automatic test_random();
    int unsigned runs;
    runs = 4;
    void'($value$plusargs("runs=%d", runs));
    for (int r = 0; r < int'(runs); r++) begin
      run_t run;
      bit   noisy;
      run = default_run();
      if (trng.chance(700)) random_floats(run);
      noisy          = trng.chance(600);
      run.period     = noisy ? trng.range(16, 40) : trng.range(10, 40);
      run.offset_a   = trng.range(0, 15);
      run.offset_b   = trng.range(0, 15);
      run.falling_a  = trng.chance(300);
      run.falling_b  = trng.chance(300);
      run.min_period = noisy ? trng.range(4, 9) : trng.range(2, run.period);
      run.max_period = trng.range(run.period + 8, 600);
      if (noisy) begin
        run.ring_max        = trng.range(0, 3);
        run.glitch_permille = trng.range(0, 150);
      end
      run.skew  = trng.range(-int'(MAX_SKEW), int'(MAX_SKEW));
      run.phase = (run.skew == 0) ? trng.range(1, 3) : run.period / 2 + trng.range(-1, 1);
      if (trng.chance(600)) begin
        run.div_count   = trng.range(1, 4);
        run.div_first   = trng.range(0, 120);
        run.div_spacing = trng.range(10, 40);
        run.div_bits    = random_div_bits(run);
        run.expect_div  = (run.trig_enable == TRIG_ENABLE_RESET);
      end
      if (trng.chance(250)) begin
        // a divergence on don't-care bits only: a masked difference, never a mismatch
        run.dc_extra   = SPARE_BIT;
        run.div_bits   = SPARE_BIT;
        run.div_count  = 2;
        run.expect_div = 0;
      end
      run.pre_trig         = pre_len(trng.range(0, 150));
      run.post_len         = trng.range(0, 300);
      run.tready_mode      = TREADY_RANDOM;
      run.tready_permille  = trng.range(4000 / run.period + 300, 1000);
      run.sw_trigger_after = trng.range(run.div_count > 0 ? run.div_first + 8 : 20, 300);
      run.irq_enable       = trng.chance(500) ? 9'(1 << EV_DIVERGED) : 9'(trng.next());
      run.seq_check        = 1;
      // a run that expects its divergence keeps the strobes in the window; the others may lose alignment
      if (run.expect_div) keep_strobes_in_window(run);
      run_and_wait(run, $sformatf("random %0d", r));
    end
  endtask

  // skew exactly MAX_SKEW both ways, held long, then one more cycle: ALIGN_LOST, no mismatch
  task automatic test_skew_max();
    for (int dir = 0; dir < 2; dir++) begin
      run_t run;
      run = default_run();
      random_floats(run);
      run.skew             = dir == 0 ? int'(MAX_SKEW) : -int'(MAX_SKEW);
      run.phase            = run.period / 2;
      run.ring_max         = 2;
      run.glitch_permille  = 40;
      run.slip_after       = 1000;
      run.sw_trigger_after = -1;
      run.pre_trig         = pre_len(100);
      run.post_len         = 60;
      run.irq_enable       = 9'h1FF;
      run.seq_check        = 1;
      run.max_bus_cycles   = 2000;
      run_and_wait(run, $sformatf("skew_max %0d then one more", run.skew));
      intent(model.events[EV_ALIGN_LOST] && !model.events[EV_DIVERGED], "ALIGN_LOST without divergence");
      intent(model_reg(REG_TRIG_CAUSE) == 32'(1 << CAUSE_ALIGN_LOST), "trigger by ALIGN_LOST");
      intent(count_flag(FLAG_ALIGN_LOST) > 0 && count_flag(FLAG_MISMATCH) == 0, "single-side records");
      if (dir == 0)
        intent(skew_at_slip[23:16] == 8'(MAX_SKEW), $sformatf("skew held at +MAX_SKEW (0x%06h)", skew_at_slip
               ));
      else
        intent(skew_at_slip[15:8] == 8'(-int'(MAX_SKEW)), $sformatf(
               "skew held at -MAX_SKEW (0x%06h)", skew_at_slip));
    end
  endtask

  // FILTER_LEN-1 glitches everywhere have no effect; FILTER_LEN on a data pin at the sample point diverges,
  // on the clock it is an edge that the period rule qualifies
  task automatic test_glitch();
    run_t   run;
    longint base;
    // 1: isolated FILTER_LEN-1 glitches on every pin: no effect at all, deltas exact
    run                  = default_run();
    run.glitch_permille  = 250;
    run.glitch_max       = FILTER_LEN - 1;
    run.glitch_isolated  = 1;
    run.sw_trigger_after = 300;
    run.expect_clean     = 1;
    run.seq_check        = 1;
    run.irq_enable       = 9'h1FF;
    run.skew             = 1;
    run.phase            = 5;
    run_and_wait(run, "glitch FILTER_LEN-1 everywhere");
    intent(board_a.glitch_count > 100 && board_b.glitch_count > 100, "glitches were injected");
    foreach (sink.received[i]) begin
      rec_t rec;
      rec = sink.received[i];
      if (rec[REC_FLAGS_LSB+FLAG_A_VALID] && rec[REC_FLAGS_LSB+FLAG_B_VALID])
        km_log::check(
            rec[REC_FLAGS_LSB+:16] == 16'(run.period - 5), $sformatf(
            "record %0d: delta %0d, boards %0d apart", i, $signed(rec[REC_FLAGS_LSB+:16]), run.period - 5));
    end
    // 2: on B data at the sample point: FILTER_LEN-1 samples (nothing), then FILTER_LEN samples (divergence)
    run                  = default_run();
    run.sw_trigger_after = -1;
    run.expect_div       = 0;
    run.pre_trig         = pre_len(40);
    run.post_len         = 40;
    run.irq_enable       = 9'(1 << EV_DIVERGED);
    run.div_first        = 30;
    run.div_bits         = 32'h0000_0010;
    seq.marker           = -1;
    fork
      begin
        while (!(seq.marker >= 0)) @(posedge clk);
        board_b.glitch_at_strobe(seq.marker + 20, 4, FILTER_LEN - 1, -1);
        board_b.glitch_at_strobe(seq.marker + 30, 4, FILTER_LEN, -1);
      end
    join_none
    run_and_wait(run, "glitch FILTER_LEN on B data pin 4");
    intent(model_reg(REG_DIV_INDEX) == 30 && model_reg(REG_DIV_DIFF) == 32'h10 && model_reg(REG_MISMATCH_COUNT
           ) == 1, "one divergence at index 30 on bit 4");
    // 3..5: FILTER_LEN-sample pulses on A's clock (period 24: room for a pulse the filter passes on its own)
    for (int part = 3; part <= 5; part++) begin
      int unsigned pos;
      run = default_run();
      run.period = 24;
      run.sw_trigger_after = 80;
      run.irq_enable = 9'h1FF;
      run.min_period = (part == 5) ? 16 : MIN_PERIOD;
      pos = (part == 3) ? 3 : 15;  // low pulse in the high phase, high pulse in the low phase
      seq.marker = -1;
      fork
        begin
          while (!(seq.marker >= 0)) @(posedge clk);
          board_a.glitch_at((seq.marker + 40) * board_a.period + pos, CLK_PIN, FILTER_LEN);
        end
      join_none
      run_and_wait(run, $sformatf(
                   "glitch FILTER_LEN on A clock at pos %0d, MIN_PERIOD %0d", pos, run.min_period));
      case (part)
        3, 5: begin
          intent(model.events[EV_VIOL_A] && model_reg(REG_VIOL_COUNT_A) == 1, "one violation on A");
          intent(!model.events[EV_DIVERGED], "a rejected edge makes no cycle");
        end
        default: intent(model.events[EV_DIVERGED], "an accepted extra edge shifts A's cycles");
      endcase
    end
  endtask

  // a trigger in the first armed cycle: right after reset (software) and by i_trig_in sampled at ARM
  // ARM and SW_TRIGGER written back to back with no idle cycle, so the software trigger is taken a few cycles
  // after the arm cycle (four with the bench's access timing), before any bus cycle could make a record;
  // then disarm, drain and check that the capture has no pre-trigger part
  task automatic arm_and_trigger_at_once(string label);
    km_axil_op arm_op;
    km_axil_op trig_op;
    reg_write_op(REG_CMD, 32'(1 << CMD_ARM), 4'hF, arm_op);
    reg_write_op(REG_CMD, 32'(1 << CMD_SW_TRIGGER), 4'hF, trig_op);
    if (arm_op == null || trig_op == null) begin
      intent(0, $sformatf("ARM and SW_TRIGGER committed %s", label));
      return;
    end
    intent(arm_op.exp_resp == RESP_OKAY && trig_op.exp_resp == RESP_OKAY, $sformatf(
           "ARM and SW_TRIGGER accepted %s", label));
    $display("arm-trigger %s: ARM performed %0d, SW_TRIGGER %0d, trigger taken %0d", label,
             arm_op.performed_cycle, trig_op.performed_cycle, model.trigger_cycle);
    wait_cycles(400);
    cmd(CMD_DISARM);
    wait_capture_end(2000);
    wait_stream_done(4000);
    read_all_registers();
    intent(model_reg(REG_PRE_COUNT) == 0, $sformatf("zero pre-trigger records %s", label));
  endtask

  task automatic test_trig_first();
    run_t   run;
    longint arm_cycle;
    // 1: reset, ARM and SW_TRIGGER back to back with default configuration
    do_reset(3);
    axil_timing(1);
    sink.mode = TREADY_HIGH;
    arm_and_trigger_at_once("after reset");
    // 2: external trigger sampled at the commit edge of ARM: the first armed cycle
    run = default_run();
    run.trig_enable = 6'(1 << CAUSE_EXTERNAL) | TRIG_ENABLE_RESET;
    set_skew(0, 2, 16);
    write_run_config(run);
    // the boards' one start marker, as in every capture run: a narrow start field matches often otherwise
    seq.start_mask = START_MASK_STD;
    seq.start_value = START_VALUE_STD;
    trig_level = 0;
    wait_cycles(4);
    trig_on_perform = 1;
    cmd(CMD_ARM);
    arm_cycle  = obs.last_write.performed_cycle;
    seq.marker = board_a.cur_index() + 3;
    wait_cycles(2);
    trig_level = 0;
    intent(trig_perform_cycle == arm_cycle, "i_trig_in sampled at the ARM edge");
    intent(
        model.trigger_cycle == arm_cycle + 1, $sformatf(
        "external trigger taken in the first armed cycle %0d (taken %0d)", arm_cycle + 1, model.trigger_cycle
        ));
    wait_capture_end(40000);
    wait_stream_done(8000);
    read_all_registers();
    intent(model_reg(REG_PRE_COUNT) == 0, "zero pre-trigger records");
    intent(model_reg(REG_TRIG_CAUSE) == 32'(1 << CAUSE_EXTERNAL), "external cause");
    // 3: i_trig_in already high when armed: no rising edge, no trigger; a software trigger later
    trig_level = 1;
    wait_cycles(5);
    cmd(CMD_ARM);
    seq.marker = board_a.cur_index() + 3;
    wait_cycles(300);
    intent(model.trigger_cycle < 0, "a held i_trig_in does not trigger");
    cmd(CMD_SW_TRIGGER);
    wait_capture_end(40000);
    wait_stream_done(8000);
    trig_level = 0;
    read_all_registers();
    // 4b: ARM and SW_TRIGGER back to back right after that run, with no reset between: the new run must not
    // inherit the previous run's pre-trigger count
    // 4a: a run that keeps pre-trigger records: software trigger once pairs have been captured
    cmd(CMD_ARM);
    seq.marker = board_a.cur_index() + 3;
    for (int unsigned wait_count = 0; wait_count < 20000 && model_reg(REG_PAIR_COUNT) < 10; wait_count++)
      @(posedge clk);
    cmd(CMD_SW_TRIGGER);
    wait_capture_end(40000);
    wait_stream_done(8000);
    read_all_registers();
    intent(model_reg(REG_PRE_COUNT) != 0, "the previous run kept pre-trigger records");
    arm_and_trigger_at_once("after a run that had pre-trigger records");
    axil_timing(0);
    sink.mode = TREADY_RANDOM;
  endtask

  // back-pressure while the ring wraps: TREADY low (overflow) and a slow TREADY that keeps up
  task automatic test_backpressure();
    run_t run;
    run                  = default_run();
    run.pre_trig         = pre_len(64);
    run.post_len         = 1000;
    run.tready_mode      = TREADY_LOW;
    run.tready_low_hold  = 500;
    run.reader_stalled   = 1;
    run.sw_trigger_after = 120;
    run.irq_enable       = 9'h1FF;
    run.seq_check        = 1;
    run_and_wait(run, "TREADY low while the ring wraps");
    intent(model_reg(REG_END_REASON) == END_OVERFLOW && model.events[EV_OVERFLOW], "overflow end");
    intent(model.pkt.size() == DEPTH + 2, $sformatf("DEPTH+2 records written (%0d)", model.pkt.size()));
    intent(model_reg(REG_PRE_COUNT) == pre_len(64), $sformatf("pre-trigger part of %0d", pre_len(64)));
    run                  = default_run();
    run.pre_trig         = pre_len(64);
    run.post_len         = 600;
    run.tready_mode      = TREADY_RANDOM;
    run.tready_permille  = DEPTH >= 64 ? 350 : 500;  // keeps up on average; a small ring needs margin
    run.sw_trigger_after = 120;
    run.irq_enable       = 9'h1FF;
    run.seq_check        = 1;
    run.max_bus_cycles   = 2000;
    run_and_wait(run, "slow TREADY that keeps up");
    intent(model_reg(REG_END_REASON) == END_POST_LEN && !model.events[EV_OVERFLOW], "no overflow");
    intent(model.pkt.size() == pre_len(64) + 600, "all records");
  endtask

  // unmapped offsets, read-only registers, illegal values, double commands
  task automatic test_bad_access();
    run_t run;
    bit [7:0] ro_regs[$];
    for (int addr = 0; addr < 256; addr += 4) begin
      bit mapped;
      mapped = addr <= 8'h14 || (addr >= 8'h20 && addr <= 8'h70) || (addr >= 8'h80 && addr <= 8'hC4);
      if (!mapped) begin
        reg_read(8'(addr));
        intent(last_exp == RESP_SLVERR, $sformatf("unmapped read 0x%02h", addr));
        reg_write(8'(addr), trng.next());
        intent(last_exp == RESP_SLVERR, $sformatf("unmapped write 0x%02h", addr));
      end
    end
    result_registers(ro_regs);
    foreach (ro_regs[i]) begin
      reg_write(ro_regs[i], trng.next(), 4'(trng.range(1, 15)));
      intent(last_exp == RESP_SLVERR, $sformatf("read-only write 0x%02h", ro_regs[i]));
    end
    // range checks after byte merging, sub-word writes, ignored low address bits
    reg_write(REG_MIN_PERIOD, 1);
    reg_write(REG_MIN_PERIOD, 0);
    reg_write(REG_MAX_PERIOD, MAX_PERIOD + 1);
    reg_write(REG_MAX_PERIOD, 32'h0000_1FFF);
    reg_write(REG_MIN_PERIOD, 2);
    reg_write(REG_MAX_PERIOD, 2);
    reg_write(REG_MAX_PERIOD, 32'h0000_1000);
    reg_write(REG_MAX_PERIOD, 32'h0000_0010, 4'b0001);
    reg_write(REG_MAX_PERIOD, 32'h0000_1100, 4'b0010);
    reg_write(REG_PRE_TRIG, DEPTH);
    reg_write(REG_PRE_TRIG, DEPTH - 1);
    reg_write(REG_PRE_TRIG, 32'h0001_0005, 4'b0100);
    reg_write(REG_DC_MASK, 32'h1234_5678, 4'b1010);
    reg_write(REG_CMD, 32'(1 << CMD_ARM) | 32'(1 << CMD_DISARM));
    intent(last_exp == RESP_SLVERR, "ARM with DISARM refused");
    reg_write(REG_CMD, 32'(1 << CMD_DISARM));
    reg_write(REG_CMD, 32'(1 << CMD_SW_TRIGGER));
    reg_write(REG_CMD, 32'(1 << CMD_ARM), 4'b0010);
    reg_read(REG_ID + 1);
    reg_read(REG_PARAMS + 3);
    reg_write(REG_IRQ_ENABLE + 2, 32'h0000_01FF);
    // ARM with MIN_PERIOD above MAX_PERIOD: the whole CMD write refused
    reg_write(REG_MAX_PERIOD, 100);
    reg_write(REG_MIN_PERIOD, 101);
    reg_write(REG_CMD, 32'(1 << CMD_ARM));
    intent(last_exp == RESP_SLVERR, "ARM with MIN_PERIOD above MAX_PERIOD refused");
    reg_write(REG_CMD, 32'(1 << CMD_ARM) | 32'(1 << CMD_CLEAR_COUNTERS) | 32'(1 << CMD_SW_TRIGGER));
    intent(last_exp == RESP_SLVERR, "ARM with MIN_PERIOD above MAX_PERIOD refused with other CMD bits");
    reg_read(REG_STATUS);
    reg_write(REG_MIN_PERIOD, 100);
    reg_write(REG_CMD, 32'(1 << CMD_ARM));
    intent(last_exp == RESP_OKAY, "ARM with MIN_PERIOD equal to MAX_PERIOD accepted");
    reg_write(REG_CMD, 32'(1 << CMD_DISARM));
    read_all_registers();
    // then a normal run
    run = default_run();
    run.div_count = 1;
    run.div_first = 40;
    run.div_bits = DIV_BIT_STD;
    run.sw_trigger_after = -1;
    run.expect_div = 1;
    run.irq_enable = 9'(1 << EV_DIVERGED);
    run.seq_check = 1;
    run_and_wait(run, "run after bad accesses");
  endtask

  // every configuration register written while armed: refused, unchanged, behaviour unchanged
  task automatic test_cfg_armed();
    run_t run;
    bit [7:0] cfg_regs[$];
    run = default_run();
    random_floats(run);
    run.div_count = 2;
    run.div_first = 150;
    run.div_bits = random_div_bits(run);
    run.sw_trigger_after = -1;
    run.expect_div = 1;
    run.irq_enable = 9'(1 << EV_DIVERGED);
    run.seq_check = 1;
    cfg_registers(cfg_regs);
    seq.marker = -1;
    fork
      begin
        while (!(seq.marker >= 0)) @(posedge clk);
        wait_cycles(200);
        foreach (cfg_regs[i]) begin
          bit [31:0] value = trng.next();
          // range-checked registers get a legal value, so only the armed rule can refuse the write
          if (cfg_regs[i] inside {REG_MIN_PERIOD, REG_MAX_PERIOD}) value = 32'(2 + value % (MAX_PERIOD - 1));
          if (cfg_regs[i] == REG_PRE_TRIG) value = value % DEPTH;
          reg_write(cfg_regs[i], value);
          intent(last_exp == RESP_SLVERR, $sformatf("CFG write 0x%02h while armed refused", cfg_regs[i]));
          reg_read(cfg_regs[i]);
        end
        // still writable while armed
        reg_write(REG_IRQ_ENABLE, 32'(1 << EV_DIVERGED));
        intent(last_exp == RESP_OKAY, "IRQ_ENABLE writable while armed");
      end
    join_none
    run_and_wait(run, "config writes while armed");
  endtask

  // ARM while the readout drains is refused; ARM after the last beat is taken
  task automatic test_arm_busy();
    run_t run;
    run = default_run();
    run.pre_trig = pre_len(30);
    run.post_len = 20;
    run.tready_mode = TREADY_LOW;
    run.tready_low_hold = 50;
    run.sw_trigger_after = 60;
    run.reader_stalled = 1;
    run.arm_probe = 1;
    run.seq_check = 1;
    run_and_wait(run, "ARM while the readout is busy");
    run = default_run();
    run.sw_trigger_after = 50;
    run.seq_check = 1;
    run_and_wait(run, "run after refused ARMs");
  endtask

  // bus clock stops on A, B or both, before and after the trigger
  task automatic test_bus_stop();
    for (int variant = 0; variant < 6; variant++) begin
      run_t run;
      bit   stop_a;
      bit   stop_b;
      bit   after;
      run = default_run();
      run.max_period = 300;
      run.irq_enable = 9'((1 << EV_TIMEOUT_A) | (1 << EV_TIMEOUT_B) | (1 << EV_CAPTURE_DONE));
      run.post_len = 200;
      run.pre_trig = pre_len(50);
      stop_a = variant % 3 != 1;
      stop_b = variant % 3 != 0;
      after = variant >= 3;
      run.trig_enable = after ? TRIG_ENABLE_RESET : (TRIG_ENABLE_RESET | 6'(1 << CAUSE_TIMEOUT));
      run.sw_trigger_after = after ? 60 : -1;
      seq.marker = -1;
      fork
        begin
          while (!(seq.marker >= 0)) @(posedge clk);
          if (after) while (!(model.state == MON_TRIGGERED)) @(posedge clk);
          else wait_bus_index(board_a, seq.marker + 70, 100000);
          wait_cycles(5 * 16);
          if (stop_a) board_a.stop_req = 1;
          if (stop_b) board_b.stop_req = 1;
        end
      join_none
      run_and_wait(run, $sformatf("bus stop A %0d B %0d after trigger %0d", stop_a, stop_b, after));
      // the first timeout ends the capture, so with both stopped only one may be reported
      intent(
          (model.events[EV_TIMEOUT_A] || model.events[EV_TIMEOUT_B]) &&
             (stop_a || !model.events[EV_TIMEOUT_A]) && (stop_b || !model.events[EV_TIMEOUT_B]),
          "timeout events of the stopped sides only");
      intent(model_reg(REG_END_REASON) == END_TIMEOUT, "capture ended by the timeout");
      intent(model.irq, "timeout interrupt");
      board_a.stopped = 0;
      board_b.stopped = 0;
    end
    // B stops before the trigger without the timeout cause: the capture then ends by DISARM
    begin
      run_t run;
      run = default_run();
      run.max_period = 300;
      run.irq_enable = 9'(1 << EV_TIMEOUT_B);
      run.trig_enable = 6'((1 << CAUSE_MISMATCH) | (1 << CAUSE_SOFTWARE));
      run.sw_trigger_after = -1;
      run.post_len = 128;  // longer than the 500 cycles to the DISARM
      seq.marker = -1;
      fork
        begin
          while (!(seq.marker >= 0)) @(posedge clk);
          wait_bus_index(board_a, seq.marker + 70, 100000);
          board_b.stop_req = 1;
          wait_cycles(1000);
          intent(model.events[EV_TIMEOUT_B] && model.irq, "B timeout reported");
          cmd(CMD_SW_TRIGGER);
          wait_cycles(500);
          cmd(CMD_DISARM);
        end
      join_none
      run_and_wait(run, "B stops, software trigger, disarm");
      intent(model_reg(REG_END_REASON) == END_DISARM, "capture ended by DISARM");
      board_b.stopped = 0;
    end
  endtask

  // bus periods at and just beyond MIN_PERIOD and MAX_PERIOD
  task automatic test_period();
    int unsigned periods[4] = '{MIN_PERIOD - 1, MIN_PERIOD, 64, 65};
    foreach (periods[i]) begin
      run_t run;
      run = default_run();
      run.period = periods[i];
      run.offset_a = 1;
      run.offset_b = 1;
      run.max_period = 64;
      run.skew = 0;
      run.phase = 1;
      run.use_start = (i == 1 || i == 2);
      run.sw_trigger_after = 150;
      run.post_len = 40;
      run.pre_trig = pre_len(40);
      run.trig_enable = TRIG_ENABLE_RESET;
      run.irq_enable = 9'h1FF;
      run.max_bus_cycles = 400;
      run_and_wait(run, $sformatf("period %0d", periods[i]));
      case (i)
        0: intent(model.events[EV_VIOL_A] && model.events[EV_VIOL_B], "violations below MIN_PERIOD");
        1, 2:
        intent(!model.events[EV_VIOL_A] && !model.events[EV_TIMEOUT_A] && model_reg(REG_CYCLES_A) > 100,
               "periods MIN and MAX accepted");
        default: intent(model.events[EV_TIMEOUT_A] && model_reg(REG_CYCLES_A) == 0, "timeouts above MAX");
      endcase
    end
    board_a.set_period(16);
    board_b.set_period(16);
  endtask

  // bus periods of exactly MAX_PERIOD (the register's reset value and upper limit) and one more
  task automatic test_period_max();
    int unsigned periods[2] = '{MAX_PERIOD, MAX_PERIOD + 1};
    foreach (periods[i]) begin
      run_t run;
      run = default_run();
      run.period = periods[i];
      run.max_period = MAX_PERIOD;
      run.phase = 3;
      run.sw_trigger_after = 12;
      run.pre_trig = 4;
      run.post_len = 6;
      run.irq_enable = 9'h1FF;
      run.seq_check = 1;
      run.max_bus_cycles = 60;
      run_and_wait(run, $sformatf("period %0d, MAX_PERIOD %0d", periods[i], MAX_PERIOD));
      if (i == 0)
        intent(
            !model.events[EV_VIOL_A] && !model.events[EV_TIMEOUT_A] && !model.events[EV_TIMEOUT_B] &&
            model_reg(
            REG_CYCLES_A) >= 12 && model_reg(REG_END_REASON) == END_POST_LEN, "period MAX_PERIOD accepted");
      else
        intent(model.events[EV_TIMEOUT_A] && model_reg(REG_CYCLES_A) == 0 && model_reg(REG_END_REASON
               ) == END_TIMEOUT, "period MAX_PERIOD+1 times out");
    end
    board_a.set_period(16);
    board_b.set_period(16);
  endtask

  // reset while armed, in the middle of an AXI write, in the middle of the stream; then normal runs
  task automatic test_reset_op();
    run_t run;
    // armed
    run = default_run();
    run.seq_check = 1;
    set_skew(2, 8, 16);
    write_run_config(run);
    cmd(CMD_ARM);
    seq.marker = board_a.cur_index() + 6;
    wait_cycles(1500);
    do_reset(2);
    read_all_registers();
    // mid-AXI: AW taken, W not yet: the reset edge falls between them (AW first, W after a gap)
    axi.order   = AXIL_AW_FIRST;
    axi.max_gap = AXIL_AW_W_GAP;
    begin
      bit           write_ended;
      logic   [1:0] write_resp;
      longint       start_cycle;
      write_ended = 0;
      start_cycle = longint'(axi.cycle);
      fork
        begin
          axi.write_resp(32'(REG_PRE_TRIG), 12, 4'hF, write_resp);
          write_ended = 1;
        end
      join_none
      // the observer updates after each edge; look once it has
      while (!obs.aw_held && !write_ended) begin
        @(posedge clk);
        #(SETTLE + DRIVE_SETTLE);
      end
      intent(obs.aw_held && !obs.w_held && obs.wdecide == null, "reset lands between AW and W");
      do_reset(1);
      while (!write_ended) @(posedge clk);
      intent(longint'(axi.last_b_cycle) <= start_cycle, "write dropped by reset");
    end
    begin
      bit          read_ended;
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      read_ended = 0;
      fork
        begin
          axi.read_resp(32'(REG_ID), read_data, read_resp);
          read_ended = 1;
        end
      join_none
      wait_cycles(1);
      do_reset(1);
      while (!read_ended) @(posedge clk);
    end
    axil_timing(0);
    read_all_registers();
    // mid-stream
    run = default_run();
    run.tready_permille = 300;
    run.sw_trigger_after = 40;
    run.pre_trig = pre_len(200);
    seq.marker = -1;
    fork
      begin
        while (!(seq.marker >= 0)) @(posedge clk);
        while (!(model.state == MON_TRIGGERED)) @(posedge clk);
        while (!(sink.rec_index > 10)) @(posedge clk);
        do_reset(2);
      end
    join_none
    run.max_bus_cycles = 600;
    do_run_reset(run);
    // normal runs
    run = default_run();
    random_floats(run);
    run.div_count = 2;
    run.div_first = 60;
    run.div_bits = random_div_bits(run);
    run.sw_trigger_after = -1;
    run.expect_div = 1;
    run.irq_enable = 9'(1 << EV_DIVERGED);
    run.seq_check = 1;
    run.skew = -2;
    run.phase = 7;
    run_and_wait(run, "run after resets");
  endtask

  // a run that a reset cuts short: arm, trigger, reset mid-stream, check the state after reset
  task automatic do_run_reset(run_t run);
    setup_board(board_a, run, run.offset_a, run.falling_a);
    setup_board(board_b, run, run.offset_b, run.falling_b);
    seq.start_mask = START_MASK_STD;
    seq.marker = -1;
    set_skew(run.skew, run.phase, run.period);
    write_run_config(run);
    sink.ready_permille = run.tready_permille;
    cmd(CMD_ARM);
    seq.marker = board_a.cur_index() + 3;
    wait_bus_index(board_a, seq.marker + run.sw_trigger_after, 100000);
    cmd(CMD_SW_TRIGGER);
    while (model.state != MON_IDLE || model.trigger) @(posedge clk);
    wait_cycles(5);
    read_all_registers();
    intent(model_reg(REG_STATUS) == 0 && model_reg(REG_EVENTS) == 0, "reset state after reset mid-stream");
    sink.ready_permille = 700;
  endtask

  // random values on every pin during a short reset, then a normal divergence run
  task automatic test_rand_init();
    run_t run;
    random_pins_in_reset = 1;
    do_reset(1);
    random_pins_in_reset = 0;
    read_all_registers();
    run = default_run();
    random_floats(run);
    run.div_count = 1;
    run.div_first = trng.range(0, 60);
    run.div_bits = random_div_bits(run);
    run.sw_trigger_after = -1;
    run.expect_div = 1;
    run.irq_enable = 9'(1 << EV_DIVERGED);
    run.seq_check = 1;
    run.ring_max = 2;
    run.glitch_permille = 80;
    run_and_wait(run, "run after random initial state");
  endtask

  // ------------------------------------------------------------------------------------------------
  // Results final at the run end; ARM refused with MIN_PERIOD above MAX_PERIOD
  // ------------------------------------------------------------------------------------------------
  localparam int unsigned STRETCH_BUS_CYCLES = 2000;  // bus cycles both boards run after a run end
  localparam int unsigned POLL_GAP = 40;  // cycles between EVENTS reads in the stretch
  int unsigned run_ends;  // run ends followed by a stretch
  int unsigned pair_ends;  // of those, ends that discarded a pair in flight
  int unsigned last_cycle_ends;  // of those, ends with a pair record counted in the last armed cycle

  // every result register and EVENTS read (each matched to the model by the master); DUT values kept
  task automatic read_results(ref bit [31:0] values[$], ref bit [7:0] regs[$]);
    result_registers(regs);
    regs.push_back(REG_EVENTS);
    values.delete();
    foreach (regs[i]) begin
      reg_read(regs[i]);
      values.push_back(last_rdata);
    end
  endtask

  // DISARM written with no idle cycle, so that its commit cycle follows the bench's choice
  task automatic disarm_now();
    axil_timing(1);
    reg_write(REG_CMD, 32'(1 << CMD_DISARM));
    axil_timing(0);
  endtask

  // B's next bus cycle as the model sees it presented, then a chosen number of cycles: the run end then
  // falls on a chosen cycle of that bus cycle's way through the aligner and the comparator
  task automatic wait_b_strobe(int unsigned delay, int unsigned max_cycles);
    int unsigned count;
    count = 0;
    while (!model.samp_valid[SIDE_B] && count < max_cycles) begin
      @(posedge clk);
      count++;
    end
    intent(count < max_cycles, "a B bus cycle before the timed DISARM");
    wait_cycles(delay);
  endtask

  // After a run end both boards keep running: B diverges, A's clock gets an extra FILTER_LEN pulse, B's
  // clock stops for longer than MAX_PERIOD and restarts, A slips beyond MAX_SKEW, i_trig_in rises. None of
  // it may move a result register, an event, o_irq or o_trigger. In the first half IRQ_ENABLE is set to the
  // events not yet set, so o_irq (compared with the model every cycle) shows any event the DUT sets; in the
  // second half it enables one set event at a time, so o_irq shows that event clearing. EVENTS is also read
  // every POLL_GAP cycles, and every result register is read at the start and at the end of the stretch.
  task automatic stretch_after_end(string label, int unsigned stretch_cycles);
    bit     [          31:0] first         [$];
    bit     [          31:0] second        [$];
    bit     [           7:0] regs          [$];
    bit     [NUM_EVENTS-1:0] events_at_end;
    longint                  start_index;
    longint                  stop_cycle;
    bit                      stop_done;
    bit                      slip_done;
    bit                      trig_done;
    int                      hold_bit;
    longint                  hold_next;
    intent(model.state == MON_IDLE && !model.is_armed(), {"stretch after the run end: ", label});
    run_ends++;
    if (model.discarded_pairs > 0) pair_ends++;
    $display("%s: the run end discarded %0d aligner entries and %0d pairs in flight%s", label,
             model.discarded_entries, model.discarded_pairs,
             model.counted_at_end ? "; a pair record left in the last armed cycle and counts" : "");
    if (model.counted_at_end) last_cycle_ends++;
    events_at_end = model.events;
    reg_write(REG_IRQ_ENABLE, 32'(~events_at_end));
    intent(last_exp == RESP_OKAY && !model.irq, "IRQ_ENABLE set to the events not yet set");
    read_results(first, regs);
    start_index = board_a.cur_index();
    for (int j = 0; j < 30; j++) board_b.diverge_at[board_b.cur_index()+6+j] = DIV_BIT_STD;
    for (int j = 0; j < 40; j++) board_b.diverge_at[board_b.cur_index()+60+37*j] = SPARE_BIT | DIV_BIT_STD;
    board_a.glitch_at((start_index + 20) * board_a.period + board_a.period / 2 + board_a.period / 4, CLK_PIN,
                      FILTER_LEN);
    stop_cycle = -1;
    stop_done  = 0;
    slip_done  = 0;
    trig_done  = 0;
    hold_bit   = -1;
    hold_next  = stretch_cycles / 2;
    while (board_a.cur_index() < start_index + stretch_cycles) begin
      longint done_index;
      done_index = board_a.cur_index() - start_index;
      if (!trig_done && done_index >= stretch_cycles / 50) begin
        trig_level = 1;
        trig_done  = 1;
      end
      if (trig_done && done_index >= stretch_cycles / 40) trig_level = 0;
      if (!stop_done && stop_cycle < 0 && done_index >= stretch_cycles / 20) begin
        board_b.stop_req = 1;
        stop_cycle = cyc;
      end
      if (!stop_done && stop_cycle >= 0 && board_b.stopped &&
          cyc > stop_cycle + longint'(model.cfg_max_period) + 200) begin
        board_b.stopped = 0;
        stop_done = 1;
      end
      if (!slip_done && done_index >= 3 * stretch_cycles / 10) begin
        board_a.pause_req = (MAX_SKEW + 2) * board_a.period;
        slip_done = 1;
      end
      if (done_index >= hold_next && events_at_end != 0) begin
        do hold_bit = (hold_bit + 1) % NUM_EVENTS; while (!events_at_end[hold_bit]);
        reg_write(REG_IRQ_ENABLE, 32'(1 << hold_bit));
        intent(model.irq, $sformatf("o_irq held by event %0d alone", hold_bit));
        hold_next = done_index + 100;
      end
      reg_read(REG_EVENTS);
      km_log::check(last_rdata == 32'(events_at_end), $sformatf(
                    "%s: EVENTS 0x%03h after the run end, 0x%03h at the end", label, last_rdata, events_at_end
                    ));
      wait_cycles(POLL_GAP);
    end
    trig_level = 0;
    intent(stop_done && slip_done, "B stopped and restarted, A slipped, in the stretch");
    read_results(second, regs);
    foreach (regs[i])
      km_log::check(second[i] == first[i], $sformatf(
                    "%s: register 0x%02h read 0x%08h after %0d bus cycles, 0x%08h at the run end",
                    label,
                    regs[i],
                    second[i],
                    stretch_cycles,
                    first[i]
                    ));
    intent(model.events == events_at_end, "model events frozen");
  endtask

  // runs ended by POST_LEN, OVERFLOW, TIMEOUT and DISARM (triggered and not), B diverging up to the end,
  // each followed by the stretch
  task automatic test_after_end();
    int unsigned sweep;
    sweep = (seed * 3) % 8;
    for (int kind = 0; kind < 5; kind++) begin
      run_t        run;
      end_reason_e expected;
      string       label;
      run = default_run();
      random_floats(run);
      run.skew             = trng.range(-int'(MAX_SKEW), int'(MAX_SKEW));
      run.phase            = (run.skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
      run.trig_enable      = 6'(1 << CAUSE_SOFTWARE);
      run.irq_enable       = 9'h1FF;
      run.sw_trigger_after = 60;
      run.pre_trig         = pre_len(40);
      run.seq_check        = 1;
      seq.marker           = -1;
      case (kind)
        0: begin
          run.post_len = 30;
          expected = END_POST_LEN;
          label = "end by POST_LEN";
        end
        1: begin
          run.post_len = 1000;
          run.tready_mode = TREADY_LOW;
          run.tready_low_hold = 300;
          run.reader_stalled = 1;
          expected = END_OVERFLOW;
          label = "end by OVERFLOW";
        end
        2: begin
          run.post_len = 1000;
          run.max_period = 300;
          expected = END_TIMEOUT;
          label = "end by TIMEOUT (B stops)";
        end
        default: begin
          run.post_len = 1000;
          expected = END_DISARM;
          label = $sformatf("end by DISARM %0d cycles after a B bus cycle", sweep + 4 * (kind - 3));
        end
      endcase
      fork
        begin
          while (!(seq.marker >= 0)) @(posedge clk);
          while (!(model.state == MON_TRIGGERED)) @(posedge clk);
          // B differs on every word from here on, so any pair still in flight at the end is a mismatch
          for (int j = 0; j < 3000; j++) board_b.diverge_at[board_b.cur_index()+2+j] = DIV_BIT_STD;
          if (kind == 2) begin
            wait_bus_index(board_a, board_a.cur_index() + 20, 100000);
            board_b.stop_req = 1;
          end
          if (kind >= 3) begin
            wait_bus_index(board_a, board_a.cur_index() + 30, 100000);
            wait_b_strobe(sweep + 4 * (kind - 3), 4 * MAX_PERIOD);
            disarm_now();
          end
        end
      join_none
      run_and_wait(run, label);
      board_b.stopped = 0;
      intent(model_reg(REG_END_REASON) == expected && model.events[EV_CAPTURE_DONE], $sformatf(
             "%s: END_REASON %0d", label, model_reg(REG_END_REASON)));
      intent(model.events[EV_DIVERGED] && model_reg(REG_MISMATCH_COUNT) > 0, "B diverged before the end");
      stretch_after_end(label, STRETCH_BUS_CYCLES);
    end
    // DISARM before a trigger: the run ends without a capture; B starts to differ just before the end
    for (int rep = 0; rep < 2; rep++) disarm_armed_run(sweep + 4 * rep, STRETCH_BUS_CYCLES, 0);
    // until one run end has fallen on a pair in flight (formed, or waiting in both FIFOs) and one on a pair
    // record leaving the comparator in the last armed cycle: more DISARMs, shorter stretches, with B one bus
    // cycle behind (each pair then forms at B's push), at every cycle of a bus period after B's bus cycle
    for (int delay = 0; delay < 16 && (pair_ends == 0 || last_cycle_ends == 0); delay++)
      disarm_armed_run(delay, STRETCH_BUS_CYCLES / 4, 1);
    intent(pair_ends > 0, "a run end fell on a pair in flight");
    intent(last_cycle_ends > 0,
           "a run end fell on a pair record leaving the comparator in the last armed cycle");
    $display(
        "after_end: %0d of %0d run ends discarded a pair in flight, %0d counted one in the last armed cycle",
        pair_ends, run_ends, last_cycle_ends);
  endtask

  // one ARM, then a DISARM before any trigger, a chosen number of cycles after a B bus cycle; the stretch
  task automatic disarm_armed_run(int unsigned delay, int unsigned stretch_cycles, bit b_behind);
    run_t   run;
    longint marker;
    string  label;
    label = $sformatf("DISARM before a trigger, %0d cycles after a B bus cycle", delay);
    run   = default_run();
    random_floats(run);
    run.skew  = trng.range(-int'(MAX_SKEW), int'(MAX_SKEW));
    run.phase = (run.skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
    if (b_behind) begin
      run.skew  = 1;
      run.phase = 3;
    end
    run.trig_enable = 6'(1 << CAUSE_SOFTWARE);
    run.irq_enable  = 9'h1FF;
    $display("run %s: skew %0d phase %0d", label, run.skew, run.phase);
    while (model.state != MON_IDLE) @(posedge clk);
    if (model.pkt.size() > 0) wait_stream_done(20 * DEPTH * BEATS_PER_RECORD);
    setup_board(board_a, run, run.offset_a, run.falling_a);
    setup_board(board_b, run, run.offset_b, run.falling_b);
    seq.start_mask      = START_MASK_STD;
    seq.start_value     = START_VALUE_STD;
    seq.marker          = -1;
    sink.mode           = TREADY_RANDOM;
    sink.ready_permille = run.tready_permille;
    set_skew(run.skew, run.phase, run.period);
    write_run_config(run);
    model.reader_stalled = 0;
    cmd(CMD_ARM);
    intent(last_exp == RESP_OKAY, "ARM accepted by the model");
    marker = (board_a.cur_index() > board_b.cur_index() ? board_a.cur_index() : board_b.cur_index()) + 3;
    seq.marker = marker;
    wait_bus_index(board_a, marker + 80, 100000);
    for (int j = 0; j < 3000; j++) board_b.diverge_at[board_b.cur_index()+1+j] = DIV_BIT_STD;
    wait_b_strobe(delay, 4 * MAX_PERIOD);
    disarm_now();
    while (model.state != MON_IDLE) @(posedge clk);
    wait_until_idle(2000);
    read_all_registers();
    intent(model.trigger_cycle < 0 && model.pkt.size() == 0 && !model.events[EV_CAPTURE_DONE], {
           label, ": no trigger, no capture"});
    intent(model_reg(REG_PAIR_COUNT) > 50, "pairs counted before the DISARM");
    stretch_after_end(label, stretch_cycles);
  endtask

  // ARM with MIN_PERIOD above MAX_PERIOD: SLVERR, the whole CMD write has no effect, the monitor stays
  // IDLE with the previous run's results, events and o_trigger; MIN_PERIOD equal to MAX_PERIOD arms
  task automatic test_arm_minmax();
    run_t               run;
    bit          [31:0] first [$];
    bit          [31:0] second[$];
    bit          [ 7:0] regs  [$];
    int unsigned        pairs [3] [2];
    // a run that leaves results, events and o_trigger set: an ARM would clear them all
    run                  = default_run();
    run.div_count        = 2;
    run.div_first        = 30;
    run.div_bits         = DIV_BIT_STD;
    run.sw_trigger_after = -1;
    run.expect_div       = 1;
    run.irq_enable       = 9'(1 << EV_DIVERGED);
    run.seq_check        = 1;
    run_and_wait(run, "run before the refused ARMs");
    reg_write(REG_IRQ_ENABLE, 32'h1FF);
    intent(model.trigger && model.irq && model_reg(REG_PAIR_COUNT) > 0, "results and events set by the run");
    read_results(first, regs);
    pairs = '{'{MIN_PERIOD + 1, MIN_PERIOD}, '{MAX_PERIOD, 2}, '{17, 16}};
    foreach (pairs[p]) begin
      reg_write(REG_MAX_PERIOD, pairs[p][1]);
      intent(last_exp == RESP_OKAY, "MAX_PERIOD alone is legal");
      reg_write(REG_MIN_PERIOD, pairs[p][0]);
      intent(last_exp == RESP_OKAY, "MIN_PERIOD alone is legal");
      for (int variant = 0; variant < 4; variant++) begin
        bit [31:0] bits;
        bits = 32'(1 << CMD_ARM);
        if (variant == 1) bits |= 32'(1 << CMD_SW_TRIGGER);
        if (variant == 2) bits |= 32'(1 << CMD_CLEAR_COUNTERS);
        if (variant == 3)
          bits |= 32'(1 << CMD_SW_TRIGGER) | 32'(1 << CMD_CLEAR_COUNTERS) | (trng.next() << 4);
        reg_write(REG_CMD, bits);
        intent(last_exp == RESP_SLVERR, $sformatf(
               "ARM (CMD 0x%08h) with MIN_PERIOD %0d above MAX_PERIOD %0d refused",
               bits,
               pairs[p][0],
               pairs[p][1]
               ));
        km_log::check(last_resp == RESP_SLVERR, $sformatf(
                      "CMD 0x%08h with MIN_PERIOD %0d above MAX_PERIOD %0d: BRESP %0d",
                      bits,
                      pairs[p][0],
                      pairs[p][1],
                      last_resp
                      ));
        wait_cycles(trng.range(1, 200));
        reg_read(REG_STATUS);
        km_log::check(last_rdata[ST_STATE_LSB+:2] == MON_IDLE, "state IDLE after a refused ARM");
      end
    end
    wait_cycles(2000);
    read_results(second, regs);
    foreach (regs[i])
      km_log::check(
          second[i] == first[i], $sformatf(
          "register 0x%02h read 0x%08h after the refused ARMs, 0x%08h before", regs[i], second[i], first[i]));
    intent(model.state == MON_IDLE && model.trigger, "model: no run started");
    // MIN_PERIOD equal to MAX_PERIOD is legal: a run with bus period MIN = MAX, against the model
    run = default_run();
    random_floats(run);
    run.min_period       = run.period;
    run.max_period       = run.period;
    run.post_len         = 64;
    run.div_count        = 2;
    run.div_first        = trng.range(5, 80);
    run.div_bits         = random_div_bits(run);
    run.sw_trigger_after = -1;
    run.expect_div       = 1;
    run.irq_enable       = 9'(1 << EV_DIVERGED);
    run.seq_check        = 1;
    run_and_wait(run, "run with MIN_PERIOD equal to MAX_PERIOD after the refused ARMs");
    intent(!model.events[EV_VIOL_A] && !model.events[EV_TIMEOUT_A] && model_reg(REG_CYCLES_A) > 50, $sformatf(
           "every bus cycle accepted at MIN = MAX (events 0x%03h, CYCLES_A %0d)",
           model.events,
           model_reg(
               REG_CYCLES_A
           )
           ));
    // and the default pair once more
    run                  = default_run();
    run.sw_trigger_after = 50;
    run.seq_check        = 1;
    run_and_wait(run, "run with the default MIN_PERIOD and MAX_PERIOD");
  endtask

  // the pair index of the one record with the TRIGGER flag (beat 2), in the model's packet or as streamed;
  // -1 if there is not exactly one
  function automatic longint trigger_record_index(bit streamed);
    rec_t   recs  [$];
    longint found;
    int     count;
    recs  = streamed ? sink.received : model.pkt;
    found = -1;
    count = 0;
    foreach (recs[i]) begin
      if (recs[i][REC_FLAGS_LSB+FLAG_TRIGGER]) begin
        found = longint'(recs[i][REC_STAMP_LSB+:32]);
        count++;
      end
    end
    return (count == 1) ? found : -1;
  endfunction

  // CLEAR_COUNTERS while ARMED clears PAIR_COUNT and MISMATCH_COUNT but does not renumber the pairs: TRIG_INDEX
  // is the number of pair records since the arm before the trigger cycle (Monitor control), for a MISMATCH
  // trigger the diverging pair's index, which is also beat 2 of the trigger record. Runs: the plain case (bus
  // period 24, equal data, one bit differs at pair 50, clear at pair 20); a noisy MISMATCH run with a second
  // clear while TRIGGERED; SOFTWARE triggers after the clear, one after mismatches that the clear took out of
  // MISMATCH_COUNT, one whose SW_TRIGGER write also clears. Each ends with a CLEAR_COUNTERS in IDLE.
  task automatic test_clear_trig();
    for (int variant = 0; variant < 5; variant++) begin
      run_t          run;
      string         label;
      bit            by_mismatch;
      bit     [31:0] trig_index;
      bit     [31:0] div_index;
      bit     [31:0] mismatches;
      longint        streamed_index;
      run                  = default_run();
      run.period           = 24;
      run.offset_a         = 6;
      run.offset_b         = 6;
      run.phase            = 0;
      run.pre_trig         = 4;
      run.post_len         = 2;
      run.trig_enable      = 6'(1 << CAUSE_MISMATCH);
      run.sw_trigger_after = -1;
      run.irq_enable       = 9'(1 << EV_DIVERGED);
      run.seq_check        = 1;
      run.clear_at_pairs   = 20;
      by_mismatch          = 1;
      case (variant)
        0: begin
          run.div_count  = 1;
          run.div_first  = 50;
          run.div_bits   = DIV_BIT_STD;
          run.expect_div = 1;
          label          = "MISMATCH trigger at pair 50 after a clear at pair 20";
        end
        1: begin
          random_floats(run);
          run.period          = trng.range(16, 40);
          run.offset_a        = trng.range(0, 15);
          run.offset_b        = trng.range(0, 15);
          run.ring_max        = (run.offset_a < 6 && run.offset_b < 6) ? 2 : 0;
          run.glitch_permille = 60;
          run.skew            = trng.range(-int'(MAX_SKEW), int'(MAX_SKEW));
          run.phase           = (run.skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
          keep_strobes_in_window(run);
          run.div_count        = 2;
          run.div_first        = trng.range(30, 150);
          run.div_spacing      = trng.range(12, 30);
          run.div_bits         = random_div_bits(run);
          run.clear_at_pairs   = trng.range(1, int'(run.div_first) - 4);
          run.pre_trig         = pre_len(trng.range(0, 100));
          run.post_len         = trng.range(30, 80);
          run.clear_in_trigger = 1;
          run.expect_div       = 1;
          label                = "noisy MISMATCH trigger, clears while ARMED and while TRIGGERED";
        end
        2: begin
          random_floats(run);
          run.glitch_permille  = 60;
          run.skew             = trng.range(-int'(MAX_SKEW), int'(MAX_SKEW));
          run.phase            = (run.skew == 0) ? trng.range(1, 4) : run.period / 2 + trng.range(-1, 1);
          run.trig_enable      = 6'(1 << CAUSE_SOFTWARE);
          run.clear_at_pairs   = trng.range(5, 40);
          run.sw_trigger_after = int'(run.clear_at_pairs + MAX_SKEW) + trng.range(10, 80);
          run.pre_trig         = pre_len(trng.range(0, 100));
          run.post_len         = trng.range(2, 40);
          by_mismatch          = 0;
          label                = "SOFTWARE trigger after a clear";
        end
        3: begin
          // three divergences before the clear, one after it; SOFTWARE only, so none triggers
          run.offset_a         = trng.range(0, 15);
          run.offset_b         = trng.range(0, 15);
          run.trig_enable      = 6'(1 << CAUSE_SOFTWARE);
          run.div_count        = 4;
          run.div_first        = trng.range(3, 12);
          run.div_spacing      = trng.range(10, 16);
          run.div_bits         = random_div_bits(run);
          run.clear_at_pairs   = run.div_first + 2 * run.div_spacing + 3;
          run.sw_trigger_after = int'(run.div_first + 3 * run.div_spacing) + trng.range(8, 40);
          run.post_len         = trng.range(2, 20);
          by_mismatch          = 0;
          label                = "SOFTWARE trigger after a clear that took three mismatches out of the count";
        end
        default: begin
          run.trig_enable      = 6'(1 << CAUSE_SOFTWARE);
          run.clear_at_pairs   = trng.range(5, 30);
          run.sw_trigger_after = int'(run.clear_at_pairs) + trng.range(10, 60);
          run.sw_trigger_clear = 1;
          run.post_len         = trng.range(2, 20);
          by_mismatch          = 0;
          label                = "SW_TRIGGER and CLEAR_COUNTERS in one write, after an earlier clear";
        end
      endcase
      run_and_wait(run, label);
      trig_index = model_reg(REG_TRIG_INDEX);
      div_index  = model_reg(REG_DIV_INDEX);
      mismatches = model_reg(REG_MISMATCH_COUNT);
      $display("%s: clear after %0d pairs, TRIG_INDEX %0d, PAIR_COUNT %0d, pairs since the arm %0d", label,
               clear_armed_pairs, trig_index, model_reg(REG_PAIR_COUNT), model.run_pair_cnt);
      intent(model.trigger && model.pkt_final, {label, ": triggered and captured"});
      intent(clear_armed_pairs > 0 && clear_armed_pairs <= trig_index, $sformatf(
             "the clear while ARMED fell after %0d pair records, before the trigger (TRIG_INDEX %0d)",
             clear_armed_pairs,
             trig_index
             ));
      intent(model_reg(REG_PAIR_COUNT) < model.run_pair_cnt, "PAIR_COUNT counts from the clear");
      intent(trigger_record_index(0) == longint'(trig_index), $sformatf(
             "model: trigger record pair index %0d, TRIG_INDEX %0d", trigger_record_index(0), trig_index));
      // the stream as the DUT sent it (every record already matched with the model's)
      streamed_index = trigger_record_index(1);
      km_log::check(streamed_index == longint'(trig_index), $sformatf(
                    "%s: streamed trigger record pair index %0d, model TRIG_INDEX %0d",
                    label,
                    streamed_index,
                    trig_index
                    ));
      if (by_mismatch) begin
        intent(model_reg(REG_TRIG_CAUSE) == 32'(1 << CAUSE_MISMATCH), "trigger by the mismatch");
        intent(
            trig_index == run.div_first && div_index == run.div_first, $sformatf(
            "TRIG_INDEX %0d and DIV_INDEX %0d, the diverging pair %0d", trig_index, div_index, run.div_first
            ));
      end else begin
        intent(model_reg(REG_TRIG_CAUSE) == 32'(1 << CAUSE_SOFTWARE), "trigger by SW_TRIGGER");
      end
      if (variant == 0) intent(model_reg(REG_PRE_COUNT) == 4, "four pre-trigger records, the fifth triggers");
      if (run.clear_in_trigger) intent(clear_triggered_done, "CLEAR_COUNTERS performed while TRIGGERED");
      if (variant == 3) begin
        intent(
            clear_armed_mismatches == 3 && mismatches == 1 && div_index == run.div_first &&
                 model.events[EV_DIVERGED],
            $sformatf(
            "mismatches %0d before the clear, %0d after; DIV_INDEX %0d kept",
            clear_armed_mismatches,
            mismatches,
            div_index
            ));
      end
      // in IDLE a clear takes the counts to 0 and leaves TRIG_INDEX and the first divergence
      cmd(CMD_CLEAR_COUNTERS);
      intent(last_exp == RESP_OKAY && model.state == MON_IDLE, "CLEAR_COUNTERS in IDLE accepted");
      reg_read(REG_PAIR_COUNT);
      reg_read(REG_MISMATCH_COUNT);
      reg_read(REG_TRIG_INDEX);
      reg_read(REG_DIV_INDEX);
      intent(model_reg(REG_PAIR_COUNT) == 0 && model_reg(REG_MISMATCH_COUNT) == 0,
             "CLEAR_COUNTERS in IDLE: counts 0");
      intent(model_reg(REG_TRIG_INDEX) == trig_index && model_reg(REG_DIV_INDEX) == div_index,
             "CLEAR_COUNTERS in IDLE: TRIG_INDEX and DIV_INDEX kept");
    end
  endtask

  // ------------------------------------------------------------------------------------------------
  // End of test: targets and verdict
  // ------------------------------------------------------------------------------------------------
  function automatic void finish_test();
    int unsigned false_div;
    real         bpc;
    false_div = sink.false_mismatch + false_div_irq + false_div_reg;
    while (pending.size() > 0) begin
      if (pending[0].can_irq || pending[0].can_trig) begin
        km_log::fail($sformatf("divergence (later strobe %0d) never flagged", pending[0].lsc));
        latency_max = FLAG_WINDOW + 1;
      end
      void'(pending.pop_front());
    end
    $display(
        "checks: %0d (cycles %0d, records streamed %0d, packets %0d, divergences %0d measured %0d unmeasured %0d)",
        km_log::checks, cyc, sink.records_total, sink.packets_done, div_total, div_measured, div_unmeasured);
    $display("TARGET false_divergences=%0d (required 0)", false_div);
    // which pins the run glitched, for the false-divergence figure (a run may inject none)
    $display(
        "TARGET glitched_pins A %0d/%0d B %0d/%0d, longest glitch %0d samples (FILTER_LEN %0d)",
        board_a.pins_glitched(), board_a.pins_total(), board_b.pins_glitched(), board_b.pins_total(),
        (board_a.glitch_len_max > board_b.glitch_len_max) ? board_a.glitch_len_max : board_b.glitch_len_max,
        FILTER_LEN);
    if (div_measured > 0) $display("TARGET divergence_latency_max=%0d (required <= 8)", latency_max);
    else $display("TARGET divergence_latency_max=none (required <= 8)");
    if (sink.pretrig_ok) $display("TARGET pretrigger_intact=yes");
    else $display("TARGET pretrigger_intact=no");
    if (sink.meas_cycles > 0) begin
      bpc = real'(sink.meas_beats) / real'(sink.meas_cycles);
      $display("TARGET stream_beats_per_cycle=%0.2f (while TREADY high and data waiting)", bpc);
      if (sink.meas_beats != sink.meas_cycles)
        km_log::fail($sformatf(
                     "stream: %0d beats in %0d cycles with TREADY high and records waiting",
                     sink.meas_beats,
                     sink.meas_cycles
                     ));
    end else begin
      $display("TARGET stream_beats_per_cycle=none (while TREADY high and data waiting)");
    end
    if (false_div != 0) km_log::fail("false divergences");
    if (axi.errors != 0) km_log::fail($sformatf("AXI4-Lite master: %0d response errors", axi.errors));
    if (!sink.pretrig_ok) km_log::fail("pre-trigger records not intact");
    if (km_log::checks == 0) km_log::fail("no checks ran");
    if (km_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("errors: %0d", km_log::errors);
      $display("TEST FAILED");
      $fatal(1, "test %s seed %0d failed", test_name, seed);
    end
  endfunction

  initial begin : main
    longint max_cycles;
    seed = 1;
    test_name = "match";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    max_cycles = DEFAULT_WATCHDOG;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    watchdog_limit = max_cycles;
    trace_on = $test$plusargs("trace");
    trng = new(64'(seed) ^ 64'h7E57);
    seq = new(mix64(64'(seed) ^ 64'h5E9));
    seq.word_mask = WIDTH_MASK;
    board_a = new("board A", 0, seq, 64'(seed), FILTER_LEN);
    board_b = new("board B", 1, seq, 64'(seed), FILTER_LEN);
    board_a.data_pins = WIDTH;
    board_b.data_pins = WIDTH;
    axi = new(axil_bus, seed ^ 32'hA11A_A11A);
    obs = new();
    axil_calls = 0;
    sink = new(64'(seed));
    model = new(WIDTH, FILTER_LEN, MIN_PERIOD, MAX_PERIOD, MAX_SKEW, DEPTH);
    cyc = -1;
    reset_req = 4;
    prev_state = MON_IDLE;
    latency_max = 0;
    dut_trig_rise = -1;
    // the boards run from the start; the bench holds reset for the first cycles
    clk = 1'b0;
    rst_n = 1'b0;
    axi.start();
    axil_timing(0);
    drive_bus_side();
    sample_pre_edge();
    drive_pins();
    cyc = 0;
    #(HALF_PERIOD);
    fork
      clock_loop();
      runner();
    join_none
    while (!(seen_reset)) @(posedge clk);
    wait_cycles(8);
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "match": test_match();
      "diverge": test_diverge();
      "random": test_random();
      "skew_max": test_skew_max();
      "glitch": test_glitch();
      "trig_first": test_trig_first();
      "backpressure": test_backpressure();
      "bad_access": test_bad_access();
      "cfg_armed": test_cfg_armed();
      "arm_busy": test_arm_busy();
      "bus_stop": test_bus_stop();
      "period": test_period();
      "period_max": test_period_max();
      "reset_op": test_reset_op();
      "rand_init": test_rand_init();
      "after_end": test_after_end();
      "arm_minmax": test_arm_minmax();
      "clear_trig": test_clear_trig();
      default: km_log::fail({"unknown test ", test_name});
    endcase
    wait_cycles(40);
    finish_test();
  end

endmodule
