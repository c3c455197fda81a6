// kestrel_busdec top-level bench: the Z80 bus-functional model on the pins, the shared AXI4-Lite master, an
// AXI4-Stream sink with random and held-low TREADY, and the reference model (bd_ref_pkg) checking every
// beat, o_trigger, o_irq, the FIFO count, every register response and every register read each cycle. The Z80
// model's own log of the cycles it drove checks the decoded records apart from the reference model.
module tb_busdec_top #(
    parameter int unsigned FILTER_LEN  = 2,
    parameter int unsigned AXIL_ADDR_W = 8
);
  import busdec_pkg::*;
  import km_bench_pkg::*;
  import km_axil_master_pkg::*;
  import bdfe_model_pkg::*;
  import bdfl_model_pkg::*;
  import bd_ref_pkg::*;
  import bd_z80_pkg::*;

  localparam int unsigned WATCHDOG = 40_000_000;
  localparam int unsigned LATENCY_TARGET = 8;  // core cycles, filtered trailing edge to FIFO

  bit   clk;
  logic rst_n;
  logic tready;

  km_bench_clock #(
      .HALF_PERIOD    (1250),
      .WATCHDOG_CYCLES(WATCHDOG)
  ) u_clock (
      .o_clk(clk)
  );

  bd_z80_if z80 ();
  km_axil_if axil (.clk(clk));

  logic              o_axis_tvalid;
  logic [BEAT_W-1:0] o_axis_tdata;
  logic              o_axis_tlast;
  logic              o_irq;
  logic              o_trigger;

  kestrel_busdec #(
      .FILTER_LEN (FILTER_LEN),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_z80_clk     (z80.level.clk),
      .i_z80_addr    (z80.level.addr),
      .i_z80_data    (z80.level.data),
      .i_z80_m1_n    (z80.level.m1),
      .i_z80_mreq_n  (z80.level.mreq),
      .i_z80_iorq_n  (z80.level.iorq),
      .i_z80_rd_n    (z80.level.rd),
      .i_z80_wr_n    (z80.level.wr),
      .i_z80_rfsh_n  (z80.level.rfsh),
      .i_z80_wait_n  (z80.level.wait_req),
      .i_z80_halt_n  (z80.level.halt),
      .i_z80_busak_n (z80.level.busak),
      .i_z80_reset_n (z80.level.reset),
      .i_z80_int_n   (z80.level.intr),
      .i_z80_nmi_n   (z80.level.nmi),
      .i_axil_awvalid(axil.awvalid),
      .i_axil_awaddr (axil.awaddr[AXIL_ADDR_W-1:0]),
      .i_axil_awprot (axil.awprot),
      .o_axil_awready(axil.awready),
      .i_axil_wvalid (axil.wvalid),
      .i_axil_wdata  (axil.wdata),
      .i_axil_wstrb  (axil.wstrb),
      .o_axil_wready (axil.wready),
      .o_axil_bvalid (axil.bvalid),
      .o_axil_bresp  (axil.bresp),
      .i_axil_bready (axil.bready),
      .i_axil_arvalid(axil.arvalid),
      .i_axil_araddr (axil.araddr[AXIL_ADDR_W-1:0]),
      .i_axil_arprot (axil.arprot),
      .o_axil_arready(axil.arready),
      .o_axil_rvalid (axil.rvalid),
      .o_axil_rdata  (axil.rdata),
      .o_axil_rresp  (axil.rresp),
      .i_axil_rready (axil.rready),
      .o_axis_tvalid (o_axis_tvalid),
      .i_axis_tready (tready),
      .o_axis_tdata  (o_axis_tdata),
      .o_axis_tlast  (o_axis_tlast),
      .o_irq         (o_irq),
      .o_trigger     (o_trigger)
  );

  km_axil_master                   master;
  bd_z80                           cpu;
  bd_top_model                     model;
  km_xorshift                      rng;
  string                           test_name;
  int unsigned                     seed;
  longint unsigned                 errors;
  longint unsigned                 checks;
  longint unsigned                 cycle;
  bit                              model_live;  // a reset edge has put DUT and model in a known state
  // stream sink
  int unsigned                     tready_permille;
  bit                              tready_hold_low;
  bit              [ RECORD_W-1:0] beat_acc;
  int unsigned                     beat_idx;
  record_t                         stream_q                                                           [$];
  longint unsigned                 records_out;
  longint unsigned                 epoch_seen;
  longint unsigned                 trigger_recs;
  longint unsigned                 seq_gaps;
  bit              [          7:0] seq_next;
  bit              [NUM_STATE-1:0] changed_seen;  // CHANGED bits of the state records on the stream
  bit                              seq_known;
  // AXI4-Lite monitor
  bit                              aw_done;
  bit                              w_done;
  reg_write_t                      wr_capture;
  bit                              wr_present;
  reg_write_t                      wr_presented;
  bit              [          1:0] b_expect_q                                                         [$];
  bit                              rd_present;
  bit              [         31:0] rd_addr_capture;
  bit              [         31:0] r_expect_data_q                                                    [$];
  bit              [          1:0] r_expect_resp_q                                                    [$];
  longint unsigned                 reads_checked;
  longint unsigned                 writes_checked;
  // the independent check against the Z80 model's log
  bit                              bfm_check;
  bit                              bfm_skip_refresh;
  longint unsigned                 bfm_matched;
  longint unsigned                 bfm_false;
  longint unsigned                 bfm_missed;
  // stream-rate measurement
  bit                              rate_window;
  longint unsigned                 rate_cycles;
  longint unsigned                 rate_beats;

  // -------------------------------------------------------------------------------------------
  // the per-cycle reference-model process
  // -------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    bit [1:0] wr_resp;
    bit rec_written;
    record_t written;
    bit [31:0] rd_value;
    bit [1:0] rd_resp;
    cycle++;
    if (model_live) begin
      checks++;
      if (o_axis_tvalid !== model.rec.tvalid() ||
          (model.rec.tvalid() && (o_axis_tdata !== model.rec.tdata() || o_axis_tlast !== model.rec.tlast()))) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: stream tvalid %b/%b tdata %h/%h tlast %b/%b",
              cycle,
              o_axis_tvalid,
              model.rec.tvalid(),
              o_axis_tdata,
              model.rec.tdata(),
              o_axis_tlast,
              model.rec.tlast()
          );
      end
      if (o_trigger !== model.flt.triggered || o_irq !== model.irq()) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: o_trigger %b/%b o_irq %b/%b",
              cycle,
              o_trigger,
              model.flt.triggered,
              o_irq,
              model.irq()
          );
      end
      if (dut.u_records.o_stored !== STORED_W'(model.rec.stored)) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: FIFO count %0d expect %0d", cycle, dut.u_records.o_stored, model.rec.stored
          );
      end
      // a read whose AR handshake was at the edge that began this cycle returns this cycle's value
      if (rd_present) begin
        rd_resp = model.read_reg(rd_addr_capture[7:0], |(rd_addr_capture[AXIL_ADDR_W-1:0] >> 8), rd_value);
        r_expect_data_q.push_back(rd_value);
        r_expect_resp_q.push_back(rd_resp);
      end
      // responses of this cycle
      if (axil.bvalid && axil.bready && rst_n) begin
        if (b_expect_q.size() == 0) begin
          errors++;
          $display("ERROR cycle %0d: BVALID with no write presented", cycle);
        end else begin
          bit [1:0] expect_b;
          expect_b = b_expect_q.pop_front();
          writes_checked++;
          if (axil.bresp !== expect_b) begin
            errors++;
            $display("ERROR cycle %0d: BRESP %0d expect %0d", cycle, axil.bresp, expect_b);
          end
        end
      end
      if (axil.rvalid && axil.rready && rst_n) begin
        if (r_expect_data_q.size() == 0) begin
          errors++;
          $display("ERROR cycle %0d: RVALID with no read", cycle);
        end else begin
          bit [31:0] expect_r;
          bit [ 1:0] expect_rr;
          expect_r  = r_expect_data_q.pop_front();
          expect_rr = r_expect_resp_q.pop_front();
          reads_checked++;
          if (axil.rdata !== expect_r || axil.rresp !== expect_rr) begin
            errors++;
            $display("ERROR cycle %0d: read data %h resp %0d expect %h resp %0d (offset %h)", cycle,
                     axil.rdata, axil.rresp, expect_r, expect_rr, rd_addr_capture);
          end
        end
      end
      // stream sink
      if (o_axis_tvalid && tready && rst_n) begin
        beat_acc[BEAT_W*beat_idx+:BEAT_W] = o_axis_tdata;
        if (rate_window) rate_beats++;
        if (beat_idx == BEATS - 1) begin
          beat_idx = 0;
          stream_q.push_back(record_t'(beat_acc));
          sink_record(record_t'(beat_acc));
        end else beat_idx++;
      end
      if (rate_window) rate_cycles++;
    end
    // the model steps over this cycle
    model.step(rst_n, to_asserted(z80.level), tready, wr_present, wr_presented, wr_resp, rec_written,
               written);
    if (!rst_n) begin
      model_live = 1;
      b_expect_q.delete();
      r_expect_data_q.delete();
      r_expect_resp_q.delete();
      aw_done = 0;
      w_done = 0;
      wr_present = 0;
      rd_present = 0;
      beat_idx = 0;
      seq_known = 0;
    end else begin
      if (wr_present) b_expect_q.push_back(wr_resp);
      // handshakes of this cycle: the write is presented in the next
      wr_present = 0;
      rd_present = 0;
      if (axil.awvalid && axil.awready) begin
        aw_done = 1;
        wr_capture.addr = axil.awaddr[7:0];
        wr_capture.high_addr = |(axil.awaddr[AXIL_ADDR_W-1:0] >> 8);
      end
      if (axil.wvalid && axil.wready) begin
        w_done = 1;
        wr_capture.data = axil.wdata;
        wr_capture.strb = axil.wstrb;
      end
      if (aw_done && w_done) begin
        wr_present = 1;
        wr_presented = wr_capture;
        aw_done = 0;
        w_done = 0;
      end
      if (axil.arvalid && axil.arready) begin
        rd_present = 1;
        rd_addr_capture = axil.araddr;
      end
    end
    // sink TREADY for the next cycle
    tready <= !tready_hold_low && (rng.urange(0, 999) < tready_permille);
  end

  // stream records: SEQ continuity and the check against the Z80 model's log
  function automatic void sink_record(record_t value);
    bus_cycle_t entry;
    records_out++;
    if (value.epoch) epoch_seen++;
    if (value.trigger) trigger_recs++;
    if (seq_known && value.seq != seq_next) seq_gaps++;
    seq_next  = value.seq + 1;
    seq_known = 1;
    if (value.kind == KIND_STATE) changed_seen |= value.info[INFO_CHANGED_LSB+:NUM_STATE];
    if (!bfm_check || value.kind != KIND_BUS) return;
    while (bfm_skip_refresh && cpu.log_q.size() != 0 && cpu.log_q[0].ctype == TYPE_REFRESH)
    void'(cpu.log_q.pop_front());
    if (cpu.log_q.size() == 0) begin
      bfm_false++;
      $display("ERROR: decoded a cycle the Z80 model did not drive: type %0d addr %h", value.ctype,
               value.info[15:0]);
      return;
    end
    entry = cpu.log_q.pop_front();
    if (value.ctype != entry.ctype || value.info[INFO_ADDR_LSB+:ADDR_W] != entry.addr ||
        (entry.check_data && value.info[INFO_DATA_LSB+:DATA_W] != entry.data) ||
        value.info[INFO_TSTATES_LSB+:COUNT8_W] != entry.t_states || value.waits != entry.waits ||
        value.busak != entry.busak) begin
      bfm_false++;
      bfm_missed++;
      if (bfm_false < 10)
        $display(
            "ERROR: record type %0d addr %h data %h T %0d W %0d busak %b; Z80 drove type %0d addr %h data %h T %0d W %0d busak %b",
            value.ctype,
            value.info[15:0],
            value.info[23:16],
            value.info[31:24],
            value.waits,
            value.busak,
            entry.ctype,
            entry.addr,
            entry.data,
            entry.t_states,
            entry.waits,
            entry.busak
        );
    end else bfm_matched++;
  endfunction

  // -------------------------------------------------------------------------------------------
  // helpers
  // -------------------------------------------------------------------------------------------
  // a write checked by the model (the response it predicts); `expect_resp` as the test intends it
  task automatic reg_write(bit [7:0] offset, bit [31:0] value, bit [1:0] expect_resp = AXIL_OKAY,
                           bit [3:0] strb = 4'hF);
    master.write(32'(offset), value, expect_resp, strb);
  endtask

  task automatic reg_read(bit [7:0] offset, output bit [31:0] value);
    master.read(32'(offset), value);
  endtask

  task automatic cmd(bit [2:0] bits, bit [1:0] expect_resp = AXIL_OKAY);
    reg_write(REG_CMD, 32'(bits), expect_resp);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_z80_t(int unsigned count);
    #(count * 2 * cpu.half_ps);
  endtask

  // wait until the FIFO and the stream buffer are empty (TREADY released)
  task automatic drain();
    int unsigned guard;
    tready_hold_low = 0;
    guard = 0;
    while ((model.rec.stored != 0 || model.rec.tvalid() || model.rec.rd_inflight) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(10);
  endtask

  // read every register once: the model checks each value
  task automatic read_all();
    bit [31:0] value;
    bit [ 1:0] resp;
    for (int offset = 0; offset < 256; offset += 4) master.read_resp(32'(offset), value, resp);
  endtask

  // keep every cycle type and state records, no windows
  task automatic keep_all();
    reg_write(REG_FILTER_CFG, 32'h0000_01FF);
  endtask

  // the Z80 out of reset (1) or held in reset (0): the quiet bus for configuration and draining
  task automatic z80_run(bit run);
    cpu.set_reset(run);
  endtask

  task automatic board_events(int unsigned count, bit with_dma, bit with_halt);
    for (int k = 0; k < int'(count); k++) begin
      wait_z80_t(rng.urange(40, 120));
      case (rng.urange(
          0, 3
      ))
        0: cpu.raise_int();
        1: cpu.pulse_nmi();
        2:
        if (with_dma) begin
          cpu.dma_cycles = rng.urange(0, 3);
          cpu.busrq = 1;
          wait_z80_t(rng.urange(10, 30));
          cpu.busrq = 0;
        end
        default: ;
      endcase
    end
  endtask

  task automatic report_targets(bit expect_bfm);
    $display(
        "records out %0d, Z80 cycles driven %0d (FETCH %0d MEM_RD %0d MEM_WR %0d IO_RD %0d IO_WR %0d INTA %0d REFRESH %0d OTHER %0d)",
        records_out, cpu.cycles_driven, cpu.type_count[0], cpu.type_count[1], cpu.type_count[2],
        cpu.type_count[3], cpu.type_count[4], cpu.type_count[5], cpu.type_count[6], cpu.type_count[7]);
    $display(
        "glitches %0d, CLK ringing %0d, faults %0d, drops %0d, TREADY stalls %0d, buffer full %0d, reads %0d, writes %0d",
        cpu.glitches, cpu.rings, cpu.faults, model.rec.drops_seen, model.rec.stalls_seen,
        model.rec.buf_full_seen, reads_checked, writes_checked);
    if (expect_bfm) begin
      // refresh cycles the default TYPE_KEEP drops are not expected on the stream
      if (bfm_skip_refresh) foreach (cpu.log_q[k]) if (cpu.log_q[k].ctype != TYPE_REFRESH) bfm_missed++;
      if (!bfm_skip_refresh) bfm_missed += cpu.log_q.size();
      $display("TARGET busdec_missed_cycles %0d (required 0) of %0d, CLK %0d.%0d MHz, FILTER_LEN %0d",
               bfm_missed, bfm_matched + bfm_missed, 5_000_000 / cpu.half_ps / 10,
               (5_000_000 / cpu.half_ps) % 10, FILTER_LEN);
      $display("TARGET busdec_false_cycles %0d (required 0)", bfm_false);
      if (bfm_missed != 0 || bfm_false != 0) errors++;
      if (bfm_matched == 0) begin
        $display("ERROR: no cycle matched against the Z80 model");
        errors++;
      end
    end
    if (model.latency_count != 0) begin
      $display("TARGET busdec_record_latency %0d cycles max over %0d records (required at most %0d)",
               model.latency_max, model.latency_count, LATENCY_TARGET);
      if (model.latency_max > LATENCY_TARGET) errors++;
    end
  endtask

  task automatic finish();
    errors += master.errors;
    if (reads_checked == 0 || writes_checked == 0) begin
      $display("ERROR: no register access checked");
      errors++;
    end
    finish_verdict(errors, checks);
  endtask

  // -------------------------------------------------------------------------------------------
  // tests
  // -------------------------------------------------------------------------------------------
  // every cycle type from the program, interrupts, NMI, bus requests and HALT, at one CLK frequency
  task automatic test_cycles(int unsigned mhz_x10, bit keep_refresh);
    cpu.set_clock(mhz_x10);
    if (keep_refresh) keep_all();
    bfm_check = 1;
    bfm_skip_refresh = !keep_refresh;
    cmd(3'b001);
    cpu.plant_halt();
    z80_run(1);
    board_events(24, 1, 1);
    wait_z80_t(200);
    z80_run(0);
    wait_z80_t(20);
    drain();
    read_all();
    cmd(3'b010);
    report_targets(1);
    // state records for HALT, BUSAK, RESET, INT and NMI changes on the stream
    if (changed_seen[ST_NMI:ST_HALT] != '1) begin
      $display("ERROR: state records changed only %b of HALT, BUSAK, RESET, INT, NMI", changed_seen);
      errors++;
    end
    foreach (cpu.type_count[y])
      if (y != TYPE_OTHER && cpu.type_count[y] == 0) begin
        $display("ERROR: the Z80 model drove no cycle of type %0d", y);
        errors++;
      end
  endtask

  task automatic random_windows();
    for (int i = 0; i < NUM_WIN; i++) begin
      bit [15:0] low;
      bit [15:0] high;
      low  = rng.chance(50) ? 16'(rng.urange(0, 16'h00FF)) : 16'(rng.rnd32());
      high = low + 16'(rng.urange(0, 16'h4000));
      if (high < low) high = 16'hFFFF;
      // disabled first, so that no intermediate LOW/HIGH pair is refused
      reg_write(REG_WIN_BASE + 8'(i * WIN_STRIDE) + WIN_CFG_OFS, 32'h0);
      reg_write(REG_WIN_BASE + 8'(i * WIN_STRIDE) + WIN_LOW_OFS, 32'(low));
      reg_write(REG_WIN_BASE + 8'(i * WIN_STRIDE) + WIN_HIGH_OFS, 32'(high));
      reg_write(REG_WIN_BASE + 8'(i * WIN_STRIDE) + WIN_CFG_OFS, {
                16'h0, rng.chance(50) ? 8'hFF : 8'(rng.rnd32()), 6'h0, rng.chance(40), rng.chance(70)});
    end
  endtask

  // filters and trace modes: every mode with random windows, trigger masks and pass counts
  task automatic test_trace(int unsigned mode, bit windows, int unsigned runs);
    bit [31:0] value;
    cpu.set_clock(rng.chance(50) ? 40 : 80);
    z80_run(0);
    for (int run = 0; run < int'(runs); run++) begin
      reg_write(REG_TRACE_CFG, 32'(mode));
      reg_write(REG_POST_COUNT, 32'(rng.urange(0, 40)));
      reg_write(REG_FILTER_CFG, {23'h0, rng.chance(60), rng.chance(40) ? 8'hFF : TYPE_KEEP_RESET});
      if (windows) random_windows();
      reg_write(REG_TRIG_TYPES, rng.chance(50) ? 32'h1 : 32'(rng.rnd32() & 32'hFF));
      reg_write(REG_TRIG_ADDR, {16'hFFC0, 16'h0000 + 16'(rng.urange(0, 1)) * 16'h0040});
      reg_write(REG_TRIG_DATA, {16'h0, 8'h00, 8'(rng.rnd32())});
      reg_write(REG_TRIG_COUNT, 32'(rng.urange(0, 5)));
      reg_write(REG_IRQ_ENABLE, 32'h3F);
      cmd(3'b001);
      // configuration while tracing is refused
      reg_write(REG_TRACE_CFG, 32'(mode), AXIL_SLVERR);
      reg_write(REG_WIN_BASE, 32'h0, AXIL_SLVERR);
      cmd(3'b001, AXIL_SLVERR);
      z80_run(1);
      board_events(4, 0, 0);
      wait_z80_t(rng.urange(150, 400));
      z80_run(0);
      wait_z80_t(10);
      drain();
      read_all();
      reg_read(REG_STATUS, value);
      cmd(3'b010);
      wait_cycles(20);
      reg_write(REG_EVENTS, 32'h3F);
      reg_write(REG_WIN_BASE + WIN_CFG_OFS, 32'h0);
      reg_write(REG_WIN_BASE + WIN_STRIDE + WIN_CFG_OFS, 32'h0);
      reg_write(REG_WIN_BASE + 2 * WIN_STRIDE + WIN_CFG_OFS, 32'h0);
      reg_write(REG_WIN_BASE + 3 * WIN_STRIDE + WIN_CFG_OFS, 32'h0);
    end
    report_targets(0);
    if (model.flt.last_trigger == 0 && trigger_recs == 0) begin
      $display("ERROR: no trigger record in %0d runs", runs);
      errors++;
    end
  endtask

  // a faulty board: every protocol violation at chosen cycles, and the clock stopping
  task automatic test_violations();
    bit [31:0] value;
    fault_e kinds[] = '{FAULT_RD_WR, FAULT_REQ_BOTH, FAULT_NO_CLK, FAULT_WDATA};
    cpu.set_clock(40);
    keep_all();
    reg_write(REG_TIMEOUT, 32'd3000);
    reg_write(REG_IRQ_ENABLE, 32'h0A);
    cmd(3'b001);
    z80_run(1);
    for (int k = 0; k < 16; k++) begin
      wait_z80_t(rng.urange(20, 60));
      cpu.fault_next = kinds[k%4];
      if (k % 5 == 4) cpu.clkstop_ps = 64'd2500 * rng.urange(3200, 5000);
    end
    wait_z80_t(60);
    z80_run(0);
    wait_z80_t(10);
    drain();
    read_all();
    for (int k = 0; k < NUM_CAUSES; k++) begin
      reg_read(REG_VIOL_BASE + 8'(4 * k), value);
      if (value == 0) begin
        $display("ERROR: VIOL_COUNT(%0d) is 0 after the faulty board's run", k);
        errors++;
      end
    end
    reg_write(REG_VIOL_CAUSES, 32'h1F);
    reg_write(REG_EVENTS, 32'h3F);
    cmd(3'b110);
    wait_cycles(10);
    read_all();
    report_targets(0);
  endtask

  // CLK stops for TIMEOUT cycles and restarts: CLOCK_STOPPED, state records, a small TIMEOUT
  task automatic test_clock_stop();
    cpu.set_clock(200);
    keep_all();
    reg_write(REG_TIMEOUT, 32'd0, AXIL_SLVERR);
    reg_write(REG_TIMEOUT, 32'd200);
    reg_write(REG_IRQ_ENABLE, 32'h08);
    cmd(3'b001);
    z80_run(1);
    for (int k = 0; k < 6; k++) begin
      wait_z80_t(rng.urange(10, 40));
      cpu.clkstop_ps = 64'd2500 * (k % 2 == 0 ? rng.urange(150, 199) : rng.urange(200, 600));
    end
    wait_z80_t(50);
    z80_run(0);
    wait_z80_t(10);
    drain();
    read_all();
    report_targets(0);
    if (model.cyc.viol_count[CAUSE_CLOCK_STOP] == 0 || !changed_seen[ST_CLKSTOP]) begin
      $display("ERROR: no CLOCK_STOP detection");
      errors++;
    end
  endtask

  // the timestamp loaded just below 2^32: records on both sides of the wrap, EPOCH set after it
  task automatic test_ts_wrap();
    cpu.set_clock(80);
    keep_all();
    reg_write(REG_TIMESTAMP, 32'hFFFF_FFFF - 32'd20000);
    cmd(3'b001);
    reg_write(REG_TIMESTAMP, 32'h0, AXIL_SLVERR);
    z80_run(1);
    wait_z80_t(400);
    z80_run(0);
    wait_z80_t(10);
    drain();
    read_all();
    cmd(3'b010);
    report_targets(0);
    if (epoch_seen == 0 || epoch_seen == records_out) begin
      $display("ERROR: no records on both sides of the timestamp wrap (%0d of %0d with EPOCH)", epoch_seen,
               records_out);
      errors++;
    end
  endtask

  // TREADY held low: the FIFO fills, further records are dropped and counted, the stream resumes in order
  task automatic test_fifo_full();
    bit [31:0] value;
    cpu.set_clock(200);
    keep_all();
    reg_write(REG_IRQ_ENABLE, 32'h04);
    tready_hold_low = 1;
    cmd(3'b001);
    z80_run(1);
    while (model.rec.drops_seen < 50) wait_z80_t(10);
    // back-pressure released and applied again while the FIFO wraps
    tready_hold_low = 0;
    wait_z80_t(40);
    tready_hold_low = 1;
    wait_z80_t(200);
    reg_read(REG_STATUS, value);
    reg_read(REG_DROPPED_COUNT, value);
    z80_run(0);
    wait_z80_t(10);
    drain();
    read_all();
    report_targets(0);
    if (model.rec.drops_seen == 0 || seq_gaps == 0) begin
      $display("ERROR: no drop (%0d) or no SEQ gap on the stream (%0d)", model.rec.drops_seen, seq_gaps);
      errors++;
    end
    cmd(3'b100);
    wait_cycles(5);
    reg_read(REG_DROPPED_COUNT, value);
  endtask

  // one beat per core cycle while TREADY is high: a backlog drained with TREADY always high
  task automatic test_stream_rate();
    cpu.set_clock(200);
    keep_all();
    tready_hold_low = 1;
    cmd(3'b001);
    z80_run(1);
    while (model.rec.stored < 200) wait_z80_t(4);
    z80_run(0);
    wait_z80_t(20);
    // count from the first handshake to the last beat of the backlog
    tready_permille = 1000;
    tready_hold_low = 0;
    @(posedge clk);
    while (!(o_axis_tvalid && tready)) @(posedge clk);
    rate_window = 1;
    while (model.rec.stored != 0 || model.rec.tvalid()) @(posedge clk);
    rate_window = 0;
    drain();
    read_all();
    $display(
        "TARGET busdec_stream_beats_per_cycle %0d/%0d beats in cycles (required 1 per cycle with TREADY high)",
        rate_beats, rate_cycles);
    if (rate_beats == 0 || rate_beats + 1 < rate_cycles) errors++;
    report_targets(0);
  endtask

  // bad input at the register port
  task automatic test_bad_access();
    bit [31:0] value;
    bit [1:0] resp;
    bit [7:0] offs[] = '{8'h4C, 8'h5C, 8'h6C, 8'h7C, 8'h8C, 8'hC4, 8'hF0, 8'hFC};
    bit [7:0] ro[] = '{REG_ID, REG_PARAMS, REG_STATUS, REG_TRIG_MATCHES, REG_DROPPED_COUNT};
    // unmapped offsets, read and write
    foreach (offs[k]) begin
      master.read_check(32'(offs[k]), 32'h0, 32'hFFFF_FFFF, AXIL_SLVERR);
      reg_write(offs[k], 32'h1234_5678, AXIL_SLVERR);
    end
    if (AXIL_ADDR_W > 8) begin
      master.read_check(32'h100, 32'h0, 32'hFFFF_FFFF, AXIL_SLVERR);
      master.write(32'h100 + 32'(REG_TRACE_CFG), 32'h1, AXIL_SLVERR);
      master.write(32'h100 + 32'(REG_IRQ_ENABLE), 32'h1, AXIL_SLVERR);
    end
    // read-only registers
    foreach (ro[k]) begin
      reg_write(ro[k], 32'hFFFF_FFFF, AXIL_SLVERR);
    end
    reg_write(REG_CYCLE_BASE + 8'd8, 32'h1, AXIL_SLVERR);
    reg_write(REG_VIOL_BASE + 8'd4, 32'h1, AXIL_SLVERR);
    master.read_check(32'(REG_ID), ID_VALUE);
    // illegal values
    reg_write(REG_TRACE_CFG, 32'h3, AXIL_SLVERR);
    reg_write(REG_TIMEOUT, 32'h0, AXIL_SLVERR);
    reg_write(REG_TIMEOUT, 32'hFFFF_0000, AXIL_SLVERR);  // low half 0 after the merge
    // windows with LOW above HIGH
    reg_write(REG_WIN_BASE + WIN_LOW_OFS, 32'h8000);
    reg_write(REG_WIN_BASE + WIN_HIGH_OFS, 32'h7FFF);
    reg_write(REG_WIN_BASE + WIN_CFG_OFS, 32'h0000_FF01, AXIL_SLVERR);
    reg_write(REG_WIN_BASE + WIN_HIGH_OFS, 32'h9000);
    reg_write(REG_WIN_BASE + WIN_CFG_OFS, 32'h0000_FF01);
    reg_write(REG_WIN_BASE + WIN_LOW_OFS, 32'h9001, AXIL_SLVERR);
    reg_write(REG_WIN_BASE + WIN_HIGH_OFS, 32'h7FFF, AXIL_SLVERR);
    reg_write(REG_WIN_BASE + WIN_HIGH_OFS, 32'h0000_0080, AXIL_SLVERR,
              4'b0010);  // merged 0x8090 >= LOW: fine?
    reg_write(REG_WIN_BASE + WIN_CFG_OFS, 32'h0);
    // byte strobes
    reg_write(REG_TRIG_ADDR, 32'hAABB_CCDD, AXIL_OKAY, 4'b0101);
    master.read_check(32'(REG_TRIG_ADDR), 32'h00BB_00DD);
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, AXIL_OKAY, 4'b0001);
    master.read_check(32'(REG_IRQ_ENABLE), 32'h3F);
    // START while tracing, START with STOP, CMD without byte 0
    cmd(3'b011, AXIL_SLVERR);
    cmd(3'b001);
    cmd(3'b001, AXIL_SLVERR);
    reg_write(REG_POST_COUNT, 32'h5, AXIL_SLVERR);
    reg_write(REG_TIMESTAMP, 32'h5, AXIL_SLVERR);
    reg_write(REG_CMD, 32'h0000_0200, AXIL_OKAY, 4'b0010);
    master.read_check(32'(REG_CMD), 32'h0);
    cmd(3'b010);
    cmd(3'b010);  // STOP while IDLE: accepted, no effect
    wait_cycles(10);
    read_all();
    // the same while the Z80 runs and the trace is going
    cpu.set_clock(200);
    cmd(3'b001);
    z80_run(1);
    for (int k = 0; k < 40; k++) begin
      master.write_resp(32'(rng.urange(0, 255) & 32'hFC), rng.rnd32(), 4'(rng.urange(0, 15)), resp);
      master.read_resp(32'(rng.urange(0, 255)), value, resp);
    end
    z80_run(0);
    drain();
    cmd(3'b010);
    read_all();
    report_targets(0);
    if (model.refused_writes == 0) errors++;
  endtask

  // reset of the block during operation: FIFO, stream, trace and counters back to reset
  task automatic test_reset_op();
    cpu.set_clock(80);
    for (int run = 0; run < 4; run++) begin
      keep_all();
      reg_write(REG_TRACE_CFG, 32'(run % 3));
      reg_write(REG_TRIG_TYPES, 32'h01);
      cmd(3'b001);
      z80_run(1);
      tready_hold_low = (run % 2 == 1);
      wait_z80_t(rng.urange(60, 300));
      // reset in the middle of traffic, with a write and a read in flight
      fork
        begin
          bit [31:0] value;
          master.read_resp(32'(REG_STATUS), value, rng_dummy);
        end
      join_none
      wait_cycles(rng.urange(0, 3));
      rst_n <= 1'b0;
      master.abort();
      wait_cycles(rng.urange(1, 6));
      master.abort();
      rst_n <= 1'b1;
      wait_cycles(2);
      tready_hold_low = 0;
      read_all();
      wait_z80_t(rng.urange(30, 100));
      z80_run(0);
      wait_z80_t(5);
      drain();
      cmd(3'b010);
      read_all();
    end
    report_targets(0);
  endtask
  bit [1:0] rng_dummy;

  // RFSH next to a fetch's MREQ rise (Cycle decoder: M1 comes before RFSH). Reset values, TRACE_CFG ALWAYS,
  // CLK 20 MHz: an opcode fetch of 0x3E at 0x0100 and a memory read of 0x55 at 0x0101, with RFSH low from one
  // sample before MREQ's rise, or from one sample after it with a FILTER_LEN-1 sample MREQ glitch in that
  // sample. The stream holds the fetch (T_STATES 2) and the read, the refresh dropped by TYPE_KEEP; one of
  // each counted.
  task automatic test_rfsh_order(bit mreq_glitch);
    bit [31:0] count_fetch;
    bit [31:0] count_refresh;
    bit        stream_ok;
    int        data_offset;
    // the Z80 model, held in reset since the start, stops; no injected glitch or ringing from here on
    cpu.glitch_per_half = 0;
    cpu.ring_percent = 0;
    cpu.stop_cpu = 1;
    wait_z80_t(3);
    cpu.set_clock(200);
    cpu.set_reset(1);
    wait_cycles(20);
    bfm_check = 1;
    bfm_skip_refresh = 1;
    reg_write(REG_TRACE_CFG, 32'(MODE_ALWAYS));
    // +data_offset: DATA_OFFSET other than its reset value (the data condition of Z80 bus timing)
    if ($value$plusargs("data_offset=%d", data_offset)) reg_write(REG_DATA_OFFSET, 32'(data_offset));
    cmd(3'b001);
    cpu.fetch_read_rfsh_order(mreq_glitch);
    wait_cycles(20);
    cmd(3'b010);
    drain();
    read_all();
    reg_read(REG_CYCLE_BASE + 8'(4 * TYPE_FETCH), count_fetch);
    reg_read(REG_CYCLE_BASE + 8'(4 * TYPE_REFRESH), count_refresh);
    $display("CYCLE_COUNT FETCH %0d REFRESH %0d, %0d records on the stream", count_fetch, count_refresh,
             stream_q.size());
    if (count_fetch != 1 || count_refresh != 1) begin
      $display("ERROR: CYCLE_COUNT FETCH %0d REFRESH %0d, expected 1 and 1", count_fetch, count_refresh);
      errors++;
    end
    stream_ok = stream_q.size() == 2;
    if (stream_ok) begin
      stream_ok = stream_q[0].kind == KIND_BUS && stream_q[0].ctype == TYPE_FETCH &&
          stream_q[0].info[INFO_ADDR_LSB+:ADDR_W] == 16'h0100 &&
          stream_q[0].info[INFO_DATA_LSB+:DATA_W] == 8'h3E &&
          stream_q[0].info[INFO_TSTATES_LSB+:COUNT8_W] == 8'd2 && stream_q[1].kind == KIND_BUS &&
          stream_q[1].ctype == TYPE_MEM_RD && stream_q[1].info[INFO_ADDR_LSB+:ADDR_W] == 16'h0101 &&
          stream_q[1].info[INFO_DATA_LSB+:DATA_W] == 8'h55 &&
          stream_q[1].info[INFO_TSTATES_LSB+:COUNT8_W] == 8'd2;
    end
    if (!stream_ok) begin
      $display(
          "ERROR: the stream is not the fetch of 3E at 0100 and the read of 55 at 0101 (T_STATES 2 each)");
      foreach (stream_q[k]) begin
        $display("  record kind %0d type %0d addr %h data %h T %0d", stream_q[k].kind, stream_q[k].ctype,
                 stream_q[k].info[INFO_ADDR_LSB+:ADDR_W], stream_q[k].info[INFO_DATA_LSB+:DATA_W],
                 stream_q[k].info[INFO_TSTATES_LSB+:COUNT8_W]);
      end
      errors++;
    end
    report_targets(1);
  endtask

  // everything random: clock, configuration, board events, faults, back-pressure
  task automatic test_random();
    int unsigned clocks[] = '{25, 40, 80, 200};
    for (int run = 0; run < 3; run++) begin
      cpu.set_clock(clocks[rng.urange(0, 3)]);
      reg_write(REG_DATA_OFFSET, 32'(rng.urange(0, 15)));
      reg_write(REG_TIMEOUT, 32'(rng.urange(400, 5000)));
      reg_write(REG_TRACE_CFG, 32'(rng.urange(0, 2)));
      reg_write(REG_POST_COUNT, 32'(rng.urange(0, 100)));
      reg_write(REG_FILTER_CFG, rng.rnd32() & 32'h1FF);
      random_windows();
      reg_write(REG_TRIG_TYPES, rng.rnd32() & 32'hFF);
      reg_write(REG_TRIG_ADDR, {16'(rng.rnd32() & rng.rnd32()), 16'(rng.rnd32())});
      reg_write(REG_TRIG_DATA, rng.rnd32() & 32'hFFFF);
      reg_write(REG_TRIG_COUNT, 32'(rng.urange(0, 8)));
      reg_write(REG_IRQ_ENABLE, rng.rnd32());
      tready_permille = rng.urange(100, 1000);
      cmd(3'b001);
      z80_run(1);
      for (int k = 0; k < 8; k++) begin
        wait_z80_t(rng.urange(30, 90));
        if (rng.chance(30) && cpu.half_ps >= 50000) cpu.fault_next = fault_e'(rng.urange(1, 4));
        if (rng.chance(20)) cpu.raise_int();
        if (rng.chance(20)) cpu.pulse_nmi();
        if (rng.chance(10)) tready_hold_low = !tready_hold_low;
      end
      z80_run(0);
      wait_z80_t(10);
      drain();
      read_all();
      cmd(3'b110);
      wait_cycles(20);
    end
    report_targets(0);
  endtask

  initial begin
    int unsigned mhz_x10;
    test_name = test_arg("cycles_4m");
    seed = seed_arg();
    rng = new(64'h0BD7_0000_0000_0007 ^ longint'(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    model_live = 0;
    tready_permille = 600;
    tready_hold_low = 0;
    beat_idx = 0;
    records_out = 0;
    epoch_seen = 0;
    trigger_recs = 0;
    seq_gaps = 0;
    seq_known = 0;
    changed_seen = 0;
    aw_done = 0;
    w_done = 0;
    wr_present = 0;
    rd_present = 0;
    reads_checked = 0;
    writes_checked = 0;
    bfm_check = 0;
    bfm_skip_refresh = 0;
    bfm_matched = 0;
    bfm_false = 0;
    bfm_missed = 0;
    rate_window = 0;
    rate_cycles = 0;
    rate_beats = 0;
    model = new(FILTER_LEN);
    cpu = new(z80, seed, FILTER_LEN, 40);
    cpu.reset_line = 0;
    cpu.idle_levels();
    master = new(axil, seed);
    rst_n  = 1'b0;
    tready = 1'b0;
    master.start();
    fork
      cpu.run();
      cpu.glitch_loop();
    join_none
    wait_cycles(6);
    master.abort();
    rst_n <= 1'b1;
    wait_cycles(4);
    case (test_name)
      "cycles_2m5": test_cycles(25, 1);
      "cycles_4m": test_cycles(40, 1);
      "cycles_8m": test_cycles(80, 1);
      "cycles_20m": test_cycles(200, 1);
      "refresh_default": test_cycles(80, 0);
      "always": test_trace(MODE_ALWAYS, 0, 3);
      "windows": test_trace(MODE_ALWAYS, 1, 5);
      "at_trigger": test_trace(MODE_AT_TRIG, 1, 4);
      "stop_after": test_trace(MODE_STOP_AFT, 1, 4);
      "violations": test_violations();
      "clock_stop": test_clock_stop();
      "ts_wrap": test_ts_wrap();
      "fifo_full": test_fifo_full();
      "stream_rate": test_stream_rate();
      "bad_access": test_bad_access();
      "reset_op": test_reset_op();
      "random": test_random();
      "rfsh_early": test_rfsh_order(0);
      "rfsh_glitch": test_rfsh_order(1);
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    finish();
  end

endmodule
