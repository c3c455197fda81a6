// kestrel_romread stream packer: kept words little-endian into 32-bit beats, TKEEP on the last partial beat,
// TLAST on the range's last beat, behind a FIFO of FIFO_DEPTH beats. Beats are booked by the sequencer before
// their first word is read, so the FIFO cannot overflow and back-pressure stops the reads, not the data.
module romread_pack
  import romread_pkg::*;
#(
    parameter int unsigned DATA_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_abort,
    input  logic              i_reserve,
    input  logic              i_word_valid,
    input  logic [DATA_W-1:0] i_word,
    input  logic              i_word_last,
    input  logic              i_axis_tready,
    output logic              o_room,
    output logic              o_stream_done,
    output logic              o_axis_tvalid,
    output logic [BEAT_W-1:0] o_axis_tdata,
    output logic [KEEP_W-1:0] o_axis_tkeep,
    output logic              o_axis_tlast
);

  localparam int unsigned WORDS_PER_BEAT = BEAT_W / DATA_W;
  localparam int unsigned WORD_BYTES = DATA_W / BYTE_W;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(WORDS_PER_BEAT - 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_COUNT_W'(FIFO_DEPTH);

  logic [      BEAT_W-1:0]             pack_r;
  logic [      BEAT_W-1:0]             pack_nxt;
  logic [      LANE_W-1:0]             plane_r;
  logic [      LANE_W-1:0]             plane_nxt;
  logic [  FIFO_DEPTH-1:0][BEAT_W-1:0] fifo_data_r;
  logic [  FIFO_DEPTH-1:0][KEEP_W-1:0] fifo_keep_r;
  logic [  FIFO_DEPTH-1:0]             fifo_last_r;
  logic [  FIFO_PTR_W-1:0]             wr_ptr_r;
  logic [  FIFO_PTR_W-1:0]             wr_ptr_nxt;
  logic [  FIFO_PTR_W-1:0]             rd_ptr_r;
  logic [  FIFO_PTR_W-1:0]             rd_ptr_nxt;
  logic [FIFO_COUNT_W-1:0]             count_r;
  logic [FIFO_COUNT_W-1:0]             count_nxt;
  logic [FIFO_COUNT_W-1:0]             reserved_r;
  logic [FIFO_COUNT_W-1:0]             reserved_nxt;
  logic                                stream_done_r;
  logic                                stream_done_nxt;

  logic [      BEAT_W-1:0]             merged;
  logic [      KEEP_W-1:0]             merged_keep;
  logic                                beat_complete;
  logic                                push;
  logic                                pop;
  logic                                keep_offered;

  // The word lands in lane plane_r; the lanes above it are still 0 in pack_r.
  assign merged = pack_r | (BEAT_W'(i_word) << (int'(plane_r) * DATA_W));
  always_comb begin
    for (int byte_idx = 0; byte_idx < KEEP_W; byte_idx++) begin
      merged_keep[byte_idx] = (byte_idx / WORD_BYTES) <= int'(plane_r);
    end
  end
  assign beat_complete = (plane_r == LAST_LANE) || i_word_last;
  assign push          = i_word_valid && beat_complete && !i_abort && !i_clear;
  assign pop           = o_axis_tvalid && i_axis_tready;
  // On ABORT a beat already offered and not yet taken stays on the bus, as AXI4-Stream requires.
  assign keep_offered  = o_axis_tvalid && !i_axis_tready;

  always_comb begin
    pack_nxt        = pack_r;
    plane_nxt       = plane_r;
    wr_ptr_nxt      = wr_ptr_r;
    rd_ptr_nxt      = rd_ptr_r + FIFO_PTR_W'(pop);
    count_nxt       = count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);
    reserved_nxt    = reserved_r + FIFO_COUNT_W'(i_reserve) - FIFO_COUNT_W'(pop);
    stream_done_nxt = stream_done_r || (pop && o_axis_tlast);
    if (i_word_valid) begin
      if (beat_complete) begin
        pack_nxt   = '0;
        plane_nxt  = '0;
        wr_ptr_nxt = wr_ptr_r + FIFO_PTR_W'(1);
      end else begin
        pack_nxt  = merged;
        plane_nxt = plane_r + LANE_W'(1);
      end
    end
    if (i_abort) begin
      pack_nxt     = '0;
      plane_nxt    = '0;
      count_nxt    = FIFO_COUNT_W'(keep_offered);
      reserved_nxt = FIFO_COUNT_W'(keep_offered);
      wr_ptr_nxt   = rd_ptr_nxt + FIFO_PTR_W'(keep_offered);
    end
    if (i_clear) begin
      pack_nxt        = '0;
      plane_nxt       = '0;
      count_nxt       = '0;
      reserved_nxt    = '0;
      wr_ptr_nxt      = rd_ptr_nxt;
      stream_done_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_r        <= '0;
      plane_r       <= '0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      count_r       <= '0;
      reserved_r    <= '0;
      stream_done_r <= 1'b0;
    end else begin
      pack_r        <= pack_nxt;
      plane_r       <= plane_nxt;
      wr_ptr_r      <= wr_ptr_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      count_r       <= count_nxt;
      reserved_r    <= reserved_nxt;
      stream_done_r <= stream_done_nxt;
    end
  end

  // FIFO storage. The TKEEP and TLAST entries are reset so that the stream's control outputs are known from
  // reset on, though they mean nothing while TVALID is low; the data flops are qualified by count_r alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_keep_r <= '0;
      fifo_last_r <= '0;
    end else if (push) begin
      fifo_keep_r[wr_ptr_r] <= merged_keep;
      fifo_last_r[wr_ptr_r] <= i_word_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_data_r[wr_ptr_r] <= merged;
    end
  end

  assign o_room        = reserved_r < FIFO_FULL;
  assign o_stream_done = stream_done_r;
  assign o_axis_tvalid = count_r != '0;
  assign o_axis_tdata  = fifo_data_r[rd_ptr_r];
  assign o_axis_tkeep  = fifo_keep_r[rd_ptr_r];
  assign o_axis_tlast  = fifo_last_r[rd_ptr_r];

  // ------------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam logic [KEEP_W-1:0] KEEP_ALL = '1;
  logic [FIFO_COUNT_W-1:0] held_beats;
  logic                    keep_legal;
  assign held_beats = count_r + FIFO_COUNT_W'(plane_r != '0);
  always_comb begin
    keep_legal = 1'b0;
    for (int lanes = 1; lanes <= WORDS_PER_BEAT; lanes++) begin
      if (o_axis_tkeep == KEEP_W'((1 << (lanes * WORD_BYTES)) - 1)) begin
        keep_legal = 1'b1;
      end
    end
  end

  // The FIFO never overflows: no beat is written into a full FIFO, and the FIFO and the partial beat never
  // hold more beats than were booked, which is at most FIFO_DEPTH.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FIFO_FULL);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FIFO_FULL);
  a_reserved_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= FIFO_FULL);
  a_held_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_beats <= reserved_r);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == FIFO_FULL) || (wr_ptr_r == rd_ptr_r + FIFO_PTR_W'(count_r)));
  // Input protocol: a beat is booked before its first word arrives, and no booking finds the FIFO booked out.
  a_word_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && (plane_r == '0) && !i_abort && !i_clear |-> reserved_r > count_r);
  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_room);
  // The partial beat's lanes above the next one are empty.
  a_partial_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pack_r >> (int'(plane_r) * DATA_W)) == '0);
  // AXI4-Stream: an offered beat is held, unchanged, until it is taken.
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tkeep
  ) && $stable(
      o_axis_tlast
  ));
  // TKEEP covers whole words from lane 0, and only the last beat may be partial.
  a_keep_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid |-> keep_legal);
  a_keep_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !o_axis_tlast |-> o_axis_tkeep == KEEP_ALL);
  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_done && !$past(
      o_stream_done
  ) |-> $past(
      pop && o_axis_tlast
  ));

  // No word lost or repeated: at the end of a run that was not aborted, the words of the beats taken equal the
  // words accepted since the run's clear.
  int unsigned sva_words_in_r;
  int unsigned sva_words_out_r;
  logic        sva_aborted_r;
  int unsigned sva_beat_words;
  always_comb begin
    sva_beat_words = 0;
    for (int lane = 0; lane < WORDS_PER_BEAT; lane++) begin
      sva_beat_words += int'(o_axis_tkeep[lane*WORD_BYTES]);
    end
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_words_in_r  <= 0;
      sva_words_out_r <= 0;
      sva_aborted_r   <= 1'b0;
    end else begin
      if (i_word_valid && !i_abort) begin
        sva_words_in_r <= sva_words_in_r + 1;
      end
      if (pop) begin
        sva_words_out_r <= sva_words_out_r + sva_beat_words;
      end
      if (i_abort) begin
        sva_aborted_r <= 1'b1;
      end
    end
  end
  a_words_out_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_done && !$past(
      o_stream_done
  ) && !sva_aborted_r |-> sva_words_out_r == sva_words_in_r);
  a_words_out_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_aborted_r || (sva_words_out_r <= sva_words_in_r));

  // Test-plan cover points.
  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_r == FIFO_FULL);
  c_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid && !i_axis_tready);
  c_partial_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && o_axis_tlast && (o_axis_tkeep != KEEP_ALL));
  c_full_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && o_axis_tlast && (o_axis_tkeep == KEEP_ALL));
  c_abort_keeps_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort && keep_offered);
`endif

endmodule
