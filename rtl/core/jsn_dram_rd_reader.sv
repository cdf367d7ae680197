// ==========================================================================
// jsn_dram_rd_reader.sv : egress beat reader of one read buffer
// ==========================================================================

module jsn_dram_rd_reader
  import jsn_pkg::*;
#(
    parameter int unsigned Depth         = 128,
    parameter type         egress_beat_t = jsn_pkg::egress_beat_t,

    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned IndexW = $clog2(MaxPayload / BeatBytes + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              head_valid_i,
    input logic              head_complete_i,
    input logic              head_desc_landed_i,
    input logic              head_aborted_i,
    input logic              head_quiet_i,
    input logic              head_fd_taken_i,
    input logic [  LenW-1:0] head_length_i,
    input logic [IndexW-1:0] head_words_i,
    input logic [IndexW-1:0] head_extent_i,
    input logic [ Depth-1:0] landed_i,

    output logic                read_word_o,
    output logic [   AddrW-1:0] read_ptr_o,
    output logic [  IndexW-1:0] read_words_o,
    input  logic [AxiDataW-1:0] ram_rd_data_i,

    output logic [ Depth-1:0] skip_mask_o,
    output logic [CountW-1:0] free_count_o,
    output logic              advance_o,

    output logic         beat_valid_o,
    input  logic         beat_ready_i,
    output egress_beat_t beat_o
);

  localparam int unsigned EgressBytes = EgressDataW / 8;
  localparam int unsigned EgressLsb = $clog2(EgressBytes);
  localparam int unsigned EgressIndexW = $clog2(MaxPayload / EgressBytes + 1);
  localparam int unsigned HalfW = EgressDataW;

  // Byte enables of an egress beat holding the given number of bytes
  function automatic logic [EgressKeepW-1:0] keep_for(input logic [EgressIndexW+5:0] bytes);
    logic [EgressKeepW-1:0] keep;
    for (int lane = 0; lane < EgressKeepW; lane++) begin
      keep[lane] = (bytes > (EgressIndexW + 6)'(lane));
    end
    return keep;
  endfunction

  logic [       AddrW-1:0] read_ptr_q;
  logic [      IndexW-1:0] read_words_q;

  logic                    half_pending_q;
  logic                    terminator_sent_q;
  logic                    finished_q;

  logic                    out_valid_q;
  logic                    out_half_q;
  logic                    out_last_q;
  logic                    out_aborted_q;
  logic [ EgressKeepW-1:0] out_keep_q;

  logic [EgressIndexW-1:0] head_last_beat;
  logic                    out_advance;
  logic                    out_last_fire;

  logic                    present_second;
  logic                    present_terminator;
  logic [      CountW-1:0] skip_count;
  logic                    next_last;
  logic [EgressIndexW-1:0] next_index;
  logic [ EgressKeepW-1:0] next_keep;

  logic [EgressIndexW+5:0] next_bytes;

  assign out_advance = !out_valid_q || beat_ready_i;
  assign out_last_fire = out_valid_q && beat_ready_i && out_last_q;

  // Index of the final egress beat, from the payload length
  assign head_last_beat = EgressIndexW'(((32'(head_length_i) + EgressBytes - 1) >> EgressLsb) - 1);

  always_comb begin
    read_word_o        = 1'b0;
    present_second     = 1'b0;
    present_terminator = 1'b0;

    // Egress beat index of the next half
    if (half_pending_q) next_index = EgressIndexW'({read_words_q, 1'b0} - 1'b1);
    else next_index = EgressIndexW'({read_words_q, 1'b0});
    next_last  = (next_index == head_last_beat);
    next_bytes = (EgressIndexW + 6)'(head_length_i) - (EgressIndexW + 6)'({next_index, 5'd0});
    next_keep  = next_last ? keep_for(next_bytes) : '1;

    if (head_valid_i && !finished_q && !out_last_fire) begin
      if (head_aborted_i) begin
        present_terminator = out_advance && !terminator_sent_q;
      end else if (head_desc_landed_i && out_advance && (!next_last || head_complete_i)) begin
        // The final beat waits until no late error can abort the frame
        if (half_pending_q) begin
          present_second = 1'b1;
        end else begin
          read_word_o = (read_words_q < head_words_i) && landed_i[read_ptr_q];
        end
      end
    end

    // The unread rest of the reservation is given back when the last beat
    // or the terminator is taken, and words landed there are cleared. Beats
    // of an aborted frame still outstanding are discarded as they return, so
    // the next frame is reached at once.
    skip_count = CountW'(head_extent_i - read_words_q);
    for (int location = 0; location < Depth; location++) begin
      skip_mask_o[location] = out_last_fire
          && ({1'b0, AddrW'(AddrW'(location) - read_ptr_q)} < skip_count);
    end
    free_count_o = '0;
    if (read_word_o) free_count_o = CountW'(1);
    else if (out_last_fire) free_count_o = skip_count;

    // A frame with no payload is passed as soon as its descriptor is taken,
    // so a run of parity frames moves one entry per cycle
    advance_o = head_valid_i && (finished_q || head_quiet_i) && head_fd_taken_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q        <= '0;
      read_words_q      <= '0;
      half_pending_q    <= 1'b0;
      terminator_sent_q <= 1'b0;
      finished_q        <= 1'b0;
      out_valid_q       <= 1'b0;
      out_half_q        <= 1'b0;
      out_last_q        <= 1'b0;
      out_aborted_q     <= 1'b0;
      out_keep_q        <= '0;
    end else begin
      if (out_advance) out_valid_q <= 1'b0;

      if (read_word_o || present_second) begin
        out_valid_q    <= 1'b1;
        out_half_q     <= present_second;
        out_last_q     <= next_last;
        out_aborted_q  <= 1'b0;
        out_keep_q     <= next_keep;
        half_pending_q <= read_word_o && !next_last;
      end

      if (present_terminator) begin
        out_valid_q       <= 1'b1;
        out_last_q        <= 1'b1;
        out_aborted_q     <= 1'b1;
        out_keep_q        <= '0;
        half_pending_q    <= 1'b0;
        terminator_sent_q <= 1'b1;
      end

      if (read_word_o) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        read_words_q <= read_words_q + 1'b1;
      end
      if (out_last_fire) begin
        read_ptr_q <= read_ptr_q + AddrW'(skip_count);
        finished_q <= 1'b1;
      end

      if (advance_o) begin
        read_words_q      <= '0;
        half_pending_q    <= 1'b0;
        terminator_sent_q <= 1'b0;
        finished_q        <= 1'b0;
      end
    end
  end

  assign beat_valid_o   = out_valid_q;
  assign beat_o.data    = out_half_q ? ram_rd_data_i[2*HalfW-1:HalfW] : ram_rd_data_i[HalfW-1:0];
  assign beat_o.keep    = out_keep_q;
  assign beat_o.last    = out_last_q;
  assign beat_o.aborted = out_aborted_q;

  assign read_ptr_o   = read_ptr_q;
  assign read_words_o = read_words_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("jsn_dram_rd_reader: egress beat changed before it was taken");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
