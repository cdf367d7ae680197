// ==========================================================================
// jsn_retx_pkg.sv : retransmit window layout and serial arithmetic
// ==========================================================================

package jsn_retx_pkg;

  import jsn_pkg::*;

  // ------------------------------------------------------------------------
  // Window layout
  // ------------------------------------------------------------------------

  localparam int unsigned WindowPackets = 1024;
  localparam int unsigned WindowW = 10;
  localparam int unsigned WordPackets = 64;
  localparam int unsigned OffsetW = 6;
  localparam int unsigned Words = WindowPackets / WordPackets;
  localparam int unsigned WordIndexW = 4;
  localparam int unsigned CodeW = 4;
  localparam int unsigned WordBits = WordPackets * CodeW;
  localparam int unsigned MapWords = LossMapBits / WordPackets + 1;
  localparam int unsigned MaxRecords = 12;
  localparam int unsigned RecordTimeW = 32;
  localparam int unsigned RecordBits = RecordTimeW + WindowW + PathW + 1;
  localparam int unsigned IntervalW = 24;

  // ------------------------------------------------------------------------
  // Packet state codes
  // ------------------------------------------------------------------------

  typedef logic [CodeW-1:0] code_t;

  // Codes from CodeRecord up are retransmitted, record = code - CodeRecord
  localparam code_t CodeIdle = 4'd0;
  localparam code_t CodePending = 4'd1;
  localparam code_t CodeClosed = 4'd2;
  localparam code_t CodeReserved = 4'd3;
  localparam code_t CodeRecord = 4'd4;

  // ------------------------------------------------------------------------
  // Window engine steps
  // ------------------------------------------------------------------------

  typedef enum logic [3:0] {
    StIdle,
    StReport,
    StZero,
    StNext,
    StWalk,
    StMap,
    StSelect,
    StFetch,
    StLoad
  } window_state_e;

  // ------------------------------------------------------------------------
  // Serial arithmetic
  // ------------------------------------------------------------------------

  // a comes before b in serial-number order
  function automatic logic seq_before(input logic [SeqW-1:0] a, input logic [SeqW-1:0] b);
    logic [SeqW-1:0] difference;
    difference = a - b;
    return difference[SeqW-1];
  endfunction

  // In-window sequence number of a window index. The index is the low part
  // of the number, and the high part is the base's, one more when the index
  // lies below the base's own index. This keeps an adder off the path from
  // the window RAM to the check request.
  function automatic logic [SeqW-1:0] window_seq(input logic [SeqW-1:0] base,
                                                 input logic [WindowW-1:0] index);
    logic [SeqW-WindowW-1:0] high;
    high = base[SeqW-1:WindowW];
    if (index < base[WindowW-1:0]) high = high + 1'b1;
    return {high, index};
  endfunction

  // Echo later than a departure time: 0 < echo - departure < 2^31
  function automatic logic echo_later(input logic [31:0] echo, input logic [31:0] departure);
    logic [31:0] difference;
    difference = echo - departure;
    return (difference != '0) && !difference[31];
  endfunction

  // Headers with the application header, in bytes
  function automatic logic [LenW-1:0] header_bytes(input ip_version_e ip_version, input logic vlan);
    logic [LenW-1:0] bytes;
    bytes = (ip_version == IpV6) ? LenW'(94) : LenW'(74);
    if (vlan) bytes = bytes + LenW'(4);
    return bytes;
  endfunction

  // Slots below count set, count from 0 to 64
  function automatic logic [WordPackets-1:0] low_mask(input logic [OffsetW:0] count);
    logic [WordPackets-1:0] mask;
    for (int slot = 0; slot < WordPackets; slot++) mask[slot] = (slot < int'(count));
    return mask;
  endfunction

  // Every slot of a word to the four bits of its code
  function automatic logic [WordBits-1:0] code_mask(input logic [WordPackets-1:0] slots);
    logic [WordBits-1:0] mask;
    for (int slot = 0; slot < WordPackets; slot++) mask[CodeW*slot+:CodeW] = {CodeW{slots[slot]}};
    return mask;
  endfunction

  // Lowest set bit, 0 when none is set. The bit is isolated and its
  // position ORed together, to avoid a chain of multiplexers 64 deep.
  function automatic logic [OffsetW-1:0] first_set(input logic [WordPackets-1:0] slots);
    logic [WordPackets-1:0] lowest;
    logic [OffsetW-1:0] index;
    lowest = slots & ~(slots - 1'b1);
    index  = '0;
    for (int slot = 0; slot < WordPackets; slot++) begin
      index = index | ({OffsetW{lowest[slot]}} & OffsetW'(slot));
    end
    return index;
  endfunction

endpackage
