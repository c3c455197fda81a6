// kestrel-match top-level bench with the second parameter set: a narrow bus, the shortest glitch filter, a
// small skew window and a 16-record ring (the RAM wrapper's behavioural array). Same bench and model.
module tb_top_small;
  tb_top #(
      .WIDTH     (8),
      .FILTER_LEN(2),
      .MIN_PERIOD(6),
      .MAX_PERIOD(1024),
      .MAX_SKEW  (2),
      .DEPTH     (16)
  ) u_bench ();
endmodule
