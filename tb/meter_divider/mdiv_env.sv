// One meter_divider under test with its channel-slot models and reference: every cycle the grant is checked
// against a round-robin model of the specification, o_busy against the grant-to-result schedule, and each result
// field by field against the gate the slot held when it was taken and the exact quotients of mdiv_ref_pkg.
module mdiv_env
  import meter_pkg::*;
  import km_bench_pkg::*;
  import mdiv_ref_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned CLK_HZ   = 400_000_000,
    parameter int unsigned ENV_ID   = 0
) (
    input  bit              i_clk,
    output bit              o_done,
    output longint unsigned o_errors,
    output longint unsigned o_checks
);

  localparam int unsigned MAX_ERRORS = 10;
  localparam longint unsigned SUM_MAX = (64'd1 << 48) - 1;
  localparam longint unsigned COUNT_MAX = (64'd1 << 32) - 1;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                   rst_n;
  logic                   start;
  logic    [CHANNELS-1:0] pending;
  gate_t   [CHANNELS-1:0] gates;
  logic    [CHANNELS-1:0] take;
  logic                   res_valid;
  result_t                res;
  logic                   busy;

  meter_divider #(
      .CHANNELS(CHANNELS),
      .CLK_HZ  (CLK_HZ)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_pending  (pending),
      .i_gates    (gates),
      .o_take     (take),
      .o_res_valid(res_valid),
      .o_res      (res),
      .o_busy     (busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Bench state: the channels' slots (as the channel specification's slot rule), the divider reference
  // ---------------------------------------------------------------------------------------------
  km_xorshift rng;
  string test_name;
  longint unsigned cycle;
  longint unsigned errors;
  longint unsigned checks;

  bit slot_pending[CHANNELS];
  gate_t slot_gate[CHANNELS];
  bit [31:0] next_gate_number[CHANNELS];

  // divider reference
  bit initialized;
  int last_grant;
  bit job_valid;
  int job_channel;
  gate_t job_gate;
  longint unsigned job_grant_cycle;
  ref_quotients_t job_quotients;

  // test policy
  int unsigned close_per_100k[CHANNELS];  // chance per cycle, in 1/100000
  int unsigned corner_percent;
  int unsigned take_close_percent;
  int unsigned start_per_100k;
  int unsigned reset_per_100k;
  int unsigned all_close_gap;
  longint unsigned next_all_close;
  longint unsigned run_cycles;
  bit timed_aborts;
  int unsigned reset_left;
  longint unsigned planned_start_cycle;
  longint unsigned planned_reset_cycle;

  // measurements
  longint unsigned results_checked;
  longint unsigned quotients_checked;
  longint unsigned quotients_equal;
  longint unsigned overruns;
  longint unsigned take_close_same_cycle;
  longint unsigned grants;
  longint unsigned grants_multi_pending;
  longint unsigned grants_all_pending;
  longint unsigned aborts_in_flight;
  longint unsigned discarded_at_valid;
  longint unsigned resets_in_flight;
  longint unsigned back_to_back_grants;
  longint unsigned sat_seen[3];
  longint unsigned unsat_seen[3];
  longint unsigned zero_divisor_seen;
  int unsigned other_grants_waiting[CHANNELS];
  int unsigned max_other_grants;
  longint unsigned min_latency;
  longint unsigned max_latency;

  function automatic void fail(string message);
    errors++;
    $display("MISMATCH env %0d (CHANNELS %0d) cycle %0d: %s", ENV_ID, CHANNELS, cycle, message);
  endfunction

  function automatic longint unsigned rnd64();
    return {rng.rnd32(), rng.rnd32()};
  endfunction

  // uniform in low..high on 64 bits (high - low below 2^63)
  function automatic longint unsigned range64(longint unsigned low, longint unsigned high);
    if (high <= low) return low;
    return low + (rnd64() % (high - low + 64'd1));
  endfunction

  function automatic gate_t random_fields();
    gate_t gate;
    gate.gate_number = rng.rnd32();
    gate.period_count = rng.rnd32();
    gate.sum_period = 48'(rnd64());
    gate.sum_high = 48'(rnd64());
    gate.sum_sq = rnd64();
    gate.min_period = rng.rnd32();
    gate.max_period = rng.rnd32();
    gate.min_high = rng.rnd32();
    gate.max_high = rng.rnd32();
    gate.sq_over = rng.chance(50);
    gate.oor = rng.chance(50);
    return gate;
  endfunction

  // A gate as a channel closes it: n whole periods of 4 .. 2^32-1 cycles, high time below the period sum.
  function automatic gate_t channel_gate();
    gate_t gate;
    longint unsigned count;
    longint unsigned period_max;
    longint unsigned mean_period;
    longint unsigned sum_period;
    int unsigned kind;
    gate = random_fields();
    kind = rng.urange(0, 99);
    if (kind < 25) count = 1;
    else if (kind < 55) count = rng.urange(2, 100);
    else if (kind < 90) count = rng.urange(1, 65536);
    else count = rng.urange(1, 32'h7FFF_FFFF);
    period_max = SUM_MAX / count;
    if (period_max > COUNT_MAX) period_max = COUNT_MAX;
    kind = rng.urange(0, 99);
    if (kind < 40) mean_period = range64(4, 64'd100_000 < period_max ? 64'd100_000 : period_max);
    else mean_period = range64(4, period_max);
    sum_period = count * mean_period + range64(0, count - 1);
    if (sum_period > SUM_MAX) sum_period = SUM_MAX;
    gate.period_count = 32'(count);
    gate.sum_period = 48'(sum_period);
    gate.sum_high = 48'(range64(0, sum_period - 1));
    return gate;
  endfunction

  // Operands at the edges of the quotients: zero counts and sums, period count 1, the largest sums, and
  // operands that put a quotient at, just below or just above its saturation bound.
  function automatic gate_t corner_gate();
    gate_t gate;
    longint unsigned count;
    longint unsigned sum_period;
    longint unsigned sum_high;
    bit [127:0] numerator;
    bit [127:0] divisor;
    int signed delta;
    gate = random_fields();
    count = gate.period_count;
    sum_period = gate.sum_period;
    sum_high = gate.sum_high;
    delta = int'(rng.urange(0, 3)) - 1;
    case (rng.urange(
        0, 15
    ))
      0: count = 0;
      1: begin
        count = 0;
        sum_period = 0;
        sum_high = 0;
      end
      2: begin
        count = 1;
        sum_period = range64(1, COUNT_MAX);
        sum_high = range64(0, sum_period - 1);
      end
      3: begin
        count = 1;
        sum_period = SUM_MAX;
        sum_high = SUM_MAX;
      end
      4: begin
        count = COUNT_MAX;
        sum_period = SUM_MAX;
        sum_high = SUM_MAX - 1;
      end
      5: begin
        sum_period = 0;
        sum_high   = rng.chance(50) ? 0 : sum_high;
      end
      6: begin
        if (sum_period == 0) sum_period = 1;
        sum_high = sum_period - 1;
      end
      7: sum_high = sum_period;
      8: begin
        if (sum_period == SUM_MAX) sum_period = SUM_MAX - 1;
        sum_high = range64(sum_period + 1, SUM_MAX);
      end
      9: begin
        // MEAN near 2^48: SUM_PERIOD x 2^16 / COUNT around 2^48
        count = rng.urange(1, 65535);
        sum_period = longint'(count << 32) + longint'(delta);
      end
      10: begin
        // FREQ near 2^32: SUM_PERIOD around CLK_HZ x COUNT x 16 / 2^32
        numerator = (128'(CLK_HZ) * 128'(count)) << 4;
        divisor   = (numerator >> 32) + 128'(delta + 1);
        if (rng.chance(30)) divisor = numerator / 128'(32'hFFFF_FFFF);
        if (divisor == 0) divisor = 1;
        sum_period = 64'(divisor);
        if (sum_period > SUM_MAX) sum_period = SUM_MAX;
      end
      11: begin
        // DUTY near 2^16 with small period sums
        sum_period = rng.urange(1, 3) + (rng.chance(50) ? 65533 : 0);
        sum_high   = sum_period - 1 + longint'(rng.urange(0, 1));
      end
      12: begin
        count = 1;
        sum_period = rng.urange(1, 3);
      end
      13: begin
        // periods mode at its largest: 65536 periods
        count = 65536;
        sum_period = count * range64(4, COUNT_MAX);
        sum_high = range64(0, sum_period - 1);
      end
      14: begin
        count = COUNT_MAX;
        sum_period = SUM_MAX;
        sum_high = SUM_MAX;
      end
      default: begin
        count = rng.chance(50) ? 1 : COUNT_MAX;
        sum_period = rng.chance(50) ? 1 : SUM_MAX;
        sum_high = rng.chance(50) ? 0 : SUM_MAX;
      end
    endcase
    gate.period_count = 32'(count);
    gate.sum_period = 48'(sum_period);
    gate.sum_high = 48'(sum_high);
    return gate;
  endfunction

  function automatic gate_t new_gate(int channel);
    gate_t gate;
    gate = rng.chance(corner_percent) ? corner_gate() : channel_gate();
    gate.gate_number = next_gate_number[channel];
    next_gate_number[channel]++;
    return gate;
  endfunction

  // The specification's grant in cycle t: divider idle, not a start cycle, first pending after last_grant.
  function automatic bit model_idle();
    return !job_valid || cycle >= job_grant_cycle + REF_DIV_LATENCY;
  endfunction

  function automatic int expected_grant(bit start_now);
    if (start_now || !model_idle()) return -1;
    for (int step = 1; step <= int'(CHANNELS); step++) begin
      int channel = (last_grant + step) % int'(CHANNELS);
      if (slot_pending[channel]) return channel;
    end
    return -1;
  endfunction

  function automatic void reset_divider_model();
    job_valid  = 1'b0;
    last_grant = int'(CHANNELS) - 1;
  endfunction

  function automatic void configure(string name);
    for (int channel = 0; channel < int'(CHANNELS); channel++) close_per_100k[channel] = 0;
    corner_percent = 30;
    take_close_percent = 0;
    start_per_100k = 0;
    reset_per_100k = 0;
    all_close_gap = 0;
    timed_aborts = 1'b0;
    run_cycles = 80000;
    case (name)
      "random": begin
        for (int channel = 0; channel < int'(CHANNELS); channel++)
        close_per_100k[channel] = rng.urange(40, 1500);  // mean gap about 70 .. 2500 cycles
        take_close_percent = 10;
        start_per_100k = 15;
        reset_per_100k = 10;
      end
      "corners": begin
        for (int channel = 0; channel < int'(CHANNELS); channel++)
        close_per_100k[channel] = 400 / CHANNELS + 20;
        corner_percent = 100;
        run_cycles = 100000;
      end
      "allreq": begin
        all_close_gap  = 1;
        corner_percent = 20;
      end
      "overrun": begin
        close_per_100k[0] = rng.urange(1500, 30000);  // a gate every 3 .. 70 cycles on channel 0
        for (int channel = 1; channel < int'(CHANNELS); channel++)
        close_per_100k[channel] = rng.urange(50, 600);
        take_close_percent = 40;
        run_cycles = 60000;
      end
      "reset": begin
        for (int channel = 0; channel < int'(CHANNELS); channel++)
        close_per_100k[channel] = rng.urange(300, 1500);
        timed_aborts = 1'b1;
        run_cycles   = 100000;
      end
      default: begin
        $display("unknown test %s", name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
  endfunction

  // The offsets from a grant at which a START or a reset is placed in the reset test.
  function automatic longint unsigned abort_offset();
    case (rng.urange(
        0, 9
    ))
      0: return 1;
      1: return 2;
      2: return 97;
      3: return 132;
      4: return 197;
      5: return 198;
      6: return 199;
      7: return 200;
      8: return 0;
      default: return rng.urange(1, 199);
    endcase
  endfunction

  // Inputs of the current cycle, and what the edge ending it takes from it
  bit cur_close[CHANNELS];
  gate_t cur_new_gate[CHANNELS];
  int cur_expected_grant;
  gate_t cur_expected_gate;
  bit [CHANNELS-1:0] cur_take;

  function automatic void apply_edge();
    if (!rst_n) begin
      if (initialized && job_valid && cycle < job_grant_cycle + REF_DIV_LATENCY) resets_in_flight++;
      initialized = 1'b1;
      reset_divider_model();
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        slot_pending[channel] = 1'b0;
        next_gate_number[channel] = 0;
        other_grants_waiting[channel] = 0;
      end
      return;
    end
    if (!initialized) return;
    // the channels' slots: a close replaces the slot (an overrun if it was pending and not taken)
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      if (start) begin
        slot_pending[channel] = 1'b0;
        next_gate_number[channel] = 0;
        other_grants_waiting[channel] = 0;
      end else if (cur_close[channel]) begin
        if (slot_pending[channel] && !cur_take[channel]) overruns++;
        if (slot_pending[channel] && cur_take[channel]) take_close_same_cycle++;
        slot_gate[channel] = cur_new_gate[channel];
        slot_pending[channel] = 1'b1;
      end else if (cur_take[channel]) begin
        slot_pending[channel] = 1'b0;
      end
    end
    // the divider reference
    if (start) begin
      if (job_valid && cycle < job_grant_cycle + REF_DIV_LATENCY) aborts_in_flight++;
      if (job_valid && cycle == job_grant_cycle + REF_DIV_LATENCY) discarded_at_valid++;
      reset_divider_model();
      return;
    end
    if (job_valid && cycle == job_grant_cycle + REF_DIV_LATENCY) job_valid = 1'b0;
    if (cur_expected_grant >= 0) begin
      if (job_valid) fail("reference: grant while a division is in progress");
      job_valid = 1'b1;
      job_channel = cur_expected_grant;
      job_gate = cur_expected_gate;
      job_grant_cycle = cycle;
      job_quotients =
          exact_quotients(job_gate.period_count, job_gate.sum_period, job_gate.sum_high, 29'(CLK_HZ));
      if (!job_quotients.self_check_ok) fail("reference: 128-bit division disagrees with its definition");
      last_grant = cur_expected_grant;
    end
  endfunction

  // Inputs for the cycle that has just begun
  task automatic drive_inputs();
    bit start_now;
    bit rst_now;
    if (timed_aborts && job_valid && cycle == job_grant_cycle + 1) begin
      // place one START or reset at a chosen offset from this grant
      if (rng.chance(60)) planned_start_cycle = job_grant_cycle + abort_offset();
      else if (rng.chance(40)) planned_reset_cycle = job_grant_cycle + abort_offset();
    end
    rst_now = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      rst_now = 1'b0;
    end else if (rng.urange(0, 99999) < reset_per_100k || cycle == planned_reset_cycle) begin
      rst_now = 1'b0;
      reset_left = rng.urange(0, 2);
    end
    start_now = rst_now && (rng.urange(0, 99999) < start_per_100k || cycle == planned_start_cycle);
    rst_n = rst_now;
    start = start_now;
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      pending[channel] = slot_pending[channel];
      // a slot's gate is valid only while it is pending: in between the bench drives other values
      gates[channel]   = (slot_pending[channel] || rng.chance(50)) ? slot_gate[channel] : random_fields();
    end
    cur_expected_grant = rst_now ? expected_grant(start_now) : -1;
    if (cur_expected_grant >= 0) cur_expected_gate = slot_gate[cur_expected_grant];
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      bit close_now;
      close_now = rng.urange(0, 99999) < close_per_100k[channel];
      if (cur_expected_grant == channel && rng.chance(take_close_percent)) close_now = 1'b1;
      if (all_close_gap != 0 && cycle >= next_all_close) close_now = 1'b1;
      cur_close[channel] = close_now;
      if (close_now) cur_new_gate[channel] = new_gate(channel);
    end
    if (all_close_gap != 0 && cycle >= next_all_close) begin
      // every channel closes in the same cycle; gaps below CHANNELS x 199 keep every slot pending
      all_close_gap  = rng.urange(1, 3 * REF_DIV_LATENCY * CHANNELS);
      next_all_close = cycle + all_close_gap;
    end
  endtask

  function automatic void check_quotient(string name, longint unsigned got, longint unsigned expected,
                                         bit got_sat, bit expected_sat, int index);
    quotients_checked++;
    checks++;
    if (got == expected && got_sat == expected_sat) quotients_equal++;
    else begin
      fail($sformatf(
           "%s of channel %0d: expected %0d sat %0d, got %0d sat %0d (PERIOD_COUNT %0d SUM_PERIOD %0d SUM_HIGH %0d)",
           name,
           job_channel,
           expected,
           expected_sat,
           got,
           got_sat,
           job_gate.period_count,
           job_gate.sum_period,
           job_gate.sum_high
           ));
    end
    if (expected_sat) sat_seen[index]++;
    else unsat_seen[index]++;
  endfunction

  task automatic check_outputs();
    bit [CHANNELS-1:0] expected_take;
    bit expected_busy;
    bit expected_valid;
    int pending_count;
    cur_take = take;
    if (!initialized || !rst_n) return;
    expected_take = '0;
    if (cur_expected_grant >= 0) expected_take[cur_expected_grant] = 1'b1;
    checks++;
    if (take !== expected_take) begin
      fail($sformatf(
           "o_take expected %b got %b (pending %b, last grant %0d, start %0d)",
           expected_take,
           take,
           pending,
           last_grant,
           start
           ));
    end
    expected_busy = job_valid && cycle > job_grant_cycle && cycle < job_grant_cycle + REF_DIV_LATENCY;
    checks++;
    if (busy !== expected_busy) fail($sformatf("o_busy expected %0d got %b", expected_busy, busy));
    expected_valid = job_valid && cycle == job_grant_cycle + REF_DIV_LATENCY && !start;
    checks++;
    if (res_valid !== expected_valid) begin
      fail($sformatf("o_res_valid expected %0d got %b", expected_valid, res_valid));
    end
    if (expected_valid && res_valid === 1'b1) begin
      results_checked++;
      checks++;
      if (res.channel !== CHAN_W'(job_channel))
        fail($sformatf("o_res.channel expected %0d got %0d", job_channel, res.channel));
      checks++;
      if (res.gate !== job_gate) fail($sformatf("o_res.gate expected %h got %h", job_gate, res.gate));
      check_quotient("MEAN", 64'(res.mean), 64'(job_quotients.mean), res.mean_sat, job_quotients.mean_sat, 0);
      check_quotient("DUTY", 64'(res.duty), 64'(job_quotients.duty), res.duty_sat, job_quotients.duty_sat, 1);
      check_quotient("FREQ", 64'(res.freq), 64'(job_quotients.freq), res.freq_sat, job_quotients.freq_sat, 2);
      if (job_gate.period_count == 0 || job_gate.sum_period == 0) zero_divisor_seen++;
    end
    // measurements of the grant
    if (cur_expected_grant >= 0 && take === expected_take) begin
      pending_count = 0;
      foreach (slot_pending[channel]) pending_count += int'(slot_pending[channel]);
      grants++;
      if (pending_count > 1) grants_multi_pending++;
      if (pending_count == int'(CHANNELS)) grants_all_pending++;
      if (job_valid && cycle == job_grant_cycle + REF_DIV_LATENCY) back_to_back_grants++;
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        if (channel == cur_expected_grant) begin
          if (other_grants_waiting[channel] > max_other_grants)
            max_other_grants = other_grants_waiting[channel];
          other_grants_waiting[channel] = 0;
        end else if (slot_pending[channel]) begin
          other_grants_waiting[channel]++;
        end
      end
    end
  endtask

  // measured grant-to-result latency from the outputs alone: the take of a channel to the next o_res_valid
  longint unsigned take_seen_cycle;
  bit take_seen;
  always @(negedge i_clk) begin
    if (rst_n === 1'b1 && initialized && !start) begin
      if (res_valid === 1'b1 && take_seen) begin
        longint unsigned latency;
        latency = cycle - take_seen_cycle;
        if (latency < min_latency) min_latency = latency;
        if (latency > max_latency) max_latency = latency;
        take_seen = 1'b0;
      end
      if (take !== '0) begin
        take_seen = 1'b1;
        take_seen_cycle = cycle;
      end
    end else begin
      take_seen = 1'b0;
    end
  end

  initial begin
    int unsigned seed;
    o_done = 1'b0;
    seed = seed_arg();
    test_name = test_arg("random");
    rng = new(64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'(ENV_ID) * 64'h0000_0100_0000_01B3 + 64'h6D64_6976);
    errors = 0;
    checks = 0;
    cycle = 0;
    initialized = 1'b0;
    results_checked = 0;
    quotients_checked = 0;
    quotients_equal = 0;
    overruns = 0;
    take_close_same_cycle = 0;
    grants = 0;
    grants_multi_pending = 0;
    grants_all_pending = 0;
    aborts_in_flight = 0;
    discarded_at_valid = 0;
    resets_in_flight = 0;
    back_to_back_grants = 0;
    zero_divisor_seen = 0;
    max_other_grants = 0;
    min_latency = '1;
    max_latency = 0;
    take_seen = 1'b0;
    planned_start_cycle = '1;
    planned_reset_cycle = '1;
    next_all_close = 0;
    foreach (sat_seen[index]) begin
      sat_seen[index]   = 0;
      unsat_seen[index] = 0;
    end
    configure(test_name);
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      slot_pending[channel] = 1'b0;
      slot_gate[channel] = random_fields();
      next_gate_number[channel] = 0;
      other_grants_waiting[channel] = 0;
      cur_close[channel] = 1'b0;
    end
    cur_take = '0;
    cur_expected_grant = -1;
    job_valid = 1'b0;
    // random initial state: inputs known, reset for a few cycles first
    rst_n = 1'b0;
    start = 1'b0;
    pending = '0;
    gates = '0;
    reset_left = rng.urange(1, 3);
    forever begin
      @(posedge i_clk);
      apply_edge();
      cycle++;
      #1;
      drive_inputs();
      #1;
      check_outputs();
      if (errors >= MAX_ERRORS || cycle >= run_cycles) break;
    end
    report();
    o_errors = errors;
    o_checks = checks;
    o_done   = 1'b1;
  end

  task automatic report();
    string prefix;
    prefix = $sformatf("env %0d (CHANNELS %0d, CLK_HZ %0d)", ENV_ID, CHANNELS, CLK_HZ);
    $display("%s: %0d cycles, %0d results checked, %0d grants (%0d with more than one pending, %0d with all)",
             prefix, cycle, results_checked, grants, grants_multi_pending, grants_all_pending);
    $display("%s: overruns %0d, take and close in one cycle %0d, back-to-back grants %0d", prefix, overruns,
             take_close_same_cycle, back_to_back_grants);
    $display("%s: saturated MEAN/DUTY/FREQ %0d/%0d/%0d, unsaturated %0d/%0d/%0d, zero divisor gates %0d",
             prefix, sat_seen[0], sat_seen[1], sat_seen[2], unsat_seen[0], unsat_seen[1], unsat_seen[2],
             zero_divisor_seen);
    $display("%s: STARTs aborting a division %0d, STARTs in a result-valid cycle %0d, resets during one %0d",
             prefix, aborts_in_flight, discarded_at_valid, resets_in_flight);
    $display("TARGET meter_divider quotients equal exact value: %0d of %0d", quotients_equal,
             quotients_checked);
    if (max_latency == 0) fail("no grant-to-result latency measured");
    else if (min_latency != REF_DIV_LATENCY || max_latency != REF_DIV_LATENCY)
      fail("grant-to-result latency");
    $display("TARGET meter_divider grant to result valid (spec 199): %0d .. %0d cycles", min_latency,
             max_latency);
    $display("TARGET meter_divider most other grants before a pending channel (spec at most %0d): %0d",
             CHANNELS - 1, max_other_grants);
    if (max_other_grants > CHANNELS - 1) fail("a pending channel waited more than CHANNELS-1 other grants");
    if (quotients_checked == 0) fail("no result checked");
    // each test shows that its scenario happened
    case (test_name)
      "corners": begin
        for (int index = 0; index < 3; index++) begin
          if (sat_seen[index] == 0 || unsat_seen[index] == 0) fail("corners: a quotient never (un)saturated");
        end
        if (zero_divisor_seen == 0) fail("corners: no zero divisor");
      end
      "allreq": begin
        if (grants_all_pending == 0) fail("allreq: no grant with every channel pending");
        if (CHANNELS > 1 && grants_multi_pending == 0) fail("allreq: no grant with several pending");
        if (back_to_back_grants == 0) fail("allreq: no grant in a result-valid cycle");
      end
      "overrun": begin
        if (overruns == 0 || take_close_same_cycle == 0)
          fail("overrun: no overrun or no take-and-close cycle");
      end
      "reset": begin
        if (aborts_in_flight == 0 || discarded_at_valid == 0 || resets_in_flight == 0)
          fail("reset: no START during a division, in a valid cycle, or no reset during a division");
      end
      default: ;
    endcase
  endtask

endmodule
