// Tests of the kestrel_replay top-level bench (+test=NAME), included into tb_replay_top. Every run is checked
// cycle by cycle against the reference model; each test adds its own expectations from the chip program or
// the vectors it built.

int unsigned ro_offsets[] = '{
    REG_ID,
    REG_PARAMS,
    REG_STATUS,
    REG_VEC_DRIVE,
    REG_VEC_OE,
    REG_VEC_EXPECT,
    REG_VEC_CARE,
    REG_VECTOR_COUNT,
    REG_FAIL_COUNT,
    REG_UNSTABLE_COUNT,
    REG_DROP_COUNT,
    REG_FIRST_FAIL_INFO,
    REG_FIRST_FAIL_ACTUAL,
    REG_FIRST_FAIL_BITS,
    REG_FIRST_FAIL_STAMP,
    REG_FIRST_FAIL_PASS
};
int unsigned cfg_offsets[] = '{
    REG_MODE,
    REG_SEQ_REPEAT,
    REG_PERIOD,
    REG_DRIVE_AT,
    REG_PULSE,
    REG_STROBE,
    REG_PULSE_MASK,
    REG_R1_MASK,
    REG_LOAD_ADDR,
    REG_READ_ADDR
};

int unsigned readback_addr[] = '{0, 5, 6, 7, 8, 9, 10, 14, 15, 20, 254, 255};

