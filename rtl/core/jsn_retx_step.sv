// ==========================================================================
// jsn_retx_step.sv : report fields, base moves and map word choice
// ==========================================================================

module jsn_retx_step
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  int unsigned Records   = MaxRecords,
    localparam int unsigned ShiftedW  = LossMapBits + WordPackets,
    localparam int unsigned MapIndexW = $clog2(MapWords)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Engine step
    input  logic                   report_take_i,
    input  logic                   report_step_i,
    input  logic                   zero_step_i,
    input  logic                   next_step_i,
    input  logic                   walk_step_i,
    input  logic                   walk_q_i,
    input  logic                   need_clear_i,
    // State of the engine stream
    input  logic [       SeqW-1:0] op_base_i,
    input  logic [      Words-1:0] op_valid_i,
    input  logic [      Words-1:0] op_closed_hint_i,
    input  logic [    Records-1:0] op_busy_i,
    input  logic                   op_wait_i,
    input  logic [    WindowW-1:0] op_wait_index_i,
    // Report at its handshake and the values of its stream
    input  logic [       SeqW-1:0] report_base_i,
    input  logic [LossMapBits-1:0] report_loss_map_i,
    input  logic [RecordTimeW-1:0] report_echo_i,
    input  logic [      PathW-1:0] report_path_i,
    input  logic [       SeqW-1:0] report_ack_point_i,
    input  logic [       SeqW-1:0] report_ack_i,
    input  logic [       SeqW-1:0] report_next_i,
    output logic [       SeqW-1:0] ack_new_o,
    output logic                   ack_rejected_o,
    // Records read at the handshake
    input  logic [RecordTimeW-1:0] record_time_i     [Records],
    input  logic [    WindowW-1:0] record_index_i    [Records],
    input  logic [      PathW-1:0] record_path_i     [Records],
    input  logic [    Records-1:0] record_departed_i,
    // Walk target and passed slots from the word read
    input  logic [       SeqW-1:0] walk_to_i,
    input  logic [WordPackets-1:0] walk_open_i,
    input  logic [WordPackets-1:0] walk_passed_i,
    // Base move and its zero writes
    output logic                   move_valid_o,
    output logic [       SeqW-1:0] move_to_o,
    output logic [      Words-1:0] move_full_o,
    output logic                   move_old_zero_o,
    output logic                   move_new_zero_o,
    output logic                   move_wait_passed_o,
    output logic [ WordIndexW-1:0] zero_word_o,
    output logic [WordPackets-1:0] zero_slots_o,
    // Records freed by the move and records that re-arm
    output logic [    Records-1:0] record_passed_o,
    output logic [    Records-1:0] rearm_o,
    // Walk and map words
    output logic                   walk_start_o,
    output logic                   walk_end_o,
    output logic                   map_start_o,
    output logic [ WordIndexW-1:0] map_word_o,
    output logic [WordPackets-1:0] map_apply_o,
    output logic [WordPackets-1:0] map_bits_o
);

  // ========================================================================
  // Declarations
  // ========================================================================

  // Report fields
  logic [ShiftedW-1:0] map_q;
  logic [SeqW-1:0] map_start_q;
  logic [OffsetW-1:0] map_offset_q;
  logic [RecordTimeW-1:0] echo_q;
  logic [PathW-1:0] path_q;
  logic [SeqW-1:0] ack_new_q;
  logic [SeqW-1:0] next_snap_q;
  logic [Records-1:0] rearm_q;
  logic [MapWords-1:0] need_q;
  logic [WordIndexW-1:0] zero_word_q[2];
  logic [WordPackets-1:0] zero_slots_q[2];
  logic [WordPackets-1:0] apply_q;
  logic [WordPackets-1:0] bits_q;

  // Base move
  logic [WordIndexW-1:0] op_base_word;
  logic [SeqW-1:0] report_base;
  logic report_move;
  logic [WindowW:0] move_distance;
  logic [Words-1:0] report_full;
  logic [WordPackets-1:0] report_old_slots;
  logic [WordPackets-1:0] report_new_slots;
  logic report_old_zero;
  logic report_new_zero;
  logic report_wait_passed;
  logic walk_move;
  logic walk_whole;
  logic [WordPackets-1:0] move_old_slots;
  logic [WordPackets-1:0] move_new_slots;

  // Report step and map words
  logic [Records-1:0] rearm;
  logic [MapWords-1:0] need;
  logic [MapWords-1:0] map_pick;
  logic [MapIndexW-1:0] map_index;
  logic [SeqW-1:0] map_word_seq;
  logic [SeqW-1:0] window_distance;
  logic [SeqW-1:0] next_distance;
  logic [WordPackets-1:0] window_slots;
  logic [WordPackets-1:0] next_slots;
  logic [WordPackets-1:0] range_slots;
  logic [WordPackets-1:0] map_apply;
  logic [WordPackets-1:0] map_bits;

  assign op_base_word = op_base_i[WindowW-1:OffsetW];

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

  // ========================================================================
  // Base moves
  // ========================================================================

  assign report_base = seq_before(op_base_i, ack_new_q) ? ack_new_q : op_base_i;
  assign report_move = (report_base != op_base_i);

  // A move clears every word the base passed whole and queues zero writes
  // for the passed slots of the words it starts and ends in. Passed slots
  // must read idle because they now hold sequence numbers 1,024 higher.
  always_comb begin
    logic [SeqW-1:0] difference;
    logic [WindowW-1:0] last_offset;
    difference = report_base - op_base_i;
    move_distance = (difference >= SeqW'(WindowPackets)) ? (WindowW + 1)'(WindowPackets) :
        difference[WindowW:0];
    for (int word = 0; word < Words; word++) begin
      last_offset = {WordIndexW'(word), {OffsetW{1'b1}}} - op_base_i[WindowW-1:0];
      report_full[word] = (move_distance == (WindowW + 1)'(WindowPackets)) ||
          (((WordIndexW'(word) != op_base_word) || (op_base_i[OffsetW-1:0] == '0)) &&
           ({1'b0, last_offset} < move_distance));
    end
    report_old_slots = passed_slots(op_base_word, op_base_i[WindowW-1:0], move_distance);
    report_new_slots =
        passed_slots(report_base[WindowW-1:OffsetW], op_base_i[WindowW-1:0], move_distance);
    report_old_zero = report_move && !report_full[op_base_word] && op_valid_i[op_base_word] &&
        (report_old_slots != '0);
    report_new_zero = report_move && (report_base[WindowW-1:OffsetW] != op_base_word) &&
        !report_full[report_base[WindowW-1:OffsetW]] &&
        op_valid_i[report_base[WindowW-1:OffsetW]] && (report_new_slots != '0);
    report_wait_passed = report_move && op_wait_i &&
        ({1'b0, op_wait_index_i - op_base_i[WindowW-1:0]} < move_distance);
  end

  // A walk stays inside the base word and ends at its first open slot or
  // at the start of the next word. Its passed slots come from the word read
  // directly rather than from the distance, to keep the serial arithmetic
  // off the path from the window RAM.
  assign walk_move  = !walk_open_i[op_base_i[OffsetW-1:0]];
  assign walk_whole = (walk_open_i == '0) && (op_base_i[OffsetW-1:0] == '0);

  always_comb begin
    move_valid_o       = 1'b0;
    move_to_o          = op_base_i;
    move_full_o        = '0;
    move_old_zero_o    = 1'b0;
    move_new_zero_o    = 1'b0;
    move_wait_passed_o = 1'b0;
    move_old_slots     = report_old_slots;
    move_new_slots     = report_new_slots;
    if (report_step_i) begin
      move_valid_o       = report_move;
      move_to_o          = report_base;
      move_full_o        = report_full;
      move_old_zero_o    = report_old_zero;
      move_new_zero_o    = report_new_zero;
      move_wait_passed_o = report_wait_passed;
    end else if (walk_step_i) begin
      move_valid_o = walk_move;
      move_to_o = walk_to_i;
      move_full_o = walk_whole ? (Words'(1) << op_base_word) : '0;
      move_old_zero_o = walk_move && !walk_whole && op_valid_i[op_base_word];
      move_wait_passed_o = walk_move && op_wait_i &&
          (op_wait_index_i[WindowW-1:OffsetW] == op_base_word) &&
          walk_passed_i[op_wait_index_i[OffsetW-1:0]];
      move_old_slots = walk_passed_i;
      move_new_slots = '0;
    end
  end

  // ========================================================================
  // Report step
  // ========================================================================

  always_comb begin
    logic [WordIndexW-1:0] need_word;
    for (int record = 0; record < Records; record++) begin
      record_passed_o[record] = op_busy_i[record] &&
          ({1'b0, record_index_i[record] - op_base_i[WindowW-1:0]} < move_distance);
      rearm[record] = op_busy_i[record] && !record_passed_o[record] &&
          record_departed_i[record] && (record_path_i[record] == path_q) &&
          echo_later(echo_q, record_time_i[record]);
    end
    for (int word = 0; word < MapWords; word++) begin
      need_word  = map_start_q[WindowW-1:OffsetW] + WordIndexW'(word);
      need[word] = (map_q[word*WordPackets+:WordPackets] != '0);
      if ((word == MapWords - 1) && (map_offset_q == '0)) need[word] = 1'b0;
      for (int record = 0; record < Records; record++) begin
        if (rearm[record] && (record_index_i[record][WindowW-1:OffsetW] == need_word) &&
            ((word != MapWords - 1) || (map_offset_q != '0))) begin
          need[word] = 1'b1;
        end
      end
    end
  end

  // ========================================================================
  // Next step: walk over closed packets, then the map words
  // ========================================================================

  assign walk_start_o = next_step_i && walk_q_i && op_closed_hint_i[op_base_word] &&
      op_valid_i[op_base_word];
  // A walk that stops at once goes on to the map in the same cycle, to keep
  // the report to check latency when the base word holds a closed packet
  assign walk_end_o = walk_step_i && !move_valid_o;
  assign map_start_o = ((next_step_i && !walk_start_o) || walk_end_o) && (need_q != '0);

  always_comb begin
    map_pick  = need_q & ~(need_q - 1'b1);
    map_index = '0;
    map_bits  = '0;
    for (int word = MapWords - 1; word >= 0; word--) begin
      if (need_q[word]) begin
        map_index = MapIndexW'(word);
        map_bits  = map_q[word*WordPackets+:WordPackets];
      end
    end
    map_word_seq = map_start_q + (SeqW'(map_index) << OffsetW);
    window_distance = map_word_seq - op_base_i;
    next_distance = next_snap_q - map_word_seq;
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
    else if (map_index == MapIndexW'(MapWords - 1)) range_slots = low_mask({1'b0, map_offset_q});
    else range_slots = '1;
    map_apply  = window_slots & next_slots & range_slots;
    map_word_o = map_word_seq[WindowW-1:OffsetW];
  end

  // ========================================================================
  // Registers
  // ========================================================================

  // Report fields of the step after the handshake
  always_ff @(posedge clk) begin
    if (report_take_i) begin
      map_q <= ShiftedW'(report_loss_map_i) << report_base_i[OffsetW-1:0];
      map_start_q <= {report_base_i[SeqW-1:OffsetW], {OffsetW{1'b0}}};
      map_offset_q <= report_base_i[OffsetW-1:0];
      echo_q <= report_echo_i;
      path_q <= report_path_i;
      next_snap_q <= report_next_i;
      ack_new_q <= (seq_before(
          report_ack_i, report_ack_point_i
      ) && !seq_before(
          report_next_i, report_ack_point_i
      )) ? report_ack_point_i : report_ack_i;
    end
    if (report_step_i) rearm_q <= rearm;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_rejected_o <= 1'b0;
    else ack_rejected_o <= report_take_i && seq_before(report_next_i, report_ack_point_i);
  end

  // Map words still to visit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q <= '0;
    end else begin
      if (need_clear_i) need_q <= '0;
      else if (report_step_i) need_q <= need;
      else if (map_start_o) need_q <= need_q & ~map_pick;
    end
  end

  // Zero writes queue behind each other, oldest word first
  always_ff @(posedge clk) begin
    if (report_step_i || walk_step_i) begin
      zero_word_q[0]  <= move_old_zero_o ? op_base_word : move_to_o[WindowW-1:OffsetW];
      zero_slots_q[0] <= move_old_zero_o ? move_old_slots : move_new_slots;
      zero_word_q[1]  <= move_to_o[WindowW-1:OffsetW];
      zero_slots_q[1] <= move_new_slots;
    end else if (zero_step_i) begin
      zero_word_q[0]  <= zero_word_q[1];
      zero_slots_q[0] <= zero_slots_q[1];
    end
    if (map_start_o) begin
      apply_q <= map_apply;
      bits_q  <= map_bits;
    end
  end

  assign ack_new_o    = ack_new_q;
  assign rearm_o      = rearm_q;
  assign zero_word_o  = zero_word_q[0];
  assign zero_slots_o = zero_slots_q[0];
  assign map_apply_o  = apply_q;
  assign map_bits_o   = bits_q;

endmodule
