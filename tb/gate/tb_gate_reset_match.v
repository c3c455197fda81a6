// kestrel-match gate-level reset check: the routed netlist starts with every flop and RAM word unknown, is
// held in reset with all inputs idle, and must then drive every control output to a known level and keep it.
`timescale 1ps / 1ps
module tb_gate_reset_match;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer NUM_CTRL = 9;
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 8;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = "awready wready bvalid arready rvalid tvalid tlast irq trigger";

  reg         clk;
  reg         rst_n;
  reg  [31:0] a_pins;
  reg  [31:0] b_pins;
  `include "tb/gate/gate_axil_wires.vh"
  wire        axis_tvalid;
  wire [31:0] axis_tdata;
  wire        axis_tlast;
  wire        irq;
  wire        trigger;

  // Idle, legal inputs: no AXI request, no bus clock, pins low, stream sink and response channels ready.
  kestrel_match dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .i_a_bus_clk   (1'b0),
      .i_a_pins      (a_pins),
      .i_b_bus_clk   (1'b0),
      .i_b_pins      (b_pins),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (1'b1),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tlast  (axis_tlast),
      .o_irq         (irq),
      .o_trigger     (trigger),
      .i_trig_in     (1'b0)
  );

  wire [NUM_CTRL-1:0] ctrl_outs = {
    axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, axis_tvalid, axis_tlast, irq, trigger
  };

  function [8*16-1:0] ctrl_name(input integer index);
    case (index)
      8: ctrl_name = "o_axil_awready";
      7: ctrl_name = "o_axil_wready";
      6: ctrl_name = "o_axil_bvalid";
      5: ctrl_name = "o_axil_arready";
      4: ctrl_name = "o_axil_rvalid";
      3: ctrl_name = "o_axis_tvalid";
      2: ctrl_name = "o_axis_tlast";
      1: ctrl_name = "o_irq";
      default: ctrl_name = "o_trigger";
    endcase
  endfunction

  // Board pins idle low before the first edge.
  task init_inputs;
    begin
      a_pins = 32'h0000_0000;
      b_pins = 32'h0000_0000;
    end
  endtask

  `include "tb/gate/gate_reset_check.vh"

endmodule
