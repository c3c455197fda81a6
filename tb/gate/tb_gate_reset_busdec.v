// kestrel_busdec gate-level reset check: the netlist starts with every flop and RAM word unknown, is held in
// reset with all inputs idle, and must then drive every control output to a known level and keep it. Checked:
// the AXI4-Lite readies, valids and responses, the record stream's TVALID and TLAST, IRQ and TRIGGER. Left out
// as data, meaningful only with their VALID: o_axil_rdata and o_axis_tdata (record words read from the SRAM
// FIFO, unknown until a record has been written).
`timescale 1ps / 1ps
module tb_gate_reset_busdec;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer NUM_CTRL = 13;
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 8;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = "awready wready bvalid bresp[1:0] arready rvalid rresp[1:0] tvalid tlast irq trigger";

  reg         clk;
  reg         rst_n;
  `include "tb/gate/gate_axil_wires.vh"
  wire        axis_tvalid;
  wire [31:0] axis_tdata;
  wire        axis_tlast;
  wire        irq;
  wire        trigger;

  // Idle, legal inputs: no AXI request; the Z80 stopped with CLK, address and data low and every active-low
  // strobe and status pin high (not asserted); stream sink and response channels ready.
  kestrel_busdec dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .i_z80_clk     (1'b0),
      .i_z80_addr    (16'h0000),
      .i_z80_data    (8'h00),
      .i_z80_m1_n    (1'b1),
      .i_z80_mreq_n  (1'b1),
      .i_z80_iorq_n  (1'b1),
      .i_z80_rd_n    (1'b1),
      .i_z80_wr_n    (1'b1),
      .i_z80_rfsh_n  (1'b1),
      .i_z80_wait_n  (1'b1),
      .i_z80_halt_n  (1'b1),
      .i_z80_busak_n (1'b1),
      .i_z80_reset_n (1'b1),
      .i_z80_int_n   (1'b1),
      .i_z80_nmi_n   (1'b1),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (1'b1),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tlast  (axis_tlast),
      .o_irq         (irq),
      .o_trigger     (trigger)
  );

  wire [NUM_CTRL-1:0] ctrl_outs = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp,
    axil_arready,
    axil_rvalid,
    axil_rresp,
    axis_tvalid,
    axis_tlast,
    irq,
    trigger
  };

  function [8*16-1:0] ctrl_name(input integer index);
    case (index)
      12: ctrl_name = "o_axil_awready";
      11: ctrl_name = "o_axil_wready";
      10: ctrl_name = "o_axil_bvalid";
      9: ctrl_name = "o_axil_bresp[1]";
      8: ctrl_name = "o_axil_bresp[0]";
      7: ctrl_name = "o_axil_arready";
      6: ctrl_name = "o_axil_rvalid";
      5: ctrl_name = "o_axil_rresp[1]";
      4: ctrl_name = "o_axil_rresp[0]";
      3: ctrl_name = "o_axis_tvalid";
      2: ctrl_name = "o_axis_tlast";
      1: ctrl_name = "o_irq";
      default: ctrl_name = "o_trigger";
    endcase
  endfunction

  // Every input is a constant of the instance above.
  task init_inputs;
    begin
    end
  endtask

  `include "tb/gate/gate_reset_check.vh"

endmodule
