// kestrel_replay gate-level reset check: the netlist starts with every flop and RAM word unknown, is held in
// reset with all inputs idle, and must then drive every control output to a known level and keep it. Checked:
// the AXI4-Lite readies, valids and responses, the load stream's TREADY, the record stream's TVALID and TLAST,
// IRQ, RUNNING, FAIL and the pin flops (OE, and the drive value: reset releases every pin with both at 0). Left
// out as data, meaningful only with their VALID: o_axil_rdata and o_rec_tdata.
`timescale 1ps / 1ps
module tb_gate_reset_replay;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer WIDTH = 32;  // the netlist is kestrel_replay at its default parameters
  localparam integer NUM_CTRL = 15 + 2 * WIDTH;
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 9;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = {
    "awready wready bvalid bresp[1:0] arready rvalid rresp[1:0] load_tready rec_tvalid rec_tlast irq ",
    "running fail dut_oe[31:0] dut_drive[31:0]"
  };

  reg              clk;
  reg              rst_n;
  wire [WIDTH-1:0] dut_drive;
  wire [WIDTH-1:0] dut_oe;
  wire             load_tready;
  wire             rec_tvalid;
  wire [     31:0] rec_tdata;
  wire             rec_tlast;
  `include "tb/gate/gate_axil_wires.vh"
  wire             irq;
  wire             running;
  wire             fail;

  // Idle, legal inputs: no AXI request, no load beat, no trigger, chip pins low, record sink and response
  // channels ready.
  kestrel_replay dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .o_dut_drive   (dut_drive),
      .o_dut_oe      (dut_oe),
      .i_dut_pins    ({WIDTH{1'b0}}),
      .i_trig_in     (1'b0),
      .i_load_tvalid (1'b0),
      .o_load_tready (load_tready),
      .i_load_tdata  (32'h0000_0000),
      .i_load_tlast  (1'b0),
      .o_rec_tvalid  (rec_tvalid),
      .i_rec_tready  (1'b1),
      .o_rec_tdata   (rec_tdata),
      .o_rec_tlast   (rec_tlast),
      .o_irq         (irq),
      .o_running     (running),
      .o_fail        (fail)
  );

  wire [NUM_CTRL-1:0] ctrl_outs = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp,
    axil_arready,
    axil_rvalid,
    axil_rresp,
    load_tready,
    rec_tvalid,
    rec_tlast,
    irq,
    running,
    fail,
    dut_oe,
    dut_drive
  };

  // Bit of ctrl_outs to port name; the pin vectors are the low 2 * WIDTH bits, one bit per pin.
  function [8*20-1:0] ctrl_name(input integer index);
    reg [8*20-1:0] pin_name;
    begin
      if (index < WIDTH) begin
        $sformat(pin_name, "o_dut_drive[%0d]", index);
        ctrl_name = pin_name;
      end else if (index < 2 * WIDTH) begin
        $sformat(pin_name, "o_dut_oe[%0d]", index - WIDTH);
        ctrl_name = pin_name;
      end else
        case (index - 2 * WIDTH)
          14: ctrl_name = "o_axil_awready";
          13: ctrl_name = "o_axil_wready";
          12: ctrl_name = "o_axil_bvalid";
          11: ctrl_name = "o_axil_bresp[1]";
          10: ctrl_name = "o_axil_bresp[0]";
          9: ctrl_name = "o_axil_arready";
          8: ctrl_name = "o_axil_rvalid";
          7: ctrl_name = "o_axil_rresp[1]";
          6: ctrl_name = "o_axil_rresp[0]";
          5: ctrl_name = "o_load_tready";
          4: ctrl_name = "o_rec_tvalid";
          3: ctrl_name = "o_rec_tlast";
          2: ctrl_name = "o_irq";
          1: ctrl_name = "o_running";
          default: ctrl_name = "o_fail";
        endcase
    end
  endfunction

  // Every input is a constant of the instance above.
  task init_inputs;
    begin
    end
  endtask

  `include "tb/gate/gate_reset_check.vh"

endmodule
