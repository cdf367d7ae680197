// ==========================================================================
// jsn_bufmgr_arb.sv : operation arbiter and age scan scheduler
// ==========================================================================

module jsn_bufmgr_arb
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 128,
    localparam int unsigned IndexW      = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tick_i,
    // Requests
    input  logic               commit_valid_i,
    input  logic [StreamW-1:0] commit_stream_i,
    input  logic               ack_valid_i,
    input  logic [StreamW-1:0] ack_stream_i,
    input  logic               grant_valid_i,
    input  logic [StreamW-1:0] grant_stream_i,
    input  logic               retx_valid_i,
    input  logic [StreamW-1:0] retx_stream_i,
    input  logic               alloc_valid_i,
    input  logic [StreamW-1:0] alloc_stream_i,
    input  logic               mode_valid_i,
    input  logic [StreamW-1:0] mode_stream_i,
    input  logic               status_valid_i,
    input  logic [StreamW-1:0] status_stream_i,
    input  logic               seq_valid_i,
    input  logic [StreamW-1:0] seq_stream_i,
    input  logic               close_valid_i,
    input  logic [StreamW-1:0] close_stream_i,
    input  logic               read_free_i,
    // Streams in stages 1 to 3
    input  logic               stage1_valid_i,
    input  logic [StreamW-1:0] stage1_stream_i,
    input  logic               stage2_valid_i,
    input  logic [StreamW-1:0] stage2_stream_i,
    input  logic               stage3_valid_i,
    input  logic [StreamW-1:0] stage3_stream_i,
    // Scan eligibility from the table write
    input  logic               active_valid_i,
    input  logic [ IndexW-1:0] active_stream_i,
    input  logic               active_i,
    // Issue
    output logic               issue_valid_o,
    output op_e                issue_op_o,
    output logic [StreamW-1:0] issue_stream_o,
    // Scan or priority state that moves at the next edge
    output logic               busy_o
);

  localparam int unsigned Streams = NUM_STREAMS;
  localparam int unsigned TreeWidth = 1 << IndexW;

  logic [  Streams-1:0] active_q;
  logic [  Streams-1:0] visited_q;
  logic [  Streams-1:0] visited;
  logic [  Streams-1:0] candidates;
  logic [  Streams-1:0] candidates_ahead;
  logic [   IndexW-1:0] pointer_q;
  logic                 target_valid_q;
  logic [   IndexW-1:0] target_q;
  logic [ScanWaitW-1:0] wait_q;
  logic                 next_found;
  logic [   IndexW-1:0] next_index;
  logic                 ahead_found;
  logic [   IndexW-1:0] ahead_index;
  logic                 any_found;
  logic [   IndexW-1:0] any_index;
  logic                 target_load;
  logic [  StreamW-1:0] scan_stream;
  logic                 scan_due;
  logic                 scan_issue;
  logic                 scanning;

  logic                 commit_go;
  logic                 ack_go;
  logic                 grant_go;
  logic                 retx_go;
  logic                 alloc_go;
  logic                 mode_go;
  logic                 status_go;
  logic                 seq_go;
  logic                 close_go;
  logic                 scan_go;
  logic                 bubble_q;

  // Starvation guard for the ACK point and the classes below the grant
  typedef enum int unsigned {
    LowRetx  = 0,
    LowAlloc = 1,
    LowAck   = 2
  } low_class_e;

  localparam int unsigned LowClasses = 3;

  logic [  LowClasses-1:0] low_valid;
  logic [  LowClasses-1:0] low_go;
  logic [  LowClasses-1:0] low_issued;
  logic [  LowClasses-1:0] promoted;
  logic [PromoteWaitW-1:0] low_wait_q   [LowClasses];
  logic                    ack_promoted;

  // The stages from the address to the operation hold their stream. An
  // issue for a stream in the write stage reads the table one cycle later,
  // after the write.
  function automatic logic busy(input logic [StreamW-1:0] stream);
    return (stage1_valid_i && (stage1_stream_i == stream)) ||
        (stage2_valid_i && (stage2_stream_i == stream)) ||
        (stage3_valid_i && (stage3_stream_i == stream));
  endfunction

  // A waiting register request keeps every other request off its stream
  function automatic logic reserved(input logic [StreamW-1:0] stream);
    return (seq_valid_i && (seq_stream_i == stream)) ||
        (mode_valid_i && (mode_stream_i == stream)) ||
        (status_valid_i && (status_stream_i == stream));
  endfunction

  // A promoted ACK point keeps register requests and the scan off its stream
  function automatic logic ack_held(input logic [StreamW-1:0] stream);
    return ack_promoted && ack_valid_i && (ack_stream_i == stream);
  endfunction

  // Lowest set bit as a balanced tree, so the depth grows with log2 of
  // the stream count
  function automatic logic [IndexW:0] lowest_set(input logic [Streams-1:0] bits);
    logic [TreeWidth-1:0] found;
    logic [   IndexW-1:0] index [TreeWidth];
    for (int leaf = 0; leaf < TreeWidth; leaf++) begin
      found[leaf] = (leaf < Streams) ? bits[leaf] : 1'b0;
      index[leaf] = IndexW'(leaf);
    end
    for (int level = 0; level < IndexW; level++) begin
      for (int node = 0; node < (TreeWidth >> (level + 1)); node++) begin
        if (!found[node<<(level+1)]) begin
          index[node<<(level+1)] = index[(node<<(level+1))+(1<<level)];
        end
        found[node<<(level+1)] = found[node<<(level+1)] || found[(node<<(level+1))+(1<<level)];
      end
    end
    return {found[0], index[0]};
  endfunction

  // ========================================================================
  // Age scan
  // ========================================================================

  // The tick pulse comes in the first cycle of a new tick value, so visits
  // made before it are forgotten and every active stream is due again.
  assign visited = tick_i ? '0 : visited_q;

  // The target is held until it is visited, so a due scan never moves to
  // another stream that is busy. The next target is found while the
  // current one issues, searching round robin after it.
  assign candidates       = active_q & ~visited &
                            ~((target_valid_q ? Streams'(1) : Streams'(0)) << target_q);
  assign candidates_ahead = candidates & ~((Streams'(1) << pointer_q) - Streams'(1));

  assign {ahead_found, ahead_index} = lowest_set(candidates_ahead);
  assign {any_found, any_index} = lowest_set(candidates);
  assign next_found = any_found;
  assign next_index = ahead_found ? ahead_index : any_index;

  assign target_load = !target_valid_q || scan_issue;
  assign scanning = active_q != '0;
  assign scan_stream = StreamW'(target_q);

  // The scan takes the first place after ScanGap - 1 cycles without a
  // visit, which bounds the time to visit every active stream under load
  assign scan_due = wait_q == ScanWaitW'(ScanGap - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      visited_q      <= '0;
      pointer_q      <= '0;
      target_valid_q <= 1'b0;
      target_q       <= '0;
      wait_q         <= '0;
    end else begin
      // The visits are also forgotten once no stream is scanned, because
      // the ticks that would clear them then leave the gate closed
      if (tick_i || !scanning) visited_q <= '0;
      if (scan_issue) visited_q[target_q] <= 1'b1;

      if (target_load) begin
        target_valid_q <= next_found;
        if (next_found) begin
          target_q  <= next_index;
          pointer_q <= (32'(next_index) == Streams - 1) ? '0 : next_index + 1'b1;
        end
      end

      if (active_valid_i) active_q[active_stream_i] <= active_i;

      if (scan_issue || !target_valid_q) wait_q <= '0;
      else if (!scan_due) wait_q <= wait_q + 1'b1;
    end
  end

  // ========================================================================
  // Fixed priority
  // ========================================================================

  // A mode commit or a timeout close can close two groups, whose pulses
  // leave in two cycles. Nothing is issued in the cycle after it, so the
  // second pulse never meets the close of the next operation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q <= 1'b0;
    end else begin
      bubble_q <= issue_valid_o && ((issue_op_o == OpMode) || (issue_op_o == OpClose));
    end
  end

  // Register requests go in the order NEXT_SEQ write, mode commit, status
  // read when they meet on one stream
  always_comb begin
    commit_go = commit_valid_i && !busy(commit_stream_i) && !reserved(commit_stream_i);
    ack_go = ack_valid_i && !busy(ack_stream_i) && !reserved(ack_stream_i);
    grant_go = grant_valid_i && read_free_i && !busy(grant_stream_i) && !reserved(grant_stream_i);
    retx_go = retx_valid_i && read_free_i && !busy(retx_stream_i) && !reserved(retx_stream_i);
    alloc_go = alloc_valid_i && !busy(alloc_stream_i) && !reserved(alloc_stream_i);
    seq_go = seq_valid_i && !busy(seq_stream_i) && !ack_held(seq_stream_i);
    mode_go = mode_valid_i && !busy(mode_stream_i) && !ack_held(mode_stream_i) &&
        !(seq_valid_i && (seq_stream_i == mode_stream_i));
    status_go = status_valid_i && !busy(status_stream_i) && !ack_held(status_stream_i) &&
        !(seq_valid_i && (seq_stream_i == status_stream_i)) &&
        !(mode_valid_i && (mode_stream_i == status_stream_i));
    // The idle cycle after a close could take the first free cycle of the
    // stream of a promoted ACK point, so closes wait for it
    close_go = close_valid_i && !busy(close_stream_i) && !reserved(close_stream_i) &&
        !(ack_promoted && ack_valid_i);
    scan_go = target_valid_q && !busy(scan_stream) && !reserved(scan_stream) &&
        !ack_held(scan_stream);

    low_valid[LowRetx] = retx_valid_i && read_free_i;
    low_valid[LowAlloc] = alloc_valid_i;
    low_valid[LowAck] = ack_valid_i;
    low_go[LowRetx] = retx_go;
    low_go[LowAlloc] = alloc_go;
    low_go[LowAck] = ack_go;
    for (int class_index = 0; class_index < LowClasses; class_index++) begin
      promoted[class_index] = low_go[class_index] &&
          (low_wait_q[class_index] == PromoteWaitW'(PromoteWait));
    end
    // A promoted ACK point ignores the register requests of its stream
    promoted[LowAck] = ack_promoted && ack_valid_i && !busy(ack_stream_i);

    issue_valid_o    = 1'b1;
    issue_op_o       = OpNone;
    issue_stream_o   = '0;
    if (scan_go && scan_due) begin
      issue_op_o     = OpScan;
      issue_stream_o = scan_stream;
    end else if (seq_go) begin
      issue_op_o     = OpSeq;
      issue_stream_o = seq_stream_i;
    end else if (mode_go) begin
      issue_op_o     = OpMode;
      issue_stream_o = mode_stream_i;
    end else if (status_go) begin
      issue_op_o     = OpStatus;
      issue_stream_o = status_stream_i;
    end else if (promoted[LowAck]) begin
      issue_op_o     = OpAck;
      issue_stream_o = ack_stream_i;
    end else if (close_go) begin
      issue_op_o     = OpClose;
      issue_stream_o = close_stream_i;
    end else if (promoted[LowRetx]) begin
      issue_op_o     = OpRetx;
      issue_stream_o = retx_stream_i;
    end else if (promoted[LowAlloc]) begin
      issue_op_o     = OpAlloc;
      issue_stream_o = alloc_stream_i;
    end else if (commit_go) begin
      issue_op_o     = OpCommit;
      issue_stream_o = commit_stream_i;
    end else if (ack_go) begin
      issue_op_o     = OpAck;
      issue_stream_o = ack_stream_i;
    end else if (grant_go) begin
      issue_op_o     = OpGrant;
      issue_stream_o = grant_stream_i;
    end else if (retx_go) begin
      issue_op_o     = OpRetx;
      issue_stream_o = retx_stream_i;
    end else if (alloc_go) begin
      issue_op_o     = OpAlloc;
      issue_stream_o = alloc_stream_i;
    end else if (scan_go) begin
      issue_op_o     = OpScan;
      issue_stream_o = scan_stream;
    end else begin
      issue_valid_o = 1'b0;
    end
    if (bubble_q) begin
      issue_valid_o  = 1'b0;
      issue_op_o     = OpNone;
      issue_stream_o = '0;
    end
  end

  assign scan_issue = issue_valid_o && (issue_op_o == OpScan);

  assign low_issued[LowRetx] = issue_valid_o && (issue_op_o == OpRetx);
  assign low_issued[LowAlloc] = issue_valid_o && (issue_op_o == OpAlloc);
  assign low_issued[LowAck] = issue_valid_o && (issue_op_o == OpAck);

  // A waiting request of a lower class gains the first place after
  // PromoteWait cycles, so a stream of higher requests on the same stream
  // cannot hold it off for good. A promoted ACK point also holds the
  // register requests and the scan of its stream, which together could
  // otherwise take every cycle in which the stream is free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < LowClasses; class_index++) begin
        low_wait_q[class_index] <= '0;
      end
    end else begin
      for (int class_index = 0; class_index < LowClasses; class_index++) begin
        if (!low_valid[class_index] || low_issued[class_index]) begin
          low_wait_q[class_index] <= '0;
        end else if (low_wait_q[class_index] != PromoteWaitW'(PromoteWait)) begin
          low_wait_q[class_index] <= low_wait_q[class_index] + 1'b1;
        end
      end
    end
  end

  assign ack_promoted = low_wait_q[LowAck] == PromoteWaitW'(PromoteWait);

  // ========================================================================
  // Activity
  // ========================================================================

  // A tick needs an edge only while a stream is scanned. Between ticks the
  // scan moves while it holds a target or has a stream left to visit, and
  // the visits of the last scanned stream are cleared after it.
  assign busy_o = (tick_i && scanning) || (!scanning && (visited_q != '0)) || target_valid_q ||
      next_found || (wait_q != '0) || bubble_q || (low_wait_q[LowRetx] != '0) ||
      (low_wait_q[LowAlloc] != '0) || (low_wait_q[LowAck] != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_issue_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_o |-> !busy(issue_stream_o))
  else $error("jsn_bufmgr_arb: stream %0d issued while in the pipeline", issue_stream_o);

  a_bubble_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bubble_q |-> !issue_valid_o)
  else $error("jsn_bufmgr_arb: issue in the cycle after a mode commit or close");

  a_issue_stream_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid_o |-> 32'(issue_stream_o) < Streams)
  else $error("jsn_bufmgr_arb: stream %0d beyond the stream count", issue_stream_o);

  a_scan_gap :
  assert property (@(posedge clk) disable iff (!rst_n) scan_due && scan_go && !bubble_q |-> scan_issue)
  else $error("jsn_bufmgr_arb: scan due but not issued");

  // A promoted ACK point goes in the first cycle its stream is free that no
  // due scan, register request or idle cycle takes, and holds off the
  // register requests and the scan of its stream
  logic ack_stream_free;
  logic ack_first_place;

  assign ack_stream_free = !busy(ack_stream_i);
  assign ack_first_place = ack_promoted && ack_valid_i && ack_stream_free && !bubble_q &&
      !(scan_go && scan_due) && !seq_go && !mode_go && !status_go;

  a_ack_promoted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_first_place |-> issue_valid_o && (issue_op_o == OpAck))
  else $error("jsn_bufmgr_arb: promoted ACK point of stream %0d not issued", ack_stream_i);

  a_ack_holds_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_promoted && ack_valid_i && issue_valid_o &&
                   (issue_op_o inside {OpSeq, OpMode, OpStatus, OpScan}) |->
                   issue_stream_o != ack_stream_i)
  else $error("jsn_bufmgr_arb: stream %0d of a promoted ACK point issued", ack_stream_i);

  // An ACK point is issued within AckWait cycles while every mode commit and
  // status read comes RegisterGap cycles or more after the issue of the
  // mode commit or status read before it
  int unsigned register_since;
  int unsigned ack_wait_count;
  logic        mode_waiting_q;
  logic        status_waiting_q;
  logic        ack_spaced_q;
  logic        traffic_close;

  assign traffic_close = register_since < RegisterGap &&
      ((mode_valid_i && !mode_waiting_q) || (status_valid_i && !status_waiting_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      register_since   <= RegisterGap;
      ack_wait_count   <= 0;
      mode_waiting_q   <= 1'b0;
      status_waiting_q <= 1'b0;
      ack_spaced_q     <= 1'b1;
    end else begin
      if (issue_valid_o && (issue_op_o inside {OpMode, OpStatus})) register_since <= 1;
      else if (register_since < RegisterGap) register_since <= register_since + 1;
      mode_waiting_q   <= mode_valid_i && !(issue_valid_o && (issue_op_o == OpMode));
      status_waiting_q <= status_valid_i && !(issue_valid_o && (issue_op_o == OpStatus));
      if (!ack_valid_i || low_issued[LowAck]) begin
        ack_wait_count <= 0;
        ack_spaced_q   <= 1'b1;
      end else begin
        ack_wait_count <= ack_wait_count + 1;
        if (traffic_close) ack_spaced_q <= 1'b0;
      end
    end
  end

  a_ack_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid_i && ack_spaced_q && !traffic_close |-> ack_wait_count < AckWait)
  else
    $error(
        "jsn_bufmgr_arb: ACK point of stream %0d waiting for %0d cycles",
        ack_stream_i,
        ack_wait_count
    );

  // A held target is visited within ScanGap cycles, plus three while its
  // stream is in the pipeline. Cycles in which a register request or a
  // promoted ACK point holds the target stream are not counted, and its
  // pass through the pipeline adds three more. The idle cycle after a mode commit or a timeout close
  // is not counted either.
  int unsigned scan_wait_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_wait_count <= 0;
    else if (scan_issue || !target_valid_q) scan_wait_count <= 0;
    else if (!reserved(scan_stream) && !ack_held(scan_stream) && !bubble_q)
      scan_wait_count <= scan_wait_count + 1;
  end

  a_scan_interval :
  assert property (@(posedge clk) disable iff (!rst_n) scan_wait_count <= ScanGap + 5)
  else $error("jsn_bufmgr_arb: no scan visit for %0d cycles", scan_wait_count);

  // Register requests are issued within RegisterWait cycles
  int unsigned mode_wait_count;
  int unsigned status_wait_count;
  int unsigned seq_wait_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wait_count   <= 0;
      status_wait_count <= 0;
      seq_wait_count    <= 0;
    end else begin
      mode_wait_count <= (mode_valid_i && !(issue_valid_o && (issue_op_o == OpMode))) ?
          mode_wait_count + 1 : 0;
      status_wait_count <= (status_valid_i && !(issue_valid_o && (issue_op_o == OpStatus))) ?
          status_wait_count + 1 : 0;
      seq_wait_count <= (seq_valid_i && !(issue_valid_o && (issue_op_o == OpSeq))) ?
          seq_wait_count + 1 : 0;
    end
  end

  a_register_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (mode_wait_count < RegisterWait) && (status_wait_count < RegisterWait) &&
                   (seq_wait_count < RegisterWait))
  else
    $error(
        "jsn_bufmgr_arb: register request waiting, mode %0d status %0d NEXT_SEQ %0d cycles",
        mode_wait_count,
        status_wait_count,
        seq_wait_count
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
