// Gate-level stand-in for the record FIFO's fill count that tb_busdec_top reads by hierarchy
// (dut.u_records.o_stored). A netlist is flat, so this probe is bound into it as u_records and shows the
// netlist's own count, the top-level net stored that the FIFO's count flops drive. A netlist that lost that
// net name does not build: the count check is never skipped.
module busdec_gate_records
  import busdec_pkg::*;
(
    input  logic [STORED_W-1:0] i_stored,
    output logic [STORED_W-1:0] o_stored
);
  assign o_stored = i_stored;
endmodule

bind kestrel_busdec busdec_gate_records u_records (
    .i_stored({
      \stored[8] ,
      \stored[7] ,
      \stored[6] ,
      \stored[5] ,
      \stored[4] ,
      \stored[3] ,
      \stored[2] ,
      \stored[1] ,
      \stored[0]
    }),
    .o_stored()
);
