// Equivalence harness for planted ROM reader sampler faults: the sampler with its strobes free, except that a
// data sample not marked first follows a data sample in the cycle before, with no START or ABORT pulse in that
// cycle. The sequencer guarantees this: the sample window is the last SAMPLES cycles of ACCESS, which counts
// down by one from T_ACCESS >= SAMPLES; an ABORT ends ACCESS and START comes only in IDLE.
module romread_sample_window
  import romread_pkg::*;
#(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_abort,
    input  logic [          DATA_W-1:0] i_rom_data,
    input  logic                        i_sample,
    input  logic                        i_sample_first,
    input  logic                        i_sample_last,
    input  logic                        i_float,
    input  logic                        i_read_first,
    input  logic                        i_read_last,
    input  logic [          ADDR_W-1:0] i_addr,
    input  logic                        i_addr_last,
    input  logic [     CFG_COUNT_W-1:0] i_reads,
    output logic                        o_float_valid,
    output logic                        o_float_last,
    output logic [          DATA_W-1:0] o_float_data,
    output logic                        o_word_valid,
    output logic [          DATA_W-1:0] o_word,
    output logic [          ADDR_W-1:0] o_word_addr,
    output logic                        o_word_last,
    output logic [UNSTABLE_COUNT_W-1:0] o_unstable_count,
    output logic                        o_unstable_found,
    output logic [          ADDR_W-1:0] o_first_unstable,
    output logic [          DATA_W-1:0] o_weak_mask
);

  // A data sample the sampler took in the cycle before (not a float sample, not dropped by START or ABORT).
  logic window_open_r;
  logic sample_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_open_r <= 1'b0;
    end else begin
      window_open_r <= i_sample && !i_float && !i_clear && !i_abort;
    end
  end
  assign sample_first = i_sample_first || !window_open_r;

  romread_sample #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_sample (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_abort         (i_abort),
      .i_rom_data      (i_rom_data),
      .i_sample        (i_sample),
      .i_sample_first  (sample_first),
      .i_sample_last   (i_sample_last),
      .i_float         (i_float),
      .i_read_first    (i_read_first),
      .i_read_last     (i_read_last),
      .i_addr          (i_addr),
      .i_addr_last     (i_addr_last),
      .i_reads         (i_reads),
      .o_float_valid   (o_float_valid),
      .o_float_last    (o_float_last),
      .o_float_data    (o_float_data),
      .o_word_valid    (o_word_valid),
      .o_word          (o_word),
      .o_word_addr     (o_word_addr),
      .o_word_last     (o_word_last),
      .o_unstable_count(o_unstable_count),
      .o_unstable_found(o_unstable_found),
      .o_first_unstable(o_first_unstable),
      .o_weak_mask     (o_weak_mask)
  );

endmodule
