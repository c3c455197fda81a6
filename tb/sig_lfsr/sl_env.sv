// LFSR-bank bench environment for one CHANNELS: drives sig_lfsr one cycle at a time and checks every
// channel's register every cycle against the bitwise reference; directed and random tests named by +test=.
module sl_env
  import sig_pkg::*;
  import sl_model_pkg::*;
#(
    parameter int unsigned CHANNELS = 16
) (
    input  logic            i_clk,
    input  logic            i_active,
    output logic            o_done,
    output longint unsigned o_errors,
    output longint unsigned o_checks
);

  localparam int unsigned MAX_ERRORS = 10;

  logic                           rst_n;
  logic                           clear;
  logic                           shift;
  logic [CHANNELS-1:0]            data;
  logic [CHANNELS-1:0][SIG_W-1:0] signature;

  sig_lfsr #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_shift    (shift),
      .i_data     (data),
      .o_signature(signature)
  );

  bit [15:0] model[CHANNELS];
  longint unsigned cycle;
  longint unsigned errors;
  longint unsigned checks;
  bit checking;
  logic [CHANNELS-1:0][SIG_W-1:0] sig_before;  // the registers at the start of the cycle

  assign o_errors = errors;
  assign o_checks = checks;

  task automatic fail(string message);
    errors++;
    $display("MISMATCH CHANNELS=%0d cycle %0d: %s", CHANNELS, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  // One cycle: the test hands its inputs to the one driver process below and waits for that cycle.
  bit req_clear, req_shift, req_rst;
  bit [31:0] req_data;
  bit req_pending = 1'b0;

  task automatic cycle_run(bit clear_in, bit shift_in, bit [31:0] data_in, bit rst_in = 1'b1);
    req_clear = clear_in;
    req_shift = shift_in;
    req_data = data_in;
    req_rst = rst_in;
    req_pending = 1'b1;
    wait (req_pending == 1'b0);
  endtask

  initial begin
    forever begin
      wait (req_pending == 1'b1);
      cycle_work(req_clear, req_shift, req_data, req_rst);
      req_pending = 1'b0;
    end
  end

  // The work of one cycle: check every channel, drive, step the reference.
  task automatic cycle_work(bit clear_in, bit shift_in, bit [31:0] data_in, bit rst_in);
    @(negedge i_clk);
    cycle++;
    if (checking) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        checks++;
        if (signature[channel] !== model[channel])
          fail($sformatf(
               "channel %0d: expected 0x%04h, got 0x%04h", channel, model[channel], signature[channel]));
      end
    end
    sig_before = signature;
    rst_n = rst_in;
    clear = clear_in;
    shift = shift_in;
    data = data_in[CHANNELS-1:0];
    // the signatures are registers: this cycle's inputs change nothing before the edge
    #1;
    if (checking) begin
      checks++;
      if (signature !== sig_before) fail("o_signature changed between clock edges");
    end
    for (int channel = 0; channel < int'(CHANNELS); channel++)
      model[channel] = rst_in ? sl_cycle(model[channel], clear_in, shift_in, data_in[channel]) : 16'h0000;
    if (!rst_in) checking = 1'b1;
  endtask

  // A figure of the specification: the reference must hold it for the cycle after the last one driven; the
  // unit is compared with the reference in that cycle (and every other one) by the driver.
  task automatic expect_sig(string name, int channel, bit [15:0] expected);
    checks++;
    if (model[channel] != expected)
      fail($sformatf(
           "%s, channel %0d: reference gives 0x%04h (%s), the specification 0x%04h (%s)",
           name,
           channel,
           model[channel],
           sl_display(
               model[channel]
           ),
           expected,
           sl_display(
               expected
           )
           ));
  endtask

  // The specification's worked examples, the same stream on every channel and, on odd channels, inverted.
  task automatic test_worked_example();
    bit example_bits[20] = '{1, 0, 1, 1, 0, 0, 1, 0, 1, 1, 1, 0, 0, 0, 1, 1, 0, 1, 0, 1};
    bit [15:0] example_states[20] = '{
        16'h0001,
        16'h0002,
        16'h0005,
        16'h000B,
        16'h0016,
        16'h002C,
        16'h0059,
        16'h00B3,
        16'h0167,
        16'h02CF,
        16'h059E,
        16'h0B3D,
        16'h167A,
        16'h2CF5,
        16'h59EB,
        16'hB3D6,
        16'h67AD,
        16'hCF5A,
        16'h9EB4,
        16'h3D69
    };
    cycle_run(1, 0, 0);  // cleared
    for (int idx = 0; idx < 20; idx++) begin
      cycle_run(0, 1, {32{example_bits[idx]}});
      expect_sig($sformatf("worked example state %0d", idx + 1), 0, example_states[idx]);
      // idle cycles between shifts hold the value
      if (idx % 3 == 0) cycle_run(0, 0, $urandom);
    end
    checks++;
    if (sl_display(model[0]) != "3H69") fail($sformatf("display %s, expected 3H69", sl_display(model[0])));
    // twenty 1s
    cycle_run(1, 0, 0);
    repeat (20) cycle_run(0, 1, '1);
    expect_sig("twenty 1s", CHANNELS - 1, 16'hE733);
    // 256 clocks of bit 3 of a binary counter from 0; the first one together with the clear (gate opening)
    for (int count = 0; count < 256; count++) cycle_run(count == 0, 1, {32{count[3]}});
    expect_sig("counter bit 3", CHANNELS / 2, 16'h5BE0);
    checks++;
    if (sl_display(16'h5BE0) != "5CP0") fail("display of 0x5BE0");
  endtask

  // Clear in every combination with shift, each channel its own data.
  task automatic test_clear();
    for (int round = 0; round < 200; round++) begin
      repeat ($urandom_range(20, 1)) cycle_run(0, 1, $urandom);
      case (round % 4)
        0: cycle_run(1, 0, $urandom);
        1: cycle_run(1, 1, $urandom);
        2: cycle_run(1, 1, 32'hFFFF_FFFF);
        default: cycle_run(1, 1, 0);
      endcase
      repeat ($urandom_range(3)) cycle_run(0, 0, $urandom);
    end
  endtask

  // Random clear, shift and data, with rare resets in operation.
  task automatic test_random(int unsigned cycles_total);
    int unsigned p_shift = 50, p_clear = 2;
    for (int unsigned n = 0; n < cycles_total; n++) begin
      if (n % 500 == 0) begin
        p_shift = $urandom_range(100);
        p_clear = $urandom_range(10);
      end
      cycle_run($urandom_range(99) < p_clear, $urandom_range(99) < p_shift, $urandom, $urandom_range(3000
                ) != 0);
    end
  endtask

  task automatic test_reset();
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(40, 1)) cycle_run($urandom_range(9) == 0, 1, $urandom);
      repeat ($urandom_range(3, 1)) cycle_run(1'($urandom_range(1)), 1, $urandom, 1'b0);
      for (int channel = 0; channel < int'(CHANNELS); channel++) expect_sig("after reset", channel, 16'h0000);
    end
  endtask

  initial begin
    string test_name;
    o_done = 1'b0;
    rst_n = 1'b0;  // in reset until the test starts, also when not selected
    errors = 0;
    checks = 0;
    cycle = 0;
    checking = 1'b0;
    foreach (model[channel]) model[channel] = 16'h0000;
    wait (i_active === 1'b1);
    test_name = km_bench_pkg::test_arg("random");
    // from a random initial state: shifts while in reset
    repeat ($urandom_range(4, 2)) cycle_run(1'($urandom_range(1)), 1'($urandom_range(1)), $urandom, 1'b0);
    case (test_name)
      "example": test_worked_example();
      "clear":   test_clear();
      "reset":   test_reset();
      "random":  test_random(40000);
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    cycle_run(0, 0, 0);
    $display("CHANNELS=%0d: %0d cycles", CHANNELS, cycle);
    o_done = 1'b1;
  end

endmodule
