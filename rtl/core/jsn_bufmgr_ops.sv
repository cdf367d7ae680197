// ==========================================================================
// jsn_bufmgr_ops.sv : operation logic on one stream
// ==========================================================================

module jsn_bufmgr_ops
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter int unsigned NUM_CHECKPOINTS = 5
) (
    // Stream, port, slot and tag travel around this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                               op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pointers_t                         pointers_i,
    input  checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_i,
    // Ring base and stride are used for the address in stage 3
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_cfg_t                         ring_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              victim_in_flight_i,
    input  logic        [     VoidCountW-1:0] void_run_i,
    input  logic                              void_free_i,
    output pointers_t                         pointers_o,
    output checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_o,
    output logic        [NUM_CHECKPOINTS-1:0] checkpoint_write_o,
    output op_result_t                        result_o
);

  localparam int unsigned Entries = NUM_CHECKPOINTS;

  pointers_t                        current;
  pointers_t                        next;
  op_result_t                       result;
  logic        [         SlotW-1:0] slots;

  // Alloc
  logic                             ring_full;
  logic                             retained;
  logic                             void_at_send;
  logic                             unsent;

  // Grant and retransmit check
  logic                             skip_void;
  logic        [         SlotW-1:0] send_skipped;
  logic        [         SlotW-1:0] send_granted;
  logic                             grant_has;
  logic        [          SeqW-1:0] retx_distance;
  logic                             retx_unsent;
  logic                             retx_below_ack;
  logic                             ack_ahead;
  logic                             ack_within;

  // Age step
  logic                             age_expire;
  logic                             age_grant;
  checkpoint_t [       Entries-1:0] age_checkpoint;
  logic        [CheckpointIdxW-1:0] age_head;
  logic        [CheckpointIdxW-1:0] age_count;
  logic        [       Entries-1:0] age_write;
  logic        [         SlotW-1:0] age_tail_next;
  logic                             age_release;
  logic                             age_uncovered;
  logic        [         SlotW-1:0] mark_send;

  assign current        = pointers_i;
  assign slots          = ring_slots(ring_i.slots_log2);

  // ========================================================================
  // Common terms
  // ========================================================================

  assign ring_full      = (current.head - current.tail) >= slots;
  assign retained       = current.tail != current.send;
  assign unsent         = current.send != current.commit;
  assign void_at_send   = void_run_i != '0;

  // A grant that finds void slots at send steps over all of them. The
  // retained packets below them are released so that [tail, send) keeps
  // consecutive sequence numbers.
  assign skip_void      = void_at_send;
  assign send_skipped   = current.send + SlotW'(void_run_i);
  assign send_granted   = current.send + SlotW'({1'b0, void_run_i} + 1'b1);
  assign grant_has      = send_skipped != current.commit;

  // Serial-number order of the requested sequence number or ACK point
  assign retx_distance  = current.next_seq - op_i.value;
  assign retx_unsent    = !serial_before(op_i.value, current.next_seq);
  assign retx_below_ack = serial_before(op_i.value, current.ack_point);
  assign ack_ahead      = serial_after(op_i.value, current.ack_point);
  assign ack_within     = !serial_before(current.next_seq, op_i.value);

  // ========================================================================
  // Age checkpoints
  // ========================================================================

  assign age_expire     = op_i.op == OpScan;
  assign age_grant      = (op_i.op == OpGrant) && grant_has;

  jsn_bufmgr_age #(
      .NUM_CHECKPOINTS(Entries)
  ) u_age (
      .checkpoint_i(checkpoint_i),
      .head_i      (current.checkpoint_head),
      .count_i     (current.checkpoint_count),
      .now_i       (op_i.now),
      .retention_i (ring_i.retention),
      .quantum_i   (ring_i.quantum),
      .send_i      (current.send),
      .tail_i      (current.tail),
      .expire_i    (age_expire),
      .grant_i     (age_grant),
      .skip_i      ((op_i.op == OpGrant) && skip_void),
      .granted_i   (send_granted),
      .checkpoint_o(age_checkpoint),
      .head_o      (age_head),
      .count_o     (age_count),
      .tail_o      (age_tail_next),
      .write_o     (age_write),
      .release_o   (age_release),
      .uncovered_o (age_uncovered)
  );

  // ========================================================================
  // Operations
  // ========================================================================

  always_comb begin
    next               = current;
    checkpoint_o       = checkpoint_i;
    checkpoint_write_o = '0;
    result             = '0;
    result.status      = GrantEmpty;

    unique case (op_i.op)

      // Alloc
      OpAlloc: begin
        result.slot = current.head;
        if (!ring_full) begin
          result.alloc_done = !victim_in_flight_i;
        end else if (retained) begin
          result.alloc_done = !victim_in_flight_i;
          if (result.alloc_done) begin
            next.tail          = current.tail + 1'b1;
            result.early_count = SlotW'(1);
          end
        end else if (void_at_send) begin
          // The void slot holds no packet, so it is reused without a drop
          result.alloc_done = !victim_in_flight_i;
          if (result.alloc_done) begin
            next.tail           = current.tail + 1'b1;
            next.send           = current.send + 1'b1;
            result.void_release = VoidCountW'(1);
          end
        end else if ((current.mode.overflow == OvfDropOldest) && unsent) begin
          result.alloc_done = !victim_in_flight_i;
          if (result.alloc_done) begin
            next.tail           = current.tail + 1'b1;
            next.send           = current.send + 1'b1;
            result.event_valid  = 1'b1;
            result.event_kind   = EvDropOldest;
            result.event_number = current.send;
            result.note_valid   = 1'b1;
            result.note_dropped = 1'b1;
            result.count_drop   = 1'b1;
          end
        end
        if (result.alloc_done) next.head = current.head + 1'b1;
      end

      // Commit
      OpCommit: begin
        result.slot = current.commit;
        if (!op_i.write_error) begin
          result.commit_done = 1'b1;
          next.commit        = current.commit + 1'b1;
          result.note_valid  = 1'b1;
        end else if (!grant_has || void_free_i) begin
          // With nothing but void slots before it, the slot is skipped at
          // once together with them, so no table entry is taken
          result.commit_done = 1'b1;
          if (!grant_has) begin
            next.send           = current.commit + 1'b1;
            next.tail           = current.commit + 1'b1;
            result.early_count  = current.send - current.tail;
            result.void_release = void_run_i;
          end else begin
            result.void_record = 1'b1;
          end
          next.commit         = current.commit + 1'b1;
          result.event_valid  = 1'b1;
          result.event_kind   = EvDropWrite;
          result.event_number = current.commit;
        end
      end

      // ACK point
      OpAck: begin
        if (ack_ahead && ack_within) begin
          next.ack_point = op_i.value;
          if ((current.next_seq - op_i.value) < (current.send - current.tail)) begin
            next.tail = current.send - (current.next_seq - op_i.value);
          end
        end
      end

      // Departure grant
      OpGrant: begin
        next.send           = send_skipped;
        next.tail           = skip_void ? send_skipped : current.tail;
        result.early_count  = skip_void ? current.send - current.tail : '0;
        result.void_release = void_run_i;
        if (grant_has) begin
          result.status        = GrantOk;
          result.read_valid    = 1'b1;
          result.slot          = send_skipped;
          result.seq           = current.next_seq;
          result.release_dist  = saturate_distance(current.next_seq - current.ack_point);
          result.count_granted = 1'b1;
          next.send            = send_granted;
          next.next_seq        = current.next_seq + 1'b1;
        end
        next.checkpoint_head  = age_head;
        next.checkpoint_count = age_count;
        checkpoint_o          = age_checkpoint;
        checkpoint_write_o    = age_write;
      end

      // Retransmit check
      OpRetx: begin
        result.seq = op_i.value;
        if (retx_unsent || retx_below_ack) begin
          result.status = GrantBelowAck;
        end else if (retx_distance <= (current.send - current.tail)) begin
          result.status       = GrantOk;
          result.read_valid   = 1'b1;
          result.slot         = current.send - retx_distance;
          result.release_dist = saturate_distance(op_i.value - current.ack_point);
        end else begin
          result.status = GrantLeftRing;
        end
      end

      // Mode commit
      OpMode: begin
        next.mode = op_i.mode;
      end

      // Age scan
      OpScan: begin
        next.tail             = age_tail_next;
        next.checkpoint_head  = age_head;
        next.checkpoint_count = age_count;
        checkpoint_o          = age_checkpoint;
        checkpoint_write_o    = age_write;
        result.age_release    = age_release;
      end

      default: begin
      end
    endcase
  end

  // ========================================================================
  // Scan eligibility
  // ========================================================================

  // A stream needs the age scan while it holds checkpoints or has granted
  // packets that no checkpoint covers yet. Operations other than grants
  // and scans leave the queue as it is but can move send and tail.
  assign mark_send = checkpoint_i[queue_position(
      (CheckpointIdxW + 2)'(current.checkpoint_head) + (CheckpointIdxW + 2)'(current.checkpoint_count) +
      (CheckpointIdxW + 2)'(Entries - 1),
      (CheckpointIdxW+2)'(Entries)
  )].send;

  always_comb begin
    result_o = result;
    if (age_expire || (op_i.op == OpGrant)) begin
      result_o.active = (next.checkpoint_count != '0) || age_uncovered;
    end else begin
      result_o.active = (current.checkpoint_count != '0) ||
          ((mark_send != next.send) && (next.tail != next.send));
    end
  end

  assign pointers_o = next;

endmodule
