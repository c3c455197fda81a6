// kestrel_sig top-level bench with 32 data channels, FILTER_LEN 8 and a 10-bit AXI4-Lite address (offsets from
// 0x200 on are unmapped); the bench itself is tb_sig_top.
module tb_sig_top_c32;

  tb_sig_top #(
      .CHANNELS   (32),
      .FILTER_LEN (8),
      .GATE_W     (32),
      .AXIL_ADDR_W(10)
  ) bench ();

endmodule
