// Equivalence harness for planted ROM reader faults: the sampler feeding the check unit and the stream packer
// as in kestrel_romread, every other input free. The outputs are what the rest of the block takes from the
// three units; the kept words and float samples stay inside, as they do in the block.
module romread_datapath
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
    input  logic [           CRC_W-1:0] i_expect_crc,
    input  logic                        i_reserve,
    input  logic                        i_axis_tready,
    output logic [UNSTABLE_COUNT_W-1:0] o_unstable_count,
    output logic                        o_unstable_found,
    output logic [          ADDR_W-1:0] o_first_unstable,
    output logic [          DATA_W-1:0] o_weak_mask,
    output logic                        o_float_done,
    output logic                        o_bus_fault,
    output logic [          DATA_W-1:0] o_float_mask,
    output logic [           CRC_W-1:0] o_crc,
    output logic [           SUM_W-1:0] o_sum,
    output logic                        o_match,
    output logic                        o_blank,
    output logic [          ADDR_W-1:0] o_first_nonblank,
    output logic                        o_room,
    output logic                        o_stream_done,
    output logic                        o_axis_tvalid,
    output logic [          BEAT_W-1:0] o_axis_tdata,
    output logic [          KEEP_W-1:0] o_axis_tkeep,
    output logic                        o_axis_tlast
);

  logic              float_valid;
  logic              float_last;
  logic [DATA_W-1:0] float_data;
  logic              word_valid;
  logic [DATA_W-1:0] word;
  logic [ADDR_W-1:0] word_addr;
  logic              word_last;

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
      .i_sample_first  (i_sample_first),
      .i_sample_last   (i_sample_last),
      .i_float         (i_float),
      .i_read_first    (i_read_first),
      .i_read_last     (i_read_last),
      .i_addr          (i_addr),
      .i_addr_last     (i_addr_last),
      .i_reads         (i_reads),
      .o_float_valid   (float_valid),
      .o_float_last    (float_last),
      .o_float_data    (float_data),
      .o_word_valid    (word_valid),
      .o_word          (word),
      .o_word_addr     (word_addr),
      .o_word_last     (word_last),
      .o_unstable_count(o_unstable_count),
      .o_unstable_found(o_unstable_found),
      .o_first_unstable(o_first_unstable),
      .o_weak_mask     (o_weak_mask)
  );

  romread_check #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_clear),
      .i_abort         (i_abort),
      .i_float_valid   (float_valid),
      .i_float_last    (float_last),
      .i_float_data    (float_data),
      .i_word_valid    (word_valid),
      .i_word          (word),
      .i_word_addr     (word_addr),
      .i_expect_crc    (i_expect_crc),
      .o_float_done    (o_float_done),
      .o_bus_fault     (o_bus_fault),
      .o_float_mask    (o_float_mask),
      .o_crc           (o_crc),
      .o_sum           (o_sum),
      .o_match         (o_match),
      .o_blank         (o_blank),
      .o_first_nonblank(o_first_nonblank)
  );

  romread_pack #(
      .DATA_W(DATA_W)
  ) u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_abort      (i_abort),
      .i_reserve    (i_reserve),
      .i_word_valid (word_valid),
      .i_word       (word),
      .i_word_last  (word_last),
      .i_axis_tready(i_axis_tready),
      .o_room       (o_room),
      .o_stream_done(o_stream_done),
      .o_axis_tvalid(o_axis_tvalid),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast)
  );

endmodule
