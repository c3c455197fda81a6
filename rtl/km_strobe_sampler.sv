// kestrel-match strobe sampler, one per side: delays each accepted edge by the side's offset in a shift line
// and latches the filtered data pins and the strobe time in the strobe cycle; the bus cycle follows a cycle
// later. A shift line, not a down-counter, keeps strobes in edge order when the offset exceeds a period.
module km_strobe_sampler
  import km_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_run_start,
    input  logic                i_armed,
    input  logic [OFFSET_W-1:0] i_offset,
    input  logic                i_accept,
    input  logic                i_accept_viol,
    input  logic [   WIDTH-1:0] i_pins,
    input  logic [ STAMP_W-1:0] i_stamp,
    output logic                o_valid,
    output logic [   WIDTH-1:0] o_data,
    output logic [ STAMP_W-1:0] o_stamp,
    output logic                o_viol
);

  // Stage k of the line holds the accept pulse delayed by k+1 cycles; tap 0 is the accept itself.
  localparam int unsigned LINE_LEN = (1 << OFFSET_W) - 1;

  logic [LINE_LEN-1:0] accept_line_r;
  logic [LINE_LEN-1:0] accept_line_nxt;
  logic [LINE_LEN-1:0] viol_line_r;
  logic [LINE_LEN-1:0] viol_line_nxt;
  logic [  LINE_LEN:0] accept_taps;
  logic [  LINE_LEN:0] viol_taps;
  logic                strobe;
  logic                strobe_viol;
  logic                valid_r;
  logic                valid_nxt;
  logic [   WIDTH-1:0] data_r;
  logic [ STAMP_W-1:0] stamp_r;
  logic                viol_r;

  assign accept_taps = {accept_line_r, i_accept};
  assign viol_taps   = {viol_line_r, i_accept && i_accept_viol};
  assign strobe      = accept_taps[i_offset];
  assign strobe_viol = viol_taps[i_offset];

  always_comb begin
    accept_line_nxt = accept_taps[LINE_LEN-1:0];
    viol_line_nxt   = viol_taps[LINE_LEN-1:0];
    // Pulses in flight belong to the previous run: drop them at arm and while not armed.
    if (i_run_start || !i_armed) begin
      accept_line_nxt = '0;
      viol_line_nxt   = '0;
    end
  end

  assign valid_nxt = strobe && i_armed && !i_run_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_line_r <= '0;
      viol_line_r   <= '0;
      valid_r       <= 1'b0;
      data_r        <= '0;
      stamp_r       <= '0;
      viol_r        <= 1'b0;
    end else begin
      accept_line_r <= accept_line_nxt;
      viol_line_r   <= viol_line_nxt;
      valid_r       <= valid_nxt;
      if (strobe) begin
        data_r  <= i_pins;
        stamp_r <= i_stamp;
        viol_r  <= strobe_viol;
      end
    end
  end

  // A strobe in the last armed cycle is not presented once the monitor has left the armed states.
  assign o_valid = valid_r && i_armed;
  assign o_data  = data_r;
  assign o_stamp = stamp_r;
  assign o_viol  = viol_r;

`ifndef SYNTHESIS
  // No bus cycle while not armed.
  a_valid_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_armed);
  // Every bus cycle comes from a strobe in the previous cycle, with the values latched in it.
  a_no_valid_without_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !strobe |=> !o_valid);
  a_valid_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == $past(i_pins));
  a_valid_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_stamp == $past(i_stamp));
  // Offset 0 strobes in the accept cycle itself.
  a_offset_zero_is_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_offset == '0) |-> (strobe == i_accept));
  // The line is empty from the arm cycle on, and carries nothing from a time it was not armed.
  a_line_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_start || !i_armed |=> (accept_line_r == '0) && (viol_line_r == '0));
  // A violation bit only travels with an accept pulse.
  a_viol_with_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (viol_line_r & ~accept_line_r) == '0);
`endif

endmodule
