// kestrel_romread gate-level reset check: the netlist starts with every flop unknown, is held in reset with all
// inputs idle, and must then drive every control output to a known level and keep it. Checked: the AXI4-Lite
// readies, valids and responses, the stream's TVALID, TKEEP and TLAST, IRQ, and the socket (power switch, CE,
// OE, and the address pins, held at 0 while the socket is unpowered). Left out as data, meaningful only with
// their VALID: o_axil_rdata and o_axis_tdata.
`timescale 1ps / 1ps
module tb_gate_reset_romread;

  localparam integer HALF_PERIOD = 1250;  // 400 MHz core clock, in picoseconds
  localparam integer RESET_CYCLES = 4;  // rising edges with i_rst_n low
  localparam integer HOLD_CYCLES = 32;  // idle cycles after the release that must stay known
  localparam integer SETTLE = 200;  // outputs are read this long after the rising edge
  localparam integer ADDR_W = 16;  // the netlist is kestrel_romread at its default parameters
  localparam integer DATA_W = 8;
  localparam integer NUM_CTRL = 19 + ADDR_W;
  localparam integer WATCHDOG_CYCLES = 1000;
  localparam integer AXIL_ADDR_W = 8;  // the block's AXI4-Lite address width
  localparam CTRL_ORDER = {
    "awready wready bvalid bresp[1:0] arready rvalid rresp[1:0] tvalid tkeep[3:0] tlast irq socket_power ",
    "rom_ce_n rom_oe_n rom_addr[15:0]"
  };

  reg               clk;
  reg               rst_n;
  wire [ADDR_W-1:0] rom_addr;
  wire              rom_ce_n;
  wire              rom_oe_n;
  wire              socket_power;
  `include "tb/gate/gate_axil_wires.vh"
  wire              axis_tvalid;
  wire [      31:0] axis_tdata;
  wire [       3:0] axis_tkeep;
  wire              axis_tlast;
  wire              irq;

  // Idle, legal inputs: no AXI request, the ROM data pins at their board pull-up level, stream sink and
  // response channels ready.
  kestrel_romread dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      `include "tb/gate/gate_axil_idle_ports.vh"
      .o_rom_addr    (rom_addr),
      .o_rom_ce_n    (rom_ce_n),
      .o_rom_oe_n    (rom_oe_n),
      .o_socket_power(socket_power),
      .i_rom_data    ({DATA_W{1'b1}}),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (1'b1),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tkeep  (axis_tkeep),
      .o_axis_tlast  (axis_tlast),
      .o_irq         (irq)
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
    axis_tkeep,
    axis_tlast,
    irq,
    socket_power,
    rom_ce_n,
    rom_oe_n,
    rom_addr
  };

  // Bit of ctrl_outs to port name; the address pins are the low ADDR_W bits.
  function [8*20-1:0] ctrl_name(input integer index);
    reg [8*20-1:0] pin_name;
    begin
      if (index < ADDR_W) begin
        $sformat(pin_name, "o_rom_addr[%0d]", index);
        ctrl_name = pin_name;
      end else
        case (index - ADDR_W)
          18: ctrl_name = "o_axil_awready";
          17: ctrl_name = "o_axil_wready";
          16: ctrl_name = "o_axil_bvalid";
          15: ctrl_name = "o_axil_bresp[1]";
          14: ctrl_name = "o_axil_bresp[0]";
          13: ctrl_name = "o_axil_arready";
          12: ctrl_name = "o_axil_rvalid";
          11: ctrl_name = "o_axil_rresp[1]";
          10: ctrl_name = "o_axil_rresp[0]";
          9: ctrl_name = "o_axis_tvalid";
          8: ctrl_name = "o_axis_tkeep[3]";
          7: ctrl_name = "o_axis_tkeep[2]";
          6: ctrl_name = "o_axis_tkeep[1]";
          5: ctrl_name = "o_axis_tkeep[0]";
          4: ctrl_name = "o_axis_tlast";
          3: ctrl_name = "o_irq";
          2: ctrl_name = "o_socket_power";
          1: ctrl_name = "o_rom_ce_n";
          default: ctrl_name = "o_rom_oe_n";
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
