// ==========================================================================
// jsn_bufmgr.sv : buffer manager, ring pointers and departure grants
// ==========================================================================

module jsn_bufmgr
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter jsn_cfg_t Cfg             = JsnCfgDefault,
    parameter type      alloc_req_t     = jsn_pkg::alloc_req_t,
    parameter type      alloc_rsp_t     = jsn_pkg::alloc_rsp_t,
    parameter type      commit_req_t    = jsn_pkg::commit_req_t,
    parameter type      commit_rsp_t    = jsn_pkg::commit_rsp_t,
    parameter type      grant_req_t     = jsn_pkg::grant_req_t,
    parameter type      grant_rsp_t     = jsn_pkg::grant_rsp_t,
    parameter type      frame_req_t     = jsn_pkg::frame_req_t,
    parameter type      read_done_t     = jsn_pkg::read_done_t,
    parameter type      ack_t           = jsn_pkg::ack_t,
    parameter type      mode_commit_t   = jsn_pkg::mode_commit_t,
    parameter type      stream_state_t  = jsn_pkg::stream_state_t,
    parameter type      event_t         = jsn_pkg::event_t,
    parameter type      sendable_note_t = jsn_pkg::sendable_note_t,
    parameter type      group_close_t   = jsn_pkg::group_close_t,
    parameter type      parity_done_t   = jsn_pkg::parity_done_t,
    parameter type      depart_t        = jsn_pkg::depart_t,
    parameter type      stat_stream_t   = jsn_pkg::stat_stream_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the tick pulse and the tick counter are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_t                        time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         cfg_wr_valid_i,
    input  cfg_write_t                   cfg_wr_i,
    // Ingest
    input  logic                         alloc_req_valid_i,
    output logic                         alloc_req_ready_o,
    input  alloc_req_t                   alloc_req_i,
    output logic                         alloc_rsp_valid_o,
    output alloc_rsp_t                   alloc_rsp_o,
    input  logic                         commit_valid_i,
    output logic                         commit_ready_o,
    input  commit_req_t                  commit_i,
    output logic                         commit_rsp_valid_o,
    output commit_rsp_t                  commit_rsp_o,
    // Pacer, data and parity grants. The sequence field is not used.
    input  logic                         grant_req_valid_i,
    output logic                         grant_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_req_t                   grant_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         grant_rsp_valid_o,
    output grant_rsp_t                   grant_rsp_o,
    // Retransmit scheduler, checks and probes, the path and deadline are not used
    input  logic                         retx_req_valid_i,
    output logic                         retx_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_req_t                   retx_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         retx_rsp_valid_o,
    output grant_rsp_t                   retx_rsp_o,
    // DRAM read engine, a failed read frees its entry like any other
    output logic                         read_req_valid_o,
    output frame_req_t                   read_req_o,
    input  logic                         read_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  read_done_t                   read_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         ack_valid_i,
    output logic                         ack_ready_o,
    input  ack_t                         ack_i,
    // Registers
    input  logic                         mode_commit_valid_i,
    output logic                         mode_commit_ready_o,
    output logic                         mode_commit_refused_o,
    input  mode_commit_t                 mode_commit_i,
    input  logic [Cfg.num_paths-1:0][PortW-1:0] path_port_i,
    // Parity groups
    output logic                         group_close_valid_o,
    output group_close_t                 group_close_o,
    input  logic [Cfg.num_ports-1:0]     parity_done_valid_i,
    input  parity_done_t                 parity_done_i      [Cfg.num_ports],
    input  logic [Cfg.num_ports-1:0]     depart_valid_i,
    input  depart_t                      depart_i           [Cfg.num_ports],
    input  logic                         status_req_valid_i,
    output logic                         status_req_ready_o,
    input  logic           [StreamW-1:0] status_req_stream_i,
    output logic                         status_rsp_valid_o,
    output stream_state_t                status_rsp_o,
    output logic                         sendable_valid_o,
    output sendable_note_t               sendable_o,
    output logic                         event_valid_o,
    output event_t                       event_o,
    output count_pulse_t                 count_o,
    output logic                         active_o,
    output logic                         stat_reclaim_valid_o,
    output stat_stream_t                 stat_reclaim_o,
    // Segment bound of every stream, to the pacer, the read engine and the
    // retransmit scheduler
    output logic           [SegUnitsW-1:0] seg_bound_o        [Cfg.num_streams]
);

  localparam int unsigned Streams = Cfg.num_streams;
  localparam int unsigned IndexW = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int unsigned Checkpoints = Cfg.num_checkpoints;
  localparam int unsigned Reads = Cfg.num_reads_tracked;
  localparam int unsigned NumPorts = Cfg.num_ports;

  typedef struct packed {
    checkpoint_t [Checkpoints-1:0] checkpoint;
    pointers_t                     pointers;
  } table_word_t;

  localparam int unsigned WordW = $bits(table_word_t);

  if ((Checkpoints < 1) || (Checkpoints > MaxCheckpoints)) begin : g_checkpoints_range
    $error(
        "jsn_bufmgr: %0d checkpoints per stream, 1 to %0d supported", Checkpoints, MaxCheckpoints
    );
  end
  if ((Reads < 1) || (Reads > (1 << ReadTagW))) begin : g_reads_range
    $error("jsn_bufmgr: %0d tracked reads do not fit the read tag", Reads);
  end
  if ((Streams < 1) || (Streams > (1 << StreamW))) begin : g_streams_range
    $error("jsn_bufmgr: %0d streams do not fit the stream field", Streams);
  end

  // ========================================================================
  // Declarations
  // ========================================================================

  // Holding registers
  logic                              alloc_valid;
  logic            [    StreamW-1:0] alloc_stream;
  logic                              commit_valid;
  commit_req_t                       commit_q;
  logic                              seq_valid;
  logic            [    StreamW-1:0] seq_stream;
  logic            [       SeqW-1:0] seq_value;
  logic                              seq_write;
  logic            [    StreamW-1:0] seq_write_stream;
  logic            [       SeqW-1:0] seq_write_value;
  logic                              hold_accept;

  // Issue
  logic                              issue_valid;
  logic                              ack_take;
  logic                              grant_take;
  logic                              retx_take;
  logic                              mode_take;
  logic                              status_take;
  op_e                               issue_op;
  logic            [    StreamW-1:0] issue_stream;
  op_t                               issue;
  logic                              read_free;
  logic            [   ReadTagW-1:0] read_free_tag;
  logic                              issue_ring;

  // Stage 0: table address
  logic                              s0_valid_q;
  op_t                               s0_q;
  logic                              s0_ring;

  // Stage 1: table read
  logic                              s1_valid_q;
  op_t                               s1_q;
  logic                              s1_written_q;
  table_word_t                       word_read;
  table_word_t                       word_current;
  ring_cfg_t                         ring;
  logic                              cfg_write;

  // Stage 2: operation
  logic                              s2_valid_q;
  op_t                               s2_q;
  table_word_t                       s2_word_q;
  ring_cfg_t                         s2_ring_q;
  logic            [      SlotW-1:0] s2_victim_q;
  logic                              s2_written_q;
  logic                              victim_in_flight;
  logic            [   ReadTagW-1:0] victim_tag;
  pointers_t                         pointers_next;
  checkpoint_t     [Checkpoints-1:0] checkpoint_next;
  op_result_t                        result;
  pointer_groups_t                   groups;
  logic            [Checkpoints-1:0] checkpoint_groups;

  // Stage 3: table write
  logic                              s3_valid_q;
  op_e                               s3_op_q;
  logic            [    StreamW-1:0] s3_stream_q;
  logic            [      PortW-1:0] s3_port_q;
  logic            [      PathW-1:0] s3_path_q;
  logic            [   ReadTagW-1:0] s3_tag_q;
  logic            [  DeadlineW-1:0] s3_deadline_q;
  // Commit completion and age release are only needed in stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  op_result_t                        s3_result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  table_word_t                       s3_word_q;
  pointer_groups_t                   s3_groups_q;
  logic            [Checkpoints-1:0] s3_checkpoint_groups_q;
  logic                              s3_written_q;
  logic            [      BaseW-1:0] s3_base_q;
  logic            [ SlotsLog2W-1:0] s3_slots_log2_q;
  logic            [    StrideW-1:0] s3_stride_q;
  logic                              table_write;
  table_word_t                       table_mask;
  logic            [    Streams-1:0] table_written_q;

  // Activity
  logic                              arb_busy;
  logic                              group_busy;
  logic                              cfg_busy;
  logic                              request_busy;
  logic                              pipeline_busy;
  logic                              output_busy;

  // Parity groups
  logic                              mode_refused;
  logic                              grant_wait;
  logic                              parity_ok;
  logic            [       SeqW-1:0] parity_seq;
  member_t                           s3_member;
  logic                              close_valid;
  logic            [    StreamW-1:0] close_stream;
  logic            [  PathSlots-1:0] close_mask;
  logic                              close_take;

  // Segment bound
  logic            [    Streams-1:0] group_held;

  // Probes in flight
  logic            [  NumPorts-1:0]  probe_busy_q;
  logic            [   StreamW-1:0]  probe_stream_q [NumPorts];
  logic                              probe_hold;

  // ========================================================================
  // Holding registers
  // ========================================================================

  jsn_bufmgr_hold #(
      .alloc_req_t (alloc_req_t),
      .commit_req_t(commit_req_t)
  ) u_hold (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_req_valid_i (alloc_req_valid_i),
      .alloc_req_ready_o (alloc_req_ready_o),
      .alloc_req_i       (alloc_req_i),
      .commit_valid_i    (commit_valid_i),
      .commit_ready_o    (commit_ready_o),
      .commit_i          (commit_i),
      .seq_write_i       (seq_write),
      .seq_write_stream_i(seq_write_stream),
      .seq_write_value_i (seq_write_value),
      .cfg_write_i       (cfg_write),
      .issue_valid_i     (issue_valid),
      .issue_op_i        (issue_op),
      .s2_alloc_i        (s2_valid_q && (s2_q.op == OpAlloc)),
      .s2_commit_i       (s2_valid_q && (s2_q.op == OpCommit)),
      .alloc_done_i      (result.alloc_done),
      .victim_in_flight_i(victim_in_flight),
      .victim_tag_i      (victim_tag),
      .s3_valid_i        (s3_valid_q),
      .s3_op_i           (s3_op_q),
      .s3_stream_i       (s3_stream_q),
      .read_done_valid_i (read_done_valid_i),
      .read_done_tag_i   (read_done_i.read_tag),
      .alloc_valid_o     (alloc_valid),
      .alloc_stream_o    (alloc_stream),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit_q),
      .seq_valid_o       (seq_valid),
      .seq_stream_o      (seq_stream),
      .seq_value_o       (seq_value),
      .accept_o          (hold_accept)
  );

  // ========================================================================
  // Stage 0: arbitration and table read
  // ========================================================================

  jsn_bufmgr_arb #(
      .NUM_STREAMS(Streams)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick_i         (time_i.tick),
      .commit_valid_i (commit_valid),
      .commit_stream_i(commit_q.stream),
      .ack_valid_i    (ack_valid_i),
      .ack_stream_i   (ack_i.stream),
      .grant_valid_i  (grant_req_valid_i),
      .grant_stream_i (grant_req_i.stream),
      .retx_valid_i   (retx_req_valid_i),
      .retx_stream_i  (retx_req_i.stream),
      .alloc_valid_i  (alloc_valid),
      .alloc_stream_i (alloc_stream),
      .mode_valid_i   (mode_commit_valid_i),
      .mode_stream_i  (mode_commit_i.stream),
      .status_valid_i (status_req_valid_i),
      .status_stream_i(status_req_stream_i),
      .seq_valid_i    (seq_valid),
      .seq_stream_i   (seq_stream),
      .close_valid_i  (close_valid),
      .close_stream_i (close_stream),
      .read_free_i    (read_free),
      .stage1_valid_i (s0_valid_q),
      .stage1_stream_i(s0_q.stream),
      .stage2_valid_i (s1_valid_q),
      .stage2_stream_i(s1_q.stream),
      .stage3_valid_i (s2_valid_q),
      .stage3_stream_i(s2_q.stream),
      .active_valid_i (s3_valid_q),
      .active_stream_i(s3_stream_q[IndexW-1:0]),
      .active_i       (s3_result_q.active),
      .issue_valid_o  (issue_valid),
      .issue_op_o     (issue_op),
      .issue_stream_o (issue_stream),
      .busy_o         (arb_busy)
  );

  assign ack_take            = issue_valid && (issue_op == OpAck);
  assign grant_take          = issue_valid && (issue_op == OpGrant);
  assign retx_take           = issue_valid && (issue_op == OpRetx);
  assign mode_take           = issue_valid && (issue_op == OpMode);
  assign status_take         = issue_valid && (issue_op == OpStatus);
  assign close_take          = issue_valid && (issue_op == OpClose);

  assign ack_ready_o         = rst_n && ack_take;
  assign grant_req_ready_o   = rst_n && grant_take;
  assign retx_req_ready_o    = rst_n && retx_take;
  assign mode_commit_ready_o = rst_n && mode_take;
  assign mode_commit_refused_o = rst_n && mode_take && mode_refused;
  assign status_req_ready_o  = rst_n && status_take;

  always_comb begin
    issue        = '0;
    issue.op     = issue_op;
    issue.stream = issue_stream;
    issue.tag    = read_free_tag;
    issue.now    = time_i.ticks;
    unique case (issue_op)
      OpCommit: begin
        issue.slot        = commit_q.slot;
        issue.write_error = commit_q.write_error;
      end
      OpAck: begin
        issue.value = ack_i.ack_point;
        issue.base  = ack_i.base;
      end
      OpGrant: begin
        issue.op        = (grant_req_i.kind == KindParity) ? OpParity : OpGrant;
        issue.port      = grant_req_i.port;
        issue.path      = grant_req_i.path;
        issue.path_slot = grant_req_i.slot;
        issue.deadline  = grant_req_i.deadline;
      end
      OpRetx: begin
        issue.op    = (retx_req_i.kind == KindProbe) ? OpProbe : OpRetx;
        issue.port  = retx_req_i.port;
        issue.path  = retx_req_i.path;
        issue.value = retx_req_i.seq;
      end
      // A refused commit passes the pipeline without effect
      OpMode: begin
        issue.op   = mode_refused ? OpNone : OpMode;
        issue.mode = mode_commit_i.mode;
      end
      OpSeq:   issue.value = seq_value;
      OpClose: issue.close_mask = close_mask;
      default: begin
      end
    endcase
  end

  // ========================================================================
  // Stage 0: table address
  // ========================================================================

  // The issued operation is registered before it addresses the RAMs, so
  // the arbiter's busy check and pick do not drive the macro address pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) s0_q <= issue;
  end

  assign s0_ring = (s0_q.op == OpAlloc) || (s0_q.op == OpGrant) || (s0_q.op == OpRetx) ||
      (s0_q.op == OpScan);
  assign issue_ring = s0_valid_q && s0_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_written_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) s1_written_q <= table_written_q[s0_q.stream[IndexW-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid_q) s1_q <= s0_q;
  end

  // ========================================================================
  // Tables
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(Streams)
  ) u_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(s3_stream_q[IndexW-1:0]),
      .wr_mask(table_mask),
      .wr_data(s3_word_q),
      .rd_en  (s0_valid_q),
      .rd_addr(s0_q.stream[IndexW-1:0]),
      .rd_data(word_read)
  );

  jsn_bufmgr_cfg #(
      .NUM_STREAMS(Streams)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wr_valid_i(cfg_wr_valid_i),
      .cfg_wr_i      (cfg_wr_i),
      .rd_en_i       (issue_ring),
      .rd_stream_i   (s0_q.stream[IndexW-1:0]),
      .ring_o        (ring),
      .write_o       (cfg_write),
      .seq_valid_o   (seq_write),
      .seq_stream_o  (seq_write_stream),
      .seq_value_o   (seq_write_value),
      .busy_o        (cfg_busy)
  );

  jsn_bufmgr_inflight #(
      .NUM_ENTRIES(Reads)
  ) u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_i(grant_take || retx_take),
      .free_o(read_free),
      .free_tag_o(read_free_tag),
      .settle_i       (s3_valid_q && ((s3_op_q == OpGrant) || (s3_op_q == OpRetx) ||
                                      (s3_op_q == OpProbe) || (s3_op_q == OpParity))),
      .settle_keep_i(s3_result_q.read_valid && (s3_op_q != OpProbe) && (s3_op_q != OpParity)),
      .settle_tag_i(s3_tag_q),
      .settle_stream_i(s3_stream_q),
      .settle_slot_i(s3_result_q.slot),
      .clear_i(read_done_valid_i),
      .clear_tag_i(read_done_i.read_tag),
      .search_stream_i(s2_q.stream),
      .search_slot_i(s2_victim_q),
      .hit_o(victim_in_flight),
      .hit_tag_o(victim_tag)
  );


  // ========================================================================
  // Stage 1: table read
  // ========================================================================

  // The read data is registered before use, so the macro access time and
  // the operation logic each have a full cycle. A stream never written
  // since reset reads as all zeros.
  assign word_current = s1_written_q ? word_read : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q         <= s1_q;
      s2_word_q    <= word_current;
      s2_ring_q    <= ring;
      s2_victim_q  <= word_current.pointers.head - ring_slots(ring.slots_log2);
      s2_written_q <= s1_written_q;
    end
  end

  // ========================================================================
  // Stage 2: operation
  // ========================================================================

  jsn_bufmgr_ops #(
      .NUM_CHECKPOINTS(Checkpoints)
  ) u_ops (
      .op_i              (s2_q),
      .pointers_i        (s2_word_q.pointers),
      .checkpoint_i      (s2_word_q.checkpoint),
      .ring_i            (s2_ring_q),
      .victim_in_flight_i(victim_in_flight),
      .grant_wait_i      (grant_wait),
      .probe_hold_i      (probe_hold),
      .parity_ok_i       (parity_ok),
      .parity_seq_i      (parity_seq),
      .pointers_o        (pointers_next),
      .checkpoint_o      (checkpoint_next),
      .checkpoint_write_o(checkpoint_groups),
      .result_o          (result)
  );

  jsn_bufmgr_group #(
      .NUM_STREAMS  (Streams),
      .NUM_PORTS    (Cfg.num_ports),
      .NUM_PATHS    (Cfg.num_paths),
      .NUM_CONTEXTS (Cfg.num_parity_ctx),
      .group_close_t(group_close_t),
      .parity_done_t(parity_done_t),
      .depart_t     (depart_t)
  ) u_group (
      .clk                (clk),
      .rst_n              (rst_n),
      .tick_i             (time_i.tick),
      .ticks_i            (time_i.ticks),
      .cfg_wr_valid_i     (cfg_wr_valid_i),
      .cfg_wr_i           (cfg_wr_i),
      .path_port_i        (path_port_i),
      .mode_take_i        (rst_n && mode_take),
      .mode_commit_i      (mode_commit_i),
      .mode_refused_o     (mode_refused),
      .s0_valid_i         (s0_valid_q),
      .s0_op_i            (s0_q.op),
      .s0_stream_i        (s0_q.stream[IndexW-1:0]),
      .s1_valid_i         (s1_valid_q),
      .s1_op_i            (s1_q.op),
      .s2_valid_i         (s2_valid_q),
      .s2_op_i            (s2_q),
      .s2_mode_i          (s2_word_q.pointers.mode),
      .s2_status_i        (result.status),
      .s2_seq_i           (result.seq),
      .grant_wait_o       (grant_wait),
      .parity_ok_o        (parity_ok),
      .parity_seq_o       (parity_seq),
      .s3_member_o        (s3_member),
      .close_valid_o      (close_valid),
      .close_stream_o     (close_stream),
      .close_mask_o       (close_mask),
      .close_take_i       (close_take),
      .group_close_valid_o(group_close_valid_o),
      .group_close_o      (group_close_o),
      .parity_done_valid_i(parity_done_valid_i),
      .parity_done_i      (parity_done_i),
      .depart_valid_i     (depart_valid_i),
      .depart_i           (depart_i),
      .held_o             (group_held),
      .busy_o             (group_busy)
  );

  jsn_bufmgr_bound #(
      .NUM_STREAMS(Streams)
  ) u_bound (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_wr_valid_i (cfg_wr_valid_i),
      .cfg_wr_i       (cfg_wr_i),
      .alloc_take_i   (alloc_req_valid_i && alloc_req_ready_o),
      .alloc_segment_i(alloc_req_i.segment),
      .s3_valid_i     (s3_valid_q),
      .s3_stream_i    (s3_stream_q[IndexW-1:0]),
      .s3_alloc_i     ((s3_op_q == OpAlloc) && s3_result_q.alloc_done),
      .s3_head_i      (s3_word_q.pointers.head),
      .s3_tail_i      (s3_word_q.pointers.tail),
      .group_held_i   (group_held),
      .bound_o        (seg_bound_o)
  );

  // Probes in flight
  //
  // A granted probe is held per port until it departs. Data grants of its
  // stream for the other port answer GrantStale meanwhile, so the probe's
  // sequence number cannot leave there first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_busy_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (depart_valid_i[port] && (depart_i[port].kind == KindProbe) &&
            (depart_i[port].stream == probe_stream_q[port])) begin
          probe_busy_q[port] <= 1'b0;
        end
        if (s2_valid_q && (s2_q.op == OpProbe) && (result.status == GrantOk) &&
            (s2_q.port == PortW'(port))) begin
          probe_busy_q[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (s2_valid_q && (s2_q.op == OpProbe) && (result.status == GrantOk) &&
          (s2_q.port == PortW'(port))) begin
        probe_stream_q[port] <= s2_q.stream;
      end
    end
  end

  always_comb begin
    probe_hold = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (probe_busy_q[port] && (probe_stream_q[port] == s2_q.stream) &&
          (s2_q.port != PortW'(port))) begin
        probe_hold = 1'b1;
      end
    end
  end

  always_comb begin
    groups.head = pointers_next.head != s2_word_q.pointers.head;
    groups.commit = pointers_next.commit != s2_word_q.pointers.commit;
    groups.send = pointers_next.send != s2_word_q.pointers.send;
    groups.tail = pointers_next.tail != s2_word_q.pointers.tail;
    groups.next_seq = pointers_next.next_seq != s2_word_q.pointers.next_seq;
    groups.ack_point = pointers_next.ack_point != s2_word_q.pointers.ack_point;
    groups.mode = pointers_next.mode != s2_word_q.pointers.mode;
    groups.window_base = pointers_next.window_base != s2_word_q.pointers.window_base;
    groups.number = pointers_next.number != s2_word_q.pointers.number;
    groups.rewind = (pointers_next.discard != s2_word_q.pointers.discard) ||
        (pointers_next.watch != s2_word_q.pointers.watch);
    groups.checkpoint_ptrs =
        (pointers_next.checkpoint_head != s2_word_q.pointers.checkpoint_head) ||
        (pointers_next.checkpoint_count != s2_word_q.pointers.checkpoint_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_op_q                <= s2_q.op;
      s3_stream_q            <= s2_q.stream;
      s3_port_q              <= s2_q.port;
      s3_path_q              <= s2_q.path;
      s3_tag_q               <= s2_q.tag;
      s3_deadline_q          <= s2_q.deadline;
      s3_result_q            <= result;
      s3_word_q.pointers     <= pointers_next;
      s3_word_q.checkpoint   <= checkpoint_next;
      s3_groups_q            <= groups;
      s3_checkpoint_groups_q <= checkpoint_groups;
      s3_written_q           <= s2_written_q;
      s3_base_q              <= s2_ring_q.base;
      s3_slots_log2_q        <= s2_ring_q.slots_log2;
      s3_stride_q            <= s2_ring_q.stride;
    end
  end

  // ========================================================================
  // Stage 3: table write
  // ========================================================================

  // Only the field groups that changed are written, so the macro columns
  // of unchanged fields stay idle. The first write of a stream stores the
  // whole word.
  always_comb begin
    table_mask = '0;
    if (s3_groups_q.head) table_mask.pointers.head = '1;
    if (s3_groups_q.commit) table_mask.pointers.commit = '1;
    if (s3_groups_q.send) table_mask.pointers.send = '1;
    if (s3_groups_q.tail) table_mask.pointers.tail = '1;
    if (s3_groups_q.next_seq) table_mask.pointers.next_seq = '1;
    if (s3_groups_q.ack_point) table_mask.pointers.ack_point = '1;
    if (s3_groups_q.mode) table_mask.pointers.mode = '1;
    if (s3_groups_q.window_base) table_mask.pointers.window_base = '1;
    if (s3_groups_q.number) table_mask.pointers.number = '1;
    if (s3_groups_q.rewind) begin
      table_mask.pointers.discard = '1;
      table_mask.pointers.watch   = '1;
    end
    if (s3_groups_q.checkpoint_ptrs) begin
      table_mask.pointers.checkpoint_head  = '1;
      table_mask.pointers.checkpoint_count = '1;
    end
    for (int entry = 0; entry < Checkpoints; entry++) begin
      if (s3_checkpoint_groups_q[entry]) table_mask.checkpoint[entry] = '1;
    end
    if (!s3_written_q) table_mask = '1;
  end

  assign table_write = s3_valid_q && ((s3_groups_q != '0) || (s3_checkpoint_groups_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_written_q <= '0;
    end else if (table_write) begin
      table_written_q[s3_stream_q[IndexW-1:0]] <= 1'b1;
    end
  end

  // ========================================================================
  // Responses
  // ========================================================================

  jsn_bufmgr_out #(
      .alloc_rsp_t    (alloc_rsp_t),
      .commit_rsp_t   (commit_rsp_t),
      .grant_rsp_t    (grant_rsp_t),
      .frame_req_t    (frame_req_t),
      .stream_state_t (stream_state_t),
      .event_t        (event_t),
      .sendable_note_t(sendable_note_t),
      .stat_stream_t  (stat_stream_t)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s3_valid_i          (s3_valid_q),
      .s3_op_i             (s3_op_q),
      .s3_stream_i         (s3_stream_q),
      .s3_port_i           (s3_port_q),
      .s3_path_i           (s3_path_q),
      .s3_tag_i            (s3_tag_q),
      .s3_deadline_i       (s3_deadline_q),
      .s3_result_i         (s3_result_q),
      .s3_pointers_i       (s3_word_q.pointers),
      .s3_base_i           (s3_base_q),
      .s3_slots_log2_i     (s3_slots_log2_q),
      .s3_stride_i         (s3_stride_q),
      .s3_member_i         (s3_member),
      .refused_i           (mode_take && mode_refused),
      .alloc_rsp_valid_o   (alloc_rsp_valid_o),
      .alloc_rsp_o         (alloc_rsp_o),
      .commit_rsp_valid_o  (commit_rsp_valid_o),
      .commit_rsp_o        (commit_rsp_o),
      .grant_rsp_valid_o   (grant_rsp_valid_o),
      .grant_rsp_o         (grant_rsp_o),
      .retx_rsp_valid_o    (retx_rsp_valid_o),
      .retx_rsp_o          (retx_rsp_o),
      .read_req_valid_o    (read_req_valid_o),
      .read_req_o          (read_req_o),
      .status_rsp_valid_o  (status_rsp_valid_o),
      .status_rsp_o        (status_rsp_o),
      .sendable_valid_o    (sendable_valid_o),
      .sendable_o          (sendable_o),
      .event_valid_o       (event_valid_o),
      .event_o             (event_o),
      .count_o             (count_o),
      .stat_reclaim_valid_o(stat_reclaim_valid_o),
      .stat_reclaim_o      (stat_reclaim_o),
      .busy_o              (output_busy)
  );

  // ========================================================================
  // Activity
  // ========================================================================

  // Requests held by another unit keep the gate open until they are
  // issued. A held alloc that waits for an operation on its stream or for
  // a read done needs no edge until then.
  assign request_busy = cfg_wr_valid_i || hold_accept || grant_req_valid_i || retx_req_valid_i ||
      ack_valid_i || mode_commit_valid_i || status_req_valid_i || read_done_valid_i ||
      (parity_done_valid_i != '0) || (depart_valid_i != '0) || alloc_valid || commit_valid ||
      seq_valid;

  assign pipeline_busy = s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q;

  assign active_o = request_busy || pipeline_busy || output_busy || arb_busy || group_busy ||
      cfg_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  // Activity, seen only while the gate is open unless CLOCK_ENABLE holds it
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_wr_valid_i || hold_accept || grant_req_valid_i ||
                   retx_req_valid_i || ack_valid_i || mode_commit_valid_i || status_req_valid_i ||
                   read_done_valid_i || (parity_done_valid_i != '0) || (depart_valid_i != '0) |->
                   active_o)
  else $error("jsn_bufmgr: input valid while inactive");

  a_active_rams :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active_o |-> !s0_valid_q && !table_write && !cfg_write && !u_group.walk_read)
  else $error("jsn_bufmgr: RAM enabled while inactive");

  // Handshakes
  a_grant_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_req_valid_i && !grant_take |=>
                   grant_req_valid_i && $stable(
      grant_req_i
  ))
  else $error("jsn_bufmgr: grant request changed before it was taken");

  a_retx_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retx_req_valid_i && !retx_take |=>
                   retx_req_valid_i && $stable(
      retx_req_i
  ))
  else $error("jsn_bufmgr: retransmit check changed before it was taken");

  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid_i && !ack_take |=> ack_valid_i && $stable(
      ack_i
  ))
  else $error("jsn_bufmgr: ACK point changed before it was taken");

  a_mode_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mode_commit_valid_i && !mode_take |=>
                   mode_commit_valid_i && $stable(
      mode_commit_i
  ))
  else $error("jsn_bufmgr: mode commit changed before it was taken");

  a_status_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_req_valid_i && !status_take |=>
                   status_req_valid_i && $stable(
      status_req_stream_i
  ))
  else $error("jsn_bufmgr: status request changed before it was taken");

  a_grant_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_req_valid_i |-> (grant_req_i.kind == KindData) ||
                   (grant_req_i.kind == KindParity))
  else $error("jsn_bufmgr: grant request of kind %0d", grant_req_i.kind);

  a_request_stream_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!alloc_req_valid_i || (32'(alloc_req_i.stream) < Streams)) &&
                   (!commit_valid_i || (32'(commit_i.stream) < Streams)) &&
                   (!grant_req_valid_i || (32'(grant_req_i.stream) < Streams)) &&
                   (!retx_req_valid_i || (32'(retx_req_i.stream) < Streams)) &&
                   (!ack_valid_i || (32'(ack_i.stream) < Streams)) &&
                   (!mode_commit_valid_i || (32'(mode_commit_i.stream) < Streams)) &&
                   (!status_req_valid_i || (32'(status_req_stream_i) < Streams)))
  else $error("jsn_bufmgr: request for a stream beyond the stream count");

  // A stale grant writes no table word and reads nothing
  a_stale_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q && (s3_op_q == OpGrant) && (s3_result_q.status == GrantStale) |->
                   !table_write && !s3_result_q.read_valid && !s3_result_q.count_granted)
  else $error("jsn_bufmgr: stale grant of stream %0d changed its state", s3_stream_q);

  // A data grant that waits for parity frames changes nothing either
  a_wait_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q && (s3_result_q.status == GrantWait) |->
                   (s3_op_q == OpGrant) && !table_write && !s3_result_q.read_valid &&
                   !s3_result_q.count_granted)
  else $error("jsn_bufmgr: waiting grant of stream %0d changed its state", s3_stream_q);

  // A parity frame moves no pointer and registers no read
  a_parity_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q && (s3_op_q == OpParity) |-> !table_write &&
                   !s3_result_q.count_granted)
  else $error("jsn_bufmgr: parity grant of stream %0d changed its pointers", s3_stream_q);

  a_refused_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mode_commit_refused_o |-> mode_commit_ready_o)
  else $error("jsn_bufmgr: mode commit refused without its handshake");

  // Live commits arrive in slot order
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid_q && (s2_q.op == OpCommit) && (s2_word_q.pointers.discard == '0) |->
                   s2_q.slot == s2_word_q.pointers.commit)
  else $error("jsn_bufmgr: commit of slot %0d, expected %0d", s2_q.slot, s2_word_q.pointers.commit);

  // Pointer order after every operation, tail <= send <= commit <= head
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q |->
                   ((s3_word_q.pointers.send - s3_word_q.pointers.tail) <= (s3_word_q.pointers.commit - s3_word_q.pointers.tail)) &&
                   ((s3_word_q.pointers.commit - s3_word_q.pointers.tail) <= (s3_word_q.pointers.head - s3_word_q.pointers.tail)))
  else $error("jsn_bufmgr: stream %0d pointers out of order", s3_stream_q);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q && (s3_op_q == OpAlloc) |->
                   (s3_word_q.pointers.head - s3_word_q.pointers.tail) <= ring_slots(
      s3_slots_log2_q
  ))
  else $error("jsn_bufmgr: stream %0d holds more packets than slots", s3_stream_q);

  // A rewind leaves head at the failed slot with every later packet to
  // discard, and only a failure of a watched slot stops the stream
  a_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q && (s3_op_q == OpCommit) && s3_result_q.event_valid |->
                   (s3_word_q.pointers.head == s3_word_q.pointers.commit) &&
                   s3_word_q.pointers.watch && ((s3_result_q.event_count == '1) ||
                   (32'(s3_word_q.pointers.discard) + 1 == 32'(s3_result_q.event_count))))
  else $error("jsn_bufmgr: stream %0d rewind out of step", s3_stream_q);

  a_stop_watched :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid_q && result.commit_stop |->
                   s2_word_q.pointers.watch && s2_q.write_error &&
                   (s2_word_q.pointers.discard == '0))
  else $error("jsn_bufmgr: stream %0d stopped without a watched slot", s2_q.stream);

  a_checkpoint_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_q |-> (32'(s3_word_q.pointers.checkpoint_count) <= Checkpoints) &&
                   (32'(s3_word_q.pointers.checkpoint_head) < Checkpoints))
  else $error("jsn_bufmgr: stream %0d checkpoint queue out of range", s3_stream_q);

  a_alloc_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid_q && (s2_q.op == OpAlloc) && result.alloc_done |-> !victim_in_flight)
  else $error("jsn_bufmgr: slot reused while a read of it is in flight");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |->
                   !alloc_req_ready_o && !commit_ready_o && !grant_req_ready_o &&
                   !retx_req_ready_o && !ack_ready_o && !mode_commit_ready_o &&
                   !status_req_ready_o)
  else $error("jsn_bufmgr: ready asserted in reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
