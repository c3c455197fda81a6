// Capture ring + SRAM + stream readout wired as in the top level, with a stand-in for the monitor's arm,
// trigger and end handling, an AXI4-Stream sink, and checks of every port against the reference model.
module cs_env
  import km_pkg::*;
  import cs_model_pkg::*;
  import km_bench_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input  logic        i_clk,
    output bit          o_finished,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned DONE_MAX = 3;  // cycles from the end of a capture to o_done, at most
  localparam int unsigned PHASE_LIMIT = 40000;  // cycles a scenario phase may take

  // ----------------------------------------------------------------------------------------------
  // DUT: capture controller, RAM wrapper and readout, connected like the top level
  // ----------------------------------------------------------------------------------------------
  logic                         rst_n;
  logic                         run_start;
  logic                         armed;
  logic                         trigger;
  logic                         timeout;
  logic                         disarm;
  logic        [          15:0] pre_trig;
  logic        [POST_LEN_W-1:0] post_len;
  logic                         rec_valid;
  logic        [  RECORD_W-1:0] record;
  logic                         rd_req;
  logic                         rd_grant;
  logic                         rd_avail;
  logic                         ram_ce;
  logic                         ram_we;
  logic        [    ADDR_W-1:0] ram_addr;
  logic        [  RECORD_W-1:0] ram_wdata;
  logic        [  RECORD_W-1:0] ram_rdata;
  logic                         cap_triggered;
  logic                         cap_capturing;
  logic                         cap_done;
  logic                         cap_done_pulse;
  end_reason_e                  cap_end_reason;
  logic        [          15:0] cap_pre_count;
  logic        [POST_LEN_W-1:0] cap_post_count;
  logic                         axis_tvalid;
  logic                         axis_tready;
  logic        [          31:0] axis_tdata;
  logic                         axis_tlast;
  logic                         readout_busy;

  km_capture_ctrl #(
      .DEPTH(DEPTH)
  ) u_capture (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_run_start (run_start),
      .i_armed     (armed),
      .i_trigger   (trigger),
      .i_timeout   (timeout),
      .i_disarm    (disarm),
      .i_pre_trig  (pre_trig),
      .i_post_len  (post_len),
      .i_rec_valid (rec_valid),
      .i_record    (record),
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
      .i_rst_n      (rst_n),
      .i_run_start  (run_start),
      .i_triggered  (cap_triggered),
      .i_done       (cap_done),
      .i_rd_avail   (rd_avail),
      .o_rd_req     (rd_req),
      .i_rd_grant   (rd_grant),
      .i_rd_data    (ram_rdata),
      .o_axis_tvalid(axis_tvalid),
      .i_axis_tready(axis_tready),
      .o_axis_tdata (axis_tdata),
      .o_axis_tlast (axis_tlast),
      .o_busy       (readout_busy)
  );

  // ----------------------------------------------------------------------------------------------
  // Bench state
  // ----------------------------------------------------------------------------------------------
  cs_model model;
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  bit checking;  // a reset has been applied, the model is valid
  bit prev_rst_n;
  km_xorshift rng;
  string test_name;
  int unsigned seed;
  mon_state_e mon_state;  // stand-in for the monitor: IDLE, ARMED, TRIGGERED
  int unsigned next_id;
  int unsigned tready_mode;  // 0 always high, 1 held low, 2 random
  int unsigned tready_pct;
  // per-run observations
  int unsigned run_cycle;  // the arm cycle of the current run
  int unsigned disarm_cycle;
  bit done_seen;
  int unsigned done_rise;
  bit tlast_seen;
  int unsigned tlast_cycle;
  int unsigned beat_idx;
  int unsigned beats_sent;
  int unsigned beat_cycle_q[$];
  bit run_has_write;
  logic [ADDR_W-1:0] last_waddr;
  bit prev_tvalid;
  bit prev_tready;
  logic [31:0] prev_tdata;
  bit prev_tlast;
  int unsigned addr_of[int unsigned];  // record id -> slot it was written to
  int unsigned fetch_q[$];  // record ids fetched, in order
  // coverage of the outcomes (reported, and required by the scenarios that aim at them)
  int unsigned cov_end[5];
  int unsigned cov_zero;
  int unsigned cov_reset_stream;
  int unsigned cov_wrap;
  bit scen_reset_done;

  function automatic void fail(string what);
    errors++;
    $error("[DEPTH %0d] cycle %0d: %s", DEPTH, cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic int unsigned id_of(bit [127:0] rec);
    return rec[ID_LSB+:32];
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Per-cycle checks, sampled at the rising edge (values of the cycle that ends there)
  // ----------------------------------------------------------------------------------------------
  task automatic check_reset_values();
    check(!axis_tvalid, "o_axis_tvalid high right after reset");
    check(!cap_triggered && !cap_done && !cap_done_pulse && !cap_capturing, "capture flags not reset");
    check(!readout_busy, "o_busy not reset");
    check(cap_end_reason == END_NONE && cap_pre_count == 0 && cap_post_count == 0,
          "capture results not reset");
    check(!rd_avail, "o_rd_avail not reset");
    check(!(ram_ce && ram_we), "RAM write right after reset");
  endtask

  task automatic check_outputs();
    bit trig_seen = model.triggered && cycle > model.trig_cycle;
    // o_triggered: from the cycle after the trigger until the next run_start
    check(cap_triggered == trig_seen, $sformatf("o_triggered %0b, expected %0b", cap_triggered, trig_seen));
    // o_done and its pulse
    if (model.phase == PH_ENDED) begin
      if (cap_done && !done_seen) begin
        done_seen = 1;
        done_rise = cycle;
        check(cycle > model.end_cycle && cycle - model.end_cycle <= DONE_MAX, $sformatf(
              "o_done rose %0d cycles after the end (cycle %0d)", cycle - model.end_cycle, model.end_cycle));
        check(cap_done_pulse, "o_done_pulse missing when o_done rises");
        check(cap_end_reason == model.end_reason || cap_end_reason == model.end_reason_alt, $sformatf(
              "END_REASON %0d, expected %0d", cap_end_reason, model.end_reason));
        check(cap_pre_count == model.pre_kept, $sformatf(
              "PRE_COUNT %0d, expected %0d", cap_pre_count, model.pre_kept));
        check(cap_post_count == model.post_written, $sformatf(
              "POST_COUNT %0d, expected %0d", cap_post_count, model.post_written));
        check(rd_avail == (model.unread() > 0), $sformatf(
              "o_rd_avail %0b at o_done rise with %0d unread records", rd_avail, model.unread()));
        check(model.write_q.size() == 0, "o_done rose before every kept record was written");
        if (model.end_reason < 5) cov_end[model.end_reason]++;
        if (model.kept_q.size() == 0) cov_zero++;
      end else if (done_seen) begin
        check(cap_done, "o_done fell before the next run_start");
        check(!cap_done_pulse, "o_done_pulse longer than one cycle");
        check(cap_end_reason == model.end_reason || cap_end_reason == model.end_reason_alt,
              "END_REASON changed after the end");
        check(cap_pre_count == model.pre_kept && cap_post_count == model.post_written,
              "PRE_COUNT/POST_COUNT changed after the end");
      end else begin
        check(!cap_done_pulse, "o_done_pulse without o_done");
        check(cycle - model.end_cycle <= DONE_MAX, $sformatf(
              "o_done not high %0d cycles after the end in cycle %0d", DONE_MAX, model.end_cycle));
      end
    end else if (model.phase == PH_PRE || model.phase == PH_POST) begin
      if (cycle > run_cycle + 1) begin
        check(!cap_done && !cap_done_pulse, "o_done high during an open capture");
        check(cap_end_reason == END_NONE, "END_REASON not NONE during an open capture");
      end
      if (cycle > run_cycle + 2) check(cap_capturing, "o_capturing low during an open capture");
    end
    if (model.phase == PH_ENDED && cycle >= model.end_cycle + 2)
      check(!cap_capturing, "o_capturing high after the capture ended");
    if (model.phase == PH_DISARMED && cycle >= disarm_cycle + 2)
      check(!cap_capturing, "o_capturing high after DISARM");
    if (model.phase == PH_IDLE) check(!cap_capturing, "o_capturing high with no run");
    // readout busy: from the trigger until TLAST is accepted, or until a zero-record capture ends
    if (!trig_seen) begin
      check(!readout_busy, "o_busy high before the trigger");
    end else if (cycle >= model.trig_cycle + 2) begin
      bit expect_busy;
      if (tlast_seen) expect_busy = 0;
      else if (model.phase == PH_ENDED && model.kept_q.size() == 0 && done_seen && cycle > done_rise)
        expect_busy = 0;
      else expect_busy = 1;
      if (!(model.phase == PH_ENDED && model.kept_q.size() == 0 && done_seen && cycle == done_rise))
        check(readout_busy == expect_busy, $sformatf("o_busy %0b, expected %0b", readout_busy, expect_busy));
    end
    // the readout holds at most two records: the one it sends and one fetched ahead
    check(model.fetch_idx <= model.sent_idx + 2, $sformatf(
          "readout holds %0d records", model.fetch_idx - model.sent_idx));
  endtask

  // AXI4-Stream sink: stability, content, TLAST placement
  task automatic check_stream();
    bit [127:0] rec;
    bit last_of_capture;
    // during reset TVALID may drop at once (the AXI4-Stream rule for a reset master)
    if (prev_tvalid && !prev_tready && rst_n) begin
      check(axis_tvalid, "TVALID dropped before TREADY");
      check(axis_tdata == prev_tdata && axis_tlast == prev_tlast, "TDATA/TLAST changed while stalled");
    end
    if (axis_tvalid) begin
      if (!model.triggered || model.sent_idx >= model.kept_q.size()) begin
        fail($sformatf(
             "stream beat with no record to send (sent %0d of %0d)", model.sent_idx, model.kept_q.size()));
      end else begin
        rec = model.kept_q[model.sent_idx];
        checks++;
        if (axis_tdata !== rec[32*beat_idx+:32])
          fail($sformatf(
               "record %0d beat %0d: TDATA %h, expected %h",
               model.sent_idx,
               beat_idx,
               axis_tdata,
               rec[32*beat_idx+:32]
               ));
        last_of_capture = model.phase == PH_ENDED && model.sent_idx == model.kept_q.size() - 1;
        if (beat_idx != 3) check(!axis_tlast, $sformatf("TLAST on beat %0d", beat_idx));
        else if (axis_tlast) check(last_of_capture, "TLAST on a record that is not the capture's last");
        else
          check(model.sent_idx + 1 < model.kept_q.size(),
                "beat 3 without TLAST before another record was written");
        if (axis_tready) begin
          beat_cycle_q.push_back(cycle);
          beats_sent++;
          if (beat_idx == 3) begin
            beat_idx = 0;
            model.sent_idx++;
            if (axis_tlast) begin
              tlast_seen  = 1;
              tlast_cycle = cycle;
            end
          end else begin
            beat_idx++;
          end
        end
      end
    end
    prev_tvalid = axis_tvalid;
    prev_tready = axis_tready;
    prev_tdata  = axis_tdata;
    prev_tlast  = axis_tlast;
  endtask

  // SRAM port: writes in ring order with the expected data, never over an unread record; reads in order
  task automatic check_ram(bit grant_now, int unsigned fetched_before);
    bit [127:0] expected;
    int unsigned id;
    if (ram_ce && ram_we) begin
      if (model.phase == PH_DISARMED) begin
        // what happens to the ring after an untriggered disarm is not observable
      end else if (model.write_q.size() == 0) begin
        fail($sformatf("unexpected RAM write at slot %0d", ram_addr));
      end else begin
        expected = model.write_q.pop_front();
        id = id_of(expected);
        check(ram_wdata == expected, $sformatf("RAM write data %h, expected %h", ram_wdata, expected));
        check(model.write_cycle_q[0] + 1 >= cycle, "RAM write more than one cycle after its record");
        void'(model.write_cycle_q.pop_front());
        if (run_has_write)
          check(ram_addr == ADDR_W'(last_waddr + 1), $sformatf(
                "write at slot %0d does not follow slot %0d", ram_addr, last_waddr));
        run_has_write = 1;
        last_waddr = ram_addr;
        // no unread kept record may live in this slot
        for (int k = fetched_before; k < model.kept_q.size(); k++) begin
          int unsigned other = id_of(model.kept_q[k]);
          if (other != id && addr_of.exists(other) && addr_of[other] == ram_addr)
            fail($sformatf("record %0d overwrites unread record %0d in slot %0d", id, other, ram_addr));
        end
        addr_of[id] = ram_addr;
      end
    end
    if (grant_now) begin
      check(ram_ce && !ram_we, "o_rd_grant without a RAM read");
      if (fetched_before < model.kept_q.size()) begin
        id = id_of(model.kept_q[fetched_before]);
        check(addr_of.exists(id), "record fetched before it was written");
        if (addr_of.exists(id))
          check(ram_addr == addr_of[id], $sformatf(
                "read at slot %0d, the oldest unread record is in %0d", ram_addr, addr_of[id]));
      end
    end
    while (model.errs.size() > 0) fail(model.errs.pop_front());
  endtask

  always @(posedge i_clk) begin
    int unsigned fetched_before;
    cycle++;
    if (checking) begin
      if (!prev_rst_n) begin
        check_reset_values();
      end else begin
        check_outputs();
        check_stream();
      end
      fetched_before = model.fetch_idx;
      if (rst_n) model.step(cycle, run_start, armed, trigger, timeout, disarm, rec_valid, record, rd_grant);
      if (run_start && rst_n) begin
        run_cycle  = cycle;
        done_seen  = 0;
        tlast_seen = 0;
        beat_idx   = 0;
        beats_sent = 0;
        beat_cycle_q.delete();
        run_has_write = 0;
      end
      if (model.phase == PH_DISARMED && disarm && armed) disarm_cycle = cycle;
      if (prev_rst_n && rst_n) check_ram(rd_grant, fetched_before);
    end
    // stand-in for the monitor's state machine
    if (!rst_n) begin
      mon_state = MON_IDLE;
    end else begin
      case (mon_state)
        MON_IDLE: if (run_start) mon_state = MON_ARMED;
        MON_ARMED: begin
          if (disarm) mon_state = MON_IDLE;
          else if (trigger) mon_state = MON_TRIGGERED;
        end
        MON_TRIGGERED: if (cap_done_pulse) mon_state = MON_IDLE;
        default: mon_state = MON_IDLE;
      endcase
    end
    if (!rst_n) begin
      checking = 1;
      model.reset();
      done_seen = 0;
      tlast_seen = 0;
      beat_idx = 0;
      beats_sent = 0;
      run_has_write = 0;
      prev_tvalid = 0;
      fetch_q.delete();
    end
    prev_rst_n = rst_n;
  end

  // ----------------------------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------------------------
  always @(negedge i_clk) begin
    case (tready_mode)
      0: axis_tready = 1'b1;
      1: axis_tready = 1'b0;
      default: axis_tready = rng.chance(tready_pct);
    endcase
  end

  function automatic bit [127:0] new_record();
    bit [127:0] rec;
    for (int k = 0; k < 4; k++) rec[32*k+:32] = rng.rnd32();
    rec[ID_LSB+:32] = next_id;
    next_id++;
    rec[TRIGGER_BIT] = 1'b0;  // the comparator never sets it
    return rec;
  endfunction

  // One cycle of inputs; the monitor rules decide which requests take effect.
  task automatic tick(bit want_run_start, bit want_trigger, bit want_timeout, bit want_disarm,
                      bit want_record, bit reset_low);
    @(negedge i_clk);
    rst_n = !reset_low;
    run_start = want_run_start && mon_state == MON_IDLE && !reset_low;
    armed = mon_state != MON_IDLE;
    disarm = want_disarm;
    trigger = want_trigger && mon_state == MON_ARMED && !want_disarm;
    timeout = want_timeout;
    rec_valid = want_record;
    record = want_record ? new_record() : {4{rng.rnd32()}};
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick(0, 0, 0, 0, 0, 0);
  endtask

  task automatic do_reset(int unsigned cycles);
    repeat (cycles) tick(rng.chance(30), rng.chance(30), rng.chance(30), rng.chance(30), rng.chance(30), 1);
    model.pre_trig = pre_trig;
    model.post_len = post_len;
  endtask

  typedef struct {
    int unsigned pre_trig;
    int unsigned post_len;
    int unsigned n_pre;             // records presented before the trigger
    int unsigned gap_lo;            // idle cycles between records
    int unsigned gap_hi;
    bit          trig_first;        // trigger in the first armed cycle
    bit          trig_with_record;  // a record in the trigger cycle
    int unsigned end_mode;          // 0 natural, 1 timeout with the trigger, 2 timeout later, 3 disarm later,
                                    // 4 disarm before the trigger
    int unsigned end_after;         // post-trigger records before the timeout or disarm
    bit          end_with_record;   // a record in the cycle of the timeout or disarm
    int unsigned tready;            // 0 high, 1 low until the end, 2 random
    int unsigned tready_pct;
    int          reset_beats;       // reset after this many beats (-1: no reset)
    int unsigned noise;             // percent of armed cycles with a timeout pulse that must have no effect
  } scen_t;

  function automatic scen_t default_scen();
    scen_t sc;
    sc.pre_trig = DEPTH / 2;
    sc.post_len = DEPTH / 2;
    sc.n_pre = DEPTH;
    sc.gap_lo = 0;
    sc.gap_hi = 3;
    sc.trig_first = 0;
    sc.trig_with_record = 0;
    sc.end_mode = 0;
    sc.end_after = 0;
    sc.end_with_record = 0;
    sc.tready = 0;
    sc.tready_pct = 70;
    sc.reset_beats = -1;
    sc.noise = 0;
    return sc;
  endfunction

  // idle cycles then a record, with the ending requests placed as the scenario says
  task automatic present_records_until_idle(scen_t sc, int unsigned already);
    int unsigned post_presented = already;
    int unsigned guard = 0;
    bit ended_by_bench = 0;
    while (mon_state != MON_IDLE) begin
      int unsigned gap = rng.urange(sc.gap_lo, sc.gap_hi);
      bit end_now = 0;
      for (int unsigned n = 0; n < gap && mon_state != MON_IDLE; n++) begin
        if (!ended_by_bench && (sc.end_mode == 2 || sc.end_mode == 3) && post_presented >= sc.end_after &&
            !sc.end_with_record && rng.chance(
                50
            )) begin
          tick(0, 0, sc.end_mode == 2, sc.end_mode == 3, 0, 0);
          ended_by_bench = 1;
        end else begin
          tick(0, 0, 0, 0, 0, 0);
        end
        guard++;
      end
      if (mon_state == MON_IDLE) break;
      if (sc.reset_beats >= 0 && !scen_reset_done && beats_sent >= sc.reset_beats) begin
        if (axis_tvalid) cov_reset_stream++;
        scen_reset_done = 1;
        do_reset(rng.urange(1, 3));
        idle(3);
        return;
      end
      end_now = !ended_by_bench && (sc.end_mode == 2 || sc.end_mode == 3) && post_presented >= sc.end_after;
      if (end_now && !sc.end_with_record) begin
        tick(0, 0, sc.end_mode == 2, sc.end_mode == 3, 0, 0);
        ended_by_bench = 1;
      end else begin
        tick(0, 0, end_now && sc.end_mode == 2, end_now && sc.end_mode == 3, 1, 0);
        if (end_now) ended_by_bench = 1;
        post_presented++;
      end
      // once ended by DISARM, further DISARM pulses must not disturb anything
      guard++;
      if (guard > PHASE_LIMIT) begin
        fail("capture did not end");
        break;
      end
    end
  endtask

  task automatic wait_stream_drained(scen_t sc);
    int unsigned guard = 0;
    if (tready_mode == 1) begin
      tready_mode = 2;
      tready_pct  = 60;
    end
    while (readout_busy || axis_tvalid || (model.triggered && model.sent_idx < model.kept_q.size())) begin
      // stray records while idle must never be written
      tick(0, 0, 0, rng.chance(3), rng.chance(5), 0);
      if (sc.reset_beats >= 0 && !scen_reset_done && beats_sent >= sc.reset_beats) begin
        if (axis_tvalid) cov_reset_stream++;
        scen_reset_done = 1;
        do_reset(rng.urange(1, 3));
        idle(3);
        return;
      end
      guard++;
      if (guard > PHASE_LIMIT) begin
        fail($sformatf("stream did not drain: sent %0d of %0d records", model.sent_idx, model.kept_q.size()));
        return;
      end
    end
  endtask

  task automatic run_scenario(scen_t sc);
    int unsigned guard = 0;
    // wait for the previous readout, then program and arm
    while (mon_state != MON_IDLE || readout_busy) begin
      tick(0, 0, 0, 0, 0, 0);
      guard++;
      if (guard > PHASE_LIMIT) begin
        fail("readout never became idle");
        return;
      end
    end
    pre_trig = sc.pre_trig;
    post_len = sc.post_len;
    model.pre_trig = sc.pre_trig;
    model.post_len = sc.post_len;
    tready_mode = sc.tready;
    tready_pct = sc.tready_pct;
    scen_reset_done = 0;
    idle(rng.urange(1, 3));
    tick(1, 0, 0, 0, 0, 0);
    if (sc.n_pre > DEPTH) cov_wrap++;
    // before the trigger
    if (!sc.trig_first) begin
      for (int unsigned r = 0; r < sc.n_pre; r++) begin
        int unsigned gap = rng.urange(sc.gap_lo, sc.gap_hi);
        for (int unsigned n = 0; n < gap; n++) tick(0, 0, rng.chance(sc.noise), 0, 0, 0);
        tick(0, 0, rng.chance(sc.noise), 0, 1, 0);
      end
      if (!sc.trig_with_record) idle(rng.urange(1, 2));
    end
    if (sc.end_mode == 4) begin
      tick(0, 0, 0, 1, sc.trig_with_record, 0);
      idle(rng.urange(3, 8));
      return;
    end
    tick(0, 1, sc.end_mode == 1, 0, sc.trig_with_record, 0);
    present_records_until_idle(sc, sc.trig_with_record);
    wait_stream_drained(sc);
    if (sc.reset_beats < 0) begin
      check(model.sent_idx == model.kept_q.size(), "not every kept record was streamed");
      idle(2);
      check(!readout_busy && !axis_tvalid, "readout still busy after the drain");
    end
  endtask

  // ----------------------------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------------------------
  task automatic test_pretrig();
    int unsigned values[3] = '{0, 1, DEPTH - 1};
    foreach (values[v]) begin
      scen_t sc = default_scen();
      sc.pre_trig = values[v];
      // ring wrapped, exactly DEPTH records, and fewer records than PRE_TRIG
      for (int variant = 0; variant < 3; variant++) begin
        sc.n_pre = variant == 0 ?
            DEPTH + rng.urange(1, DEPTH) : (variant == 1 ? DEPTH : rng.urange(0, values[v]));
        sc.trig_with_record = rng.chance(50);
        sc.post_len = rng.urange(1, 6);
        sc.tready = 2;
        run_scenario(sc);
        check(cap_pre_count == ((sc.n_pre < sc.pre_trig) ? sc.n_pre : sc.pre_trig), $sformatf(
              "PRE_COUNT %0d with PRE_TRIG %0d and %0d records", cap_pre_count, sc.pre_trig, sc.n_pre));
      end
    end
  endtask

  task automatic test_first();
    for (int k = 0; k < 4; k++) begin
      scen_t sc = default_scen();
      sc.trig_first = 1;
      sc.trig_with_record = k[0];
      sc.pre_trig = rng.urange(0, DEPTH - 1);
      sc.post_len = rng.urange(1, DEPTH - 1);
      sc.gap_lo = 2;
      sc.gap_hi = 6;
      sc.tready = 0;
      run_scenario(sc);
      check(cap_pre_count == 0, "pre-trigger records with a trigger in the first armed cycle");
      check(cap_end_reason == END_POST_LEN && cap_post_count == sc.post_len, "first-cycle trigger: end");
    end
  endtask

  task automatic test_postlen();
    int unsigned pre = DEPTH / 4 + 1;
    int unsigned lens[4] = '{DEPTH - pre - 1, DEPTH - pre, DEPTH - pre + 3, 2 * DEPTH + 5};
    foreach (lens[k]) begin
      scen_t sc = default_scen();
      sc.pre_trig = pre;
      sc.post_len = lens[k];
      sc.n_pre = DEPTH + 3;
      sc.gap_lo = 6;
      sc.gap_hi = 10;
      sc.trig_with_record = k[0];
      sc.tready = 0;
      run_scenario(sc);
      check(cap_end_reason == END_POST_LEN && cap_post_count == sc.post_len, $sformatf(
            "POST_LEN %0d: END_REASON %0d POST_COUNT %0d", sc.post_len, cap_end_reason, cap_post_count));
    end
    // POST_LEN 0: the pre-trigger part only, ended in the trigger cycle
    for (int k = 0; k < 2; k++) begin
      scen_t sc = default_scen();
      sc.post_len = 0;
      sc.pre_trig = rng.urange(1, DEPTH - 1);
      sc.trig_with_record = k[0];
      sc.tready = 2;
      run_scenario(sc);
      check(cap_end_reason == END_POST_LEN && cap_post_count == 0, "POST_LEN 0: end");
    end
  endtask

  task automatic test_overflow();
    for (int k = 0; k < 3; k++) begin
      scen_t sc = default_scen();
      sc.pre_trig = k == 0 ? 0 : (k == 1 ? DEPTH - 1 : rng.urange(1, DEPTH - 2));
      sc.post_len = 3 * DEPTH;
      sc.n_pre = DEPTH + 5;
      sc.tready = 1;
      sc.trig_with_record = k[0];
      run_scenario(sc);
      check(cap_end_reason == END_OVERFLOW, $sformatf("held TREADY: END_REASON %0d", cap_end_reason));
      check(model.kept_q.size() <= DEPTH + 2 && model.kept_q.size() >= DEPTH, $sformatf(
            "held TREADY: %0d records kept (DEPTH %0d)", model.kept_q.size(), DEPTH));
      check(cap_pre_count == sc.pre_trig, "held TREADY: pre-trigger part lost");
    end
  endtask

  task automatic test_slow();
    scen_t sc = default_scen();
    sc.pre_trig = DEPTH - 1;
    sc.n_pre = DEPTH;
    sc.post_len = 3 * DEPTH;
    sc.gap_lo = 14;
    sc.gap_hi = 20;
    sc.tready = 2;
    sc.tready_pct = 50;
    run_scenario(sc);
    check(cap_end_reason == END_POST_LEN, $sformatf(
          "slow TREADY that keeps up: END_REASON %0d", cap_end_reason));
    check(cap_post_count == sc.post_len, "slow TREADY: POST_COUNT");
  endtask

  task automatic test_end();
    int unsigned expected_post;
    for (int k = 0; k < 8; k++) begin
      scen_t sc = default_scen();
      sc.pre_trig = rng.urange(0, DEPTH - 1);
      sc.post_len = DEPTH + rng.urange(0, DEPTH);
      sc.end_mode = 1 + k % 4;
      sc.end_after = rng.urange(0, 5);
      sc.end_with_record = k / 4;
      sc.trig_with_record = rng.chance(50);
      sc.n_pre = rng.urange(0, DEPTH + 2);
      sc.gap_lo = 2;
      sc.gap_hi = 6;
      sc.tready = 2;
      sc.noise = 2;
      run_scenario(sc);
      expected_post = (sc.trig_with_record && sc.end_after == 0) ? 1 : sc.end_after;
      case (sc.end_mode)
        1: check(cap_end_reason == END_TIMEOUT && cap_post_count == 0, "timeout with the trigger: end");
        2:
        check(cap_end_reason == END_TIMEOUT && cap_post_count == expected_post, $sformatf(
              "timeout later: END_REASON %0d POST_COUNT %0d, expected %0d",
              cap_end_reason,
              cap_post_count,
              expected_post
              ));
        3:
        check(cap_end_reason == END_DISARM && cap_post_count == expected_post, $sformatf(
              "disarm later: END_REASON %0d POST_COUNT %0d, expected %0d",
              cap_end_reason,
              cap_post_count,
              expected_post
              ));
        default: check(!cap_triggered, "disarm before the trigger: o_triggered");
      endcase
    end
  endtask

  task automatic test_zero();
    for (int k = 0; k < 3; k++) begin
      scen_t sc = default_scen();
      sc.trig_first = 1;
      sc.post_len = k == 0 ? 0 : DEPTH;
      sc.end_mode = k == 0 ? 0 : (k == 1 ? 1 : 2);
      sc.end_after = 0;
      sc.tready = 2;
      run_scenario(sc);
      check(cap_pre_count == 0 && cap_post_count == 0, "zero-record capture kept records");
      check(beats_sent == 0, "zero-record capture sent beats");
    end
  endtask

  task automatic test_rate();
    scen_t sc = default_scen();
    int unsigned span;
    int unsigned beats;
    sc.pre_trig = DEPTH - 1;
    sc.n_pre = DEPTH + 7;
    sc.gap_lo = 0;
    sc.gap_hi = 1;
    sc.post_len = 2;
    sc.tready = 0;
    // post-trigger records come late, so the pre-trigger part is sent alone
    sc.end_mode = 0;
    run_scenario_rate(sc);
    beats = 4 * (DEPTH - 1) - 1;  // beat 3 of the newest record waits for the next record
    check(beat_cycle_q.size() >= beats, "rate: too few beats");
    if (beat_cycle_q.size() >= beats) begin
      span = beat_cycle_q[beats-1] - beat_cycle_q[0] + 1;
      $display("TARGET stream_beats_per_cycle_depth%0d %0d/%0d", DEPTH, beats, span);
      check(span == beats, $sformatf("rate: %0d beats took %0d cycles with TREADY high", beats, span));
    end
  endtask

  // like run_scenario, with a long pause between the trigger and the first post-trigger record
  task automatic run_scenario_rate(scen_t sc);
    pre_trig = sc.pre_trig;
    post_len = sc.post_len;
    model.pre_trig = sc.pre_trig;
    model.post_len = sc.post_len;
    tready_mode = 0;
    while (mon_state != MON_IDLE || readout_busy) tick(0, 0, 0, 0, 0, 0);
    tick(1, 0, 0, 0, 0, 0);
    for (int unsigned r = 0; r < sc.n_pre; r++) tick(0, 0, 0, 0, 1, 0);
    tick(0, 1, 0, 0, 0, 0);
    idle(8 * DEPTH + 40);
    sc.gap_lo = 3;
    sc.gap_hi = 5;
    present_records_until_idle(sc, 0);
    wait_stream_drained(sc);
    check(model.sent_idx == model.kept_q.size(), "rate: not every kept record was streamed");
  endtask

  task automatic test_reset();
    for (int k = 0; k < 4; k++) begin
      scen_t sc = default_scen();
      sc.pre_trig = rng.urange(DEPTH / 2, DEPTH - 1);
      sc.post_len = rng.urange(1, DEPTH);
      sc.n_pre = DEPTH;
      sc.tready = 2;
      sc.tready_pct = 30;
      sc.reset_beats = rng.urange(1, 4 * sc.pre_trig - 1);
      run_scenario(sc);
      check(!axis_tvalid && !readout_busy && !cap_triggered, "state after reset in the stream");
      // a clean capture after the reset
      sc = default_scen();
      sc.pre_trig = rng.urange(0, DEPTH - 1);
      sc.post_len = rng.urange(1, 3);
      sc.gap_lo = 5;
      sc.gap_hi = 8;
      sc.tready = 0;  // the readout keeps up: no overflow
      run_scenario(sc);
      check(cap_end_reason == END_POST_LEN, "capture after reset did not end normally");
    end
  endtask

  task automatic test_random(int unsigned runs);
    for (int r = 0; r < runs; r++) begin
      scen_t sc = default_scen();
      int unsigned kind = rng.urange(0, 9);
      sc.pre_trig = rng.chance(30) ? (rng.chance(50) ? 0 : DEPTH - 1) : rng.urange(0, DEPTH - 1);
      sc.post_len = rng.chance(10) ?
          0 : (rng.chance(30) ? rng.urange(DEPTH, 3 * DEPTH) : rng.urange(1, DEPTH));
      sc.n_pre = rng.chance(20) ? rng.urange(0, 3) : rng.urange(0, 2 * DEPTH);
      sc.trig_first = rng.chance(10);
      sc.trig_with_record = rng.chance(50);
      sc.end_mode = kind < 6 ? 0 : kind - 5;
      sc.end_after = rng.urange(0, DEPTH);
      sc.end_with_record = rng.chance(50);
      sc.gap_lo = rng.urange(0, 8);
      sc.gap_hi = sc.gap_lo + rng.urange(0, 12);
      sc.tready = rng.chance(15) ? 1 : (rng.chance(20) ? 0 : 2);
      sc.tready_pct = rng.urange(10, 100);
      sc.reset_beats = rng.chance(10) ? int'(rng.urange(0, 40)) : -1;
      sc.noise = rng.chance(30) ? 2 : 0;
      run_scenario(sc);
    end
  endtask

  initial begin
    rst_n = 1'b0;  // held from time 0: the state is random until the first reset edge
    model = new(DEPTH);
    checks = 0;
    errors = 0;
    cycle = 0;
    checking = 0;
    prev_rst_n = 0;
    next_id = 0;
    mon_state = MON_IDLE;
    tready_mode = 2;
    tready_pct = 50;
    o_finished = 0;
    seed = seed_arg();
    test_name = test_arg("random");
    rng = new(64'hD1B5_4A32_D192_ED03 ^ (longint'(seed) << 20) ^ longint'(seed) ^ (longint'(DEPTH) << 40));
    pre_trig = DEPTH / 2;
    post_len = DEPTH / 2;
    idle(rng.urange(0, 3));
    do_reset(rng.urange(1, 3));
    case (test_name)
      "pretrig": test_pretrig();
      "first": test_first();
      "postlen": test_postlen();
      "overflow": test_overflow();
      "slow": test_slow();
      "end": test_end();
      "zero": test_zero();
      "rate": test_rate();
      "reset": test_reset();
      "random": test_random(DEPTH > 16 ? 30 : 120);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(10);
    $display("[DEPTH %0d] ends: postlen %0d overflow %0d timeout %0d disarm %0d; zero-record %0d wrapped %0d",
             DEPTH, cov_end[END_POST_LEN], cov_end[END_OVERFLOW], cov_end[END_TIMEOUT], cov_end[END_DISARM],
             cov_zero, cov_wrap);
    o_errors   = errors;
    o_checks   = checks;
    o_finished = 1;
  end

  // AXI4-Stream master rules, also as concurrent properties
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) axis_tvalid && !axis_tready |=> axis_tvalid)
  else fail("SVA: TVALID dropped before TREADY");
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n) axis_tvalid && !axis_tready |=> $stable(
      axis_tdata
  ) && $stable(
      axis_tlast
  ))
  else fail("SVA: TDATA/TLAST changed while stalled");

endmodule
