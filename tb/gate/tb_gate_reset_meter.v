// kestrel_meter gate-level reset check: the routed netlist starts with every flop and RAM word unknown, is
// held in reset with all inputs idle, and must then drive every control output to a known level and keep it.
`timescale 1ps / 1ps
module tb_gate_reset_meter;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer NUM_CTRL = 8;
  localparam integer CHANNELS = 4;  // the netlist is kestrel_meter at its default parameters
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 12;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = "awready wready bvalid arready rvalid tvalid tlast irq";

  reg         clk;
  reg         rst_n;
  `include "tb/gate/gate_axil_wires.vh"
  wire        axis_tvalid;
  wire [31:0] axis_tdata;
  wire        axis_tlast;
  wire        irq;

  // Idle, legal inputs: no AXI request, oscillator inputs low, stream sink and response channels ready.
  kestrel_meter dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .i_osc         ({CHANNELS{1'b0}}),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (1'b1),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tlast  (axis_tlast),
      .o_irq         (irq)
  );

  wire [NUM_CTRL-1:0] ctrl_outs = {
    axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, axis_tvalid, axis_tlast, irq
  };

  function [8*16-1:0] ctrl_name(input integer index);
    case (index)
      7: ctrl_name = "o_axil_awready";
      6: ctrl_name = "o_axil_wready";
      5: ctrl_name = "o_axil_bvalid";
      4: ctrl_name = "o_axil_arready";
      3: ctrl_name = "o_axil_rvalid";
      2: ctrl_name = "o_axis_tvalid";
      1: ctrl_name = "o_axis_tlast";
      default: ctrl_name = "o_irq";
    endcase
  endfunction

  // Every input is a constant of the instance above.
  task init_inputs;
    begin
    end
  endtask

  `include "tb/gate/gate_reset_check.vh"

endmodule
