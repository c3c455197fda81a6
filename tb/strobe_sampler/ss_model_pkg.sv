// Reference model of the strobe sampler, written from the specification (Strobe sampler): a 15-stage shift
// line delays the accept pulse by the offset; the strobe latches pins, stamp and violation bit for one cycle.
package ss_model_pkg;
  import km_pkg::*;

  localparam int unsigned LINE_STAGES = 15;

  class ss_model;
    bit accept_line[LINE_STAGES+1];  // stage k: the accept pulse of k cycles ago (k = 1..15)
    bit viol_line[LINE_STAGES+1];
    bit valid;
    bit [DATA_W-1:0] data;
    bit [STAMP_W-1:0] stamp;
    bit viol;
    longint unsigned strobes;
    longint unsigned in_flight_max;

    function new();
      reset();
      strobes = 0;
      in_flight_max = 0;
    endfunction

    function void reset();
      foreach (accept_line[stage]) begin
        accept_line[stage] = 1'b0;
        viol_line[stage]   = 1'b0;
      end
      valid = 1'b0;
      data  = '0;
      stamp = '0;
      viol  = 1'b0;
    endfunction

    function void step(bit rst_n, bit run_start, bit armed, int unsigned offset, bit accept, bit accept_viol,
                       bit [DATA_W-1:0] pins, bit [STAMP_W-1:0] stamp_now);
      bit strobe;
      bit strobe_viol;
      int unsigned in_flight;
      if (!rst_n) begin
        reset();
        return;
      end
      strobe = (offset == 0) ? accept : accept_line[offset];
      strobe_viol = (offset == 0) ? accept_viol : viol_line[offset];
      valid = strobe && armed && !run_start;
      if (valid) begin
        data  = pins;
        stamp = stamp_now;
        viol  = strobe_viol;
        strobes++;
      end
      for (int stage = LINE_STAGES; stage > 1; stage--) begin
        accept_line[stage] = accept_line[stage-1];
        viol_line[stage]   = viol_line[stage-1];
      end
      accept_line[1] = accept;
      viol_line[1]   = accept_viol;
      if (run_start) begin
        foreach (accept_line[stage]) begin
          accept_line[stage] = 1'b0;
          viol_line[stage]   = 1'b0;
        end
      end
      in_flight = 0;
      for (int stage = 1; stage <= int'(offset) && stage <= LINE_STAGES; stage++)
      in_flight += accept_line[stage];
      if (in_flight > in_flight_max) in_flight_max = in_flight;
    endfunction
  endclass

endpackage
