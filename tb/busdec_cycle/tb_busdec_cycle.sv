// busdec_cycle unit bench: filtered-pin stimulus (Z80-shaped M-cycles at the filtered level, or random pins
// holding each level at least FILTER_LEN cycles), timestamp loads, counter clears and reset in operation;
// every output compared each cycle with bdcy_model; RFSH next to a fetch's end also against the stimulus.
module tb_busdec_cycle;
  import busdec_pkg::*;
  import km_bench_pkg::*;
  import bdcy_model_pkg::*;

  localparam int unsigned MAX_CYCLES = 2000000;
  localparam int unsigned MIN_HOLD = FILTER_LEN_MIN;  // the front end holds every filtered level this long
  // rfsh_order cases: a fetch or an acknowledge, RFSH early or late; the other cycles of that stimulus
  localparam int unsigned ORDER_FETCH_EARLY = 0;
  localparam int unsigned ORDER_FETCH_LATE = 1;
  localparam int unsigned ORDER_INTA_EARLY = 2;
  localparam int unsigned ORDER_INTA_LATE = 3;
  localparam int unsigned ORDER_OTHER = 4;
  localparam int unsigned ORDER_CASES = 5;

  bit                                        clk;
  logic                                      rst_n;
  pins_t                                     pins;
  logic       [    DATA_W-1:0]               data_dly;
  logic       [ TIMEOUT_W-1:0]               timeout;
  logic                                      ts_load;
  logic       [      TS_W-1:0]               ts_value;
  logic                                      clear_counters;
  logic                                      dut_rec_valid;
  record_t                                   dut_rec;
  logic       [NUM_CAUSES-1:0]               dut_viol_pulse;
  logic                                      dut_halt_pulse;
  logic                                      dut_reset_pulse;
  logic                                      dut_stopped;
  logic       [ NUM_STATE-1:0]               dut_levels;
  logic       [      TS_W-1:0]               dut_timestamp;
  logic       [NUM_CAUSES-1:0][VCOUNT_W-1:0] dut_viol_count;
  cyc_state_e                                dut_state;

  km_bench_clock #(
      .HALF_PERIOD    (5),
      .WATCHDOG_CYCLES(MAX_CYCLES)
  ) u_clock (
      .o_clk(clk)
  );

  busdec_cycle dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pins          (pins),
      .i_data_dly      (data_dly),
      .i_timeout       (timeout),
      .i_ts_load       (ts_load),
      .i_ts_value      (ts_value),
      .i_clear_counters(clear_counters),
      .o_rec_valid     (dut_rec_valid),
      .o_rec           (dut_rec),
      .o_viol_pulse    (dut_viol_pulse),
      .o_halt_pulse    (dut_halt_pulse),
      .o_reset_pulse   (dut_reset_pulse),
      .o_stopped       (dut_stopped),
      .o_levels        (dut_levels),
      .o_timestamp     (dut_timestamp),
      .o_viol_count    (dut_viol_count),
      .o_state         (dut_state)
  );

  typedef struct {
    pins_t           pins;
    bit [DATA_W-1:0] data;
  } phase_t;

  bdcy_model                    model;
  km_xorshift                   rng;
  string                        test_name;
  longint unsigned              errors;
  longint unsigned              checks;
  longint unsigned              cycle;
  longint unsigned              run_cycles;
  pins_t                        wave_q                                                         [          $];
  bit              [DATA_W-1:0] data_q                                                         [          $];
  // coverage of what the stimulus reached; a directed test fails when its goal was not reached
  longint unsigned              type_seen                                                      [  NUM_TYPES];
  longint unsigned              cause_seen                                                     [ NUM_CAUSES];
  longint unsigned              state_recs;
  longint unsigned              delayed_state_recs;
  longint unsigned              wait_recs;
  longint unsigned              prefix_recs;
  longint unsigned              sat_recs;
  longint unsigned              epoch_wraps;
  longint unsigned              viol_sat;
  longint unsigned              reset_count;
  bit                           in_reset_seen;
  bit                           inject_viol;
  bit                           viol_sat_done;
  bit                           wrap_loads;
  int unsigned                  reset_every;
  int unsigned                  half_len;  // cycles per CLK half period of the shaped stimulus
  pins_t                        idle_pins;
  bit              [DATA_W-1:0] cur_data;
  // rfsh_order: the bus record types the stimulus makes, in order, each with its case (ORDER_* below)
  cycle_type_e                  expect_type_q                                                  [          $];
  int unsigned                  expect_case_q                                                  [          $];
  longint unsigned              order_matched                                                  [ORDER_CASES];
  longint unsigned              order_wrong;

  // ---------------------------------------------------------------------------------------------
  // Z80-shaped M-cycles at the filtered level, from the bus timing table of the specification
  // ---------------------------------------------------------------------------------------------
  function automatic void put(pins_t value, bit [DATA_W-1:0] data, int unsigned cycles);
    value.data = data;
    repeat (cycles) begin
      wave_q.push_back(value);
      data_q.push_back(data);
    end
  endfunction

  // half T-state with CLK high (first half) or low; strobes change with CLK, I/O strobes one cycle later
  function automatic void half(pins_t value, bit high, bit [DATA_W-1:0] data);
    value.clk = high;
    put(value, data, half_len);
  endfunction

  function automatic pins_t idle_bus(bit [ADDR_W-1:0] address);
    pins_t value;
    value = idle_pins;
    value.addr = address;
    return value;
  endfunction

  // an M1 cycle (fetch, or acknowledge with its automatic wait states) from T1 up to its last Tw, leaving the
  // strobes asserted for the low half of T2 or the last Tw
  function automatic void m1_strobes(inout pins_t strobes, input bit is_inta, input int unsigned wait_count,
                                     input bit [DATA_W-1:0] data);
    strobes.m1 = 1;
    half(strobes, 1, data);
    if (!is_inta) begin
      strobes.mreq = 1;
      strobes.rd   = 1;
    end
    half(strobes, 0, data);
    half(strobes, 1, data);
    if (is_inta) begin
      // two automatic wait states; IORQ inside them
      half(strobes, 0, data);
      half(strobes, 1, data);
      strobes.iorq = 1;
      half(strobes, 0, data);
      half(strobes, 1, data);
    end
    for (int w = 0; w < int'(wait_count); w++) begin
      strobes.wait_req = 1;
      half(strobes, 0, data);
      strobes.wait_req = 0;
      half(strobes, 1, data);
    end
  endfunction

  function automatic void m_cycle(cycle_type_e kind, int unsigned wait_count);
    pins_t base;
    pins_t strobes;
    bit [DATA_W-1:0] data;
    bit [ADDR_W-1:0] address;
    address = ADDR_W'(rng.rnd32());
    data = rng.chance(30) ? (rng.chance(50) ? PREFIX_CB : (rng.chance(50) ? PREFIX_ED : PREFIX_FD)) :
        DATA_W'(rng.rnd32());
    base = idle_bus(address);
    strobes = base;
    case (kind)
      TYPE_FETCH, TYPE_INTA: begin
        m1_strobes(strobes, kind == TYPE_INTA, wait_count, data);
        half(strobes, 0, data);
        // refresh: T3, T4
        base.addr = ADDR_W'(rng.rnd32());
        base.rfsh = 1;
        half(base, 1, data);
        base.mreq = 1;
        half(base, 0, data);
        half(base, 1, data);
        base.mreq = 0;
        half(base, 0, data);
        base.rfsh = 0;
      end
      TYPE_MEM_RD, TYPE_MEM_WR, TYPE_OTHER: begin
        half(base, 1, data);
        strobes.mreq = 1;
        strobes.rd   = (kind == TYPE_MEM_RD);
        half(strobes, 0, data);
        half(strobes, 1, data);
        strobes.wr = (kind == TYPE_MEM_WR);
        for (int w = 0; w < int'(wait_count); w++) begin
          strobes.wait_req = 1;
          half(strobes, 0, data);
          strobes.wait_req = 0;
          half(strobes, 1, data);
        end
        half(strobes, 0, data);
        half(strobes, 1, data);
        half(base, 0, data);
      end
      default: begin  // I/O read or write
        half(base, 1, data);
        half(base, 0, data);
        // IORQ and RD/WR after the rising edge of T2
        base.clk = 1;
        put(base, data, 1);
        strobes.iorq = 1;
        strobes.rd   = (kind == TYPE_IO_RD);
        strobes.wr   = (kind == TYPE_IO_WR);
        strobes.clk  = 1;
        put(strobes, data, half_len - 1);
        half(strobes, 0, data);
        half(strobes, 1, data);
        for (int w = 0; w < int'(wait_count) + 1; w++) begin
          strobes.wait_req = (w < int'(wait_count));
          half(strobes, 0, data);
          strobes.wait_req = 0;
          half(strobes, 1, data);
        end
        half(base, 0, data);
      end
    endcase
  endfunction

  // RFSH next to the end of a fetch's MREQ or an acknowledge's IORQ (Cycle decoder: M1 comes before RFSH),
  // as the front end delivers it at FILTER_LEN 2. Early: RFSH falls one sample before the strobe, M1 and RD
  // rise, so RFSH is asserted in the strobe's last cycle. Late: RFSH falls one sample after them together
  // with a FILTER_LEN-1 sample glitch on the strobe, which keeps the filtered strobe 2 x (FILTER_LEN-1)
  // cycles longer than M1 and RD, with RFSH asserted in its last cycle. Then the refresh, as in m_cycle.
  function automatic void rfsh_order_cycle(bit is_inta, bit late, int unsigned wait_count);
    pins_t base;
    pins_t strobes;
    pins_t tail;
    bit [DATA_W-1:0] data;
    base = idle_bus(ADDR_W'(rng.rnd32()));
    data = DATA_W'(rng.rnd32());
    strobes = base;
    m1_strobes(strobes, is_inta, wait_count, data);
    if (late) begin
      half(strobes, 0, data);
    end else begin
      strobes.clk = 0;
      put(strobes, data, half_len - 1);
      strobes.rfsh = 1;
      put(strobes, data, 1);
    end
    // T3: M1 and RD end, the refresh address and RFSH; the strobe ends with them or two cycles later
    base.addr = ADDR_W'(rng.rnd32());
    base.rfsh = 1;
    if (late) begin
      tail      = base;
      tail.clk  = 1;
      tail.rfsh = 0;
      tail.mreq = !is_inta;
      tail.iorq = is_inta;
      put(tail, data, 1);
      tail.rfsh = 1;
      put(tail, data, 1);
      base.clk = 1;
      put(base, data, half_len - 2);
    end else begin
      half(base, 1, data);
    end
    base.mreq = 1;
    half(base, 0, data);
    half(base, 1, data);  // T4
    base.mreq = 0;
    half(base, 0, data);
    expect_type_q.push_back(is_inta ? TYPE_INTA : TYPE_FETCH);
    expect_case_q.push_back(
        is_inta ? (late ? ORDER_INTA_LATE : ORDER_INTA_EARLY) :
                                      (late ? ORDER_FETCH_LATE : ORDER_FETCH_EARLY));
    expect_type_q.push_back(TYPE_REFRESH);
    expect_case_q.push_back(ORDER_OTHER);
  endfunction

  // a violation pattern of the chosen cause inside or between cycles
  function automatic void violation(int unsigned cause);
    pins_t value;
    bit [DATA_W-1:0] data;
    value = idle_bus(ADDR_W'(rng.rnd32()));
    data  = DATA_W'(rng.rnd32());
    case (cause)
      CAUSE_RD_WR: begin
        value.mreq = 1;
        value.rd   = 1;
        put(value, data, half_len);
        value.wr = 1;
        put(value, data, rng.urange(MIN_HOLD, half_len));
      end
      CAUSE_REQ_BOTH: begin
        value.iorq = 1;
        value.rd   = 1;
        put(value, data, half_len);
        value.mreq = 1;
        put(value, data, rng.urange(MIN_HOLD, half_len));
      end
      CAUSE_NO_CLK: begin
        value.clk  = wave_q.size() != 0 ? wave_q[$].clk : 0;
        value.mreq = 1;
        value.wr   = 1;
        put(value, data, rng.urange(MIN_HOLD, 3 * half_len));
      end
      CAUSE_WDATA: begin
        value.mreq = 1;
        value.wr   = 1;
        put(value, data, half_len);
        repeat (rng.urange(1, 3)) put(value, DATA_W'(rng.rnd32()), MIN_HOLD);
        value.clk = 1;
        put(value, data, half_len);
      end
      default: begin  // clock stop: longer than TIMEOUT without an edge
        value.clk = wave_q.size() != 0 ? wave_q[$].clk : 0;
        put(value, data, int'(timeout) + rng.urange(1, 20));
      end
    endcase
    value = idle_pins;
    put(value, data, MIN_HOLD);
  endfunction

  function automatic void state_changes();
    idle_pins.halt  = rng.chance(20) ? !idle_pins.halt : idle_pins.halt;
    idle_pins.busak = rng.chance(15) ? !idle_pins.busak : idle_pins.busak;
    idle_pins.reset = rng.chance(10) ? !idle_pins.reset : idle_pins.reset;
    idle_pins.intr  = rng.chance(20) ? !idle_pins.intr : idle_pins.intr;
    idle_pins.nmi   = rng.chance(20) ? !idle_pins.nmi : idle_pins.nmi;
  endfunction

  // random filtered pins: every bit keeps a level for MIN_HOLD..hold cycles
  int unsigned bit_hold[PINS_W];
  function automatic pins_t random_pins(pins_t current, int unsigned hold_max);
    bit [PINS_W-1:0] bits;
    bits = current;
    for (int b = 0; b < PINS_W; b++) begin
      if (bit_hold[b] != 0) bit_hold[b]--;
      else begin
        bits[b] = !bits[b];
        bit_hold[b] = rng.urange(MIN_HOLD - 1, hold_max);
      end
    end
    return pins_t'(bits);
  endfunction

  function automatic void refill();
    int unsigned choice;
    case (test_name)
      "random", "reset_op", "clear": begin
        pins_t value;
        value = wave_q.size() != 0 ? wave_q[$] : idle_pins;
        repeat (64) begin
          value = random_pins(value, 12);
          cur_data = rng.chance(40) ? DATA_W'(rng.rnd32()) : cur_data;
          put(value, cur_data, 1);
        end
      end
      "rfsh_order": begin
        // an idle half T-state first (also over the reset at the start), then one M-cycle
        put(idle_pins, cur_data, half_len);
        if (rng.chance(20)) begin
          m_cycle(TYPE_MEM_RD, 0);
          expect_type_q.push_back(TYPE_MEM_RD);
          expect_case_q.push_back(ORDER_OTHER);
        end else begin
          rfsh_order_cycle(rng.chance(30), rng.chance(50), rng.chance(60) ? 0 : rng.urange(1, 2));
        end
      end
      default: begin
        if (rng.chance(10)) state_changes();
        choice = rng.urange(0, 99);
        if (inject_viol && choice < 25) violation(rng.urange(0, NUM_CAUSES - 1));
        else m_cycle(cycle_type_e'(rng.urange(0, NUM_TYPES - 1)), rng.chance(50) ? 0 : rng.urange(1, 3));
        if (test_name == "saturate" && !viol_sat_done) begin
          // write data changing every MIN_HOLD cycles under one long WR: VIOL_COUNT(WDATA) saturates
          pins_t value;
          viol_sat_done = 1;
          value = idle_bus(16'h4321);
          value.mreq = 1;
          value.wr = 1;
          for (int k = 0; k < 2 * int'(VCOUNT_MAX) + 64; k++) put(value, 8'(k), MIN_HOLD);
          value = idle_pins;
          put(value, cur_data, MIN_HOLD);
        end
        if (test_name == "saturate" && rng.chance(20)) begin
          pins_t value;
          value = idle_bus(16'h1234);
          value.mreq = 1;
          value.rd = 1;
          for (int k = 0; k < 600; k++) begin
            value.clk = !value.clk;
            value.wait_req = 1;
            put(value, cur_data, MIN_HOLD);
          end
          value = idle_pins;
          put(value, cur_data, MIN_HOLD);
        end
      end
    endcase
  endfunction

  task automatic report_and_finish();
    bit missing;
    $display("types seen: FETCH %0d MEM_RD %0d MEM_WR %0d IO_RD %0d IO_WR %0d INTA %0d REFRESH %0d OTHER %0d",
             type_seen[0], type_seen[1], type_seen[2], type_seen[3], type_seen[4], type_seen[5],
             type_seen[6], type_seen[7]);
    $display("causes seen: RD_WR %0d REQ_BOTH %0d NO_CLK %0d WDATA %0d CLOCK_STOP %0d", cause_seen[0],
             cause_seen[1], cause_seen[2], cause_seen[3], cause_seen[4]);
    $display(
        "state records %0d (delayed %0d), with waits %0d, prefix %0d, saturated %0d, epoch wraps %0d, resets %0d",
        state_recs, delayed_state_recs, wait_recs, prefix_recs, sat_recs, epoch_wraps, reset_count);
    missing = 0;
    if (test_name == "rfsh_order") begin
      $display(
          "RFSH order: fetch early %0d late %0d, acknowledge early %0d late %0d, other %0d, wrong type %0d",
          order_matched[ORDER_FETCH_EARLY], order_matched[ORDER_FETCH_LATE], order_matched[ORDER_INTA_EARLY],
          order_matched[ORDER_INTA_LATE], order_matched[ORDER_OTHER], order_wrong);
      foreach (order_matched[k]) if (order_matched[k] == 0) missing = 1;
    end else if (test_name != "random" && test_name != "reset_op" && test_name != "clear") begin
      for (int y = 0; y < NUM_TYPES - 1; y++) if (type_seen[y] == 0) missing = 1;
      if (state_recs == 0 || wait_recs == 0 || prefix_recs == 0) missing = 1;
    end
    if (test_name == "violations") foreach (cause_seen[k]) if (cause_seen[k] == 0) missing = 1;
    if (test_name == "saturate" && (sat_recs == 0 || viol_sat == 0)) missing = 1;
    if (test_name == "timestamp" && epoch_wraps == 0) missing = 1;
    if (test_name == "reset_op" && reset_count < 2) missing = 1;
    if (missing) begin
      $display("ERROR: the test's stimulus did not reach its goal");
      errors++;
    end
    finish_verdict(errors, checks);
  endtask

  initial begin
    test_name = test_arg("cycles");
    rng = new(64'h0BDC_0000_0000_0002 ^ longint'(seed_arg()));
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    state_recs = 0;
    delayed_state_recs = 0;
    wait_recs = 0;
    prefix_recs = 0;
    sat_recs = 0;
    epoch_wraps = 0;
    viol_sat = 0;
    viol_sat_done = 0;
    reset_count = 0;
    foreach (type_seen[y]) type_seen[y] = 0;
    foreach (cause_seen[k]) cause_seen[k] = 0;
    foreach (order_matched[k]) order_matched[k] = 0;
    order_wrong = 0;
    foreach (bit_hold[b]) bit_hold[b] = rng.urange(0, 8);
    inject_viol = 0;
    wrap_loads = 0;
    reset_every = 0;
    run_cycles = 60000;
    half_len = rng.urange(4, 12);
    idle_pins = '0;
    cur_data = '0;
    case (test_name)
      "cycles": ;
      "random": run_cycles = 100000;
      "violations": inject_viol = 1;
      "timestamp": wrap_loads = 1;
      "saturate": run_cycles = 400000;
      "clear": ;
      "reset_op": reset_every = 4999;
      "rfsh_order": ;
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    rst_n = 1'b0;
    pins = '0;
    data_dly = '0;
    timeout = TIMEOUT_W'(rng.urange(20, 60));
    ts_load = 1'b0;
    ts_value = '0;
    clear_counters = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    if (in_reset_seen) begin
      checks++;
      if (dut_rec_valid !== model.rec_valid || (model.rec_valid && dut_rec !== model.rec) ||
          dut_viol_pulse !== model.viol_pulse || dut_halt_pulse !== model.halt_pulse ||
          dut_reset_pulse !== model.reset_pulse || dut_stopped !== model.stopped ||
          dut_levels !== model.levels(
              pins
          ) || dut_timestamp !== model.ts[TS_W-1:0] || dut_state !== model.state) begin
        errors++;
        if (errors < 10) begin
          $display(
              "ERROR cycle %0d: rec_valid %b/%b rec %h/%h viol %b/%b halt %b/%b reset %b/%b stopped %b/%b",
              cycle, dut_rec_valid, model.rec_valid, dut_rec, model.rec, dut_viol_pulse, model.viol_pulse,
              dut_halt_pulse, model.halt_pulse, dut_reset_pulse, model.reset_pulse, dut_stopped,
              model.stopped);
          $display("  levels %b/%b ts %h/%h state %0d/%0d", dut_levels, model.levels(pins), dut_timestamp,
                   model.ts[TS_W-1:0], dut_state, model.state);
        end
      end
      for (int k = 0; k < NUM_CAUSES; k++) begin
        if (dut_viol_count[k] !== VCOUNT_W'(model.viol_count[k])) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR cycle %0d: VIOL_COUNT(%0d) %0d expect %0d",
                cycle,
                k,
                dut_viol_count[k],
                model.viol_count[k]
            );
        end
      end
      // rfsh_order: each bus record against the type its stimulus was built for
      if (test_name == "rfsh_order" && dut_rec_valid === 1'b1 && dut_rec.kind == KIND_BUS) begin
        if (expect_type_q.size() == 0) begin
          errors++;
          order_wrong++;
          $display("ERROR cycle %0d: bus record type %0d with none expected", cycle, dut_rec.ctype);
        end else begin
          cycle_type_e expect_type;
          int unsigned expect_case;
          expect_type = expect_type_q.pop_front();
          expect_case = expect_case_q.pop_front();
          if (dut_rec.ctype != expect_type) begin
            errors++;
            order_wrong++;
            if (order_wrong < 10)
              $display(
                  "ERROR cycle %0d: bus record type %0d, expected %0d (case %0d)",
                  cycle,
                  dut_rec.ctype,
                  expect_type,
                  expect_case
              );
          end else begin
            order_matched[expect_case]++;
          end
        end
      end
      if (model.rec_valid && rst_n) begin
        if (model.rec.kind == KIND_BUS) begin
          type_seen[model.rec.ctype]++;
          if (model.rec.waits != 0) wait_recs++;
          if (model.rec.prefix) prefix_recs++;
          if (model.rec.info[INFO_TSTATES_LSB+:COUNT8_W] == 8'hFF) sat_recs++;
        end else state_recs++;
      end
    end
    model.step(rst_n, pins, data_dly, timeout, ts_load, ts_value, clear_counters);
    if (rst_n) begin
      for (int k = 0; k < NUM_CAUSES; k++) if (model.last_detect[k]) cause_seen[k]++;
      if (model.last_delayed_state) delayed_state_recs++;
      if (model.viol_count[CAUSE_WDATA] == VCOUNT_MAX) viol_sat++;
      if (ts_load == 0 && model.ts[TS_W-1:0] == 0) epoch_wraps++;
    end
    if (!rst_n) in_reset_seen = 1;
    // inputs of the next cycle
    rst_n <= (cycle >= 3) && !(reset_every != 0 && cycle % reset_every < 2);
    if (reset_every != 0 && cycle % reset_every == 0) reset_count++;
    if (wave_q.size() < 2) refill();
    pins <= wave_q.pop_front();
    data_dly <= data_q.pop_front();
    ts_load <= wrap_loads ? rng.chance(1) : rng.chance(0);
    ts_value <= wrap_loads ? 32'hFFFF_FF00 + rng.urange(0, 255) : rng.rnd32();
    clear_counters <= (test_name == "clear" || test_name == "violations") ? rng.chance(1) : 1'b0;
    if (cycle == run_cycles) report_and_finish();
  end

endmodule
