// ==========================================================================
// jsn_pacer_pkg.sv : pacer formats, states and internal records
// ==========================================================================

package jsn_pacer_pkg;

  import jsn_pkg::*;

  // ------------------------------------------------------------------------
  // Number formats
  // ------------------------------------------------------------------------

  localparam int unsigned FracW = 24;
  localparam int unsigned IdealIntW = 40;
  localparam int unsigned IdealW = IdealIntW + FracW;
  localparam int unsigned RecipW = 48;
  localparam int unsigned FrameW = LenW;
  localparam int unsigned ProductW = FrameW + RecipW;
  localparam int unsigned CountW = 17;
  localparam int unsigned LeadW = 16;
  localparam int unsigned KeyW = 24;

  // Parity frames and ideal-time corrections
  localparam int unsigned ParityExtra = 16;
  localparam int unsigned MinAdvance = 64;
  localparam int unsigned CorrectW = 18;
  localparam int unsigned ExcessW = LenW + RW;

  // Two-path accumulator, signed, saturating at +-2^47
  localparam int unsigned SplitW = 49;
  localparam int unsigned SplitProductW = LenW + RateW;

  // ------------------------------------------------------------------------
  // Timing wheel
  // ------------------------------------------------------------------------

  localparam int unsigned BucketShift = 4;
  localparam int unsigned BucketW = IdealIntW - BucketShift;
  localparam int unsigned SpanW = 16;
  localparam int unsigned FrameBucketW = 5;

  // ------------------------------------------------------------------------
  // Departures and fetch-ahead
  // ------------------------------------------------------------------------

  localparam int unsigned SlotTolerance = 260;
  localparam int unsigned FetchFrames = 8;
  // The frame on the wire keeps its read-engine entry until its last beat,
  // so one entry of the read engine's eight stays free for it.
  localparam int unsigned FetchLimit = FetchFrames - 1;
  localparam int unsigned FetchIndexW = $clog2(FetchFrames);
  localparam int unsigned FetchCountW = $clog2(FetchFrames + 1);
  localparam int unsigned FetchBytesW = 16;
  localparam int unsigned ReserveW = LenW + 2;

  // A port picks its next frame only once the rest of the frame on its wire
  // and the frames it has fetched ahead last at most PickAhead cycles, so
  // that the pick sees the streams released in the meantime. It covers the
  // read engine's time from a pick to a 2 KB frame ready to start.
  localparam int unsigned PickAhead = 192;

  // Cycles from a departure charge until it shows in the path tokens. The
  // path rate unit takes six, and the rest is margin.
  localparam int unsigned ChargeDelay = 8;

  // ------------------------------------------------------------------------
  // States and records
  // ------------------------------------------------------------------------

  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StStart  = 3'd1,
    StWheel  = 3'd2,
    StReady  = 3'd3,
    StFlight = 3'd4,
    StSched  = 3'd5,
    StHold   = 3'd6
  } stream_state_e;

  typedef enum logic [2:0] {
    SchedDesc    = 3'd0,
    SchedKeep    = 3'd1,
    SchedPlace   = 3'd2,
    SchedRequeue = 3'd3,
    SchedCredit  = 3'd4
  } sched_kind_e;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [BucketW-1:0] tag;
    logic [KeyW-1:0]    key;
    logic [PortW-1:0]   port;
  } wheel_insert_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [FrameW-1:0]  max_frame;
    logic [PortW-1:0]   port;
    logic               fresh;
  } start_req_t;

  typedef struct packed {
    logic [StreamW-1:0]      stream;
    logic [PortW-1:0]        port;
    logic [FrameBucketW-1:0] frame_buckets;
    logic [SpanW-1:0]        gap_buckets;
  } place_req_t;

  // Frame bytes of a mode: Ethernet to UDP plus the application header
  function automatic logic [FrameW-1:0] header_bytes(input logic ipv6, input logic vlan);
    logic [FrameW-1:0] bytes;
    bytes = FrameW'(42 + AppHeaderBytes);
    if (vlan) bytes = bytes + FrameW'(4);
    if (ipv6) bytes = bytes + FrameW'(20);
    return bytes;
  endfunction

  function automatic logic [FrameW-1:0] max_frame_bytes(input logic [SegUnitsW-1:0] segment,
                                                        input logic ipv6, input logic vlan);
    return FrameW'({segment, 6'b0}) + header_bytes(ipv6, vlan);
  endfunction

  // Bytes a parity frame is paced and charged at until its true length is known
  function automatic logic [FrameW-1:0] parity_frame_bytes(input logic [SegUnitsW-1:0] segment,
                                                           input logic ipv6, input logic vlan);
    return max_frame_bytes(segment, ipv6, vlan) + FrameW'(ParityExtra);
  endfunction

endpackage
