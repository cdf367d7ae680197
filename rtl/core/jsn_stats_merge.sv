// ==========================================================================
// jsn_stats_merge.sv : event counts merged per stream and path
// ==========================================================================

module jsn_stats_merge
  import jsn_pkg::*;
#(
    parameter  int Streams    = 128,
    parameter  int Paths      = 32,
    parameter  int AmountW    = 26,
    localparam int Words      = 2 * Streams + (Paths + 1) / 2,
    localparam int AddrWidth  = $clog2(Words),
    // A word takes at most one count per source and cycle while it waits,
    // and it waits for at most every other word and the reads between them
    localparam int MaxCounts  = Words + Words / 2 + 4,
    localparam int CountW     = $clog2(MaxCounts + 1),
    localparam int DropW      = EventCountW + CountW,
    localparam int ReclaimW   = StatAmountW + CountW
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     drop_valid_i,
    input  logic [      StreamW-1:0]                 drop_stream_i,
    input  logic [  EventCountW-1:0]                 drop_count_i,
    input  logic                                     unrec_valid_i,
    input  logic [      StreamW-1:0]                 unrec_stream_i,
    input  logic                                     reclaim_valid_i,
    input  logic [      StreamW-1:0]                 reclaim_stream_i,
    input  logic [  StatAmountW-1:0]                 reclaim_amount_i,
    input  logic                                     protocol_valid_i,
    input  logic [      StreamW-1:0]                 protocol_stream_i,
    input  logic                                     decrease_valid_i,
    input  logic [        PathW-1:0]                 decrease_path_i,
    input  logic                                     read_valid_i,
    input  logic [    AddrWidth-1:0]                 read_addr_i,
    output logic [              1:0][    AmountW-1:0] read_pending_o,
    output logic                                     drain_valid_o,
    input  logic                                     drain_ready_i,
    output logic [    AddrWidth-1:0]                 drain_addr_o,
    output logic [              1:0][    AmountW-1:0] drain_amount_o,
    output logic                                     busy_o
);

  localparam int StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int PathIndexW = (Paths > 1) ? $clog2(Paths) : 1;
  localparam int StreamWords = 2 * Streams;
  localparam logic [AddrWidth-1:0] LastWord = AddrWidth'(Words - 1);

  typedef logic [1:0][AmountW-1:0] pair_t;

  if (AmountW < ReclaimW || AmountW < DropW) begin : g_width_check
    $error("jsn_stats_merge: AmountW %0d below the pending width %0d", AmountW, ReclaimW);
  end

  // ========================================================================
  // Pending counts
  // ========================================================================

  logic [   DropW-1:0] drop_q     [Streams];
  logic [  CountW-1:0] unrec_q    [Streams];
  logic [ReclaimW-1:0] reclaim_q  [Streams];
  logic [  CountW-1:0] protocol_q [Streams];
  logic [  CountW-1:0] decrease_q [Paths];

  logic [StreamIndexW-1:0] drop_stream;
  logic [StreamIndexW-1:0] unrec_stream;
  logic [StreamIndexW-1:0] reclaim_stream;
  logic [StreamIndexW-1:0] protocol_stream;
  logic [  PathIndexW-1:0] decrease_path;

  assign drop_stream     = drop_stream_i[StreamIndexW-1:0];
  assign unrec_stream    = unrec_stream_i[StreamIndexW-1:0];
  assign reclaim_stream  = reclaim_stream_i[StreamIndexW-1:0];
  assign protocol_stream = protocol_stream_i[StreamIndexW-1:0];
  assign decrease_path   = decrease_path_i[PathIndexW-1:0];

  // Word contents: stream word 2s {UNRECOVERABLE, DROPS}, 2s + 1
  // {PROTOCOL_ERRORS, EARLY_RECLAIMS}, path word 2S + q {odd path, even path}
  function automatic pair_t word_pending(logic [AddrWidth-1:0] addr);
    pair_t                   pair;
    logic [StreamIndexW-1:0] stream;
    int                      path;
    pair   = '0;
    stream = StreamIndexW'(addr >> 1);
    if (int'(addr) < StreamWords) begin
      if (addr[0]) begin
        pair[0] = AmountW'(reclaim_q[stream]);
        pair[1] = AmountW'(protocol_q[stream]);
      end else begin
        pair[0] = AmountW'(drop_q[stream]);
        pair[1] = AmountW'(unrec_q[stream]);
      end
    end else begin
      path = 2 * (int'(addr) - StreamWords);
      pair[0] = AmountW'(decrease_q[PathIndexW'(path)]);
      if (path + 1 < Paths) pair[1] = AmountW'(decrease_q[PathIndexW'(path + 1)]);
    end
    return pair;
  endfunction

  logic [Words-1:0] word_busy;

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream_busy
    assign word_busy[2*stream]   = (drop_q[stream] != '0) || (unrec_q[stream] != '0);
    assign word_busy[2*stream+1] = (reclaim_q[stream] != '0) || (protocol_q[stream] != '0);
  end

  for (genvar pair = 0; pair < (Paths + 1) / 2; pair++) begin : g_path_busy
    if (2 * pair + 1 < Paths) begin : g_two
      assign word_busy[StreamWords+pair] = (decrease_q[2*pair] != '0) ||
                                           (decrease_q[2*pair+1] != '0);
    end else begin : g_one
      assign word_busy[StreamWords+pair] = (decrease_q[2*pair] != '0);
    end
  end

  // ========================================================================
  // Drain, round robin over the busy words
  // ========================================================================

  logic [AddrWidth-1:0] next_q;
  logic [    Words-1:0] ahead;
  logic                 drain_valid;
  logic [AddrWidth-1:0] drain_addr;
  logic                 take;
  logic [StreamIndexW-1:0] take_stream;
  logic [  PathIndexW-1:0] take_path;

  // The first busy word at or after next_q, else the first busy word
  always_comb begin
    for (int word = 0; word < Words; word++) ahead[word] = word_busy[word] && (word >= int'(next_q));
    drain_valid = |word_busy;
    drain_addr  = '0;
    for (int word = Words - 1; word >= 0; word--) begin
      if (word_busy[word]) drain_addr = AddrWidth'(word);
    end
    if (|ahead) begin
      for (int word = Words - 1; word >= 0; word--) begin
        if (ahead[word]) drain_addr = AddrWidth'(word);
      end
    end
  end

  assign drain_valid_o  = drain_valid;
  assign drain_addr_o   = drain_addr;
  assign drain_amount_o = word_pending(drain_addr);
  assign take           = drain_valid && drain_ready_i;
  assign take_stream    = StreamIndexW'(drain_addr >> 1);
  assign take_path      = PathIndexW'(2 * (int'(drain_addr) - StreamWords));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (take) begin
      next_q <= (drain_addr == LastWord) ? '0 : drain_addr + 1'b1;
    end
  end

  // ========================================================================
  // Count and clear
  // ========================================================================

  logic take_stream_word;
  logic take_low;
  logic take_high;
  logic take_decrease;

  assign take_stream_word = take && (int'(drain_addr) < StreamWords);
  assign take_low         = take_stream_word && !drain_addr[0];
  assign take_high        = take_stream_word && drain_addr[0];
  assign take_decrease    = take && (int'(drain_addr) >= StreamWords);

  // A count that meets the drain of its word starts the word again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        drop_q[stream]     <= '0;
        unrec_q[stream]    <= '0;
        reclaim_q[stream]  <= '0;
        protocol_q[stream] <= '0;
      end
      for (int path = 0; path < Paths; path++) decrease_q[path] <= '0;
    end else begin
      if (take_low) begin
        drop_q[take_stream]  <= '0;
        unrec_q[take_stream] <= '0;
      end
      if (take_high) begin
        reclaim_q[take_stream]  <= '0;
        protocol_q[take_stream] <= '0;
      end
      if (take_decrease) begin
        decrease_q[take_path] <= '0;
        if (int'(take_path) + 1 < Paths) decrease_q[take_path+1'b1] <= '0;
      end

      if (drop_valid_i) begin
        drop_q[drop_stream] <= ((take_low && take_stream == drop_stream) ? '0 :
                                drop_q[drop_stream]) + DropW'(drop_count_i);
      end
      if (unrec_valid_i) begin
        unrec_q[unrec_stream] <= ((take_low && take_stream == unrec_stream) ? '0 :
                                  unrec_q[unrec_stream]) + 1'b1;
      end
      if (reclaim_valid_i) begin
        reclaim_q[reclaim_stream] <= ((take_high && take_stream == reclaim_stream) ? '0 :
                                      reclaim_q[reclaim_stream]) + ReclaimW'(reclaim_amount_i);
      end
      if (protocol_valid_i) begin
        protocol_q[protocol_stream] <= ((take_high && take_stream == protocol_stream) ? '0 :
                                        protocol_q[protocol_stream]) + 1'b1;
      end
      if (decrease_valid_i) begin
        decrease_q[decrease_path] <= ((take_decrease && (take_path == decrease_path ||
                                        take_path + 1'b1 == decrease_path)) ? '0 :
                                      decrease_q[decrease_path]) + 1'b1;
      end
    end
  end

  // ========================================================================
  // Read
  // ========================================================================

  // Reads and drains never share a cycle, so a read adds exactly the counts
  // that have not reached the RAM
  always_ff @(posedge clk) begin
    if (read_valid_i) read_pending_o <= word_pending(read_addr_i);
  end

  assign busy_o = |word_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_drain_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && read_valid_i))
  else $error("jsn_stats_merge: drain in a read cycle");

  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_valid_i |-> (DropW + 1)'(drop_q[drop_stream]) +
                                    (DropW + 1)'(drop_count_i) < (DropW + 1)'(1 << DropW))
  else $error("jsn_stats_merge: DROPS of stream %0d beyond its pending width", drop_stream);

  a_reclaim_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reclaim_valid_i |-> (ReclaimW + 1)'(reclaim_q[reclaim_stream]) +
                                       (ReclaimW + 1)'(reclaim_amount_i) <
                                       (ReclaimW + 1)'(1 << ReclaimW))
  else $error("jsn_stats_merge: EARLY_RECLAIMS of stream %0d beyond its width", reclaim_stream);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!unrec_valid_i || unrec_q[unrec_stream] != '1) &&
                   (!protocol_valid_i || protocol_q[protocol_stream] != '1) &&
                   (!decrease_valid_i || decrease_q[decrease_path] != '1))
  else $error("jsn_stats_merge: a pending count at its limit");

  a_stream_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!drop_valid_i || int'(drop_stream_i) < Streams) &&
                   (!unrec_valid_i || int'(unrec_stream_i) < Streams) &&
                   (!reclaim_valid_i || int'(reclaim_stream_i) < Streams) &&
                   (!protocol_valid_i || int'(protocol_stream_i) < Streams) &&
                   (!decrease_valid_i || int'(decrease_path_i) < Paths))
  else $error("jsn_stats_merge: stream or path out of range");

  // Longest time a word stayed busy, in clock edges, for the testbench. The
  // unit stays clocked while a word is busy.
  longint unsigned edge_count;
  longint unsigned busy_since[Words];
  longint unsigned wait_seen;

  always_ff @(posedge clk) edge_count <= edge_count + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_seen <= 0;
    end else if (take && edge_count - busy_since[drain_addr] > wait_seen) begin
      wait_seen <= edge_count - busy_since[drain_addr];
    end
  end

  for (genvar word = 0; word < Words; word++) begin : g_busy_since
    always_ff @(posedge clk) begin
      if (!word_busy[word] || (take && drain_addr == AddrWidth'(word))) busy_since[word] <= edge_count;
    end
  end

  a_word_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> edge_count - busy_since[drain_addr] <= longint'(MaxCounts))
  else $error("jsn_stats_merge: word %0d waited beyond %0d edges", drain_addr, MaxCounts);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
