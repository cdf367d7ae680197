// ==========================================================================
// jsn_retx_word.sv : map update and pending search of one word
// ==========================================================================

module jsn_retx_word
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  int unsigned Records = MaxRecords,
    localparam int unsigned RecordW = (Records > 1) ? $clog2(Records) : 1
) (
    // Word read from the window RAM, all idle when its valid bit is clear
    input  logic [   WordBits-1:0] word_data_i,
    // Map step
    input  logic [WordPackets-1:0] apply_i,
    input  logic [WordPackets-1:0] bits_i,
    input  logic [    Records-1:0] rearm_i,
    input  logic [       SeqW-1:0] base_i,
    output logic [   WordBits-1:0] map_data_o,
    output logic [    Records-1:0] map_free_o,
    output logic [WordPackets-1:0] map_pending_o,
    output logic [WordPackets-1:0] map_closed_o,
    output logic                   map_reserved_o,
    output logic [WordPackets-1:0] word_pending_o,
    // Walk step
    output logic [WordPackets-1:0] walk_open_o,
    output logic [WordPackets-1:0] walk_passed_o,
    output logic [       SeqW-1:0] walk_to_o,
    // Selection step
    input  logic [ WordIndexW-1:0] word_i,
    input  logic [      Words-1:0] hint_i,
    input  logic                   second_i,
    input  logic                   low_found_i,
    input  logic [    OffsetW-1:0] low_slot_i,
    input  logic [    Records-1:0] busy_i,
    output logic                   select_base_first_o,
    output logic                   select_rest_o,
    output logic [ WordIndexW-1:0] select_rest_word_o,
    output logic [ WordIndexW-1:0] select_word_o,
    output logic [WordPackets-1:0] select_low_o,
    output logic                   select_found_o,
    output logic [    RecordW-1:0] alloc_record_o,
    output logic [    WindowW-1:0] alloc_index_o
);

  logic [OffsetW-1:0] base_offset;
  logic [WordIndexW-1:0] base_word;
  logic [WordPackets-1:0] word_closed;
  logic [Words-1:0] rotated;
  logic [WordPackets-1:0] high;
  logic [OffsetW-1:0] found_slot;
  logic [WordIndexW-1:0] found_word;

  assign base_offset = base_i[OffsetW-1:0];
  assign base_word   = base_i[WindowW-1:OffsetW];

  // First set bit at or after start, in rotated order
  function automatic logic [WordIndexW-1:0] rotate_first(input logic [Words-1:0] bits,
                                                         input logic [WordIndexW-1:0] start);
    logic [2*Words-1:0] doubled;
    logic [WordIndexW-1:0] word;
    doubled = {bits, bits} >> start;
    word = '0;
    for (int index = Words - 1; index >= 0; index--) begin
      if (doubled[index]) word = WordIndexW'(index);
    end
    return word + start;
  endfunction

  // ========================================================================
  // Map update and walk target
  // ========================================================================

  always_comb begin
    code_t code;
    logic [RecordW-1:0] record;
    map_data_o = word_data_i;
    map_free_o = '0;
    map_reserved_o = 1'b0;
    for (int slot = 0; slot < WordPackets; slot++) begin
      code = word_data_i[slot*CodeW+:CodeW];
      record = RecordW'(code - CodeRecord);
      word_pending_o[slot] = (code == CodePending);
      word_closed[slot] = (code == CodeClosed);
      // A retransmission shown present closes its packet rather than
      // returning it to idle, so an older report still marking it cannot
      // make it pending again
      if (apply_i[slot]) begin
        if ((code == CodeIdle) && bits_i[slot]) begin
          map_data_o[slot*CodeW+:CodeW] = CodePending;
        end else if ((code >= CodeRecord) && rearm_i[record]) begin
          map_data_o[slot*CodeW+:CodeW] = bits_i[slot] ? CodePending : CodeClosed;
          map_free_o[record] = 1'b1;
        end
      end
      map_pending_o[slot] = (map_data_o[slot*CodeW+:CodeW] == CodePending);
      map_closed_o[slot]  = (map_data_o[slot*CodeW+:CodeW] == CodeClosed);
      if (map_data_o[slot*CodeW+:CodeW] == CodeReserved) map_reserved_o = 1'b1;
    end
    walk_open_o = ~word_closed & ~low_mask({1'b0, base_offset});
    walk_passed_o = ~walk_open_o & (walk_open_o - 1'b1) & ~low_mask({1'b0, base_offset});
    walk_to_o = (walk_open_o != '0) ? {base_i[SeqW-1:OffsetW], first_set(walk_open_o)} :
        {base_i[SeqW-1:OffsetW] + 1'b1, {OffsetW{1'b0}}};
  end

  // ========================================================================
  // Oldest pending packet and free record
  // ========================================================================

  always_comb begin
    rotated             = hint_i & ~(Words'(1) << base_word);
    select_base_first_o = hint_i[base_word];
    select_rest_o       = (rotated != '0);
    select_rest_word_o  = rotate_first(rotated, base_word);
    select_word_o       = select_base_first_o ? base_word : select_rest_word_o;
    high                = word_pending_o & ~low_mask({1'b0, base_offset});
    select_low_o        = word_pending_o & low_mask({1'b0, base_offset});
    select_found_o      = 1'b0;
    found_slot          = '0;
    found_word          = word_i;
    if ((word_i == base_word) && !second_i) begin
      if (high != '0) begin
        select_found_o = 1'b1;
        found_slot     = first_set(high);
      end else if (!select_rest_o && (select_low_o != '0)) begin
        select_found_o = 1'b1;
        found_slot     = first_set(select_low_o);
      end
    end else if (word_pending_o != '0) begin
      select_found_o = 1'b1;
      found_slot     = first_set(word_pending_o);
    end else if (low_found_i) begin
      select_found_o = 1'b1;
      found_slot     = low_slot_i;
      found_word     = base_word;
    end
    alloc_record_o = '0;
    for (int record = Records - 1; record >= 0; record--) begin
      if (!busy_i[record]) alloc_record_o = RecordW'(record);
    end
    alloc_index_o = {found_word, found_slot};
  end

endmodule
