// kestrel_sig gate-level reset check: the routed netlist starts with every flop unknown, is held in reset
// with all inputs idle, and must then drive every control output to a known level and keep it.
`timescale 1ps / 1ps
module tb_gate_reset_sig;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer NUM_CTRL = 7;
  localparam integer CHANNELS = 16;  // the netlist is kestrel_sig at its default parameters
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 9;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = "awready wready bvalid arready rvalid irq gate";

  reg         clk;
  reg         rst_n;
  `include "tb/gate/gate_axil_wires.vh"
  wire        irq;
  wire        gate;

  // Idle, legal inputs: no AXI request, board probes low (no clock, START or STOP), response channels ready.
  kestrel_sig dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .i_sa_clk      (1'b0),
      .i_sa_start    (1'b0),
      .i_sa_stop     (1'b0),
      .i_sa_qual     (1'b0),
      .i_sa_data     ({CHANNELS{1'b0}}),
      .o_irq         (irq),
      .o_gate        (gate)
  );

  wire [NUM_CTRL-1:0] ctrl_outs = {
    axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq, gate
  };

  function [8*16-1:0] ctrl_name(input integer index);
    case (index)
      6: ctrl_name = "o_axil_awready";
      5: ctrl_name = "o_axil_wready";
      4: ctrl_name = "o_axil_bvalid";
      3: ctrl_name = "o_axil_arready";
      2: ctrl_name = "o_axil_rvalid";
      1: ctrl_name = "o_irq";
      default: ctrl_name = "o_gate";
    endcase
  endfunction

  // Every input is a constant of the instance above.
  task init_inputs;
    begin
    end
  endtask

  `include "tb/gate/gate_reset_check.vh"

endmodule
