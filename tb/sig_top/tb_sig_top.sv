// kestrel_sig top-level bench: board model, AXI4-Lite master and the reference model, stepped on one core-
// cycle grid; the test is chosen by +test=NAME, the stimulus by +seed=N. Every read and write is checked
// against the model, o_irq and o_gate every cycle, and every signature read back against the board's own
// clean bits.
module tb_sig_top #(
    parameter int unsigned CHANNELS    = 16,
    parameter int unsigned FILTER_LEN  = 3,
    parameter int unsigned GATE_W      = 32,
    parameter int unsigned AXIL_ADDR_W = 9
);
  import sig_pkg::*;
  import sig_ref_pkg::*;
  import sig_tb_pkg::*;
  import sig_env_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz core clock, 1 ps time unit
  localparam int unsigned SETTLE = 200;  // outputs read this long after the rising edge
  localparam int unsigned DRIVE_SETTLE = 100;  // handshakes sampled this long after the inputs change

  // ------------------------------------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic sa_clk;
  logic sa_start;
  logic sa_stop;
  logic sa_qual;
  logic [CHANNELS-1:0] sa_data;
  logic axil_awvalid;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic axil_awready;
  logic axil_wvalid;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_bready;
  logic axil_arvalid;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic axil_arready;
  logic axil_rvalid;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rready;
  logic irq;
  logic gate;

  kestrel_sig #(
      .CHANNELS   (CHANNELS),
      .FILTER_LEN (FILTER_LEN),
      .GATE_W     (GATE_W),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sa_clk      (sa_clk),
      .i_sa_start    (sa_start),
      .i_sa_stop     (sa_stop),
      .i_sa_qual     (sa_qual),
      .i_sa_data     (sa_data),
      .i_axil_awvalid(axil_awvalid),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .o_axil_awready(axil_awready),
      .i_axil_wvalid (axil_wvalid),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_wready (axil_wready),
      .o_axil_bvalid (axil_bvalid),
      .o_axil_bresp  (axil_bresp),
      .i_axil_bready (axil_bready),
      .i_axil_arvalid(axil_arvalid),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_arready(axil_arready),
      .o_axil_rvalid (axil_rvalid),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .i_axil_rready (axil_rready),
      .o_irq         (irq),
      .o_gate        (gate)
  );

  // ------------------------------------------------------------------------------------------------
  // Core-cycle grid: inputs change after the falling edge, handshakes are sampled just before the rising
  // edge, the environment steps its model right after it with exactly the values the DUT captured.
  // ------------------------------------------------------------------------------------------------
  sig_env env;

  initial begin
    env = new(CHANNELS, FILTER_LEN, GATE_W, AXIL_ADDR_W);
    // reset from time 0: no edge before it sees i_rst_n low
    clk = 0;
    rst_n = 0;
    {axil_awvalid, axil_wvalid, axil_bready, axil_arvalid, axil_rready} = '0;
    {sa_clk, sa_start, sa_stop, sa_qual, sa_data} = '0;
    #(HALF_PERIOD);
    forever begin
      clk = 1'b1;
      #(SETTLE);
      env.dut_irq = irq;
      env.dut_gate = gate;
      env.dut_bvalid = axil_bvalid;
      env.dut_rvalid = axil_rvalid;
      if (env.cyc >= 0) env.post_edge();
      else env.cyc = 0;
      ->env.cycle_ev;
      #(HALF_PERIOD - SETTLE);
      clk = 1'b0;
      env.drive_inputs();
      rst_n = env.drv_rst_n;
      sa_clk = env.drv_pins[IN_CLK];
      sa_start = env.drv_pins[IN_START];
      sa_stop = env.drv_pins[IN_STOP];
      sa_qual = env.drv_pins[IN_QUAL];
      sa_data = CHANNELS'(env.drv_pins[NUM_CTRL_IN+:MAX_CHANNELS]);
      axil_awvalid = env.axi.drv.awvalid;
      axil_awaddr = AXIL_ADDR_W'(env.axi.drv.awaddr);
      axil_wvalid = env.axi.drv.wvalid;
      axil_wdata = env.axi.drv.wdata;
      axil_wstrb = env.axi.drv.wstrb;
      axil_bready = env.axi.drv.bready;
      axil_arvalid = env.axi.drv.arvalid;
      axil_araddr = AXIL_ADDR_W'(env.axi.drv.araddr);
      axil_rready = env.axi.drv.rready;
      #(DRIVE_SETTLE);
      env.sample_pre_edge(axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, axil_bresp,
                          axil_rdata, axil_rresp);
      #(HALF_PERIOD - DRIVE_SETTLE);
    end
  end

  initial begin
    #1;
    env.run();
  end

endmodule
