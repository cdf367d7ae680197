// ==========================================================================
// jsn_bufmgr_pkg.sv : buffer manager table layout and arithmetic
// ==========================================================================

package jsn_bufmgr_pkg;

  import jsn_pkg::*;

  // ------------------------------------------------------------------------
  // Sizes
  // ------------------------------------------------------------------------

  // The age scan issues at least once in every ScanGap cycles, and a
  // request of a lower class that has waited PromoteWait cycles goes first.
  // AckWait holds while every mode commit and status read comes RegisterGap
  // cycles or more after the issue of the one before.
  localparam int unsigned ScanGap = 4;
  localparam int unsigned RegisterWait = 32;
  localparam int unsigned RegisterGap = 5;
  localparam int unsigned AckWait = 40;
  localparam int unsigned ScanWaitW = $clog2(ScanGap);
  localparam int unsigned PromoteWait = 15;
  localparam int unsigned PromoteWaitW = $clog2(PromoteWait + 1);
  localparam int unsigned CheckpointIdxW = 3;
  localparam int unsigned MaxCheckpoints = 7;
  localparam int unsigned QuantumW = RetentionW - 2;
  localparam int unsigned BaseW = AxiAddrW - 6;
  localparam int unsigned SlotIndexW = 16;

  // Commits still to discard after a rewind, fewer than the largest ring
  localparam int unsigned DiscardW = SlotIndexW;

  // ------------------------------------------------------------------------
  // Operations
  // ------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OpNone   = 4'd0,
    OpCommit = 4'd1,
    OpAck    = 4'd2,
    OpGrant  = 4'd3,
    OpRetx   = 4'd4,
    OpAlloc  = 4'd5,
    OpMode   = 4'd6,
    OpStatus = 4'd7,
    OpScan   = 4'd8,
    OpProbe  = 4'd9,
    OpSeq    = 4'd10,
    OpParity = 4'd11,
    OpClose  = 4'd12
  } op_e;

  typedef struct packed {
    op_e                  op;
    logic [StreamW-1:0]   stream;
    logic [PortW-1:0]     port;
    logic [PathW-1:0]     path;
    logic [SeqW-1:0]      value;
    logic [SeqW-1:0]      base;
    logic [DeadlineW-1:0] deadline;
    logic [SlotW-1:0]     slot;
    logic                 write_error;
    mode_t                mode;
    logic [ReadTagW-1:0]  tag;
    logic [TickW-1:0]     now;
    logic                 path_slot;
    logic [1:0]           close_mask;
  } op_t;

  // ------------------------------------------------------------------------
  // Per-stream table
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [SlotW-1:0] send;
    logic [TickW-1:0] tick;
  } checkpoint_t;

  // A write error of a live packet sets head back to its slot and leaves
  // the packets allocated after it to be discarded at their commits. The
  // watch bit marks the commit slot as one that failed.
  typedef struct packed {
    logic [SeqW-1:0]           number;
    logic [DiscardW-1:0]       discard;
    logic                      watch;
    logic [SeqW-1:0]           window_base;
    logic [CheckpointIdxW-1:0] checkpoint_head;
    logic [CheckpointIdxW-1:0] checkpoint_count;
    mode_t                     mode;
    logic [SeqW-1:0]           ack_point;
    logic [SeqW-1:0]           next_seq;
    logic [SlotW-1:0]          tail;
    logic [SlotW-1:0]          send;
    logic [SlotW-1:0]          commit;
    logic [SlotW-1:0]          head;
  } pointers_t;

  // Field groups of pointers_t, each written only when it changes
  typedef struct packed {
    logic number;
    logic rewind;
    logic window_base;
    logic checkpoint_ptrs;
    logic mode;
    logic ack_point;
    logic next_seq;
    logic tail;
    logic send;
    logic commit;
    logic head;
  } pointer_groups_t;

  // ------------------------------------------------------------------------
  // Parity groups
  // ------------------------------------------------------------------------

  localparam int unsigned PathSlots = 2;
  localparam int unsigned MembersW  = GroupIndexW;

  // Group of one path slot. The fields stay after the close until the
  // parity frames have been granted.
  typedef struct packed {
    logic [GroupW-1:0]   number;
    logic [MembersW-1:0] members;
    logic [SeqW-1:0]     first_seq;
    logic [KW-1:0]       k;
    logic [RW-1:0]       r;
    logic [CtxW-1:0]     ctx;
    logic [PathW-1:0]    path;
    logic [RW-1:0]       owed;
  } group_slot_t;

  typedef struct packed {
    group_slot_t [PathSlots-1:0] slot;
    logic [GroupW-1:0]           last_number;
  } group_word_t;

  // Group fields of a granted data or parity frame
  typedef struct packed {
    logic [GroupW-1:0]      number;
    logic [GroupIndexW-1:0] index;
    logic                   last;
    logic                   slot;
    logic [KW-1:0]          k;
    logic [RW-1:0]          r;
    logic [CtxW-1:0]        ctx;
    logic [GroupIndexW-1:0] sent;
    logic [PathW-1:0]       path;
  } member_t;

  // ------------------------------------------------------------------------
  // Ring configuration
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [QuantumW-1:0]   quantum;
    logic [RetentionW-1:0] retention;
    logic [StrideW-1:0]    stride;
    logic [SlotsLog2W-1:0] slots_log2;
    logic [BaseW-1:0]      base;
  } ring_cfg_t;

  localparam ring_cfg_t RingCfgReset = '{
      quantum: '0,
      retention: '0,
      stride: StrideW'(129),
      slots_log2: '0,
      base: '0
  };

  // ------------------------------------------------------------------------
  // Operation result
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic             alloc_done;
    logic             commit_done;
    logic             commit_dropped;
    logic             commit_stop;
    grant_status_e    status;
    logic             read_valid;
    logic [SlotW-1:0] slot;
    logic [SeqW-1:0]  seq;
    logic             event_valid;
    event_kind_e      event_kind;
    logic [SeqW-1:0]  event_number;
    logic [EventCountW-1:0] event_count;
    logic             note_valid;
    logic             note_dropped;
    logic             count_granted;
    logic             count_drop;
    logic             early;
    logic             age_release;
    logic             active;
  } op_result_t;

  // ------------------------------------------------------------------------
  // Serial-number comparison (RFC 1982 style, 32 bits)
  // ------------------------------------------------------------------------

  // a is before b when b - a is positive as a signed 32-bit value
  function automatic logic serial_before(input logic [SeqW-1:0] a, input logic [SeqW-1:0] b);
    logic [SeqW-1:0] difference;
    difference = a - b;
    return difference[SeqW-1];
  endfunction

  function automatic logic serial_after(input logic [SeqW-1:0] a, input logic [SeqW-1:0] b);
    return serial_before(b, a);
  endfunction

  // Age checkpoint spacing, slightly under a quarter of the retention time
  function automatic logic [QuantumW-1:0] retention_quantum(input logic [RetentionW-1:0] retention);
    return QuantumW'(retention >> 2) - QuantumW'(retention >> 6);
  endfunction

  // Checkpoint queue position of a sum below three times the queue length
  function automatic logic [CheckpointIdxW-1:0] queue_position(
      input logic [CheckpointIdxW+1:0] index, input logic [CheckpointIdxW+1:0] entries);
    logic [CheckpointIdxW+1:0] position;
    position = index;
    if (position >= entries) position = position - entries;
    if (position >= entries) position = position - entries;
    return position[CheckpointIdxW-1:0];
  endfunction

  function automatic logic [SlotW-1:0] ring_slots(input logic [SlotsLog2W-1:0] slots_log2);
    return SlotW'(1) << slots_log2;
  endfunction

endpackage
