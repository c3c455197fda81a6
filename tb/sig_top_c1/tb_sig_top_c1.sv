// kestrel_sig top-level bench with one data channel, FILTER_LEN 2 and 16-bit gate counters; the bench itself is tb_sig_top.
module tb_sig_top_c1;

  tb_sig_top #(
      .CHANNELS   (1),
      .FILTER_LEN (2),
      .GATE_W     (16),
      .AXIL_ADDR_W(9)
  ) bench ();

endmodule
