// ==========================================================================
// jsn_dram_rd_buffer.sv : egress buffer with burst planning and reorder
// ==========================================================================

module jsn_dram_rd_buffer
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t                Cfg           = JsnCfgDefault,
    parameter int unsigned             Depth         = 128,
    parameter int unsigned             Frames        = 3,
    parameter int unsigned             FrameW        = 3,
    parameter int unsigned             Lead          = 0,
    // Landed words from which a frame longer than Lead can claim the lead
    parameter int unsigned             Floor         = 0,
    // First burst of a request to an idle buffer offered in its own cycle
    parameter bit                      Bypass        = 1'b0,
    // Bursts up to one segment issued before the descriptor returns
    parameter bit                      ReadAhead     = 1'b0,
    parameter logic        [PortW-1:0] Port          = '0,
    parameter int unsigned             SerialW       = 1,
    parameter type                     frame_req_t   = jsn_pkg::frame_req_t,
    parameter type                     frame_desc_t  = jsn_pkg::frame_desc_t,
    parameter type                     egress_beat_t = jsn_pkg::egress_beat_t,
    parameter type                     desc_info_t   = jsn_pkg::desc_info_t,
    parameter type                     read_done_t   = jsn_pkg::read_done_t,

    localparam int unsigned AddrW        = $clog2(Depth),
    localparam int unsigned CountW       = $clog2(Depth + 1),
    localparam int unsigned IndexW       = $clog2(MaxPayload / BeatBytes + 1),
    localparam int unsigned BurstW       = $clog2(MaxBurstBeats + 1),
    localparam int unsigned OutstandingW = $clog2(Cfg.num_read_ids + 1),
    localparam int unsigned PendingW     = $clog2(Cfg.num_read_ids * MaxBurstBeats + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                     req_valid_i,
    input frame_req_t               req_i,
    input logic       [ BurstW-1:0] req_first_beats_i,
    input logic                     req_single_i,
    input logic       [ IndexW-1:0] req_segment_i,
    // Arrival order of retransmit requests over both ports
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [SerialW-1:0] req_serial_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                 burst_valid_o,
    output logic [ AxiAddrW-1:0] burst_addr_o,
    output logic [   BurstW-1:0] burst_beats_o,
    output logic [   FrameW-1:0] burst_frame_o,
    output logic [   IndexW-1:0] burst_index_o,
    output logic                 burst_first_o,
    output logic                 burst_ahead_o,
    output logic [DeadlineW-1:0] burst_deadline_o,
    // Longest burst that the room of a lead frame admits now
    input  logic [   BurstW-1:0] burst_cap_i,
    input  logic                 burst_take_i,

    input logic                beat_valid_i,
    // The ID table carries the widest frame index of all buffers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  FrameW-1:0] beat_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                beat_desc_i,
    input logic [  IndexW-1:0] beat_index_i,
    input logic [AxiDataW-1:0] beat_data_i,
    input logic                beat_error_i,
    input logic                beat_last_i,

    output logic       desc_valid_o,
    output desc_info_t desc_o,
    output logic       read_done_valid_o,
    output read_done_t read_done_o,
    output logic       read_error_o,

    // Read only by the start rule with a lead
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        lead_allowed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        lead_ready_o,
    output logic                        lead_full_o,
    output logic                        lead_settled_o,
    output logic                        lead_reach_o,
    output logic         [  CountW-1:0] lead_room_o,
    output logic         [  BurstW-1:0] lead_next_o,
    output logic                        lead_waiting_o,
    output logic         [ SerialW-1:0] lead_waiting_serial_o,
    output logic         [ SerialW-1:0] lead_issue_serial_o,
    output logic                        lead_present_o,
    output logic                        lead_stream_o,
    output logic                        lead_issued_o,
    output logic                        lead_hole_o,
    output logic         [  CountW-1:0] lead_run_o,
    output logic         [PendingW-1:0] lead_pending_o,
    output logic                        lead_own_o,
    output logic                        fd_valid_o,
    input  logic                        fd_ready_i,
    output frame_desc_t                 fd_o,
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output egress_beat_t                beat_o,

    output logic busy_o
);

  localparam int unsigned BoundaryBeats = BurstBoundary / BeatBytes;
  localparam int unsigned PageLsb = $clog2(BeatBytes);
  localparam int unsigned PageMsb = $clog2(BurstBoundary) - 1;

  localparam int unsigned PtrW = (Frames > 1) ? $clog2(Frames) : 1;
  localparam logic [PtrW-1:0] LastFrame = PtrW'(Frames - 1);

  function automatic logic [PtrW-1:0] next_frame(input logic [PtrW-1:0] frame);
    return (frame == LastFrame) ? '0 : frame + 1'b1;
  endfunction

  // ========================================================================
  // Frame table
  // ========================================================================

  frame_req_t                    frame_req_q       [Frames];
  logic       [      BurstW-1:0] first_beats_q     [Frames];
  logic       [       TimeW-1:0] sample_time_q     [Frames];
  logic       [        LenW-1:0] length_q          [Frames];
  logic       [       CsumW-1:0] csum_q            [Frames];
  logic       [       SlotW-1:0] packet_number_q   [Frames];
  logic       [      IndexW-1:0] payload_beats_q   [Frames];
  logic       [      IndexW-1:0] extent_q          [Frames];
  logic       [      IndexW-1:0] segment_q         [Frames];
  logic       [       AddrW-1:0] base_q            [Frames];
  logic       [OutstandingW-1:0] outstanding_q     [Frames];
  logic       [    PendingW-1:0] pending_q         [Frames];
  // Read only by the lead rule
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     SerialW-1:0] serial_q          [Frames];
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [      Frames-1:0] frame_valid_q;
  logic       [      Frames-1:0] first_issued_q;
  logic       [      Frames-1:0] desc_landed_q;
  logic       [      Frames-1:0] desc_back_q;
  logic       [      Frames-1:0] aborted_q;
  logic       [      Frames-1:0] issue_done_q;
  logic       [      Frames-1:0] done_sent_q;
  logic       [      Frames-1:0] fd_taken_q;
  logic       [      Frames-1:0] single_q;
  logic       [      Frames-1:0] quiet_q;
  logic       [      Frames-1:0] passed_q;

  logic       [        PtrW-1:0] head_q;
  logic       [        PtrW-1:0] read_head_q;
  logic       [        PtrW-1:0] tail_q;
  logic       [        PtrW-1:0] issue_ptr_q;
  logic       [        PtrW-1:0] fd_ptr_q;
  logic       [          PtrW:0] frame_count_q;

  // Buffer space
  logic       [      CountW-1:0] reserved_q;
  logic       [       AddrW-1:0] reserve_ptr_q;
  logic       [    AxiAddrW-1:0] issue_addr_q;
  logic       [       Depth-1:0] landed_q;

  // ========================================================================
  // Burst candidate
  // ========================================================================

  logic                          issue_open;
  logic                          issue_ready;
  logic       [      IndexW-1:0] issue_limit;
  logic       [      IndexW-1:0] issue_remaining;
  logic       [      BurstW-1:0] issue_to_boundary;
  logic       [      BurstW-1:0] issue_next_beats;
  logic       [      BurstW-1:0] first_next_beats;
  // Read only by the early start of the retransmit area
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [      BurstW-1:0] plan_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      BurstW-1:0] bypass_beats;
  logic       [      BurstW-1:0] issue_reserve;
  logic       [      CountW-1:0] free_beats;

  // Probes and parity frames read nothing from DRAM
  logic                          req_quiet;
  logic                          bypass;

  assign req_quiet = (req_i.kind == KindProbe) || (req_i.kind == KindParity);
  assign free_beats = CountW'(Depth) - reserved_q;

  // With every earlier frame issued, the issue pointer is at the free entry
  // that the request takes
  assign bypass = Bypass && req_valid_i && !req_quiet && (issue_ptr_q == tail_q)
      && !frame_valid_q[tail_q];

  always_comb begin
    issue_open = frame_valid_q[issue_ptr_q] && !issue_done_q[issue_ptr_q]
        && !aborted_q[issue_ptr_q];

    // Before the descriptor returns, a read-ahead frame reads up to one segment
    issue_limit = payload_beats_q[issue_ptr_q];
    if (ReadAhead && !desc_landed_q[issue_ptr_q]) issue_limit = segment_q[issue_ptr_q];
    issue_remaining   = issue_limit - extent_q[issue_ptr_q];
    issue_to_boundary = BurstW'(BoundaryBeats) - BurstW'(issue_addr_q[PageMsb:PageLsb]);
    issue_next_beats  = BurstW'(MaxBurstBeats);
    if (issue_remaining < IndexW'(issue_next_beats)) issue_next_beats = BurstW'(issue_remaining);
    if (issue_to_boundary < issue_next_beats) issue_next_beats = issue_to_boundary;
    plan_beats = first_issued_q[issue_ptr_q] ? issue_next_beats : first_beats_q[issue_ptr_q];
    if (burst_cap_i < issue_next_beats) issue_next_beats = burst_cap_i;
    first_next_beats = first_beats_q[issue_ptr_q];
    if (burst_cap_i < first_next_beats) first_next_beats = burst_cap_i;
    bypass_beats = req_first_beats_i;
    if (burst_cap_i < bypass_beats) bypass_beats = burst_cap_i;

    if (!first_issued_q[issue_ptr_q]) begin
      burst_addr_o  = frame_req_q[issue_ptr_q].addr;
      burst_beats_o = first_next_beats;
      issue_reserve = first_next_beats - 1'b1;
      burst_index_o = '0;
      burst_first_o = 1'b1;
      issue_ready   = 1'b1;
    end else begin
      burst_addr_o = issue_addr_q;
      burst_beats_o = issue_next_beats;
      issue_reserve = issue_next_beats;
      burst_index_o = extent_q[issue_ptr_q];
      burst_first_o = 1'b0;
      issue_ready   = desc_landed_q[issue_ptr_q]
          || (ReadAhead && (extent_q[issue_ptr_q] < issue_limit));
    end

    burst_frame_o    = FrameW'(issue_ptr_q);
    burst_deadline_o = frame_req_q[issue_ptr_q].deadline;

    if (bypass) begin
      burst_addr_o     = req_i.addr;
      burst_beats_o    = bypass_beats;
      issue_reserve    = bypass_beats - 1'b1;
      burst_index_o    = '0;
      burst_first_o    = 1'b1;
      burst_deadline_o = req_i.deadline;
      issue_open       = 1'b1;
      issue_ready      = 1'b1;
    end
    // Compared at the wider width, so a burst longer than a small buffer never fits
    burst_valid_o = issue_open && issue_ready
        && ((BurstW + CountW)'(issue_reserve) <= (BurstW + CountW)'(free_beats));

    // A later burst of a frame whose length is not known yet
    burst_ahead_o = ReadAhead && !bypass && first_issued_q[issue_ptr_q]
        && !desc_landed_q[issue_ptr_q];
  end

  // ========================================================================
  // Returned beats
  // ========================================================================

  logic        [  PtrW-1:0] beat_frame;
  // Stream, flags and reserved bytes of the descriptor are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  descriptor_t              descriptor;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     desc_bad;
  logic                     desc_ok;
  logic                     desc_fail;
  logic        [IndexW-1:0] desc_beats;
  logic        [IndexW-1:0] shrink;
  logic        [IndexW-1:0] extent_now;
  logic                     keep_whole;
  logic                     payload_write;
  logic                     payload_fail;
  logic                     abort_now;
  logic        [ AddrW-1:0] write_addr;

  assign beat_frame = PtrW'(beat_frame_i);
  assign descriptor = descriptor_t'(beat_data_i);
  // A frame whose first burst covered its segment bound has no later burst,
  // so a longer length cannot be read and fails like a bad length
  assign desc_bad   = (descriptor.length == '0) || (descriptor.length > 16'(MaxPayload))
      || (single_q[beat_frame] && (desc_beats > extent_q[beat_frame]));
  assign desc_beats = IndexW'((32'(descriptor.length) + BeatBytes - 1) >> PageLsb);

  always_comb begin
    // A read-ahead frame can be aborted before its descriptor returns. The
    // descriptor is still taken, so the frame descriptor and the descriptor
    // information carry its fields.
    desc_ok = beat_valid_i && beat_desc_i && !beat_error_i && !desc_bad;
    desc_fail = beat_valid_i && beat_desc_i && (beat_error_i || desc_bad);

    // A read-ahead frame keeps its reservation whole like a single-burst
    // frame, because its later bursts may already be in flight
    keep_whole = single_q[beat_frame] || ReadAhead;
    shrink = '0;
    if (desc_ok && !keep_whole && (desc_beats < extent_q[beat_frame])) begin
      shrink = extent_q[beat_frame] - desc_beats;
    end

    // Includes a burst of the frame taken in this cycle
    extent_now = extent_q[beat_frame];
    if (burst_take_i && (beat_frame == issue_ptr_q))
      extent_now = extent_now + IndexW'(issue_reserve);

    // Payload beats that return before the descriptor land anywhere in the
    // reservation, and are cleared after the last beat if beyond the payload
    payload_write = beat_valid_i && !beat_desc_i && !beat_error_i && !aborted_q[beat_frame]
        && (beat_index_i < (desc_landed_q[beat_frame] ? payload_beats_q[beat_frame]
                                                      : extent_q[beat_frame]));
    // Once a retransmission's descriptor is back, an error beyond its payload
    // is ignored, so a frame whose words have all landed is never aborted
    payload_fail = beat_valid_i && !beat_desc_i && beat_error_i && !aborted_q[beat_frame]
        && !(ReadAhead && desc_landed_q[beat_frame]
             && (beat_index_i >= payload_beats_q[beat_frame]));
    abort_now = (desc_fail && !aborted_q[beat_frame]) || payload_fail;
    write_addr = base_q[beat_frame] + AddrW'(beat_index_i);
  end

  // ========================================================================
  // Beat reader
  // ========================================================================

  logic                read_word;
  logic [   AddrW-1:0] read_ptr;
  // Read only by the early start of the retransmit area
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  IndexW-1:0] read_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AxiDataW-1:0] ram_rd_data;
  logic [   Depth-1:0] skip_mask;
  logic [  CountW-1:0] free_count;
  logic                read_valid;
  logic                read_advance;
  logic                release_head;

  // The reader runs ahead of the entry release, because an aborted frame
  // keeps its entry until its last burst has returned. It stops at an entry
  // it has passed, which it can reach again after a run of parity frames.
  assign read_valid = frame_valid_q[read_head_q] && !passed_q[read_head_q];
  assign release_head = frame_valid_q[head_q] && done_sent_q[head_q]
      && (passed_q[head_q] || (read_advance && (read_head_q == head_q)));

  // The final beat of a retransmission waits only for its own words, because
  // the bursts beyond its payload can no longer abort it
  logic head_complete;
  assign head_complete = (issue_done_q[read_head_q] && (outstanding_q[read_head_q] == '0))
      || (ReadAhead && desc_landed_q[read_head_q]);

  jsn_dram_rd_reader #(
      .Depth        (Depth),
      .egress_beat_t(egress_beat_t)
  ) u_reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid_i      (read_valid),
      .head_complete_i   (head_complete),
      .head_desc_landed_i(desc_landed_q[read_head_q]),
      .head_aborted_i    (aborted_q[read_head_q]),
      .head_quiet_i      (quiet_q[read_head_q]),
      .head_fd_taken_i   (fd_taken_q[read_head_q]),
      .head_length_i     (length_q[read_head_q]),
      .head_words_i      (payload_beats_q[read_head_q]),
      .head_extent_i     (extent_q[read_head_q]),
      .landed_i          (landed_q),
      .read_word_o       (read_word),
      .read_ptr_o        (read_ptr),
      .read_words_o      (read_words),
      .ram_rd_data_i     (ram_rd_data),
      .skip_mask_o       (skip_mask),
      .free_count_o      (free_count),
      .advance_o         (read_advance),
      .beat_valid_o      (beat_valid_o),
      .beat_ready_i      (beat_ready_i),
      .beat_o            (beat_o)
  );

  // ========================================================================
  // Payload RAM
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(AxiDataW),
      .DEPTH(Depth)
  ) u_ram (
      .clk    (clk),
      .wr_en  (payload_write),
      .wr_addr(write_addr),
      .wr_mask('1),
      .wr_data(beat_data_i),
      .rd_en  (read_word),
      .rd_addr(read_ptr),
      .rd_data(ram_rd_data)
  );

  // ========================================================================
  // Frame descriptor output
  // ========================================================================

  logic fd_fire;

  // Start rule: a frame is offered once every burst has returned, or, with a
  // lead, once its first Lead payload words have landed and it is longer.
  // A read-ahead frame of up to Lead words is complete once its words have
  // landed, even with bursts beyond its payload still outstanding.
  logic fd_complete;
  logic fd_landed;
  logic fd_prefix;

  assign fd_complete = (issue_done_q[fd_ptr_q] && (outstanding_q[fd_ptr_q] == '0)) || fd_landed;

  if (Lead > 0) begin : g_lead
    logic [Lead-1:0] window;
    logic [Lead-1:0] beyond;
    logic            fd_is_head;
    assign fd_is_head = (fd_ptr_q == read_head_q);
    always_comb begin
      for (int word = 0; word < Lead; word++) begin
        window[word] = landed_q[AddrW'(base_q[fd_ptr_q] + AddrW'(word))]
            || (fd_is_head && (IndexW'(word) < read_words));
        beyond[word] = (IndexW'(word) >= payload_beats_q[fd_ptr_q]);
      end
    end
    // Words beyond the reservation can still hold an older frame's words
    assign fd_landed = ReadAhead && desc_landed_q[fd_ptr_q]
        && (payload_beats_q[fd_ptr_q] <= IndexW'(Lead))
        && (payload_beats_q[fd_ptr_q] <= extent_q[fd_ptr_q]) && (&(window | beyond));
    assign lead_ready_o = frame_valid_q[fd_ptr_q] && !fd_taken_q[fd_ptr_q] && desc_landed_q[fd_ptr_q]
        && !aborted_q[fd_ptr_q] && !fd_complete && (payload_beats_q[fd_ptr_q] > IndexW'(Lead))
        && (&window[Floor-1:0]);
    assign lead_full_o = &window;
    assign fd_prefix = lead_ready_o && lead_allowed_i;
  end else begin : g_no_lead
    assign fd_landed    = 1'b0;
    assign lead_ready_o = 1'b0;
    assign lead_full_o  = 1'b0;
    assign fd_prefix    = 1'b0;
  end

  // An aborted frame is presented once its descriptor beat is back. The
  // read queue can grow again after a start, so a presented frame is held.
  logic fd_hold_q;

  assign fd_valid_o = fd_hold_q || (frame_valid_q[fd_ptr_q] && !fd_taken_q[fd_ptr_q]
      && desc_back_q[fd_ptr_q]
      && (aborted_q[fd_ptr_q] || (desc_landed_q[fd_ptr_q] && (fd_complete || fd_prefix))));
  assign fd_fire = fd_valid_o && fd_ready_i;

  // A frame started on its lead streams until its last burst has returned
  logic            stream_q;
  logic [PtrW-1:0] stream_frame_q;

  assign lead_present_o = fd_valid_o && !fd_complete && !aborted_q[fd_ptr_q];
  assign lead_stream_o  = stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q       <= 1'b0;
      stream_frame_q <= '0;
    end else if (fd_fire && lead_present_o) begin
      stream_q       <= 1'b1;
      stream_frame_q <= fd_ptr_q;
    end else if (issue_done_q[stream_frame_q] && (outstanding_q[stream_frame_q] == '0)) begin
      stream_q <= 1'b0;
    end
  end

  // ========================================================================
  // Lead frame
  // ========================================================================

  if (Lead > 0) begin : g_lead_run
    logic [  PtrW-1:0] lead_frame;
    logic              lead_is_head;
    logic [ AddrW-1:0] run_start;
    logic [IndexW-1:0] run_left;
    logic [ Depth-1:0] run_bits;
    logic [CountW-1:0] run_count;
    logic              run_hole;
    logic [CountW-1:0] run_q;
    logic              hole_q;
    logic [  PtrW-1:0] run_frame_q;
    logic              run_match;

    assign lead_frame   = stream_q ? stream_frame_q : fd_ptr_q;
    assign lead_is_head = (lead_frame == read_head_q);

    // Landed words in a row from the next word the reader takes
    always_comb begin
      run_start = lead_is_head ? read_ptr : base_q[lead_frame];
      run_left  = payload_beats_q[lead_frame] - (lead_is_head ? read_words : '0);
      for (int word = 0; word < Depth; word++) begin
        run_bits[word] = landed_q[AddrW'(run_start+AddrW'(word))];
      end
      run_count = CountW'(Depth);
      for (int word = Depth - 1; word >= 0; word--) begin
        if (!run_bits[word]) run_count = CountW'(word);
      end
      run_hole = ((CountW + IndexW)'(run_count) < (CountW + IndexW)'(run_left));
    end

    // Registered for timing. A word taken in this cycle is taken off, so the
    // registered run never exceeds the run of the next cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q       <= '0;
        hole_q      <= 1'b0;
        run_frame_q <= '0;
      end else begin
        run_q       <= run_count - CountW'(lead_is_head && read_word && (run_count != '0));
        hole_q      <= run_hole;
        run_frame_q <= lead_frame;
      end
    end

    // A run of another frame counts as none
    assign run_match      = (run_frame_q == lead_frame);
    assign lead_hole_o    = !aborted_q[lead_frame] && (hole_q || !run_match);
    assign lead_run_o     = run_match ? run_q : '0;
    assign lead_pending_o = pending_q[lead_frame];
    assign lead_issued_o  = issue_done_q[lead_frame];
    assign lead_own_o     = !bypass && (issue_ptr_q == lead_frame);

    // The word after the run has been issued, and no burst of the area was
    // loaded for SettleCycles, so every beat of the frame can return soon
    localparam int unsigned SettleCycles = 24;
    localparam int unsigned SettleW = $clog2(SettleCycles + 1);

    logic [SettleW-1:0] settle_q;
    logic               reach_q;
    logic [ IndexW+1:0] run_end;

    assign run_end = (IndexW + 2)'(run_count) + (IndexW + 2)'(lead_is_head ? read_words : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle_q <= SettleW'(SettleCycles);
        reach_q  <= 1'b0;
      end else begin
        if (burst_take_i) settle_q <= '0;
        else if (settle_q != SettleW'(SettleCycles)) settle_q <= settle_q + 1'b1;
        reach_q <= (run_end < (IndexW + 2)'(extent_q[lead_frame]));
      end
    end

    assign lead_settled_o = (settle_q == SettleW'(SettleCycles));
    assign lead_reach_o   = run_match && reach_q;
    assign lead_room_o    = free_beats;
    // Uncut, because the early start reads it only while no other frame cuts
    assign lead_next_o    = plan_beats;

    // A head frame that may be longer than Lead and has not been presented
    logic head_long;
    assign head_long = desc_landed_q[fd_ptr_q] ? (payload_beats_q[fd_ptr_q] > IndexW'(Lead))
                                               : (segment_q[fd_ptr_q] > IndexW'(Lead));
    assign lead_waiting_o = frame_valid_q[fd_ptr_q] && !fd_taken_q[fd_ptr_q] && !fd_hold_q
        && !quiet_q[fd_ptr_q] && !aborted_q[fd_ptr_q] && head_long;
    assign lead_waiting_serial_o = serial_q[fd_ptr_q];
    assign lead_issue_serial_o = bypass ? req_serial_i : serial_q[issue_ptr_q];
  end else begin : g_no_lead_run
    assign lead_waiting_o        = 1'b0;
    assign lead_waiting_serial_o = '0;
    assign lead_issue_serial_o   = '0;
    assign lead_hole_o           = 1'b0;
    assign lead_issued_o         = 1'b0;
    assign lead_run_o            = '0;
    assign lead_pending_o        = '0;
    assign lead_own_o            = 1'b0;
    assign lead_settled_o        = 1'b0;
    assign lead_reach_o          = 1'b0;
    assign lead_room_o           = '0;
    assign lead_next_o           = '0;
  end

  always_comb begin
    fd_o               = '0;
    fd_o.frame         = frame_req_q[fd_ptr_q];
    fd_o.sample_time   = sample_time_q[fd_ptr_q];
    fd_o.length        = length_q[fd_ptr_q];
    fd_o.csum          = csum_q[fd_ptr_q];
    fd_o.packet_number = packet_number_q[fd_ptr_q];
  end

  // ========================================================================
  // Read done selection
  // ========================================================================

  logic [Frames-1:0] done_ready;
  logic              done_pick_valid;
  logic [  PtrW-1:0] done_pick;

  always_comb begin
    done_pick_valid = 1'b0;
    done_pick       = '0;
    for (int frame = Frames - 1; frame >= 0; frame--) begin
      done_ready[frame] = frame_valid_q[frame] && issue_done_q[frame]
          && (outstanding_q[frame] == '0) && !done_sent_q[frame];
      if (done_ready[frame]) begin
        done_pick_valid = 1'b1;
        done_pick       = PtrW'(frame);
      end
    end
  end

  // ========================================================================
  // Frame state
  // ========================================================================

  logic [Depth-1:0] landed_next;

  always_comb begin
    landed_next = landed_q & ~skip_mask;
    if (payload_write) landed_next[write_addr] = 1'b1;
    if (read_word) landed_next[read_ptr] = 1'b0;
  end

  logic issue_advance;
  logic issue_single;
  assign issue_single  = bypass ? (req_single_i && !ReadAhead) : single_q[issue_ptr_q];
  assign issue_advance = frame_valid_q[issue_ptr_q] && issue_done_q[issue_ptr_q];

  // Control flags and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q  <= '0;
      first_issued_q <= '0;
      desc_landed_q  <= '0;
      desc_back_q    <= '0;
      aborted_q      <= '0;
      issue_done_q   <= '0;
      done_sent_q    <= '0;
      fd_taken_q     <= '0;
      fd_hold_q      <= 1'b0;
      single_q       <= '0;
      quiet_q        <= '0;
      passed_q       <= '0;
      head_q         <= '0;
      read_head_q    <= '0;
      tail_q         <= '0;
      issue_ptr_q    <= '0;
      fd_ptr_q       <= '0;
      frame_count_q  <= '0;
      reserved_q     <= '0;
      reserve_ptr_q  <= '0;
      landed_q       <= '0;
      for (int frame = 0; frame < Frames; frame++) begin
        outstanding_q[frame] <= '0;
        pending_q[frame]     <= '0;
      end
    end else begin
      // Release and allocation
      if (read_advance) begin
        passed_q[read_head_q] <= 1'b1;
        read_head_q           <= next_frame(read_head_q);
      end
      if (release_head) begin
        frame_valid_q[head_q] <= 1'b0;
        head_q                <= next_frame(head_q);
      end
      // A frame that reads nothing is landed, issued and done on arrival,
      // so it sends no descriptor information and no read done
      if (req_valid_i) begin
        frame_valid_q[tail_q]  <= 1'b1;
        first_issued_q[tail_q] <= req_quiet;
        desc_landed_q[tail_q]  <= req_quiet;
        desc_back_q[tail_q]    <= req_quiet;
        aborted_q[tail_q]      <= 1'b0;
        issue_done_q[tail_q]   <= req_quiet;
        done_sent_q[tail_q]    <= req_quiet;
        fd_taken_q[tail_q]     <= 1'b0;
        single_q[tail_q]       <= req_single_i && !ReadAhead;
        quiet_q[tail_q]        <= req_quiet;
        passed_q[tail_q]       <= 1'b0;
        tail_q                 <= next_frame(tail_q);
      end
      case ({
        req_valid_i, release_head
      })
        2'b10:   frame_count_q <= frame_count_q + 1'b1;
        2'b01:   frame_count_q <= frame_count_q - 1'b1;
        default: ;
      endcase

      // Issue
      if (burst_take_i) begin
        first_issued_q[issue_ptr_q] <= 1'b1;
        if (burst_first_o ? issue_single
            : (desc_landed_q[issue_ptr_q] && (IndexW'(burst_beats_o) == issue_remaining))) begin
          issue_done_q[issue_ptr_q] <= 1'b1;
        end
      end
      if (issue_advance) issue_ptr_q <= next_frame(issue_ptr_q);

      // Returned beats
      if (desc_ok || desc_fail) desc_back_q[beat_frame] <= 1'b1;
      if (desc_ok) begin
        desc_landed_q[beat_frame] <= 1'b1;
        if (desc_beats <= extent_now) issue_done_q[beat_frame] <= 1'b1;
      end
      if (abort_now) begin
        aborted_q[beat_frame]    <= 1'b1;
        issue_done_q[beat_frame] <= 1'b1;
      end

      for (int frame = 0; frame < Frames; frame++) begin
        case ({
          burst_take_i && (issue_ptr_q == PtrW'(frame)),
          beat_valid_i && beat_last_i && (beat_frame == PtrW'(frame))
        })
          2'b10:   outstanding_q[frame] <= outstanding_q[frame] + 1'b1;
          2'b01:   outstanding_q[frame] <= outstanding_q[frame] - 1'b1;
          default: ;
        endcase
        pending_q[frame] <= pending_q[frame]
            + ((burst_take_i && (issue_ptr_q == PtrW'(frame))) ? PendingW'(burst_beats_o) : '0)
            - PendingW'(beat_valid_i && (beat_frame == PtrW'(frame)));
      end

      // Descriptor output and read done
      fd_hold_q <= fd_valid_o && !fd_ready_i;
      if (fd_fire) begin
        fd_taken_q[fd_ptr_q] <= 1'b1;
        fd_ptr_q             <= next_frame(fd_ptr_q);
      end
      if (done_pick_valid) done_sent_q[done_pick] <= 1'b1;

      // Space
      reserved_q <= reserved_q + (burst_take_i ? CountW'(issue_reserve) : '0) - CountW'(shrink)
          - free_count;
      reserve_ptr_q <= reserve_ptr_q + (burst_take_i ? AddrW'(issue_reserve) : '0) - AddrW'(shrink);

      landed_q <= landed_next;
    end
  end

  // Frame contents, loaded without reset
  always_ff @(posedge clk) begin
    if (req_valid_i) begin
      frame_req_q[tail_q]     <= req_i;
      first_beats_q[tail_q]   <= req_first_beats_i;
      sample_time_q[tail_q]   <= '0;
      length_q[tail_q]        <= '0;
      csum_q[tail_q]          <= '0;
      packet_number_q[tail_q] <= '0;
      payload_beats_q[tail_q] <= '0;
      extent_q[tail_q]        <= '0;
      segment_q[tail_q]       <= req_segment_i;
      serial_q[tail_q]        <= req_serial_i;
    end

    if (burst_take_i) begin
      issue_addr_q          <= burst_addr_o + (AxiAddrW'(burst_beats_o) << PageLsb);
      extent_q[issue_ptr_q] <= (bypass ? '0 : extent_q[issue_ptr_q]) + IndexW'(issue_reserve);
      if (burst_first_o) base_q[issue_ptr_q] <= reserve_ptr_q;
    end

    if (desc_ok) begin
      sample_time_q[beat_frame]   <= descriptor.sample_time;
      length_q[beat_frame]        <= LenW'(descriptor.length);
      csum_q[beat_frame]          <= descriptor.csum;
      packet_number_q[beat_frame] <= descriptor.packet_number;
      payload_beats_q[beat_frame] <= desc_beats;
      if (!keep_whole && (desc_beats < extent_q[beat_frame])) begin
        extent_q[beat_frame] <= desc_beats;
      end
    end
  end

  // ========================================================================
  // Events
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_o      <= 1'b0;
      read_done_valid_o <= 1'b0;
      read_error_o      <= 1'b0;
    end else begin
      desc_valid_o      <= desc_ok || desc_fail;
      read_done_valid_o <= done_pick_valid;
      read_error_o      <= abort_now;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_ok || desc_fail) begin
      desc_o        <= '0;
      desc_o.port   <= Port;
      desc_o.kind   <= frame_req_q[beat_frame].kind;
      desc_o.stream <= frame_req_q[beat_frame].stream;
      desc_o.path   <= frame_req_q[beat_frame].path;
      desc_o.length <= desc_ok ? LenW'(descriptor.length) : '0;
    end
    if (done_pick_valid) begin
      read_done_o          <= '0;
      read_done_o.read_tag <= frame_req_q[done_pick].read_tag;
      read_done_o.error    <= aborted_q[done_pick];
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // Every frame entry has work left until it is released: bursts to issue,
  // beats to land, or a descriptor and beats the framer has not taken
  assign busy_o = (frame_count_q != '0) || req_valid_i || beat_valid_i || beat_valid_o
      || desc_valid_o || read_done_valid_o || read_error_o;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n

  initial begin
    assert (Depth == 2 ** AddrW)
    else $fatal(1, "jsn_dram_rd_buffer: depth %0d is not a power of two", Depth);
    assert (Depth >= MaxBurstBeats)
    else $fatal(1, "jsn_dram_rd_buffer: depth %0d holds no full burst", Depth);
    assert (Frames <= 2 ** FrameW)
    else $fatal(1, "jsn_dram_rd_buffer: %0d frames need more than %0d bits", Frames, FrameW);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_i |-> (frame_count_q < (PtrW + 1)'(Frames)))
  else $error("jsn_dram_rd_buffer: read request with every frame entry in use");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= CountW'(Depth))
  else $error("jsn_dram_rd_buffer: %0d beats reserved in a buffer of %0d", reserved_q, Depth);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) burst_take_i |-> burst_valid_o)
  else $error("jsn_dram_rd_buffer: burst taken with no candidate");

  a_beat_frame_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_i |-> frame_valid_q[beat_frame] && first_issued_q[beat_frame])
  else $error("jsn_dram_rd_buffer: beat for a frame with no burst issued");

  a_outstanding_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_i && beat_last_i |-> outstanding_q[beat_frame] != '0)
  else $error("jsn_dram_rd_buffer: burst end with no burst outstanding");

  a_write_free_location :
  assert property (@(posedge clk) disable iff (!rst_n) payload_write |-> !landed_q[write_addr])
  else $error("jsn_dram_rd_buffer: beat lands on a location not yet read");

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_write |-> beat_index_i < extent_q[beat_frame])
  else $error("jsn_dram_rd_buffer: beat lands outside the reserved space");

  a_shrink_issue_frame :
  assert property (@(posedge clk) disable iff (!rst_n) shrink != '0 |-> beat_frame == issue_ptr_q)
  else $error("jsn_dram_rd_buffer: reservation returned by a frame that is not issuing");

  a_no_same_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_write && read_word |-> write_addr != read_ptr)
  else $error("jsn_dram_rd_buffer: read and write of word %0d in one cycle", write_addr);

  a_quiet_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_i |-> !quiet_q[beat_frame])
  else $error("jsn_dram_rd_buffer: read beat for a probe or parity frame");

  a_quiet_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid_o && !bypass |-> !quiet_q[issue_ptr_q])
  else $error("jsn_dram_rd_buffer: burst offered for a probe or parity frame");

  a_quiet_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_pick_valid |-> !quiet_q[done_pick])
  else $error("jsn_dram_rd_buffer: read done for a probe or parity frame");

  a_read_landed :
  assert property (@(posedge clk) disable iff (!rst_n) read_word |-> landed_q[read_ptr])
  else $error("jsn_dram_rd_buffer: read of a location not landed");

  a_fd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_valid_o && !fd_ready_i |=> fd_valid_o && $stable(
      fd_o
  ))
  else $error("jsn_dram_rd_buffer: frame descriptor changed before it was taken");

  a_ram_busy :
  assert property (@(posedge clk) disable iff (!rst_n) payload_write || read_word |-> busy_o)
  else $error("jsn_dram_rd_buffer: payload RAM enabled while idle");

  a_single_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_ready))
  else $error("jsn_dram_rd_buffer: two frames completed in one cycle");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
