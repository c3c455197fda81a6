// Unit bench for km_skew_aligner: instances at MAX_SKEW 4, 1 and 7 (the latter with WIDTH 8) each fed by their
// own scripted or random A/B bus-cycle streams and checked every cycle against the reference model; directed
// runs also check the planned loss cycle on their own. Tests (+test=): skew, start, delta, skewsat, runstart,
// runend (runs end with entries in the FIFOs and bus cycles keep coming while not armed), random (default).
module tb_skew_aligner;
  import km_pkg::*;
  import al_model_pkg::*;
  import km_bench_pkg::*;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 800000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned SKEW_0 = 4;
  localparam int unsigned SKEW_1 = 1;
  localparam int unsigned SKEW_2 = 7;
  localparam int unsigned WIDTH_0 = 32;
  localparam int unsigned WIDTH_1 = 32;
  localparam int unsigned WIDTH_2 = 8;
  localparam int unsigned MIN_SPACING = 4;  // one bus cycle per side every 2 x FILTER_LEN samples at most

  typedef struct {
    int               pos;
    bit [DATA_W-1:0]  data;
    bit [STAMP_W-1:0] stamp;
    bit               viol;
  } al_event_t;

  // One run: an unarmed gap ending in the arm cycle, then the scheduled bus cycles of both sides.
  class al_run;
    int unsigned gap;
    int unsigned len;
    bit [DATA_W-1:0] start_mask;
    bit [DATA_W-1:0] start_value;
    al_event_t events_a[$];
    al_event_t events_b[$];
    int loss_pos;  // position of the push that must lose alignment; -1 if not planned
    bit no_loss;  // the run must stay aligned to its end
    bit gap_cycles;  // bus cycles keep arriving on both sides during the unarmed gap
    function new();
      gap = 2;
      len = 0;
      start_mask = '0;
      start_value = '0;
      loss_pos = -1;
      no_loss = 1'b0;
      gap_cycles = 1'b0;
    endfunction
  endclass

  typedef struct {
    bit               run_start;
    bit               armed;
    bit               a_valid;
    bit [DATA_W-1:0]  a_data;
    bit [STAMP_W-1:0] a_stamp;
    bit               a_viol;
    bit               b_valid;
    bit [DATA_W-1:0]  b_data;
    bit [STAMP_W-1:0] b_stamp;
    bit               b_viol;
  } al_inputs_t;

  class al_player;
    al_run runs[$];
    al_run cur;
    int phase;  // 0: gap, 1: run, 2: done
    int gap_left;
    int pos;
    bit tracking;  // the current run has not been cut by a reset
    bit [DATA_W-1:0] start_mask;
    bit [DATA_W-1:0] start_value;

    function new();
      phase = 2;
      tracking = 1'b0;
      start_mask = '0;
      start_value = '0;
    endfunction

    function void begin_next();
      if (runs.size() == 0) begin
        phase = 2;
        cur   = null;
        return;
      end
      cur = runs.pop_front();
      phase = 0;
      gap_left = cur.gap;
      tracking = 1'b0;
    endfunction

    function void abort();
      if (phase == 1) begin_next();
      else if (phase == 0) gap_left = cur.gap;
    endfunction

    function void next(output al_inputs_t inputs);
      inputs = '{default: '0};
      if (phase == 0) begin
        gap_left--;
        // configuration changes only while not armed and before the arm cycle
        if (gap_left >= 1) begin
          start_mask  = cur.start_mask;
          start_value = cur.start_value;
        end
        if (gap_left == 0) begin
          inputs.run_start = 1'b1;
          phase = 1;
          pos = -1;
          tracking = 1'b1;
        end
        if (cur.gap_cycles) begin
          inputs.a_valid = ($urandom_range(2) == 0);
          inputs.a_data  = $urandom;
          inputs.a_stamp = STAMP_W'($urandom);
          inputs.a_viol  = ($urandom_range(3) == 0);
          inputs.b_valid = ($urandom_range(2) == 0);
          inputs.b_data  = $urandom;
          inputs.b_stamp = STAMP_W'($urandom);
          inputs.b_viol  = ($urandom_range(3) == 0);
        end
        return;
      end
      if (phase == 1) begin
        pos++;
        if (pos >= int'(cur.len)) begin
          begin_next();
          next(inputs);
          return;
        end
        inputs.armed = 1'b1;
        if (cur.events_a.size() > 0 && cur.events_a[0].pos == pos) begin
          al_event_t ev = cur.events_a.pop_front();
          inputs.a_valid = 1'b1;
          inputs.a_data  = ev.data;
          inputs.a_stamp = ev.stamp;
          inputs.a_viol  = ev.viol;
        end
        if (cur.events_b.size() > 0 && cur.events_b[0].pos == pos) begin
          al_event_t ev = cur.events_b.pop_front();
          inputs.b_valid = 1'b1;
          inputs.b_data  = ev.data;
          inputs.b_stamp = ev.stamp;
          inputs.b_viol  = ev.viol;
        end
      end
    endfunction
  endclass

  // two-state, 0 from time 0: the first clock edge is the rising edge at half a period
  bit                      clk;

  logic                    rst_n;
  logic                    run_start     [NUM_DUTS];
  logic                    armed         [NUM_DUTS];
  logic [      DATA_W-1:0] start_mask    [NUM_DUTS];
  logic [      DATA_W-1:0] start_value   [NUM_DUTS];
  logic                    in_a_valid    [NUM_DUTS];
  logic [      DATA_W-1:0] in_a_data     [NUM_DUTS];
  logic [     STAMP_W-1:0] in_a_stamp    [NUM_DUTS];
  logic                    in_a_viol     [NUM_DUTS];
  logic                    in_b_valid    [NUM_DUTS];
  logic [      DATA_W-1:0] in_b_data     [NUM_DUTS];
  logic [     STAMP_W-1:0] in_b_stamp    [NUM_DUTS];
  logic                    in_b_viol     [NUM_DUTS];
  logic                    out_valid     [NUM_DUTS];
  logic                    out_pair      [NUM_DUTS];
  logic                    out_a_valid   [NUM_DUTS];
  logic                    out_b_valid   [NUM_DUTS];
  logic [      DATA_W-1:0] out_a_data    [NUM_DUTS];
  logic [      DATA_W-1:0] out_b_data    [NUM_DUTS];
  logic [     COUNT_W-1:0] out_index     [NUM_DUTS];
  logic [SKEW_FIELD_W-1:0] out_skew      [NUM_DUTS];
  logic [     DELTA_W-1:0] out_delta     [NUM_DUTS];
  logic                    out_viol_a    [NUM_DUTS];
  logic                    out_viol_b    [NUM_DUTS];
  logic                    out_lost_entry[NUM_DUTS];
  logic                    out_started_a [NUM_DUTS];
  logic                    out_started_b [NUM_DUTS];
  logic                    out_lost      [NUM_DUTS];
  logic                    out_lost_event[NUM_DUTS];
  logic [      SKEW_W-1:0] out_skew_now  [NUM_DUTS];
  logic [      SKEW_W-1:0] out_skew_min  [NUM_DUTS];
  logic [      SKEW_W-1:0] out_skew_max  [NUM_DUTS];

  km_skew_aligner #(
      .WIDTH   (WIDTH_0),
      .MAX_SKEW(SKEW_0)
  ) u_aligner_skew4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run_start  (run_start[0]),
      .i_armed      (armed[0]),
      .i_start_mask (start_mask[0][WIDTH_0-1:0]),
      .i_start_value(start_value[0][WIDTH_0-1:0]),
      .i_a_valid    (in_a_valid[0]),
      .i_a_data     (in_a_data[0][WIDTH_0-1:0]),
      .i_a_stamp    (in_a_stamp[0]),
      .i_a_viol     (in_a_viol[0]),
      .i_b_valid    (in_b_valid[0]),
      .i_b_data     (in_b_data[0][WIDTH_0-1:0]),
      .i_b_stamp    (in_b_stamp[0]),
      .i_b_viol     (in_b_viol[0]),
      .o_valid      (out_valid[0]),
      .o_pair       (out_pair[0]),
      .o_a_valid    (out_a_valid[0]),
      .o_b_valid    (out_b_valid[0]),
      .o_a_data     (out_a_data[0][WIDTH_0-1:0]),
      .o_b_data     (out_b_data[0][WIDTH_0-1:0]),
      .o_index      (out_index[0]),
      .o_skew       (out_skew[0]),
      .o_delta      (out_delta[0]),
      .o_viol_a     (out_viol_a[0]),
      .o_viol_b     (out_viol_b[0]),
      .o_lost_entry (out_lost_entry[0]),
      .o_started_a  (out_started_a[0]),
      .o_started_b  (out_started_b[0]),
      .o_lost       (out_lost[0]),
      .o_lost_event (out_lost_event[0]),
      .o_skew_now   (out_skew_now[0]),
      .o_skew_min   (out_skew_min[0]),
      .o_skew_max   (out_skew_max[0])
  );

  km_skew_aligner #(
      .WIDTH   (WIDTH_1),
      .MAX_SKEW(SKEW_1)
  ) u_aligner_skew1 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run_start  (run_start[1]),
      .i_armed      (armed[1]),
      .i_start_mask (start_mask[1][WIDTH_1-1:0]),
      .i_start_value(start_value[1][WIDTH_1-1:0]),
      .i_a_valid    (in_a_valid[1]),
      .i_a_data     (in_a_data[1][WIDTH_1-1:0]),
      .i_a_stamp    (in_a_stamp[1]),
      .i_a_viol     (in_a_viol[1]),
      .i_b_valid    (in_b_valid[1]),
      .i_b_data     (in_b_data[1][WIDTH_1-1:0]),
      .i_b_stamp    (in_b_stamp[1]),
      .i_b_viol     (in_b_viol[1]),
      .o_valid      (out_valid[1]),
      .o_pair       (out_pair[1]),
      .o_a_valid    (out_a_valid[1]),
      .o_b_valid    (out_b_valid[1]),
      .o_a_data     (out_a_data[1][WIDTH_1-1:0]),
      .o_b_data     (out_b_data[1][WIDTH_1-1:0]),
      .o_index      (out_index[1]),
      .o_skew       (out_skew[1]),
      .o_delta      (out_delta[1]),
      .o_viol_a     (out_viol_a[1]),
      .o_viol_b     (out_viol_b[1]),
      .o_lost_entry (out_lost_entry[1]),
      .o_started_a  (out_started_a[1]),
      .o_started_b  (out_started_b[1]),
      .o_lost       (out_lost[1]),
      .o_lost_event (out_lost_event[1]),
      .o_skew_now   (out_skew_now[1]),
      .o_skew_min   (out_skew_min[1]),
      .o_skew_max   (out_skew_max[1])
  );

  km_skew_aligner #(
      .WIDTH   (WIDTH_2),
      .MAX_SKEW(SKEW_2)
  ) u_aligner_skew7 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run_start  (run_start[2]),
      .i_armed      (armed[2]),
      .i_start_mask (start_mask[2][WIDTH_2-1:0]),
      .i_start_value(start_value[2][WIDTH_2-1:0]),
      .i_a_valid    (in_a_valid[2]),
      .i_a_data     (in_a_data[2][WIDTH_2-1:0]),
      .i_a_stamp    (in_a_stamp[2]),
      .i_a_viol     (in_a_viol[2]),
      .i_b_valid    (in_b_valid[2]),
      .i_b_data     (in_b_data[2][WIDTH_2-1:0]),
      .i_b_stamp    (in_b_stamp[2]),
      .i_b_viol     (in_b_viol[2]),
      .o_valid      (out_valid[2]),
      .o_pair       (out_pair[2]),
      .o_a_valid    (out_a_valid[2]),
      .o_b_valid    (out_b_valid[2]),
      .o_a_data     (out_a_data[2][WIDTH_2-1:0]),
      .o_b_data     (out_b_data[2][WIDTH_2-1:0]),
      .o_index      (out_index[2]),
      .o_skew       (out_skew[2]),
      .o_delta      (out_delta[2]),
      .o_viol_a     (out_viol_a[2]),
      .o_viol_b     (out_viol_b[2]),
      .o_lost_entry (out_lost_entry[2]),
      .o_started_a  (out_started_a[2]),
      .o_started_b  (out_started_b[2]),
      .o_lost       (out_lost[2]),
      .o_lost_event (out_lost_event[2]),
      .o_skew_now   (out_skew_now[2]),
      .o_skew_min   (out_skew_min[2]),
      .o_skew_max   (out_skew_max[2])
  );

  int unsigned     max_skews      [NUM_DUTS] = '{SKEW_0, SKEW_1, SKEW_2};
  int unsigned     widths         [NUM_DUTS] = '{WIDTH_0, WIDTH_1, WIDTH_2};
  al_model         models         [NUM_DUTS];
  al_player        players        [NUM_DUTS];
  bit              prev_armed     [NUM_DUTS];
  bit              prev_run_start [NUM_DUTS];
  longint unsigned lost_events_run[NUM_DUTS];
  longint unsigned cycle;
  longint unsigned checks;
  longint unsigned entry_checks;
  longint unsigned plan_checks;
  int unsigned     errors;
  bit              checking;
  bit              prev_rst_n;
  string           test_name;
  int              seed;

  km_bench_clock #(.WATCHDOG_CYCLES(WATCHDOG_CYCLES)) u_clock (.o_clk(clk));

  task automatic fail(int dut, string message);
    errors++;
    $display("MISMATCH cycle %0d MAX_SKEW=%0d: %s", cycle, max_skews[dut], message);
  endtask

  // the error limit ends the test from this one process (within the cycle of the last error), so the end of
  // test is not compiled again at every check
  initial begin
    wait (errors >= MAX_ERRORS);
    finish_test();
  end

  task automatic finish_test();
    $display("checks: %0d (cycles), %0d (entries compared), %0d (planned loss cycles)", checks, entry_checks,
             plan_checks);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      $display("MAX_SKEW=%0d: pairs %0d singles A %0d B %0d losses %0d simultaneous pushes %0d occupancy %0d",
               max_skews[dut], models[dut].pairs, models[dut].singles_a, models[dut].singles_b,
               models[dut].losses, models[dut].both_push, models[dut].max_occupancy);
      $display(
          "MAX_SKEW=%0d: delta saturated +%0d -%0d, skew field saturated %0d, skew counter saturated %0d",
          max_skews[dut], models[dut].delta_sat_pos, models[dut].delta_sat_neg, models[dut].field_sat,
          models[dut].skew_sat);
      $display("MAX_SKEW=%0d: run ends with FIFO entries discarded %0d", max_skews[dut],
               models[dut].ends_with_entries);
    end
    finish_verdict(errors, checks);
  endtask

  function automatic bit [DATA_W-1:0] mask_of(int dut);
    return (widths[dut] >= DATA_W) ? '1 : ((DATA_W'(1) << widths[dut]) - 1);
  endfunction

  task automatic check_dut(int dut);
    al_model m = models[dut];
    bit [DATA_W-1:0] pin_mask = mask_of(dut);
    al_player player = players[dut];
    // the output entry: a pop decided in an armed cycle, or nothing after the arm cycle and after reset, and
    // nothing after a cycle that was not armed (the run has ended: no pop)
    if (!prev_rst_n || prev_run_start[dut]) begin
      if (out_valid[dut] !== 1'b0) fail(dut, "o_valid after reset or arm cycle: stale entry");
    end else if (!prev_armed[dut]) begin
      entry_checks++;
      if (out_valid[dut] !== 1'b0)
        fail(dut, "o_valid after a cycle that was not armed: popped after the run end");
    end else begin
      entry_checks++;
      if (out_valid[dut] !== m.valid || out_pair[dut] !== m.pair || out_a_valid[dut] !== m.a_valid ||
          out_b_valid[dut] !== m.b_valid) begin
        fail(dut, $sformatf(
             "valid/pair/a/b expected %0b%0b%0b%0b got %0b%0b%0b%0b",
             m.valid,
             m.pair,
             m.a_valid,
             m.b_valid,
             out_valid[dut],
             out_pair[dut],
             out_a_valid[dut],
             out_b_valid[dut]
             ));
      end else if (m.valid) begin
        if ((out_a_data[dut] & pin_mask) !== m.a_data || (out_b_data[dut] & pin_mask) !== m.b_data)
          fail(dut, $sformatf(
               "data expected A %h B %h got A %h B %h",
               m.a_data,
               m.b_data,
               out_a_data[dut] & pin_mask,
               out_b_data[dut] & pin_mask
               ));
        if (out_index[dut] !== COUNT_W'(m.index))
          fail(dut, $sformatf("o_index expected %0d got %0d", m.index, out_index[dut]));
        if ($signed(out_skew[dut]) !== SKEW_FIELD_W'(m.skew_field))
          fail(dut, $sformatf("o_skew expected %0d got %0d", m.skew_field, $signed(out_skew[dut])));
        if (out_delta[dut] !== DELTA_W'(m.delta))
          fail(dut, $sformatf("o_delta expected %0d got %0d", m.delta, $signed(out_delta[dut])));
        if (out_viol_a[dut] !== m.viol_a || out_viol_b[dut] !== m.viol_b)
          fail(dut, $sformatf(
               "viol A/B expected %0b%0b got %0b%0b", m.viol_a, m.viol_b, out_viol_a[dut], out_viol_b[dut]));
        if (out_lost_entry[dut] !== m.lost_entry)
          fail(dut, $sformatf("o_lost_entry expected %0b got %0b", m.lost_entry, out_lost_entry[dut]));
      end
    end
    // status; in the arm cycle itself the spec leaves open whether the old run still shows
    if (!run_start[dut]) begin
      if (out_lost[dut] !== m.lost || out_lost_event[dut] !== m.lost_event)
        fail(dut, $sformatf(
             "o_lost/o_lost_event expected %0b/%0b got %0b/%0b",
             m.lost,
             m.lost_event,
             out_lost[dut],
             out_lost_event[dut]
             ));
      if (out_started_a[dut] !== m.started_a || out_started_b[dut] !== m.started_b)
        fail(dut, $sformatf(
             "o_started_a/b expected %0b%0b got %0b%0b",
             m.started_a,
             m.started_b,
             out_started_a[dut],
             out_started_b[dut]
             ));
      if ($signed(
              out_skew_now[dut]
          ) !== SKEW_W'(m.skew) || $signed(
              out_skew_min[dut]
          ) !== SKEW_W'(m.skew_min) || $signed(
              out_skew_max[dut]
          ) !== SKEW_W'(m.skew_max))
        fail(dut, $sformatf(
             "skew now/min/max expected %0d/%0d/%0d got %0d/%0d/%0d",
             m.skew,
             m.skew_min,
             m.skew_max,
             $signed(
                 out_skew_now[dut]
             ),
             $signed(
                 out_skew_min[dut]
             ),
             $signed(
                 out_skew_max[dut]
             )
             ));
    end
    // the run's own plan, independent of the model
    if (player.phase == 1 && player.tracking && player.pos >= 1) begin
      if (out_lost_event[dut] === 1'b1) lost_events_run[dut]++;
      if (player.cur.no_loss || (player.cur.loss_pos >= 0 && player.pos <= player.cur.loss_pos)) begin
        plan_checks++;
        if (out_lost[dut] !== 1'b0)
          fail(dut, $sformatf("run position %0d: alignment lost too early", player.pos));
      end
      if (player.cur.loss_pos >= 0 && player.pos == player.cur.loss_pos + 1) begin
        plan_checks++;
        if (out_lost[dut] !== 1'b1 || out_lost_event[dut] !== 1'b1)
          fail(dut, $sformatf(
               "run position %0d: planned loss not reported (lost %0b event %0b)",
               player.pos,
               out_lost[dut],
               out_lost_event[dut]
               ));
      end
      if (lost_events_run[dut] > 1) fail(dut, "more than one o_lost_event in a run");
      if (player.cur.loss_pos >= 0 && player.pos > player.cur.loss_pos + 1 && out_pair[dut] === 1'b1)
        fail(dut, "a pair after alignment was lost");
    end
  endtask

  task automatic cycle_step(bit rst_n_next);
    al_inputs_t inputs;
    @(posedge clk);
    cycle++;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      models[dut].step(rst_n, run_start[dut], armed[dut], start_mask[dut], start_value[dut], in_a_valid[dut],
                       in_a_data[dut], in_a_stamp[dut], in_a_viol[dut], in_b_valid[dut], in_b_data[dut],
                       in_b_stamp[dut], in_b_viol[dut]);
      prev_armed[dut] = armed[dut];
      prev_run_start[dut] = run_start[dut];
    end
    if (!rst_n) checking = 1'b1;
    prev_rst_n = rst_n;
    #1;
    rst_n = rst_n_next;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!rst_n_next) begin
        players[dut].abort();
        inputs = '{default: '0};
      end else begin
        players[dut].next(inputs);
        if (inputs.run_start) lost_events_run[dut] = 0;
      end
      run_start[dut] = inputs.run_start;
      armed[dut] = inputs.armed;
      start_mask[dut] = players[dut].start_mask;
      start_value[dut] = players[dut].start_value;
      in_a_valid[dut] = inputs.a_valid;
      in_a_data[dut] = inputs.a_data & mask_of(dut);
      in_a_stamp[dut] = inputs.a_stamp;
      in_a_viol[dut] = inputs.a_viol;
      in_b_valid[dut] = inputs.b_valid;
      in_b_data[dut] = inputs.b_data & mask_of(dut);
      in_b_stamp[dut] = inputs.b_stamp;
      in_b_viol[dut] = inputs.b_viol;
    end
    #1;
    if (checking) begin
      checks++;
      for (int dut = 0; dut < NUM_DUTS; dut++) check_dut(dut);
    end
  endtask

  // ------------------------------------------------------------------------------------------------
  // Run builders
  // ------------------------------------------------------------------------------------------------
  function automatic al_event_t make_event(int pos, bit [DATA_W-1:0] data, bit [STAMP_W-1:0] stamp);
    al_event_t ev;
    ev.pos   = pos;
    ev.data  = data;
    ev.stamp = stamp;
    ev.viol  = ($urandom_range(4) == 0);
    return ev;
  endfunction

  // Both sides carry the same cycles; the leader runs `lead` cycles ahead. lagger_phase 0 pushes in the
  // leader's cycle (skew held at exactly `lead`); otherwise the skew alternates between lead and lead-1.
  // pause_at >= 0: the lagger stalls one extra period before its cycle pause_at, which must lose alignment.
  function automatic al_run build_lockstep(int unsigned cycles, int unsigned period, bit a_leads, int lead,
                                           int lagger_phase, int pause_at);
    al_run run = new();
    int t0 = $urandom_range(3);
    bit [STAMP_W-1:0] stamp_base = STAMP_W'($urandom_range(32'h00FF_FFFF, 32'h00FF_F000));
    run.gap = $urandom_range(5, 2);
    for (int k = 0; k < int'(cycles); k++) begin
      bit [DATA_W-1:0] data = $urandom;
      int lead_pos = t0 + k * int'(period);
      int lag_pos = t0 + (k + lead - ((lagger_phase > 0 && lead > 0) ? 1 : 0)) * int'(period) + lagger_phase;
      if (pause_at >= 0 && k >= pause_at) lag_pos += period;
      if (a_leads) begin
        run.events_a.push_back(make_event(lead_pos, data, stamp_base + STAMP_W'(lead_pos)));
        run.events_b.push_back(make_event(lag_pos, data, stamp_base + STAMP_W'(lag_pos)));
      end else begin
        run.events_b.push_back(make_event(lead_pos, data, stamp_base + STAMP_W'(lead_pos)));
        run.events_a.push_back(make_event(lag_pos, data, stamp_base + STAMP_W'(lag_pos)));
      end
    end
    // the lagging side's events are in order already; the run lasts until both have drained
    run.len = t0 + (cycles + lead + 2) * period + 20;
    if (pause_at >= 0) run.loss_pos = t0 + (pause_at + lead) * int'(period);
    else run.no_loss = 1'b1;
    return run;
  endfunction

  // Independent side schedules: period, jitter, pauses, optional start pattern and free or random stamps.
  function automatic void add_side(al_run run, bit side_b, int unsigned cycles, int unsigned period,
                                   int unsigned first, int unsigned pre_start, bit never_start,
                                   bit random_stamps, bit [STAMP_W-1:0] stamp_base);
    int pos = first;
    for (int k = 0; k < int'(cycles); k++) begin
      bit [ DATA_W-1:0] data = $urandom;
      bit [ DATA_W-1:0] match = (data & ~run.start_mask) | (run.start_value & run.start_mask);
      bit [ DATA_W-1:0] nomatch = match ^ (run.start_mask & (~run.start_mask + 1));  // flip lowest mask bit
      bit [STAMP_W-1:0] stamp = random_stamps ? STAMP_W'($urandom) : stamp_base + STAMP_W'(pos);
      if (run.start_mask != 0) begin
        if (never_start || k < int'(pre_start)) data = nomatch;
        else if (k == int'(pre_start)) data = match;
      end
      if (side_b) run.events_b.push_back(make_event(pos, data, stamp));
      else run.events_a.push_back(make_event(pos, data, stamp));
      pos += period;
      if ($urandom_range(9) == 0) pos += $urandom_range(2);  // jitter, spacing stays legal
      if ($urandom_range(29) == 0) pos += $urandom_range(4 * period, period);  // a stall
    end
    if (pos + 40 > int'(run.len)) run.len = pos + 40;
  endfunction

  function automatic al_run build_random(int unsigned max_cycles, bit allow_mask);
    al_run run = new();
    int unsigned period = $urandom_range(12, MIN_SPACING);
    bit [STAMP_W-1:0] stamp_base = STAMP_W'($urandom);
    bit random_stamps = ($urandom_range(3) == 0);
    run.gap = $urandom_range(6, 1);
    if (allow_mask && $urandom_range(1)) begin
      run.start_mask = $urandom & $urandom;
      if (run.start_mask == 0) run.start_mask = 1;
      run.start_value = $urandom;
    end
    run.len = 0;
    add_side(run, 1'b0, $urandom_range(max_cycles, 1), period + (($urandom_range(3) == 0) ? 1 : 0),
             $urandom_range(3 * period), $urandom_range(3), 1'b0, random_stamps, stamp_base);
    add_side(run, 1'b1, $urandom_range(max_cycles, 1), period + (($urandom_range(3) == 0) ? 1 : 0),
             $urandom_range(3 * period), $urandom_range(3), 1'b0, random_stamps, stamp_base);
    return run;
  endfunction

  function automatic al_run build_start(int unsigned max_skew, bit never_a, bit never_b);
    al_run run = new();
    int unsigned period = $urandom_range(9, MIN_SPACING);
    int unsigned pre_a = $urandom_range(3);
    int unsigned pre_b = $urandom_range(3);
    run.gap = $urandom_range(5, 2);
    run.start_mask = $urandom | 32'h1;
    run.start_value = $urandom;
    run.len = 0;
    add_side(run, 1'b0, 60, period, 1, pre_a, never_a, 1'b0, '0);
    add_side(run, 1'b1, 60, period, 2, pre_b, never_b, 1'b0, '0);
    if (never_b && !never_a) run.loss_pos = run.events_a[pre_a+max_skew].pos;
    if (never_a && !never_b) run.loss_pos = run.events_b[pre_b+max_skew].pos;
    return run;
  endfunction

  // Pairs whose B stamp is A's plus a chosen delta, across the 2^24 wrap and past the 16-bit range.
  function automatic al_run build_delta(int unsigned max_skew);
    al_run run = build_lockstep(
        120,
        $urandom_range(
            8, MIN_SPACING
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            max_skew
        ),
        $urandom_range(
            1
        ),
        -1
    );
    int deltas[12] = '{0, 1, -1, 32767, 32768, -32768, -32769, 40000, -40000, 8388607, -8388608, 100};
    for (int k = 0; k < run.events_a.size() && k < run.events_b.size(); k++) begin
      int delta = ($urandom_range(1)) ? deltas[$urandom_range(11)] : int'($urandom_range(65535)) - 32768;
      run.events_a[k].stamp = STAMP_W'($urandom);
      if ($urandom_range(3) == 0) run.events_a[k].stamp = STAMP_W'(24'hFFFFFF - $urandom_range(20));
      run.events_b[k].stamp = run.events_a[k].stamp + STAMP_W'(delta);
    end
    return run;
  endfunction

  // One side only: lost after MAX_SKEW+1 cycles, then the skew counter runs into its +/-127 limit.
  function automatic al_run build_one_side(int unsigned max_skew, bit side_b);
    al_run run = new();
    run.gap = 3;
    run.len = 0;
    add_side(run, side_b, 300, MIN_SPACING, 1, 0, 1'b0, 1'b0, STAMP_W'($urandom));
    run.loss_pos = side_b ? run.events_b[max_skew].pos : run.events_a[max_skew].pos;
    return run;
  endfunction

  function automatic void plan_test(int dut);
    int unsigned max_skew = max_skews[dut];
    al_player player = new();
    players[dut] = player;
    case (test_name)
      "skew": begin
        for (int a_leads = 0; a_leads < 2; a_leads++) begin
          for (int phase = 0; phase < 2; phase++) begin
            int unsigned period = $urandom_range(9, MIN_SPACING);
            int lagger_phase = phase ? $urandom_range(period - 1, 1) : 0;
            // exactly MAX_SKEW for many cycles, aligned
            player.runs.push_back(build_lockstep(150, period, 1'(a_leads), max_skew, lagger_phase, -1));
            // then one more: lost, sticky, single-side drain
            player.runs.push_back(build_lockstep(
                                  150, period, 1'(a_leads), max_skew, lagger_phase, $urandom_range(60, 20)));
            // and a smaller skew that stays aligned
            player.runs.push_back(build_lockstep(
                                  80, period, 1'(a_leads), $urandom_range(max_skew), lagger_phase, -1));
          end
        end
      end
      "start": begin
        repeat (4) player.runs.push_back(build_start(max_skew, 1'b0, 1'b0));
        player.runs.push_back(build_start(max_skew, 1'b0, 1'b1));
        player.runs.push_back(build_start(max_skew, 1'b1, 1'b0));
        repeat (4) player.runs.push_back(build_start(max_skew, 1'b0, 1'b0));
      end
      "delta": repeat (6) player.runs.push_back(build_delta(max_skew));
      "skewsat": begin
        player.runs.push_back(build_one_side(max_skew, 1'b0));
        player.runs.push_back(build_one_side(max_skew, 1'b1));
      end
      "runend": begin
        // runs cut while the leading side still has entries queued, then long unarmed gaps with bus cycles
        repeat (40) begin
          al_run run;
          int unsigned period = $urandom_range(10, MIN_SPACING);
          int unsigned lead = $urandom_range(max_skew, 1);
          bit a_leads = 1'($urandom_range(1));
          int unsigned phase = $urandom_range(1);
          // a pause of one period loses alignment only at a lead of exactly MAX_SKEW
          int pause_at = (lead == max_skew && $urandom_range(1) == 0) ? int'($urandom_range(8, 2)) : -1;
          if ($urandom_range(2) == 0) run = build_random(40, 1'b1);
          else run = build_lockstep($urandom_range(60, 10), period, a_leads, lead, phase, pause_at);
          run.len = $urandom_range(run.len - 1, run.len / 3);
          run.gap = $urandom_range(60, 3);
          run.gap_cycles = 1'b1;
          player.runs.push_back(run);
        end
      end
      "runstart": begin
        repeat (150) begin
          al_run run = build_random(30, 1'b1);
          run.len = $urandom_range(run.len, 1);  // cut short: the next arm comes in mid-operation
          run.gap = $urandom_range(3, 1);
          player.runs.push_back(run);
        end
      end
      default: begin
        repeat (60) begin
          if ($urandom_range(3) == 0)
            player.runs.push_back(build_lockstep(
                                  $urandom_range(
                                      100, 10
                                  ),
                                  $urandom_range(
                                      10, MIN_SPACING
                                  ),
                                  $urandom_range(
                                      1
                                  ),
                                  $urandom_range(
                                      max_skew + 1
                                  ),
                                  $urandom_range(
                                      1
                                  ) ? 0 : 1,
                                  -1
                                  ));
          else player.runs.push_back(build_random(100, 1'b1));
        end
      end
    endcase
    // lockstep runs with lead MAX_SKEW+1 are not "no_loss"
    foreach (player.runs[index]) begin
      if (player.runs[index].no_loss && player.runs[index].events_a.size() > 0) begin
        // a lead above MAX_SKEW in a random lockstep run loses alignment by design
        if (test_name != "skew" && test_name != "delta") player.runs[index].no_loss = 1'b0;
      end
    end
    player.begin_next();
  endfunction

  initial begin
    bit all_done;
    bit with_reset;
    seed = seed_arg();
    test_name = test_arg("random");
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    cycle = 0;
    checks = 0;
    entry_checks = 0;
    plan_checks = 0;
    errors = 0;
    checking = 1'b0;
    prev_rst_n = 1'b0;
    with_reset = (test_name == "random");
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      models[dut] = new(max_skews[dut], widths[dut]);
      plan_test(dut);
      prev_armed[dut] = 1'b0;
      prev_run_start[dut] = 1'b0;
      lost_events_run[dut] = 0;
      run_start[dut] = 1'b0;
      armed[dut] = 1'b0;
      start_mask[dut] = '0;
      start_value[dut] = '0;
      in_a_valid[dut] = 1'b0;
      in_b_valid[dut] = 1'b0;
      in_a_data[dut] = '0;
      in_b_data[dut] = '0;
      in_a_stamp[dut] = '0;
      in_b_stamp[dut] = '0;
      in_a_viol[dut] = 1'b0;
      in_b_viol[dut] = 1'b0;
    end
    rst_n = 1'b0;
    repeat ($urandom_range(4, 2)) cycle_step(1'b0);
    forever begin
      if (with_reset && $urandom_range(4999) == 0) repeat ($urandom_range(3, 1)) cycle_step(1'b0);
      cycle_step(1'b1);
      all_done = 1'b1;
      for (int dut = 0; dut < NUM_DUTS; dut++) if (players[dut].phase != 2) all_done = 1'b0;
      if (all_done) break;
    end
    repeat (10) cycle_step(1'b1);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (models[dut].pairs == 0 && test_name != "skewsat") fail(dut, "scenario not exercised: no pair");
      if (test_name inside {"skew", "start", "skewsat"} && models[dut].losses == 0)
        fail(dut, "scenario not exercised: no loss of alignment");
      if (test_name == "delta" && (models[dut].delta_sat_pos == 0 || models[dut].delta_sat_neg == 0))
        fail(dut, "scenario not exercised: delta saturation");
      if (test_name == "skewsat" && (models[dut].skew_sat == 0 || models[dut].field_sat == 0))
        fail(dut, "scenario not exercised: skew saturation");
      if (test_name == "skew" && models[dut].both_push == 0)
        fail(dut, "scenario not exercised: simultaneous");
      if (test_name == "runend" && models[dut].ends_with_entries < 10)
        fail(dut, $sformatf(
             "scenario not exercised: only %0d run ends with FIFO entries", models[dut].ends_with_entries));
    end
    finish_test();
  end

endmodule
