// ==========================================================================
// jsn_bufmgr_out.sv : buffer manager responses, notes and counts
// ==========================================================================

module jsn_bufmgr_out
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter type alloc_rsp_t     = jsn_pkg::alloc_rsp_t,
    parameter type commit_rsp_t    = jsn_pkg::commit_rsp_t,
    parameter type grant_rsp_t     = jsn_pkg::grant_rsp_t,
    parameter type frame_req_t     = jsn_pkg::frame_req_t,
    parameter type stream_state_t  = jsn_pkg::stream_state_t,
    parameter type event_t         = jsn_pkg::event_t,
    parameter type sendable_note_t = jsn_pkg::sendable_note_t,
    parameter type stat_stream_t   = jsn_pkg::stat_stream_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Stage 4
    input  logic                        s3_valid_i,
    input  op_e                         s3_op_i,
    input  logic        [  StreamW-1:0] s3_stream_i,
    input  logic        [    PortW-1:0] s3_port_i,
    input  logic        [    PathW-1:0] s3_path_i,
    input  logic        [ ReadTagW-1:0] s3_tag_i,
    input  logic        [DeadlineW-1:0] s3_deadline_i,
    // Commit completion and age release are used in stage 3 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_result_t                  s3_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Checkpoint fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  pointers_t                   s3_pointers_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    BaseW-1:0] s3_base_i,
    input  logic        [SlotsLog2W-1:0] s3_slots_log2_i,
    input  logic        [  StrideW-1:0] s3_stride_i,
    input  member_t                     s3_member_i,
    input  logic                        refused_i,
    // Responses
    output logic                        alloc_rsp_valid_o,
    output alloc_rsp_t                  alloc_rsp_o,
    output logic                        commit_rsp_valid_o,
    output commit_rsp_t                 commit_rsp_o,
    output logic                        grant_rsp_valid_o,
    output grant_rsp_t                  grant_rsp_o,
    output logic                        retx_rsp_valid_o,
    output grant_rsp_t                  retx_rsp_o,
    output logic                        read_req_valid_o,
    output frame_req_t                  read_req_o,
    output logic                        status_rsp_valid_o,
    output stream_state_t               status_rsp_o,
    output logic                        sendable_valid_o,
    output sendable_note_t              sendable_o,
    output logic                        event_valid_o,
    output event_t                      event_o,
    output count_pulse_t                count_o,
    output logic                        stat_reclaim_valid_o,
    output stat_stream_t                stat_reclaim_o,
    output logic                        busy_o
);

  logic [SlotIndexW-1:0] slot_index;
  logic [  AxiAddrW-1:0] slot_address;
  frame_req_t            frame;
  logic                  count_early_q;
  logic                  count_granted_q;
  logic                  count_drop_q;
  logic                  count_refused_q;

  // ========================================================================
  // Frame
  // ========================================================================

  // Slot address, RING_BASE + (slot mod slots) * RING_STRIDE * 64
  assign slot_index = s3_result_i.slot[SlotIndexW-1:0] & SlotIndexW'(ring_slots(
      s3_slots_log2_i
  ) - 1'b1);
  assign slot_address = {s3_base_i + BaseW'(slot_index * s3_stride_i), 6'b0};

  always_comb begin
    frame        = '0;
    frame.port   = s3_port_i;
    frame.stream = s3_stream_i;
    frame.seq    = s3_result_i.seq;
    unique case (s3_op_i)
      OpRetx:   frame.kind = KindRetx;
      OpProbe:  frame.kind = KindProbe;
      OpParity: frame.kind = KindParity;
      default:  frame.kind = KindData;
    endcase
    if (s3_result_i.status == GrantOk) begin
      // A retransmission or probe names the path whose budget it was
      // selected with, which a mode commit since then may have changed
      frame.path          = s3_path_i;
      frame.release_point = s3_pointers_i.window_base;
      frame.mode          = s3_pointers_i.mode;
      if ((s3_op_i != OpProbe) && (s3_op_i != OpParity)) begin
        frame.slot     = s3_result_i.slot;
        frame.addr     = slot_address;
        frame.read_tag = s3_tag_i;
      end
      if ((s3_op_i == OpGrant) || (s3_op_i == OpParity)) begin
        frame.deadline    = s3_deadline_i;
        frame.path        = s3_member_i.path;
        frame.group       = s3_member_i.number;
        frame.group_index = s3_member_i.index;
        frame.group_last  = s3_member_i.last;
        frame.group_slot  = s3_member_i.slot;
        frame.group_k     = s3_member_i.k;
        frame.group_r     = s3_member_i.r;
        frame.group_ctx   = s3_member_i.ctx;
        frame.group_sent  = s3_member_i.sent;
      end
    end
  end

  // ========================================================================
  // Registered outputs
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_rsp_valid_o    <= 1'b0;
      commit_rsp_valid_o   <= 1'b0;
      grant_rsp_valid_o    <= 1'b0;
      retx_rsp_valid_o     <= 1'b0;
      read_req_valid_o     <= 1'b0;
      status_rsp_valid_o   <= 1'b0;
      sendable_valid_o     <= 1'b0;
      event_valid_o        <= 1'b0;
      count_granted_q      <= 1'b0;
      count_drop_q         <= 1'b0;
      count_refused_q      <= 1'b0;
      count_early_q        <= 1'b0;
      stat_reclaim_valid_o <= 1'b0;
    end else begin
      alloc_rsp_valid_o <= s3_valid_i && (s3_op_i == OpAlloc) && s3_result_i.alloc_done;
      commit_rsp_valid_o <= s3_valid_i && (s3_op_i == OpCommit);
      grant_rsp_valid_o <= s3_valid_i && ((s3_op_i == OpGrant) || (s3_op_i == OpParity));
      retx_rsp_valid_o <= s3_valid_i && ((s3_op_i == OpRetx) || (s3_op_i == OpProbe));
      read_req_valid_o <= s3_valid_i && s3_result_i.read_valid;
      status_rsp_valid_o <= s3_valid_i && (s3_op_i == OpStatus);
      sendable_valid_o <= s3_valid_i && s3_result_i.note_valid;
      event_valid_o <= s3_valid_i && s3_result_i.event_valid;
      count_granted_q <= s3_valid_i && s3_result_i.count_granted;
      count_drop_q <= s3_valid_i && s3_result_i.count_drop;
      count_refused_q <= refused_i;
      count_early_q <= s3_valid_i && s3_result_i.early;
      stat_reclaim_valid_o <= s3_valid_i && s3_result_i.early;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_i && (s3_op_i == OpAlloc)) begin
      alloc_rsp_o.stream <= s3_stream_i;
      alloc_rsp_o.slot   <= s3_result_i.slot;
      alloc_rsp_o.addr   <= slot_address;
      alloc_rsp_o.number <= s3_pointers_i.number - 1'b1;
    end
    if (s3_valid_i && (s3_op_i == OpCommit)) begin
      commit_rsp_o.stream  <= s3_stream_i;
      commit_rsp_o.dropped <= s3_result_i.commit_dropped;
      commit_rsp_o.stopped <= s3_result_i.commit_stop;
    end
    if (s3_valid_i && ((s3_op_i == OpGrant) || (s3_op_i == OpParity))) begin
      grant_rsp_o.status <= s3_result_i.status;
      grant_rsp_o.frame  <= frame;
    end
    if (s3_valid_i && ((s3_op_i == OpRetx) || (s3_op_i == OpProbe))) begin
      retx_rsp_o.status <= s3_result_i.status;
      retx_rsp_o.frame  <= frame;
    end
    if (s3_valid_i && s3_result_i.read_valid) read_req_o <= frame;
    if (s3_valid_i && (s3_op_i == OpStatus)) begin
      status_rsp_o.head     <= s3_pointers_i.head;
      status_rsp_o.commit   <= s3_pointers_i.commit;
      status_rsp_o.send     <= s3_pointers_i.send;
      status_rsp_o.tail     <= s3_pointers_i.tail;
      status_rsp_o.next_seq <= s3_pointers_i.next_seq;
    end
    if (s3_valid_i && s3_result_i.note_valid) begin
      sendable_o.stream  <= s3_stream_i;
      sendable_o.dropped <= s3_result_i.note_dropped;
    end
    if (s3_valid_i && s3_result_i.event_valid) begin
      event_o.kind   <= s3_result_i.event_kind;
      event_o.stream <= s3_stream_i;
      event_o.number <= s3_result_i.event_number;
      event_o.count  <= s3_result_i.event_count;
    end
    if (s3_valid_i && s3_result_i.early) begin
      stat_reclaim_o.stream <= s3_stream_i;
      stat_reclaim_o.amount <= StatAmountW'(1);
    end
  end

  always_comb begin
    count_o                    = '0;
    count_o[CntPacketsGranted] = count_granted_q;
    count_o[CntDropOldest]     = count_drop_q;
    count_o[CntEarlyReclaim]   = count_early_q;
    count_o[CntCommitRefused]  = count_refused_q;
  end

  // Registered pulses and the early reclaim count fall at the next edge
  assign busy_o = alloc_rsp_valid_o || commit_rsp_valid_o || grant_rsp_valid_o ||
      retx_rsp_valid_o || read_req_valid_o || status_rsp_valid_o || sendable_valid_o ||
      event_valid_o || count_granted_q || count_drop_q || count_refused_q || count_early_q ||
      stat_reclaim_valid_o;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_probe_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_req_valid_o && (read_req_o.kind == KindProbe) |->
                   (read_req_o.slot == '0) && (read_req_o.addr == '0))
  else $error("jsn_bufmgr: probe read request with a slot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