// VEC slots of a pass of the table as written (RUN instructions only).
function automatic longint unsigned vec_slots_per_pass();
  longint unsigned total = 0;
  for (int k = 0; k < int'(model.seq.table_len()); k++)
  if (model.seq.table_m[k].op == OP_RUN)
    total += longint'(model.seq.table_m[k].last - model.seq.table_m[k].first + 1) *
          longint'(model.seq.table_m[k].count + 1);
  return total;
endfunction

function automatic void expect_value(string what, longint unsigned got, longint unsigned want);
  checks++;
  if (got != want) begin
    errors++;
    $display("ERROR %s: %0d, expected %0d", what, got, want);
  end else $display("%s: %0d as expected", what, got);
endfunction

// One chip-program run with the chip as given (fault set by the caller); returns after the run and its reads.
task automatic chip_run(bit with_trig, int unsigned passes, int unsigned width_v, output chip_prog_t prog);
  chip_present = 1;
  pull_level   = wm();
  clear_table();
  chip_timing(width_v);
  chip_program(prog, with_trig, rng.urange(0, 2));
  load_vectors(0, prog.vecs);
  wr(32'(REG_SEQ_REPEAT), passes);
  u_chip.reads_started = 0;
  run_cmd();
  wait_idle(200000);
  read_results();
endtask

task automatic test_chip_good();
  chip_prog_t prog;
  wr(32'(REG_MODE), 0);
  for (int r = 0; r < 3; r++) begin
    chip_run(0, r + 1, rng.urange(1, 2), prog);
    expect_value("good chip: failing vectors", model.cmp.fail_count, 0);
    expect_value("good chip: compared vectors", model.cmp.vector_count, vec_slots_per_pass() * (r + 1));
    expect_value("good chip: END_REASON", model.seq.end_reason, END_DONE);
  end
endtask

task automatic test_kinds();
  chip_prog_t prog;
  start_trigger(3, 0);
  for (int r = 0; r < 3; r++) begin
    chip_run(1, rng.urange(1, 2), rng.urange(1, 2), prog);
    expect_value("kinds: failing vectors", model.cmp.fail_count, 0);
    expect_value("kinds: END_REASON", model.seq.end_reason, END_DONE);
  end
  stop_trigger();
endtask

task automatic test_seq_repeat();
  chip_prog_t prog;
  bit [31:0] data;
  chip_run(0, 3, 2, prog);
  expect_value("SEQ_REPEAT 3: compared vectors", model.cmp.vector_count, vec_slots_per_pass() * 3);
  expect_value("SEQ_REPEAT 3: failing vectors", model.cmp.fail_count, 0);
  // SEQ_REPEAT 0: passes until STOP
  wr(32'(REG_SEQ_REPEAT), 0);
  run_cmd();
  wait_cycles(rng.urange(3000, 6000));
  rd(32'(REG_STATUS), data);
  wr(32'(REG_CMD), 32'h1 << CMD_STOP);
  wait_idle(1000);
  read_results();
  expect_value("SEQ_REPEAT 0: END_REASON", model.seq.end_reason, END_STOP);
  expect_value("SEQ_REPEAT 0: failing vectors", model.cmp.fail_count, 0);
  checks++;
  if (model.cmp.vector_count <= vec_slots_per_pass()) begin
    errors++;
    $display("ERROR SEQ_REPEAT 0 ran only %0d vectors", model.cmp.vector_count);
  end
endtask

task automatic test_wait_trig();
  tvec_t vecs[$];
  pull_level = rng.rnd32() & wm();
  for (int v = 0; v < 12; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  set_timing(6, 0, 1, 5, 2, 2, 0, 0);
  clear_table();
  set_instr(0, OP_RUN, 0, 3, 1);
  set_instr(1, OP_WAIT_TRIG, 0, 0, 0);
  set_instr(2, OP_RUN, 4, 7, 0);
  set_instr(3, OP_WAIT_TRIG, 0, 0, 0);
  if (SEQ_LEN > 4) set_instr(4, OP_RUN, 8, 11, 0);
  wr(32'(REG_SEQ_REPEAT), 2);
  start_trigger(4, 1);
  repeat (3) begin
    run_cmd();
    wait_idle(100000);
    read_results();
    expect_value("wait_trig: END_REASON", model.seq.end_reason, END_DONE);
    expect_value("wait_trig: failing vectors", model.cmp.fail_count, 0);
  end
  stop_trigger();
endtask

// Random timing sets with the strobe window after DRIVE_AT and inside the pulse window, random NRZ/RZ/R1
// masks: loopback vectors whose EXPECT is the driven value show no fail; vectors with planted EXPECT bits fail
// on exactly those bits.
task automatic test_formats();
  tvec_t vecs[$];
  int unsigned planted;
  for (int r = 0; r < 6; r++) begin
    int unsigned p = rng.urange(6, 30);
    int unsigned d = rng.urange(0, p - 5);
    int unsigned pon = rng.urange(d, p - 4);
    int unsigned poff = rng.urange(pon + 3, p);
    int unsigned w = rng.urange(1, (poff - pon - 1 > 8) ? 8 : poff - pon - 1);
    int unsigned sat = rng.urange(pon, poff - w);
    bit [31:0] pmask = (r == 0) ? 0 : (r == 1) ? wm() : (rng.rnd32() & wm());
    bit [31:0] r1 = (r == 1) ? 0 : (r == 2) ? wm() : (rng.rnd32() & wm());
    pull_level = rng.rnd32() & wm();
    vecs.delete();
    planted = 0;
    for (int v = 0; v < 16; v++) begin
      bit [31:0] bad = (r >= 3 && rng.chance(25)) ? (32'h1 << rng.urange(0, WIDTH - 1)) : 0;
      if (bad != 0) planted++;
      vecs.push_back(loop_vec(bad));
    end
    load_vectors(0, vecs);
    set_timing(p, d, pon, poff, sat, w, pmask, r1);
    clear_table();
    set_instr(0, OP_RUN, 0, 15, 1);
    wr(32'(REG_SEQ_REPEAT), 1);
    run_cmd();
    wait_idle(100000);
    read_results();
    expect_value($sformatf("formats run %0d: failing vectors", r), model.cmp.fail_count, 2 * planted);
    expect_value($sformatf("formats run %0d: unstable vectors", r), model.cmp.unstable_count, 0);
  end
endtask

// Every STROBE_WIDTH 1..8; with width 2 and more, RZ pins whose pulse ends inside the window are unstable.
task automatic test_strobe_widths();
  tvec_t vecs[$];
  for (int w = 1; w <= 8; w++) begin
    int unsigned p = 16;
    int unsigned sat = 4;
    int unsigned poff = (w >= 2) ? sat + w / 2 : 12;
    bit [31:0] rz = rng.rnd32() & wm();
    pull_level = rng.rnd32() & wm();
    vecs.delete();
    for (int v = 0; v < 8; v++) begin
      tvec_t t = loop_vec(0);
      t.oe |= rz;
      t.drive |= rz & (rng.rnd32() | rng.rnd32());
      t.expect_bits = ((t.oe & t.drive) | (~t.oe & pull_level)) & wm();
      vecs.push_back(t);
    end
    load_vectors(0, vecs);
    set_timing(p, 0, 1, poff, sat, w, rz, 0);
    clear_table();
    set_instr(0, OP_RUN, 0, 7, 0);
    run_cmd();
    wait_idle(10000);
    read_results();
    checks++;
    if (w >= 2 && rz != 0 && model.cmp.unstable_count == 0) begin
      errors++;
      $display("ERROR STROBE_WIDTH %0d: no unstable vector with a pulse edge inside the window", w);
    end
    if (w == 1) expect_value("STROBE_WIDTH 1: failing vectors", model.cmp.fail_count, 0);
  end
endtask

task automatic chip_fault_run(string what, bit stop_on_fail);
  chip_prog_t prog;
  int unsigned j;
  bit [CHIP_DATA-1:0] mask;
  wr(32'(REG_MODE), stop_on_fail ? (32'h1 << MODE_STOP_ON_FAIL) : 0);
  case (what)
    "wrong": begin
      u_chip.fault = FAULT_WRONG;
      j = rng.urange(0, CHIP_WORDS - 2);
      mask = CHIP_DATA'(rng.urange(1, (1 << CHIP_DATA) - 1));
      u_chip.fault_read = j;
      u_chip.fault_mask = mask;
    end
    "stuck": begin
      u_chip.fault = FAULT_STUCK;
      u_chip.fault_bit = rng.urange(0, CHIP_DATA - 1);
      u_chip.fault_level = rng.chance(50);
    end
    default: u_chip.fault = FAULT_SLOW;
  endcase
  chip_run(0, 1, rng.urange(1, 2), prog);
  checks++;
  if (model.cmp.fail_count == 0) begin
    errors++;
    $display("ERROR %s chip: no failing vector", what);
  end
  case (what)
    "wrong": begin
      expect_value("wrong read: first fail address", model.cmp.first.addr, prog.first_read + j);
      expect_value("wrong read: first fail instruction", model.cmp.first.instr, 1);
      expect_value("wrong read: first fail bits", model.cmp.first.fail_bits, 32'(mask));
      if (!stop_on_fail) expect_value("wrong read: failing vectors", model.cmp.fail_count, 1);
    end
    "stuck": begin
      int unsigned first = 0;
      for (int w = CHIP_WORDS - 2; w >= 0; w--)
      if (prog.vecs[prog.first_read+w].expect_bits[u_chip.fault_bit] != u_chip.fault_level)
        first = prog.first_read + w;
      if (first != 0) expect_value("stuck bit: first fail address", model.cmp.first.addr, first);
      if (first != 0)
        expect_value("stuck bit: first fail bits", model.cmp.first.fail_bits, 32'h1 << u_chip.fault_bit);
    end
    default: begin
      expect_value("slow chip: first fail address", model.cmp.first.addr, prog.first_read);
      expect_value("slow chip: first fail bits", model.cmp.first.fail_bits, (1 << CHIP_DATA) - 1);
    end
  endcase
  if (stop_on_fail) begin
    expect_value("STOP_ON_FAIL: END_REASON", model.seq.end_reason, END_FAIL);
    expect_value("STOP_ON_FAIL: failing vectors", model.cmp.fail_count, 1);
  end
  u_chip.fault = FAULT_NONE;
endtask

task automatic test_stop_on_fail();
  chip_fault_run("wrong", 1);
  chip_fault_run("stuck", 1);
  chip_fault_run("slow", 1);
  // a loopback run that fails in its last period: the fail arrives in DRAIN
  begin
    tvec_t vecs[$];
    chip_present = 0;
    for (int v = 0; v < 4; v++) vecs.push_back(loop_vec((v == 3) ? 32'h1 : 0));
    load_vectors(0, vecs);
    set_timing(8, 0, 1, 7, 6, 2, 0, 0);
    clear_table();
    set_instr(0, OP_RUN, 0, 3, 0);
    wr(32'(REG_SEQ_REPEAT), 1);
    wr(32'(REG_MODE), 32'h1 << MODE_STOP_ON_FAIL);
    run_cmd();
    wait_idle(1000);
    read_results();
    expect_value("fail in DRAIN: END_REASON", model.seq.end_reason, END_FAIL);
  end
endtask

task automatic test_chip_fault(string what);
  chip_fault_run(what, 0);
endtask

// PERIOD 4 in CAPTURE_ALL: every record sent while TREADY is high; then back-pressure drops and counts.
task automatic test_capture_all();
  tvec_t vecs[$];
  bit [31:0] drops;
  longint unsigned records_before;
  for (int v = 0; v < int'(DEPTH); v++) vecs.push_back(random_vec(30));
  load_vectors(0, vecs);
  set_timing(4, 0, 1, 3, 1, 2, rng.rnd32() & wm(), rng.rnd32() & wm());
  clear_table();
  set_instr(0, OP_RUN, 0, DEPTH - 1, 1);
  if (SEQ_LEN > 2) set_instr(1, OP_WAIT, 0, 0, 3);
  if (SEQ_LEN > 2) set_instr(2, OP_RUN, 0, DEPTH / 2 - 1, 0);
  wr(32'(REG_SEQ_REPEAT), 2);
  wr(32'(REG_MODE), 32'h1 << MODE_CAPTURE_ALL);
  u_sink.mode = u_sink.READY_ALWAYS;
  records_before = u_sink.beats.size() / 4;
  run_cmd();
  wait_idle(100000);
  read_results();
  wait_records_drained(1000);
  $display("TARGET replay_capture_all_period4 records %0d dropped %0d compared %0d",
           u_sink.beats.size() / 4 - records_before, model.drop_count, model.cmp.vector_count);
  expect_value("CAPTURE_ALL, TREADY high: records dropped", model.drop_count, 0);
  expect_value("CAPTURE_ALL, TREADY high: records received", u_sink.beats.size() / 4 - records_before,
               model.cmp.vector_count);
  expect_value("CAPTURE_ALL, TREADY high: compared vectors", model.cmp.vector_count,
               vec_slots_per_pass() * 2);
  // random TREADY, then TREADY held low: records dropped and counted, the run never waits
  u_sink.mode = u_sink.READY_RANDOM;
  u_sink.ready_percent = 40;
  run_cmd();
  wait_cycles(rng.urange(20, 100));  // well inside the run at every DEPTH
  u_sink.mode = u_sink.READY_LOW;
  wait_idle(100000);
  read_results();
  rd(32'(REG_DROP_COUNT), drops);
  checks++;
  if (model.drop_count == 0) begin
    errors++;
    $display("ERROR back-pressure dropped no record");
  end
  wait_cycles(50);
  // a failing-only run under random TREADY, started with the FIFO still full of the ended run's records (RUN
  // does not clear them: they drain while the new run plays)
  checks++;
  if (model.fifo.size() == 0) begin
    errors++;
    $display("ERROR the FIFO is empty before the next RUN");
  end
  wr(32'(REG_MODE), 0);
  run_cmd();
  u_sink.mode = u_sink.READY_RANDOM;
  u_sink.ready_percent = 20;
  wait_idle(100000);
  read_results();
  u_sink.mode = u_sink.READY_ALWAYS;
endtask

// Each illegal timing set or table: RUN refused with SLVERR, nothing runs; then a legal RUN.
task automatic test_bad_run();
  tvec_t vecs[$];
  for (int v = 0; v < 4; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  clear_table();
  set_instr(0, OP_RUN, 0, 3, 0);
  for (int c = 0; c < 11; c++) begin
    set_timing(8, 0, 1, 7, 3, 2, 0, 0);
    set_instr(0, OP_RUN, 0, 3, 0);
    if (SEQ_LEN > 1) set_instr(1, OP_HALT, 0, 0, 0);
    case (c)
      0: wr(32'(REG_PERIOD), 3);  // PERIOD < 4
      1: wr(32'(REG_DRIVE_AT), 8);  // DRIVE_AT outside the period
      2: wr(32'(REG_PULSE), (5 << PULSE_OFF_LSB) | 5);  // PULSE_ON = PULSE_OFF
      3: wr(32'(REG_PULSE), (9 << PULSE_OFF_LSB) | 1);  // PULSE_OFF > PERIOD
      4: wr(32'(REG_STROBE), (0 << STROBE_WIDTH_LSB) | 3);  // STROBE_WIDTH 0
      5: wr(32'(REG_STROBE), (9 << STROBE_WIDTH_LSB) | 0);  // STROBE_WIDTH 9
      6: wr(32'(REG_STROBE), (2 << STROBE_WIDTH_LSB) | 7);  // window past the period
      7: set_instr(0, OP_RUN, 3, 2, 0);  // FIRST > LAST
      8:
      if (DEPTH < 256) set_instr(0, OP_RUN, 0, DEPTH, 0);  // LAST >= DEPTH
      else set_instr(0, OP_HALT, 0, 0, 0);  // empty table
      9: set_instr(0, OP_HALT, 0, 0, 0);  // empty table
      10:
      if (SEQ_LEN > 1) set_instr(1, OP_WAIT, 0, 0, 0);  // WAIT 0
      else wr(32'(REG_PERIOD), 2);
      default: ;
    endcase
    run_cmd(AXIL_SLVERR);
    wait_cycles(10);
    checks++;
    if (running === 1'b1) begin
      errors++;
      $display("ERROR case %0d: a refused RUN started a run", c);
    end
  end
  // every offset at its limit (DRIVE_AT = PERIOD-1, PULSE_OFF = PERIOD, window ending at the period's end) is
  // legal; instructions after the first HALT are not checked
  set_timing(8, 7, 0, 8, 6, 2, 0, 0);
  set_instr(0, OP_RUN, 0, 3, 0);
  if (SEQ_LEN > 2) begin
    set_instr(1, OP_HALT, 0, 0, 0);
    set_instr(2, OP_RUN, 5, 1, 0);
  end
  run_cmd();
  wait_idle(1000);
  read_results();
  expect_value("legal RUN after refusals: compared vectors", model.cmp.vector_count, 4);
endtask

// Unmapped offsets, read-only registers, configuration and read-back while running, fields >= DEPTH, RUN
// while running, RUN with STOP, STOP while idle, byte strobes.
task automatic test_bad_access();
  tvec_t vecs[$];
  bit [31:0] data;
  bit [1:0] resp;
  // registers at reset and after writes of every byte lane
  for (int off = 0; off < 32'h80; off += 4) rd_any(off);
  for (int k = 0; k < int'(SEQ_LEN) + 1; k++) begin
    rd_any(32'(REG_INSTR_BASE) + INSTR_STRIDE * k);
    rd_any(32'(REG_INSTR_BASE) + INSTR_STRIDE * k + 4);
  end
  rd_any(32'h1FC);
  if (AXIL_ADDR_W > 9) begin
    rd(32'h200, data, AXIL_SLVERR);
    wr(32'h200, 32'h1, AXIL_SLVERR);
    rd(32'h204, data, AXIL_SLVERR);
  end
  wr(32'h074, 32'h1, AXIL_SLVERR);
  wr(32'h0FC, 32'h1, AXIL_SLVERR);
  wr(32'(REG_INSTR_BASE) + INSTR_STRIDE * SEQ_LEN, 32'h1, (SEQ_LEN < 32) ? AXIL_SLVERR : AXIL_OKAY);
  foreach (ro_offsets[i]) wr(32'(ro_offsets[i]), 32'hFFFF_FFFF, AXIL_SLVERR);
  rd(32'(REG_ID), data);
  rd(32'(REG_PARAMS), data);
  // byte strobes on configuration registers
  wr_any(32'(REG_PULSE), 32'hAABB_CCDD, 4'b0101);
  wr_any(32'(REG_STROBE), 32'h0005_0002, 4'b0100);
  wr_any(32'(REG_PULSE_MASK), 32'h1234_5678, 4'b1010);
  wr_any(32'(REG_LOAD_ADDR), 32'h0000_0105, 4'b0001);
  wr_any(32'(REG_LOAD_ADDR), 32'h0000_0003, 4'b0001);
  wr_any(32'(REG_EVENTS), 32'hFFFF_FF00, 4'b1110);
  wr_any(32'(REG_CMD), 32'h0000_0003, 4'b0010);  // lane 0 not written: no effect
  for (int off = 0; off < 32'h80; off += 4) rd_any(off);
  // fields at DEPTH and beyond
  wr(32'(REG_LOAD_ADDR), DEPTH, AXIL_SLVERR);
  wr(32'(REG_LOAD_ADDR), 32'h1FF, AXIL_SLVERR);
  if (DEPTH < 256) wr(32'(REG_READ_ADDR), DEPTH, AXIL_SLVERR);
  wr(32'(REG_READ_ADDR), DEPTH - 1);
  wr(32'(REG_LOAD_ADDR), DEPTH - 1);
  rd(32'(REG_VEC_DRIVE), data);
  // STOP while idle, RUN with STOP
  wr(32'(REG_CMD), 32'h1 << CMD_STOP);
  for (int v = 0; v < 8; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  set_timing(40, 0, 1, 30, 10, 4, 0, 0);
  clear_table();
  set_instr(0, OP_RUN, 0, 7, 3);
  wr(32'(REG_CMD), 32'h3, AXIL_SLVERR);
  // while running: configuration refused, CMD, EVENTS and IRQ_ENABLE writable, VEC reads refused
  run_cmd();
  foreach (cfg_offsets[i]) wr(32'(cfg_offsets[i]), 32'h0000_0001, AXIL_SLVERR);
  wr(32'(REG_INSTR_BASE), 32'h0000_0001, AXIL_SLVERR);
  wr(32'(REG_INSTR_BASE) + 4, 32'h0000_0001, AXIL_SLVERR);
  rd(32'(REG_VEC_DRIVE), data, AXIL_SLVERR);
  rd(32'(REG_VEC_CARE), data, AXIL_SLVERR);
  run_cmd(AXIL_SLVERR);
  wr(32'(REG_CMD), 32'h3, AXIL_SLVERR);
  wr(32'(REG_IRQ_ENABLE), 32'h15);
  wr(32'(REG_EVENTS), 32'h1F);
  for (int off = 0; off < 32'h80; off += 4) rd_any(off);
  rd_any(32'(REG_INSTR_BASE));
  // a read and a write in flight together while running
  fork
    for (int i = 0; i < 20; i++) rd_any(32'(REG_STATUS) + 4 * rng.urange(0, 25));
    for (int i = 0; i < 10; i++) wr(32'(REG_PERIOD), 16, AXIL_SLVERR);
  join
  wr(32'(REG_CMD), 32'h1 << CMD_STOP);
  wait_idle(1000);
  wr(32'(REG_IRQ_ENABLE), 32'h1F);
  for (int off = 0; off < 32'h80; off += 4) rd_any(off);
  // write a vector, read it back over the indirect port
  wr(32'(REG_READ_ADDR), 3);
  rd(32'(REG_VEC_DRIVE), data);
  rd(32'(REG_VEC_OE), data);
  rd(32'(REG_VEC_EXPECT), data);
  rd(32'(REG_VEC_CARE), data);
endtask

// TLAST on beats 0, 1 and 2; a packet past DEPTH-1 drained; LOAD_ADDR in the middle of a vector; read-back.
task automatic test_load_errors();
  tvec_t vecs[$];
  bit [31:0] data;
  wr(32'(REG_EVENTS), 32'h1F);
  for (int early = 0; early < 3; early++) begin
    wr(32'(REG_LOAD_ADDR), 5);
    for (int b = 0; b <= early; b++) u_src.push(rng.rnd32(), b == early);
    wait_source_idle();
    rd(32'(REG_EVENTS), data);
    rd(32'(REG_LOAD_ADDR), data);
    wr(32'(REG_EVENTS), 32'h1F);
  end
  // a vector, then TLAST on the next one's second beat: the first is kept
  wr(32'(REG_LOAD_ADDR), 7);
  vecs.push_back(random_vec(50));
  foreach (vecs[v]) begin
    u_src.push(vecs[v].drive, 0);
    u_src.push(vecs[v].oe, 0);
    u_src.push(vecs[v].expect_bits, 0);
    u_src.push(vecs[v].care, 0);
  end
  u_src.push(rng.rnd32(), 0);
  u_src.push(rng.rnd32(), 1);
  wait_source_idle();
  rd(32'(REG_LOAD_ADDR), data);
  rd(32'(REG_EVENTS), data);
  // overflow: from DEPTH-2, five vectors in one packet, then more packets
  wr(32'(REG_EVENTS), 32'h1F);
  vecs.delete();
  for (int v = 0; v < 5; v++) vecs.push_back(random_vec(50));
  load_vectors(DEPTH - 2, vecs);
  rd(32'(REG_LOAD_ADDR), data);
  rd(32'(REG_EVENTS), data);
  rd(32'(REG_STATUS), data);
  load_vectors(DEPTH - 1, vecs);
  rd(32'(REG_EVENTS), data);
  // LOAD_ADDR while a partial vector is held: the partial vector is dropped without an event
  wr(32'(REG_EVENTS), 32'h1F);
  for (int b = 0; b < 2; b++) u_src.push(rng.rnd32(), 0);
  wait_source_idle();
  rd(32'(REG_STATUS), data);
  wr(32'(REG_LOAD_ADDR), 9);
  vecs.delete();
  vecs.push_back(random_vec(50));
  load_vectors(9, vecs);
  rd(32'(REG_EVENTS), data);
  // read-back of every touched word
  foreach (readback_addr[i]) begin
    if (readback_addr[i] >= DEPTH) continue;
    wr(32'(REG_READ_ADDR), readback_addr[i]);
    rd(32'(REG_VEC_DRIVE), data);
    rd(32'(REG_VEC_OE), data);
    rd(32'(REG_VEC_EXPECT), data);
    rd(32'(REG_VEC_CARE), data);
  end
  // read-back issued right behind a load: the read takes the port ahead of the pending write
  for (int i = 0; i < 6; i++) begin
    vecs.delete();
    vecs.push_back(random_vec(50));
    wr(32'(REG_LOAD_ADDR), 20 % DEPTH);
    u_src.push(vecs[0].drive, 0);
    u_src.push(vecs[0].oe, 0);
    u_src.push(vecs[0].expect_bits, 0);
    u_src.push(vecs[0].care, 1);
    wait_cycles(rng.urange(0, 12));
    wr(32'(REG_READ_ADDR), 20 % DEPTH);
    rd(32'(REG_VEC_DRIVE), data);
    rd(32'(REG_VEC_CARE), data);
    wait_source_idle();
  end
endtask


// STOP in each of START, PLAY and DRAIN: pins released at once, DONE with END_REASON STOP.
task automatic test_stop();
  tvec_t vecs[$];
  for (int v = 0; v < 6; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  set_timing(5, 0, 1, 4, 2, 2, rng.rnd32() & wm(), rng.rnd32() & wm());
  clear_table();
  set_instr(0, OP_RUN, 0, 5, 0);
  axi.max_gap = 0;
  axi.ready_permille = 1000;
  axi.order = AXIL_TOGETHER;
  for (int delay = 0; delay < 45; delay++) begin
    fork
      run_cmd();
      begin
        wait_cycles(delay);
        wr(32'(REG_CMD), 32'h1 << CMD_STOP);
      end
    join
    wait_idle(1000);
    read_results();
  end
  axi.max_gap = 3;
  axi.ready_permille = 700;
  axi.order = AXIL_ORDER_RANDOM;
  for (int s = 0; s < 4; s++) begin
    $display("STOP seen in state %0d: %0d times", s, stops_in_state[s]);
    if (s > 0) begin
      checks++;
      if (stops_in_state[s] == 0) begin
        errors++;
        $display("ERROR no STOP in run state %0d", s);
      end
    end
  end
endtask

// Reset while running (pins released), in the middle of a load packet and while records stream.
task automatic test_reset_op();
  tvec_t vecs[$];
  for (int r = 0; r < 6; r++) begin
    for (int v = 0; v < 16; v++) vecs.push_back(loop_vec(rng.chance(50) ? 32'h3 : 0));
    load_vectors(0, vecs);
    vecs.delete();
    set_timing(rng.urange(4, 9), 0, 1, 3, 1, 2, rng.rnd32() & wm(), rng.rnd32() & wm());
    clear_table();
    set_instr(0, OP_RUN, 0, 15, 5);
    wr(32'(REG_MODE), 32'h1 << MODE_CAPTURE_ALL);
    u_sink.mode = rng.chance(50) ? u_sink.READY_RANDOM : u_sink.READY_ALWAYS;
    run_cmd();
    wait_cycles(rng.urange(5, 300));
    do_reset(rng.urange(1, 4));
    checks++;
    if (dut_oe !== '0) begin
      errors++;
      $display("ERROR pins not released after reset");
    end
    u_sink.mode = u_sink.READY_ALWAYS;
    // reset in the middle of a load packet
    wr(32'(REG_LOAD_ADDR), 0);
    for (int b = 0; b < 4 * 10; b++) u_src.push(rng.rnd32() & wm(), b == 39);
    wait_cycles(rng.urange(3, 40));
    do_reset(1);
    setup_after_reset();
  end
endtask

// From random initial state: registers at their reset values, then a run right away.
task automatic test_rand_init();
  tvec_t vecs[$];
  bit [31:0] data;
  for (int off = 0; off < 32'h80; off += 4) rd_any(off);
  rd_any(32'(REG_INSTR_BASE));
  rd_any(32'(REG_INSTR_BASE) + 4);
  setup_after_reset();
  for (int v = 0; v < 4; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  set_instr(0, OP_RUN, 0, 3, 0);
  run_cmd();  // the reset timing set
  wait_idle(1000);
  read_results();
  expect_value("run from reset values: compared vectors", model.cmp.vector_count, 4);
endtask

// PERIOD 4 through every kind of boundary: a free pin pulses (RZ, DRIVE 1 in every vector) once a period,
// the intervals between its rises must all be 4; also RUN to the first drive change.
task automatic test_period4();
  tvec_t vecs[$];
  bit [31:0] rz = 32'h1 << (WIDTH - 1);
  int unsigned k = 0;
  for (int v = 0; v < 16; v++) begin
    tvec_t t = loop_vec(0);
    t.oe |= rz | 32'h1;
    t.drive |= rz;
    t.expect_bits = ((t.oe & t.drive) | (~t.oe & pull_level)) & wm();
    vecs.push_back(t);
  end
  load_vectors(0, vecs);
  for (int r = 0; r < 4; r++) begin
    int unsigned d = rng.urange(0, 3);
    set_timing(4, d, 1, 3, 1, rng.urange(1, 2), rz | (rng.rnd32() & wm()), rng.rnd32() & wm() & ~rz);
    clear_table();
    k = 0;
    set_instr(k++, OP_RUN, 0, 0, 2);
    if (k < SEQ_LEN) set_instr(k++, OP_RUN, 1, 1, 0);
    if (k < SEQ_LEN) set_instr(k++, OP_WAIT, 0, 0, 1);
    if (k < SEQ_LEN) set_instr(k++, OP_RUN, 2, 5, 1);
    if (k < SEQ_LEN) set_instr(k++, OP_WAIT, 0, 0, 2);
    if (k < SEQ_LEN) set_instr(k++, OP_RUN, 6, 6, 0);
    if (k < SEQ_LEN) set_instr(k++, OP_WAIT_TRIG, 0, 0, 0);
    if (k < SEQ_LEN) set_instr(k++, OP_RUN, 7, 15, 0);
    if (k < SEQ_LEN) set_instr(k++, OP_RUN, 3, 3, 3);
    wr(32'(REG_SEQ_REPEAT), 3);
    period_pin = WIDTH - 1;
    period_expect = 4;
    start_trigger(2, 0);
    run_cmd();
    wait_idle(100000);
    stop_trigger();
    read_results();
  end
endtask

// The first fail's report: a wrong read on the chip, FAIL enabled in IRQ_ENABLE.
task automatic test_latency();
  for (int r = 0; r < 4; r++) begin
    clear_events();
    chip_fault_run("wrong", r % 2);
  end
endtask

// Random tables, timing sets, formats, pulls, vectors and modes on the loopback socket, with STOP and the
// trigger at random.
task automatic test_random();
  tvec_t vecs[$];
  start_trigger(3, 1);
  for (int r = 0; r < 10; r++) begin
    int unsigned p = rng.chance(30) ? 4 : rng.urange(4, 24);
    int unsigned d = rng.urange(0, p - 1);
    int unsigned pon = rng.urange(0, p - 1);
    int unsigned poff = rng.urange(pon + 1, p);
    int unsigned w = rng.urange(1, (p < 8) ? p : 8);
    int unsigned sat = rng.urange(0, p - w);
    int unsigned h = rng.urange(1, SEQ_LEN);
    pull_level = rng.rnd32() & wm();
    vecs.delete();
    for (int v = 0; v < 32 && v < int'(DEPTH); v++)
    vecs.push_back(rng.chance(50) ? loop_vec(0) : random_vec(40));
    load_vectors(0, vecs);
    set_timing(p, d, pon, poff, sat, w, rng.rnd32() & wm(), rng.rnd32() & wm());
    clear_table();
    for (int k = 0; k < int'(h); k++) begin
      int unsigned pick = rng.urange(0, 9);
      int unsigned top = (DEPTH < 32) ? DEPTH - 1 : 31;
      int unsigned first = rng.urange(0, top);
      int unsigned last = first + rng.urange(0, 4);
      if (last > top) last = top;
      if (pick < 6) set_instr(k, OP_RUN, first, last, rng.urange(0, 2));
      else if (pick < 8) set_instr(k, OP_WAIT, 0, 0, rng.urange(1, 3));
      else set_instr(k, OP_WAIT_TRIG, 0, 0, 0);
    end
    wr(32'(REG_SEQ_REPEAT), rng.urange(0, 3));
    wr(32'(REG_MODE), rng.urange(0, 3));
    u_sink.mode = rng.chance(30) ? u_sink.READY_RANDOM : u_sink.READY_ALWAYS;
    u_sink.ready_percent = rng.urange(10, 90);
    run_cmd();
    wait_cycles(rng.urange(50, 3000));
    if (rng.chance(60) || model.seq_repeat == 0) wr(32'(REG_CMD), 32'h1 << CMD_STOP);
    wait_idle(200000);
    read_results();
    u_sink.mode = u_sink.READY_ALWAYS;
    wait_records_drained(1000);
    clear_events();
  end
  stop_trigger();
endtask

// WAIT_TRIG against trigger pulses of 2 samples (removed by the filter: the slot never ends, STOP ends the
// run) and of exactly 3 samples (taken: the run goes on to its end).
task automatic trig_pulse(int unsigned samples);
  @(posedge clk);
  #(rng.urange(100, CLOCK_PERIOD - 100));
  trig = 1;
  #(samples * CLOCK_PERIOD);
  trig = 0;
endtask

task automatic test_trig_glitch();
  tvec_t vecs[$];
  for (int v = 0; v < 8; v++) vecs.push_back(loop_vec(0));
  load_vectors(0, vecs);
  set_timing(5, 0, 1, 4, 2, 2, 0, 0);
  clear_table();
  set_instr(0, OP_RUN, 0, 3, 0);
  set_instr(1, OP_WAIT_TRIG, 0, 0, 0);
  set_instr(2 % SEQ_LEN, OP_RUN, 4, 7, 0);
  wr(32'(REG_SEQ_REPEAT), 1);
  run_cmd();
  while (!(model.seq.state == RUN_PLAY && model.seq.cur.kind == SLOT_TRIG)) @(posedge clk);
  repeat (8) begin
    trig_pulse(2);
    wait_cycles(rng.urange(6, 20));
  end
  wr(32'(REG_CMD), 32'h1 << CMD_STOP);
  wait_idle(1000);
  read_results();
  expect_value("2-sample trigger pulses: END_REASON", model.seq.end_reason, END_STOP);
  expect_value("2-sample trigger pulses: compared vectors", model.cmp.vector_count, 4);
  run_cmd();
  while (!(model.seq.state == RUN_PLAY && model.seq.cur.kind == SLOT_TRIG)) @(posedge clk);
  wait_cycles(rng.urange(0, 12));
  trig_pulse(3);
  wait_idle(1000);
  read_results();
  expect_value("3-sample trigger pulse: END_REASON", model.seq.end_reason, END_DONE);
  expect_value("3-sample trigger pulse: compared vectors", model.cmp.vector_count, 8);
endtask

// The largest legal timing set: PERIOD 65535, the pulse window over the whole period, the widest window
// ending at the period's last phase, then DRIVE_AT at PERIOD-1.
task automatic test_long_period();
  tvec_t vecs[$];
  pull_level = rng.rnd32() & wm();
  for (int v = 0; v < 3; v++) vecs.push_back(loop_vec((v == 2) ? (32'h1 << rng.urange(0, WIDTH - 1)) : 0));
  load_vectors(0, vecs);
  set_timing(65535, 0, 0, 65535, 65527, 8, rng.rnd32() & wm(), rng.rnd32() & wm());
  clear_table();
  set_instr(0, OP_RUN, 0, 2, 0);
  wr(32'(REG_SEQ_REPEAT), 1);
  run_cmd();
  wait_idle(300000);
  read_results();
  expect_value("PERIOD 65535: compared vectors", model.cmp.vector_count, 3);
  expect_value("PERIOD 65535: failing vectors", model.cmp.fail_count, 1);
  expect_value("PERIOD 65535: first fail address", model.cmp.first.addr, 2);
  wr(32'(REG_DRIVE_AT), 65534);
  run_cmd();
  wait_idle(300000);
  read_results();
  expect_value("DRIVE_AT 65534: END_REASON", model.seq.end_reason, END_DONE);
endtask

// SEQ_REPEAT 0 past 65536 passes: the pass number wraps at 16 bits, the period stamp does not. One vector
// per pass whose released pin reads its pull level; the pull level flips after the wrap, so the first fail
// carries a wrapped pass number.
task automatic test_pass_wrap();
  tvec_t vecs[$];
  tvec_t t;
  pull_level = wm();
  t.drive = 0;
  t.oe = 0;
  t.expect_bits = wm();
  t.care = 32'h1;
  vecs.push_back(t);
  load_vectors(0, vecs);
  set_timing(4, 0, 1, 3, 1, 2, 0, 0);
  clear_table();
  set_instr(0, OP_RUN, 0, 0, 0);
  wr(32'(REG_SEQ_REPEAT), 0);
  wr(32'(REG_MODE), 0);
  run_cmd();
  while (model.seq.stamp < 32'd65536 + 32'(rng.urange(3, 40))) @(posedge clk);
  pull_level[0] = 1'b0;
  wait_cycles(40);
  wr(32'(REG_CMD), 32'h1 << CMD_STOP);
  wait_idle(1000);
  read_results();
  checks++;
  if (model.cmp.first.stamp < 32'd65536 || model.cmp.vector_count <= 65536) begin
    errors++;
    $display("ERROR the first fail came before the pass number wrapped");
  end
  expect_value("pass wrap: FIRST_FAIL_PASS is the stamp modulo 2^16", model.cmp.first.pass,
               model.cmp.first.stamp % 65536);
  pull_level = wm();
endtask

// READ_ADDR writes whose byte lane 0 is not written: the field keeps its value (WSTRB honoured byte by byte, the
// range check on the merged value), and the read-back reads the vector at that value; then a write of lane 0
// alone moves it, the upper lanes ignored.
task automatic expect_readback(string what, int unsigned addr, tvec_t want);
  bit [31:0] data;
  rd(32'(REG_READ_ADDR), data);
  expect_value({what, ": READ_ADDR"}, data, addr);
  rd(32'(REG_VEC_DRIVE), data);
  expect_value({what, ": VEC_DRIVE"}, data, want.drive);
  rd(32'(REG_VEC_OE), data);
  expect_value({what, ": VEC_OE"}, data, want.oe);
  rd(32'(REG_VEC_EXPECT), data);
  expect_value({what, ": VEC_EXPECT"}, data, want.expect_bits);
  rd(32'(REG_VEC_CARE), data);
  expect_value({what, ": VEC_CARE"}, data, want.care);
endtask

task automatic test_readback_strobes();
  tvec_t vecs[$];
  bit [3:0] no_lane0[] = '{4'b0000, 4'b0010, 4'b0100, 4'b1000, 4'b1110, 4'b0110};
  int unsigned count = (DEPTH < 16) ? DEPTH : 16;
  int unsigned held;
  bit [1:0] resp;
  for (int v = 0; v < int'(count); v++) vecs.push_back(random_vec(50));
  load_vectors(0, vecs);
  held = rng.urange(0, count - 1);
  wr(32'(REG_READ_ADDR), held);
  expect_readback("full write", held, vecs[held]);
  for (int r = 0; r < 12; r++) begin
    int unsigned other = (held + rng.urange(1, count - 1)) % count;
    bit [3:0] strb = no_lane0[r%no_lane0.size()];
    axi.write_resp(32'(REG_READ_ADDR), (rng.rnd32() & 32'hFFFF_FF00) | 32'(other), strb, resp);
    expect_value($sformatf("READ_ADDR write, WSTRB %b: BRESP", strb), resp, AXIL_OKAY);
    expect_readback($sformatf("lane 0 not written (WSTRB %b)", strb), held, vecs[held]);
    axi.write_resp(32'(REG_READ_ADDR), (rng.rnd32() & 32'hFFFF_FF00) | 32'(other), 4'b0001, resp);
    expect_value("READ_ADDR write, lane 0 only: BRESP", resp, AXIL_OKAY);
    held = other;
    expect_readback("lane 0 only", held, vecs[held]);
  end
endtask

task automatic run_test(string name);
  if (name != "rand_init") setup_after_reset();
  case (name)
    "chip_good": test_chip_good();
    "kinds": test_kinds();
    "seq_repeat": test_seq_repeat();
    "wait_trig": test_wait_trig();
    "trig_glitch": test_trig_glitch();
    "long_period": test_long_period();
    "pass_wrap": test_pass_wrap();
    "formats": test_formats();
    "strobe_widths": test_strobe_widths();
    "stop_on_fail": test_stop_on_fail();
    "chip_stuck": test_chip_fault("stuck");
    "chip_slow": test_chip_fault("slow");
    "chip_wrong": test_chip_fault("wrong");
    "capture_all": test_capture_all();
    "bad_run": test_bad_run();
    "bad_access": test_bad_access();
    "load_errors": test_load_errors();
    "stop": test_stop();
    "reset_op": test_reset_op();
    "rand_init": test_rand_init();
    "period4": test_period4();
    "latency": test_latency();
    "random": test_random();
    "readback_strobes": test_readback_strobes();
    default: begin
      $display("ERROR unknown test %s", name);
      errors++;
    end
  endcase
endtask
