// ==========================================================================
// jsn_retx_window.sv : retransmit window, records and report engine
// ==========================================================================

module jsn_retx_window
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    parameter  type         report_t     = jsn_pkg::report_t,
    parameter  type         ack_t        = jsn_pkg::ack_t,
    parameter  type         event_t      = jsn_pkg::event_t,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Ports        = Cfg.num_ports,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned RecordW      = (Records > 1) ? $clog2(Records) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Reports, the port and loss fraction are not used
    input  logic                             report_valid_i,
    output logic                             report_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  report_t                          report_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Data grants and initial sequence numbers
    input  logic                             grant_valid_i,
    input  logic          [StreamIndexW-1:0] grant_stream_i,
    input  logic          [        SeqW-1:0] grant_seq_i,
    input  logic                             seqset_valid_i,
    input  logic          [StreamIndexW-1:0] seqset_stream_i,
    input  logic          [        SeqW-1:0] seqset_value_i,
    // Oldest pending packet of a stream, record allocated when found
    input  logic                             select_valid_i,
    output logic                             select_ready_o,
    input  logic          [StreamIndexW-1:0] select_stream_i,
    input  logic          [       PathW-1:0] select_path_i,
    output logic                             select_done_o,
    output logic                             select_found_o,
    output logic          [        SeqW-1:0] select_seq_o,
    output logic          [     RecordW-1:0] select_record_o,
    // Check answers of retransmissions
    input  logic                             answer_valid_i,
    output logic                             answer_ready_o,
    input  logic          [StreamIndexW-1:0] answer_stream_i,
    input  logic          [        SeqW-1:0] answer_seq_i,
    input  logic          [     RecordW-1:0] answer_record_i,
    input  grant_status_e                    answer_status_i,
    // Departures of retransmissions
    input  logic          [       Ports-1:0] stamp_valid_i,
    input  logic          [StreamIndexW-1:0] stamp_stream_i      [Ports],
    input  logic          [     RecordW-1:0] stamp_record_i      [Ports],
    input  logic          [ RecordTimeW-1:0] stamp_time_i        [Ports],
    output logic                             record_free_valid_o,
    output logic          [StreamIndexW-1:0] record_free_stream_o,
    output logic          [     Records-1:0] record_free_mask_o,
    // Stream flags for selection and probes
    output logic          [     Streams-1:0] pending_o,
    output logic          [     Streams-1:0] record_full_o,
    output logic          [     Streams-1:0] waiting_o,
    output logic          [     Streams-1:0] open_o,
    input  logic          [StreamIndexW-1:0] probe_stream_i,
    output logic          [        SeqW-1:0] probe_seq_o,
    // ACK point and window base, unrecoverable packets
    output logic                             ack_valid_o,
    input  logic                             ack_ready_i,
    output ack_t                             ack_o,
    output logic                             unrec_valid_o,
    input  logic                             unrec_ready_i,
    output event_t                           unrec_o,
    output logic                             ack_rejected_o
);

  localparam int unsigned WindowDepth = Streams * Words;
  localparam int unsigned WindowAddrW = StreamIndexW + WordIndexW;
  localparam int unsigned RecordRowW = Records * RecordBits;
  localparam int unsigned SeqsetDepth = 4;
  localparam int unsigned ShiftedW = LossMapBits + WordPackets;

  // Handshake and base step, a walk over every word, then the map words
  localparam int unsigned ReportBound = 4 + 4 * Words + 2 * MapWords;

  if (Records > MaxRecords) begin : g_records_range
    $error("jsn_retx_window: %0d records per stream, codes hold %0d", Records, MaxRecords);
  end

  typedef enum logic [2:0] {
    StIdle,
    StReport,
    StZero,
    StNext,
    StWalk,
    StMap,
    StSelect
  } state_e;

  typedef struct packed {
    logic [StreamIndexW-1:0] stream;
    logic [SeqW-1:0]         value;
  } seqset_t;

  // ========================================================================
  // Declarations
  // ========================================================================

  // Per-stream state
  logic [SeqW-1:0] ack_q[Streams];
  logic [SeqW-1:0] base_q[Streams];
  logic [SeqW-1:0] next_q[Streams];
  logic [Streams-1:0] open_q;
  logic [Words-1:0] valid_q[Streams];
  logic [Words-1:0] pend_hint_q[Streams];
  logic [Words-1:0] closed_hint_q[Streams];
  logic [Records-1:0] busy_q[Streams];
  logic [Records-1:0] departed_q[Streams];
  logic [Streams-1:0] wait_q;
  logic [Streams-1:0] shown_q;
  logic [Streams-1:0] passed_q;
  logic [WindowW-1:0] wait_index_q[Streams];
  logic [Streams-1:0] dirty_q;

  // Engine
  state_e state_q;
  logic [StreamIndexW-1:0] stream_q;
  logic [ShiftedW-1:0] map_q;
  logic [SeqW-1:0] map_start_q;
  logic [OffsetW-1:0] map_offset_q;
  logic [RecordTimeW-1:0] echo_q;
  logic [PathW-1:0] report_path_q;
  logic [SeqW-1:0] ack_new_q;
  logic [SeqW-1:0] next_snap_q;
  logic [Records-1:0] departed_snap_q;
  logic [Records-1:0] rearm_q;
  logic [MapWords-1:0] need_q;
  logic walk_q;
  logic [1:0] zero_count_q;
  logic [WordIndexW-1:0] zero_word_q[2];
  logic [WordPackets-1:0] zero_slots_q[2];
  logic [WordIndexW-1:0] word_q;
  logic [WordPackets-1:0] apply_q;
  logic [WordPackets-1:0] bits_q;
  logic select_second_q;
  logic low_found_q;
  logic [OffsetW-1:0] low_slot_q;

  // Current stream of the engine
  logic [StreamIndexW-1:0] op_stream;
  logic [SeqW-1:0] op_base;
  logic [WordIndexW-1:0] op_base_word;
  logic [Words-1:0] op_valid;

  // Idle choices
  logic seqset_pending;
  seqset_t seqset_head;
  logic seqset_take;
  logic seqset_room;
  logic close_pending_q;
  logic [StreamIndexW-1:0] close_stream_q;
  logic close_take;
  logic answer_take;
  logic report_take;
  logic select_take;
  logic [StreamIndexW-1:0] report_stream;
  logic [StreamIndexW-1:0] answer_stream;
  logic [StreamIndexW-1:0] select_stream;
  logic [StreamIndexW-1:0] seqset_stream;

  // Window RAM
  logic win_en;
  logic win_we;
  logic [WindowAddrW-1:0] win_addr;
  logic [WordBits-1:0] win_wmask;
  logic [WordBits-1:0] win_wdata;
  logic [WordBits-1:0] win_rdata;

  // Record RAM
  logic rec_wr_en;
  logic [StreamIndexW-1:0] rec_wr_addr;
  logic [RecordRowW-1:0] rec_wr_mask;
  logic [RecordRowW-1:0] rec_wr_data;
  logic [RecordRowW-1:0] rec_rd_data;
  logic [Ports-1:0] stamp_pend_q;
  logic [StreamIndexW-1:0] stamp_stream_q[Ports];
  logic [RecordW-1:0] stamp_record_q[Ports];
  logic [RecordTimeW-1:0] stamp_time_q[Ports];
  logic [Ports-1:0] stamp_write;
  logic alloc_write;
  logic [RecordW-1:0] alloc_record;
  logic [WindowW-1:0] alloc_index;

  // Base moves
  logic move_valid;
  logic [SeqW-1:0] move_from;
  logic [SeqW-1:0] move_to;
  logic [WindowW:0] move_distance;
  logic [Words-1:0] move_full;
  logic [WordPackets-1:0] move_old_slots;
  logic [WordPackets-1:0] move_new_slots;
  logic move_old_zero;
  logic move_new_zero;
  logic move_wait_passed;

  // Report step
  logic [SeqW-1:0] report_base;
  logic [RecordTimeW-1:0] record_time[Records];
  logic [WindowW-1:0] record_index[Records];
  logic [PathW-1:0] record_path[Records];
  logic [Records-1:0] record_passed;
  logic [Records-1:0] rearm;
  logic [MapWords-1:0] need;

  // Next step
  logic walk_start;
  logic walk_end;
  logic map_start;
  logic [MapWords-1:0] map_pick;
  logic [$clog2(MapWords)-1:0] map_index;
  logic [SeqW-1:0] map_word_seq;
  logic [SeqW-1:0] window_distance;
  logic [SeqW-1:0] next_distance;
  logic [WordPackets-1:0] window_slots;
  logic [WordPackets-1:0] next_slots;
  logic [WordPackets-1:0] range_slots;

  // Word data
  logic [WordBits-1:0] word_data;
  logic [WordPackets-1:0] word_pending;
  logic [WordBits-1:0] map_data;
  logic [Records-1:0] map_free;
  logic [WordPackets-1:0] map_pending;
  logic [WordPackets-1:0] map_closed;
  logic map_reserved;
  logic [WordPackets-1:0] walk_open;
  logic [SeqW-1:0] walk_to;

  // Selection
  logic [Words-1:0] select_hint;
  logic select_base_first;
  logic select_rest;
  logic [WordIndexW-1:0] select_rest_word;
  logic [WordIndexW-1:0] select_word;
  logic [WordPackets-1:0] select_low;
  logic select_found;

  // Answers
  logic answer_live;
  logic [SeqW-1:0] answer_offset;

  // Close
  logic [WindowW-1:0] close_index;
  logic [SeqW-1:0] close_seq;

  // Stream updates of this cycle
  logic upd_reset;
  logic [SeqW-1:0] upd_reset_value;
  logic upd_base;
  logic [SeqW-1:0] upd_base_value;
  logic upd_ack;
  logic [Words-1:0] upd_valid_clear;
  logic [Words-1:0] upd_valid_set;
  logic [Words-1:0] upd_pend_clear;
  logic [Words-1:0] upd_pend_set;
  logic [Words-1:0] upd_closed_clear;
  logic [Words-1:0] upd_closed_set;
  logic [Records-1:0] upd_busy_clear;
  logic [Records-1:0] upd_busy_set;
  logic upd_wait_set;
  logic upd_wait_clear;
  logic upd_wait_passed;
  logic upd_dirty;

  // Outputs
  logic ack_load;
  logic [Streams-1:0] ack_ready_streams;
  logic [StreamIndexW-1:0] ack_pick;
  logic ack_any;
  logic [StreamIndexW-1:0] ack_pointer_q;
  logic unrec_load;
  logic [StreamIndexW-1:0] unrec_pick;
  logic unrec_any;
  logic [StreamIndexW-1:0] unrec_pointer_q;
  logic [StreamIndexW-1:0] unrec_stream_q;
  logic [Streams-1:0] unrec_ready_streams;

  // ========================================================================
  // Helpers
  // ========================================================================

  // Slots of a word whose in-window sequence number the base passes
  function automatic logic [WordPackets-1:0] passed_slots(input logic [WordIndexW-1:0] word,
                                                          input logic [WindowW-1:0] from,
                                                          input logic [WindowW:0] distance);
    logic [WordPackets-1:0] slots;
    logic [WindowW-1:0] offset;
    for (int slot = 0; slot < WordPackets; slot++) begin
      offset = {word, OffsetW'(slot)} - from;
      slots[slot] = ({1'b0, offset} < distance);
    end
    return slots;
  endfunction

  // In-window sequence number of a window index
  function automatic logic [SeqW-1:0] window_seq(input logic [SeqW-1:0] base,
                                                 input logic [WindowW-1:0] index);
    logic [WindowW-1:0] offset;
    offset = index - base[WindowW-1:0];
    return base + SeqW'(offset);
  endfunction

  function automatic logic [StreamIndexW-1:0] pick_from(input logic [Streams-1:0] bits,
                                                        input logic [StreamIndexW-1:0] start);
    logic [ 2*Streams-1:0] doubled;
    logic [StreamIndexW:0] index;
    doubled = {bits, bits} >> start;
    index   = '0;
    for (int position = Streams - 1; position >= 0; position--) begin
      if (doubled[position]) index = (StreamIndexW + 1)'(position);
    end
    index = index + (StreamIndexW + 1)'(start);
    if (index >= (StreamIndexW + 1)'(Streams)) index = index - (StreamIndexW + 1)'(Streams);
    return index[StreamIndexW-1:0];
  endfunction

  // ========================================================================
  // Idle choices
  // ========================================================================

  jsn_fifo #(
      .T    (seqset_t),
      .DEPTH(SeqsetDepth)
  ) u_seqset (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seqset_valid_i),
      .in_ready (seqset_room),
      .in_data  ({seqset_stream_i, seqset_value_i}),
      .out_valid(seqset_pending),
      .out_ready(seqset_take),
      .out_data (seqset_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign report_stream = StreamIndexW'(report_i.stream);
  assign answer_stream = answer_stream_i;
  assign select_stream = select_stream_i;
  assign seqset_stream = seqset_head.stream;

  // A report waits while a record write is queued, so that it reads every
  // departure time stamped before it
  assign seqset_take = (state_q == StIdle) && seqset_pending;
  assign close_take = (state_q == StIdle) && !seqset_pending && close_pending_q;
  assign answer_take = (state_q == StIdle) && !seqset_pending && !close_pending_q && answer_valid_i;
  assign report_ready_o = rst_n && (state_q == StIdle) && !seqset_pending && !close_pending_q &&
      !answer_valid_i && (stamp_pend_q == '0);
  assign report_take = report_ready_o && report_valid_i;
  assign select_ready_o = rst_n && (state_q == StIdle) && !seqset_pending && !close_pending_q &&
      !answer_valid_i && !report_take;
  assign select_take = select_ready_o && select_valid_i;
  assign answer_ready_o = answer_take;

  always_comb begin
    op_stream = stream_q;
    if (state_q == StIdle) begin
      if (seqset_take) op_stream = seqset_stream;
      else if (close_take) op_stream = close_stream_q;
      else if (answer_take) op_stream = answer_stream;
      else if (report_take) op_stream = report_stream;
      else op_stream = select_stream;
    end
  end

  assign op_base      = base_q[op_stream];
  assign op_base_word = op_base[WindowW-1:OffsetW];
  assign op_valid     = valid_q[op_stream];

  // ========================================================================
  // Base moves
  // ========================================================================

  // A move clears every word the base passed whole and queues zero writes
  // for the passed slots of the words it starts and ends in. Passed slots
  // must read idle because they now hold sequence numbers 1,024 higher.
  always_comb begin
    logic [SeqW-1:0] difference;
    logic [WindowW-1:0] last_offset;
    difference = move_to - move_from;
    move_distance = (difference >= SeqW'(WindowPackets)) ? (WindowW + 1)'(WindowPackets) :
        difference[WindowW:0];
    for (int word = 0; word < Words; word++) begin
      last_offset = {WordIndexW'(word), {OffsetW{1'b1}}} - move_from[WindowW-1:0];
      move_full[word] = (move_distance == (WindowW + 1)'(WindowPackets)) ||
          (((WordIndexW'(word) != move_from[WindowW-1:OffsetW]) ||
            (move_from[OffsetW-1:0] == '0)) && ({1'b0, last_offset} < move_distance));
    end
    move_old_slots =
        passed_slots(move_from[WindowW-1:OffsetW], move_from[WindowW-1:0], move_distance);
    move_new_slots =
        passed_slots(move_to[WindowW-1:OffsetW], move_from[WindowW-1:0], move_distance);
    move_old_zero = move_valid && !move_full[move_from[WindowW-1:OffsetW]] &&
        op_valid[move_from[WindowW-1:OffsetW]] && (move_old_slots != '0);
    move_new_zero = move_valid && (move_to[WindowW-1:OffsetW] != move_from[WindowW-1:OffsetW]) &&
        !move_full[move_to[WindowW-1:OffsetW]] && op_valid[move_to[WindowW-1:OffsetW]] &&
        (move_new_slots != '0);
    move_wait_passed = move_valid && wait_q[op_stream] &&
        ({1'b0, wait_index_q[op_stream] - move_from[WindowW-1:0]} < move_distance);
  end

  // ========================================================================
  // Report step
  // ========================================================================

  assign report_base = seq_before(op_base, ack_new_q) ? ack_new_q : op_base;

  always_comb begin
    logic [WordIndexW-1:0] map_word;
    for (int record = 0; record < Records; record++) begin
      record_time[record] = rec_rd_data[record*RecordBits+:RecordTimeW];
      record_index[record] = rec_rd_data[record*RecordBits+RecordTimeW+:WindowW];
      record_path[record] = rec_rd_data[record*RecordBits+RecordTimeW+WindowW+:PathW];
      record_passed[record] = busy_q[op_stream][record] &&
          ({1'b0, record_index[record] - op_base[WindowW-1:0]} < move_distance);
      rearm[record] = busy_q[op_stream][record] && !record_passed[record] &&
          departed_snap_q[record] && (record_path[record] == report_path_q) &&
          echo_later(echo_q, record_time[record]);
    end
    for (int word = 0; word < MapWords; word++) begin
      map_word   = map_start_q[WindowW-1:OffsetW] + WordIndexW'(word);
      need[word] = (map_q[word*WordPackets+:WordPackets] != '0);
      if ((word == MapWords - 1) && (map_offset_q == '0)) need[word] = 1'b0;
      for (int record = 0; record < Records; record++) begin
        if (rearm[record] && (record_index[record][WindowW-1:OffsetW] == map_word) &&
            ((word != MapWords - 1) || (map_offset_q != '0))) begin
          need[word] = 1'b1;
        end
      end
    end
  end

  // ========================================================================
  // Next step: walk over closed packets, then the map words
  // ========================================================================

  assign walk_start = (state_q == StNext) && walk_q && closed_hint_q[op_stream][op_base_word] &&
      op_valid[op_base_word];
  // A walk that stops at once goes on to the map in the same cycle, to keep
  // the report to check latency when the base word holds a closed packet
  assign walk_end = (state_q == StWalk) && !move_valid;
  assign map_start = (((state_q == StNext) && !walk_start) || walk_end) && (need_q != '0);

  always_comb begin
    map_pick  = need_q & ~(need_q - 1'b1);
    map_index = '0;
    for (int word = MapWords - 1; word >= 0; word--) begin
      if (need_q[word]) map_index = ($clog2(MapWords))'(word);
    end
    map_word_seq    = map_start_q + (SeqW'(map_index) << OffsetW);
    window_distance = map_word_seq - op_base;
    next_distance   = next_snap_q - map_word_seq;
    if (window_distance < SeqW'(WindowPackets)) begin
      window_slots = (window_distance <= SeqW'(WindowPackets - WordPackets)) ? '1 :
          low_mask((OffsetW + 1)'(SeqW'(WindowPackets) - window_distance));
    end else if (window_distance > ~SeqW'(WordPackets - 1)) begin
      window_slots = ~low_mask((OffsetW + 1)'(-window_distance));
    end else begin
      window_slots = '0;
    end
    if (next_distance[SeqW-1]) next_slots = '0;
    else if (next_distance >= SeqW'(WordPackets)) next_slots = '1;
    else next_slots = low_mask((OffsetW + 1)'(next_distance));
    if (map_index == '0) range_slots = ~low_mask({1'b0, map_offset_q});
    else if (map_index == ($clog2(MapWords))'(MapWords - 1))
      range_slots = low_mask({1'b0, map_offset_q});
    else range_slots = '1;
  end

  // ========================================================================
  // Map update and selection in the word read
  // ========================================================================

  assign word_data   = op_valid[word_q] ? win_rdata : '0;
  assign select_hint = pend_hint_q[op_stream] & op_valid;

  jsn_retx_word #(
      .Records(Records)
  ) u_word (
      .word_data_i        (word_data),
      .apply_i            (apply_q),
      .bits_i             (bits_q),
      .rearm_i            (rearm_q),
      .base_i             (op_base),
      .word_i             (word_q),
      .hint_i             (select_hint),
      .second_i           (select_second_q),
      .low_found_i        (low_found_q),
      .low_slot_i         (low_slot_q),
      .busy_i             (busy_q[op_stream]),
      .map_data_o         (map_data),
      .map_free_o         (map_free),
      .map_pending_o      (map_pending),
      .map_closed_o       (map_closed),
      .map_reserved_o     (map_reserved),
      .word_pending_o     (word_pending),
      .walk_open_o        (walk_open),
      .walk_to_o          (walk_to),
      .select_base_first_o(select_base_first),
      .select_rest_o      (select_rest),
      .select_rest_word_o (select_rest_word),
      .select_word_o      (select_word),
      .select_low_o       (select_low),
      .select_found_o     (select_found),
      .alloc_record_o     (alloc_record),
      .alloc_index_o      (alloc_index)
  );

  assign select_done_o = ((state_q == StSelect) &&
      (select_found || (word_q != op_base_word) || select_second_q || !select_rest)) ||
      (select_take && (select_hint == '0));
  assign select_found_o = (state_q == StSelect) && select_found;
  assign select_seq_o = window_seq(op_base, alloc_index);
  assign select_record_o = alloc_record;
  assign alloc_write = select_found_o && select_done_o;

  // ========================================================================
  // Answers and closes
  // ========================================================================

  // An answer applies only while its packet is pending in the window. Its
  // record stays busy exactly that long, and the busy bit also drops an
  // answer that meets a NEXT_SEQ write.
  assign answer_offset = answer_seq_i - op_base;
  assign answer_live = (answer_offset < SeqW'(WindowPackets)) && seq_before(
      answer_seq_i, next_q[op_stream]
  ) && busy_q[op_stream][answer_record_i];

  assign close_index = wait_index_q[op_stream];
  assign close_seq = window_seq(op_base, close_index);

  // ========================================================================
  // Window RAM access
  // ========================================================================

  always_comb begin
    win_en    = 1'b0;
    win_we    = 1'b0;
    win_addr  = {op_stream, op_base_word};
    win_wmask = '1;
    win_wdata = '0;
    unique case (state_q)
      StIdle: begin
        if (close_take && !passed_q[op_stream]) begin
          win_en    = 1'b1;
          win_we    = 1'b1;
          win_addr  = {op_stream, close_index[WindowW-1:OffsetW]};
          win_wmask = code_mask(WordPackets'(1) << close_index[OffsetW-1:0]);
          win_wdata = {WordPackets{CodeClosed}};
        end else if (answer_take && answer_live &&
                     (answer_status_i inside {GrantOk, GrantBelowAck})) begin
          win_en = 1'b1;
          win_we = 1'b1;
          win_addr = {op_stream, answer_seq_i[WindowW-1:OffsetW]};
          win_wmask = code_mask(WordPackets'(1) << answer_seq_i[OffsetW-1:0]);
          win_wdata = (answer_status_i == GrantOk) ?
              {WordPackets{CodeRecord + code_t'(answer_record_i)}} : '0;
        end else if (select_take && (select_hint != '0)) begin
          win_en   = 1'b1;
          win_addr = {op_stream, select_word};
        end
      end
      StZero: begin
        win_en    = 1'b1;
        win_we    = 1'b1;
        win_addr  = {op_stream, zero_word_q[0]};
        win_wmask = code_mask(zero_slots_q[0]);
      end
      StNext: begin
        if (walk_start) begin
          win_en = 1'b1;
        end else if (map_start) begin
          win_en   = 1'b1;
          win_addr = {op_stream, map_word_seq[WindowW-1:OffsetW]};
        end
      end
      StWalk: begin
        if (map_start) begin
          win_en   = 1'b1;
          win_addr = {op_stream, map_word_seq[WindowW-1:OffsetW]};
        end
      end
      StMap: begin
        win_en    = 1'b1;
        win_we    = 1'b1;
        win_addr  = {op_stream, word_q};
        win_wdata = map_data;
      end
      StSelect: begin
        if (!select_found && (word_q == op_base_word) && !select_second_q && select_rest) begin
          win_en   = 1'b1;
          win_addr = {op_stream, select_rest_word};
        end
      end
      default: ;
    endcase
  end

  jsn_ram_sp #(
      .WIDTH(WordBits),
      .DEPTH(WindowDepth)
  ) u_window (
      .clk  (clk),
      .en   (win_en),
      .we   (win_we),
      .addr (win_addr),
      .wmask(win_wmask),
      .wdata(win_wdata),
      .rdata(win_rdata)
  );

  // ========================================================================
  // Record RAM
  // ========================================================================

  // Allocation writes go first. A stamp waits in its port register, which
  // is free again long before the next departure of that port.
  always_comb begin
    stamp_write = '0;
    rec_wr_en   = alloc_write;
    rec_wr_addr = op_stream;
    rec_wr_mask = '0;
    rec_wr_data = '0;
    if (alloc_write) begin
      rec_wr_mask[alloc_record*RecordBits+RecordTimeW+:WindowW+PathW] = '1;
      rec_wr_data[alloc_record*RecordBits+RecordTimeW+:WindowW+PathW] = {
        select_path_i, alloc_index
      };
    end else begin
      for (int port = Ports - 1; port >= 0; port--) begin
        if (stamp_pend_q[port]) begin
          stamp_write = Ports'(1) << port;
        end
      end
      for (int port = 0; port < Ports; port++) begin
        if (stamp_write[port]) begin
          rec_wr_en = 1'b1;
          rec_wr_addr = stamp_stream_q[port];
          rec_wr_mask[stamp_record_q[port]*RecordBits+:RecordTimeW] = '1;
          rec_wr_data[stamp_record_q[port]*RecordBits+:RecordTimeW] = stamp_time_q[port];
        end
      end
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(RecordRowW),
      .DEPTH(Streams)
  ) u_records (
      .clk    (clk),
      .wr_en  (rec_wr_en),
      .wr_addr(rec_wr_addr),
      .wr_mask(rec_wr_mask),
      .wr_data(rec_wr_data),
      .rd_en  (report_take),
      .rd_addr(report_stream),
      .rd_data(rec_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_pend_q <= '0;
    end else begin
      stamp_pend_q <= (stamp_pend_q & ~stamp_write) | stamp_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (stamp_valid_i[port]) begin
        stamp_stream_q[port] <= stamp_stream_i[port];
        stamp_record_q[port] <= stamp_record_i[port];
        stamp_time_q[port]   <= stamp_time_i[port];
      end
    end
  end

  // ========================================================================
  // Engine sequence
  // ========================================================================

  always_comb begin
    move_valid = 1'b0;
    move_from  = op_base;
    move_to    = op_base;
    if (state_q == StReport) begin
      move_valid = (report_base != op_base);
      move_to    = report_base;
    end else if (state_q == StWalk) begin
      move_valid = (walk_to != op_base);
      move_to    = walk_to;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= StIdle;
      stream_q        <= '0;
      need_q          <= '0;
      walk_q          <= 1'b0;
      zero_count_q    <= '0;
      select_second_q <= 1'b0;
      low_found_q     <= 1'b0;
      close_pending_q <= 1'b0;
      close_stream_q  <= '0;
    end else begin
      if (unrec_valid_o && unrec_ready_i) begin
        close_pending_q <= 1'b1;
        close_stream_q  <= unrec_stream_q;
      end else if (close_take) begin
        close_pending_q <= 1'b0;
      end

      unique case (state_q)
        StIdle: begin
          stream_q <= op_stream;
          if (close_take) begin
            walk_q <= !passed_q[op_stream] && (close_seq == op_base);
            need_q <= '0;
            if (!passed_q[op_stream] && (close_seq == op_base)) state_q <= StNext;
          end else if (report_take) begin
            state_q <= StReport;
          end else if (select_take && (select_hint != '0)) begin
            state_q         <= StSelect;
            select_second_q <= !select_base_first;
            low_found_q     <= 1'b0;
          end
        end
        StReport: begin
          need_q       <= need;
          walk_q       <= move_valid;
          zero_count_q <= 2'(move_old_zero) + 2'(move_new_zero);
          state_q      <= (move_old_zero || move_new_zero) ? StZero : StNext;
        end
        StZero: begin
          zero_count_q <= zero_count_q - 1'b1;
          if (zero_count_q == 2'd1) state_q <= StNext;
        end
        StNext: begin
          if (walk_start) begin
            state_q <= StWalk;
          end else if (map_start) begin
            state_q <= StMap;
            need_q  <= need_q & ~map_pick;
          end else begin
            state_q <= StIdle;
          end
          if (!walk_start) walk_q <= 1'b0;
        end
        StWalk: begin
          walk_q       <= (walk_open == '0);
          zero_count_q <= 2'(move_old_zero) + 2'(move_new_zero);
          if (move_old_zero || move_new_zero) begin
            state_q <= StZero;
          end else if (map_start) begin
            state_q <= StMap;
            need_q  <= need_q & ~map_pick;
          end else begin
            state_q <= walk_end ? StIdle : StNext;
          end
        end
        StMap: begin
          state_q <= StNext;
        end
        StSelect: begin
          if (select_done_o) begin
            state_q <= StIdle;
          end else begin
            select_second_q <= 1'b1;
            low_found_q     <= (select_low != '0);
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Zero writes queue behind each other, oldest word first
  always_ff @(posedge clk) begin
    if ((state_q == StReport) || (state_q == StWalk)) begin
      zero_word_q[0]  <= move_old_zero ? move_from[WindowW-1:OffsetW] : move_to[WindowW-1:OffsetW];
      zero_slots_q[0] <= move_old_zero ? move_old_slots : move_new_slots;
      zero_word_q[1]  <= move_to[WindowW-1:OffsetW];
      zero_slots_q[1] <= move_new_slots;
    end else if (state_q == StZero) begin
      zero_word_q[0]  <= zero_word_q[1];
      zero_slots_q[0] <= zero_slots_q[1];
    end
    if ((state_q == StIdle) && select_take) word_q <= select_word;
    if (walk_start) word_q <= op_base_word;
    if (map_start) word_q <= map_word_seq[WindowW-1:OffsetW];
    if ((state_q == StSelect) && !select_done_o) begin
      word_q     <= select_rest_word;
      low_slot_q <= first_set(select_low);
    end
    if (map_start) begin
      apply_q <= window_slots & next_slots & range_slots;
      bits_q  <= map_q[map_index*WordPackets+:WordPackets];
    end
  end

  // Report fields of the step after the handshake
  always_ff @(posedge clk) begin
    if (report_take) begin
      map_q <= ShiftedW'(report_i.loss_map) << report_i.base[OffsetW-1:0];
      map_start_q <= {report_i.base[SeqW-1:OffsetW], {OffsetW{1'b0}}};
      map_offset_q <= report_i.base[OffsetW-1:0];
      echo_q <= report_i.echo_time;
      report_path_q <= report_i.path;
      next_snap_q <= next_q[report_stream];
      departed_snap_q <= departed_q[report_stream];
      ack_new_q <= (seq_before(
          ack_q[report_stream], report_i.ack_point
      ) && !seq_before(
          next_q[report_stream], report_i.ack_point
      )) ? report_i.ack_point : ack_q[report_stream];
    end
    if (state_q == StReport) rearm_q <= rearm;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_rejected_o <= 1'b0;
    else ack_rejected_o <= report_take && seq_before(next_q[report_stream], report_i.ack_point);
  end

  // ========================================================================
  // Stream updates
  // ========================================================================

  always_comb begin
    logic [Words-1:0] word_bit;
    word_bit         = Words'(1) << word_q;
    upd_reset        = seqset_take;
    upd_reset_value  = seqset_head.value;
    upd_base         = move_valid;
    upd_base_value   = move_to;
    upd_ack          = (state_q == StReport) && (ack_new_q != ack_q[op_stream]);
    upd_valid_clear  = move_valid ? move_full : '0;
    upd_valid_set    = '0;
    upd_pend_clear   = upd_valid_clear;
    upd_pend_set     = '0;
    upd_closed_clear = upd_valid_clear;
    upd_closed_set   = '0;
    upd_busy_clear   = '0;
    upd_busy_set     = '0;
    upd_wait_set     = 1'b0;
    upd_wait_clear   = close_take;
    upd_wait_passed  = move_wait_passed;
    upd_dirty        = upd_ack || move_valid;
    if (state_q == StReport) upd_busy_clear = record_passed & {Records{move_valid}};
    if (state_q == StMap) begin
      upd_valid_set    = word_bit;
      upd_pend_clear   = word_bit;
      upd_pend_set     = (map_pending != '0) ? word_bit : '0;
      upd_closed_clear = word_bit;
      upd_closed_set   = (map_closed != '0) ? word_bit : '0;
      upd_busy_clear   = map_free;
    end
    if ((state_q == StIdle) && close_take && !passed_q[op_stream]) begin
      upd_closed_set = Words'(1) << close_index[WindowW-1:OffsetW];
    end
    if (answer_take) begin
      upd_busy_clear = (answer_live && (answer_status_i == GrantOk)) ? '0 :
          (Records'(1) << answer_record_i);
      upd_wait_set = answer_live && (answer_status_i == GrantLeftRing);
    end
    if (state_q == StSelect) begin
      if (alloc_write) upd_busy_set = Records'(1) << alloc_record;
      if (word_pending == '0) upd_pend_clear = word_bit;
    end
  end

  // The engine changes one stream per cycle. Grants, stamps and the output
  // registers change the streams they name.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        ack_q[stream]         <= '0;
        base_q[stream]        <= '0;
        next_q[stream]        <= '0;
        valid_q[stream]       <= '0;
        pend_hint_q[stream]   <= '0;
        closed_hint_q[stream] <= '0;
        busy_q[stream]        <= '0;
        departed_q[stream]    <= '0;
        wait_index_q[stream]  <= '0;
      end
      open_q   <= '0;
      wait_q   <= '0;
      shown_q  <= '0;
      passed_q <= '0;
      dirty_q  <= '0;
    end else begin
      for (int stream = 0; stream < Streams; stream++) begin
        if (StreamIndexW'(stream) == op_stream) begin
          if (upd_reset) begin
            ack_q[stream]         <= upd_reset_value;
            base_q[stream]        <= upd_reset_value;
            valid_q[stream]       <= '0;
            pend_hint_q[stream]   <= '0;
            closed_hint_q[stream] <= '0;
            busy_q[stream]        <= '0;
          end else begin
            if (upd_base) base_q[stream] <= upd_base_value;
            if (upd_ack) ack_q[stream] <= ack_new_q;
            valid_q[stream] <= (valid_q[stream] & ~upd_valid_clear) | upd_valid_set;
            pend_hint_q[stream] <= (pend_hint_q[stream] & ~upd_pend_clear) | upd_pend_set;
            closed_hint_q[stream] <= (closed_hint_q[stream] & ~upd_closed_clear) | upd_closed_set;
            busy_q[stream] <= (busy_q[stream] & ~upd_busy_clear) | upd_busy_set;
          end
        end
      end

      // Open flag and next sequence number
      for (int stream = 0; stream < Streams; stream++) begin
        if (upd_reset && (StreamIndexW'(stream) == op_stream)) begin
          next_q[stream] <= upd_reset_value;
          open_q[stream] <= 1'b0;
        end else if (grant_valid_i && (grant_stream_i == StreamIndexW'(stream))) begin
          next_q[stream] <= grant_seq_i + 1'b1;
          open_q[stream] <= 1'b1;
        end else if (upd_ack && (StreamIndexW'(stream) == op_stream)) begin
          open_q[stream] <= (ack_new_q != next_q[stream]);
        end
      end

      // Departed flags
      for (int stream = 0; stream < Streams; stream++) begin
        logic [Records-1:0] departed;
        departed = departed_q[stream];
        for (int port = 0; port < Ports; port++) begin
          if (stamp_valid_i[port] && (stamp_stream_i[port] == StreamIndexW'(stream))) begin
            departed[stamp_record_i[port]] = 1'b1;
          end
        end
        if ((StreamIndexW'(stream) == op_stream) && (upd_reset || (upd_busy_set != '0))) begin
          departed = upd_reset ? '0 : (departed & ~upd_busy_set);
        end
        departed_q[stream] <= departed;
      end

      // Packets waiting for the event queue
      for (int stream = 0; stream < Streams; stream++) begin
        if (StreamIndexW'(stream) == op_stream) begin
          if (upd_reset) begin
            wait_q[stream]   <= shown_q[stream];
            passed_q[stream] <= shown_q[stream];
          end else if (upd_wait_clear) begin
            wait_q[stream]   <= 1'b0;
            shown_q[stream]  <= 1'b0;
            passed_q[stream] <= 1'b0;
          end else if (upd_wait_set) begin
            wait_q[stream]       <= 1'b1;
            passed_q[stream]     <= 1'b0;
            wait_index_q[stream] <= answer_seq_i[WindowW-1:0];
          end else if (upd_wait_passed) begin
            // An event on the output is still delivered, its packet is gone
            if (shown_q[stream]) passed_q[stream] <= 1'b1;
            else wait_q[stream] <= 1'b0;
          end
        end
        if (unrec_load && (unrec_pick == StreamIndexW'(stream))) shown_q[stream] <= 1'b1;
      end

      // Streams whose ACK point or base changed
      for (int stream = 0; stream < Streams; stream++) begin
        if ((StreamIndexW'(stream) == op_stream) && (upd_reset || upd_dirty)) begin
          dirty_q[stream] <= 1'b1;
        end else if (ack_load && (ack_pick == StreamIndexW'(stream))) begin
          dirty_q[stream] <= 1'b0;
        end
      end
    end
  end

  assign record_free_valid_o  = (upd_busy_clear != '0) || upd_reset;
  assign record_free_stream_o = op_stream;
  assign record_free_mask_o   = upd_reset ? '1 : upd_busy_clear;

  // ========================================================================
  // Stream flags
  // ========================================================================

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      pending_o[stream]     = ((pend_hint_q[stream] & valid_q[stream]) != '0);
      record_full_o[stream] = (busy_q[stream] == '1);
    end
  end

  assign waiting_o         = wait_q;
  assign open_o            = open_q;
  assign probe_seq_o       = next_q[probe_stream_i];

  // ========================================================================
  // ACK output
  // ========================================================================

  // A stream that changes again while its update waits is sent once more.
  // The stream of a running operation waits for its end, so a base in the
  // middle of a walk is never sent.
  assign ack_ready_streams = dirty_q & ~((state_q == StIdle) ? '0 : (Streams'(1) << stream_q));
  assign ack_any           = (ack_ready_streams != '0);
  assign ack_pick          = pick_from(ack_ready_streams, ack_pointer_q);
  assign ack_load          = ack_any && (!ack_valid_o || ack_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_o   <= 1'b0;
      ack_pointer_q <= '0;
    end else begin
      if (ack_load) begin
        ack_valid_o   <= 1'b1;
        ack_pointer_q <= ack_pick + 1'b1;
      end else if (ack_ready_i) begin
        ack_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ack_load) begin
      ack_o.stream    <= StreamW'(ack_pick);
      ack_o.ack_point <= ack_q[ack_pick];
      ack_o.base      <= base_q[ack_pick];
    end
  end

  // ========================================================================
  // Unrecoverable events
  // ========================================================================

  assign unrec_ready_streams = wait_q & ~shown_q & ~passed_q;
  assign unrec_any = (unrec_ready_streams != '0);
  assign unrec_pick = pick_from(unrec_ready_streams, unrec_pointer_q);
  assign unrec_load = unrec_any && !unrec_valid_o && !close_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrec_valid_o   <= 1'b0;
      unrec_pointer_q <= '0;
      unrec_stream_q  <= '0;
    end else begin
      if (unrec_load) begin
        unrec_valid_o   <= 1'b1;
        unrec_pointer_q <= unrec_pick + 1'b1;
        unrec_stream_q  <= unrec_pick;
      end else if (unrec_ready_i) begin
        unrec_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unrec_load) begin
      unrec_o.kind   <= EvUnrecoverable;
      unrec_o.stream <= StreamW'(unrec_pick);
      unrec_o.number <= window_seq(base_q[unrec_pick], wait_index_q[unrec_pick]);
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ))
  else $error("jsn_retx_window: ACK update changed before it was taken");

  a_unrec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o && !unrec_ready_i |=> unrec_valid_o && $stable(
      unrec_o
  ))
  else $error("jsn_retx_window: event changed before it was taken");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_write |-> !busy_q[op_stream][alloc_record])
  else $error("jsn_retx_window: record %0d of stream %0d allocated twice", alloc_record, op_stream);

  a_seqset_room :
  assert property (@(posedge clk) disable iff (!rst_n) seqset_valid_i |-> seqset_room)
  else $error("jsn_retx_window: initial sequence number write lost");

  a_stamp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (stamp_valid_i & stamp_pend_q & ~stamp_write) == '0)
  else $error("jsn_retx_window: departure stamp overwritten before it was written");

  a_close_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o && unrec_ready_i |-> !close_pending_q)
  else $error("jsn_retx_window: event accepted while a close waits");

  a_event_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o |-> wait_q[unrec_stream_q] && shown_q[unrec_stream_q])
  else $error("jsn_retx_window: event without a waiting packet");

  a_code_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == StMap) |-> !map_reserved)
  else $error("jsn_retx_window: reserved state code written");

  a_map_record_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == StMap) |-> ((map_free & ~busy_q[op_stream]) == '0))
  else $error("jsn_retx_window: packet refers to a free record");

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == StReport) |-> ##[1:ReportBound] (state_q == StIdle))
  else $error("jsn_retx_window: report not finished in %0d cycles", ReportBound);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
