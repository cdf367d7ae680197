// ==========================================================================
// jsn_bufmgr_bound.sv : segment bound of the packets in each ring
// ==========================================================================

module jsn_bufmgr_bound
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 128,
    localparam int unsigned IndexW      = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cfg_wr_valid_i,
    input  cfg_write_t                   cfg_wr_i,
    // Alloc taken into the holding register
    input  logic                         alloc_take_i,
    input  logic       [  SegUnitsW-1:0] alloc_segment_i,
    // Operation in the write stage, with its pointers after the operation
    input  logic                         s3_valid_i,
    input  logic       [     IndexW-1:0] s3_stream_i,
    input  logic                         s3_alloc_i,
    input  logic       [      SlotW-1:0] s3_head_i,
    input  logic       [      SlotW-1:0] s3_tail_i,
    // A parity group of the stream is open or owes parity frames
    input  logic       [NUM_STREAMS-1:0] group_held_i,
    output logic       [  SegUnitsW-1:0] bound_o        [NUM_STREAMS]
);

  localparam int unsigned Streams = NUM_STREAMS;
  localparam logic [SegUnitsW-1:0] SegmentReset = SegUnitsW'(128);

  // Slot numbers are kept to two bits above the largest ring. A live mark
  // is at most one ring ahead of the tail, and the first operation that
  // moves the tail past it moves it by at most one ring, so the difference
  // keeps its sign.
  localparam int unsigned MarkW = SlotIndexW + 2;

  // ========================================================================
  // State
  // ========================================================================

  // The packets in [mark, head) were allocated with segment last, and every
  // packet below mark has a segment of at most older
  logic [SegUnitsW-1:0] segment_q       [Streams];
  logic [SegUnitsW-1:0] older_q         [Streams];
  logic [SegUnitsW-1:0] last_q          [Streams];
  logic [    MarkW-1:0] mark_q          [Streams];
  logic [  Streams-1:0] older_live_q;
  logic [  Streams-1:0] last_live_q;
  logic [SegUnitsW-1:0] bound_q         [Streams];
  logic [SegUnitsW-1:0] alloc_segment_q;

  function automatic logic [SegUnitsW-1:0] larger(input logic [SegUnitsW-1:0] a,
                                                  input logic [SegUnitsW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [SegUnitsW-1:0] bound_of(
      input logic [SegUnitsW-1:0] segment, input logic [SegUnitsW-1:0] older,
      input logic older_live, input logic [SegUnitsW-1:0] last, input logic last_live);
    logic [SegUnitsW-1:0] bound;
    bound = segment;
    if (older_live) bound = larger(bound, older);
    if (last_live) bound = larger(bound, last);
    return bound;
  endfunction

  // ========================================================================
  // SEGMENT writes
  // ========================================================================

  logic                 segment_write;
  logic [   IndexW-1:0] segment_stream;
  logic [SegUnitsW-1:0] segment_value;

  assign segment_stream = IndexW'(cfg_wr_i.addr[6+:StreamW]);
  assign segment_value = cfg_wr_i.data[SegUnitsW-1:0];
  assign segment_write  = cfg_wr_valid_i
      && (cfg_wr_i.addr[ApbAddrW-1:6+StreamW] == RegStreamBase[ApbAddrW-1:6+StreamW])
      && (32'(cfg_wr_i.addr[6+:StreamW]) < Streams) && (cfg_wr_i.addr[5:0] == StrSegment);

  // ========================================================================
  // Operation of the write stage
  // ========================================================================

  logic [    SlotW-1:0] alloc_slot;
  logic [    MarkW-1:0] tail_low;
  logic                 below_mark;
  logic                 held;
  logic                 older_live_now;
  logic                 last_live_now;
  logic                 last_packets;
  logic [SegUnitsW-1:0] older_next;
  logic [SegUnitsW-1:0] last_next;
  logic [    MarkW-1:0] mark_next;
  logic                 older_live_next;
  logic                 last_live_next;
  logic [SegUnitsW-1:0] segment_now;

  // A parity frame is as long as the longest member of its group, so the
  // packets of a group that is open or owes frames still count after they
  // have left the ring
  assign alloc_slot = s3_head_i - 1'b1;
  assign tail_low = MarkW'(s3_tail_i);
  assign below_mark = $signed(mark_q[s3_stream_i] - tail_low) > 0;
  assign held = group_held_i[s3_stream_i];
  assign segment_now = (segment_write && (segment_stream == s3_stream_i)) ? segment_value
                                                                           : segment_q[s3_stream_i];

  always_comb begin
    older_live_now  = older_live_q[s3_stream_i] && (below_mark || held);
    last_live_now   = last_live_q[s3_stream_i] && ((s3_head_i != s3_tail_i) || held);
    // Packets of segment last still count before this alloc
    last_packets    = last_live_q[s3_stream_i] && ((alloc_slot != s3_tail_i) || held);

    // A mark that the tail has passed moves up with it, so that a group
    // held for long cannot take it out of range
    older_next      = older_q[s3_stream_i];
    last_next       = last_q[s3_stream_i];
    mark_next       = below_mark ? mark_q[s3_stream_i] : tail_low;
    older_live_next = older_live_now;
    last_live_next  = last_live_now;

    if (s3_alloc_i) begin
      last_live_next = 1'b1;
      if (!last_packets) begin
        last_next = alloc_segment_q;
        mark_next = MarkW'(alloc_slot);
      end else if (alloc_segment_q != last_q[s3_stream_i]) begin
        older_next = older_live_now ? larger(older_q[s3_stream_i], last_q[s3_stream_i]) :
            last_q[s3_stream_i];
        older_live_next = 1'b1;
        last_next = alloc_segment_q;
        mark_next = MarkW'(alloc_slot);
      end
    end
  end

  // ========================================================================
  // Registers
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_segment_q <= SegmentReset;
    end else if (alloc_take_i) begin
      alloc_segment_q <= alloc_segment_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        segment_q[stream] <= SegmentReset;
        older_q[stream]   <= '0;
        last_q[stream]    <= '0;
        mark_q[stream]    <= '0;
        bound_q[stream]   <= SegmentReset;
      end
      older_live_q <= '0;
      last_live_q  <= '0;
    end else begin
      if (segment_write) begin
        segment_q[segment_stream] <= segment_value;
        bound_q[segment_stream] <= bound_of(
            segment_value,
            older_q[segment_stream],
            older_live_q[segment_stream],
            last_q[segment_stream],
            last_live_q[segment_stream]
        );
      end
      if (s3_valid_i) begin
        older_q[s3_stream_i] <= older_next;
        last_q[s3_stream_i] <= last_next;
        mark_q[s3_stream_i] <= mark_next;
        older_live_q[s3_stream_i] <= older_live_next;
        last_live_q[s3_stream_i] <= last_live_next;
        bound_q[s3_stream_i] <= bound_of(
            segment_now, older_next, older_live_next, last_next, last_live_next
        );
      end
    end
  end

  assign bound_o = bound_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  // The holding register keeps one alloc until its write stage has passed
  a_alloc_segment_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_i && s3_alloc_i |-> !$changed(
      alloc_segment_q
  ))
  else $error("jsn_bufmgr_bound: alloc segment replaced before its write stage");

  logic floor_kept;

  always_comb begin
    floor_kept = 1'b1;
    for (int stream = 0; stream < Streams; stream++) begin
      if (bound_q[stream] < segment_q[stream]) floor_kept = 1'b0;
    end
  end

  a_bound_floor :
  assert property (@(posedge clk) disable iff (!rst_n) floor_kept)
  else $error("jsn_bufmgr_bound: bound below SEGMENT");

  a_mark_range :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_i |-> ($signed(
      mark_next - tail_low
  ) >= 0) && ((mark_next - tail_low) <= MarkW'(1 << SlotIndexW)))
  else $error("jsn_bufmgr_bound: mark of stream %0d out of range", s3_stream_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
