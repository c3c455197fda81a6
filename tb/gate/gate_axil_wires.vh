// AXI4-Lite slave outputs of the netlist in a tb/gate/tb_gate_reset_<block>.v bench, declared before its
// instance, which connects them with tb/gate/gate_axil_idle_ports.vh.
  wire        axil_awready;
  wire        axil_wready;
  wire        axil_bvalid;
  wire [ 1:0] axil_bresp;
  wire        axil_arready;
  wire        axil_rvalid;
  wire [31:0] axil_rdata;
  wire [ 1:0] axil_rresp;
