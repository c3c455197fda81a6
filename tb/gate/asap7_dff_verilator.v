// Behavioral model of the ASAP7 flop DFFHQx4_ASAP7_75t_R for Verilator gate-level runs: the platform model
// builds it from UDP tables with X-edge rows that a two-state simulator cannot evaluate as intended.
// Same module name and ports as the library cell; the platform's own dff.v covers the DFFHQN variants.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;
endmodule
