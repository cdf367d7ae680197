// ==========================================================================
// jsn_bufmgr_ops.sv : operation logic on one stream
// ==========================================================================

module jsn_bufmgr_ops
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter int unsigned NUM_CHECKPOINTS = 5
) (
    // Stream, port, slot, tag and deadline travel around this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                               op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pointers_t                         pointers_i,
    input  checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_i,
    // Ring base and stride are used for the address in stage 4
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_cfg_t                         ring_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              victim_in_flight_i,
    // Parity group answers of stage 2
    input  logic                              grant_wait_i,
    // Probe of the stream waiting on another port
    input  logic                              probe_hold_i,
    input  logic                              parity_ok_i,
    input  logic        [           SeqW-1:0] parity_seq_i,
    output pointers_t                         pointers_o,
    output checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_o,
    output logic        [NUM_CHECKPOINTS-1:0] checkpoint_write_o,
    output op_result_t                        result_o
);

  localparam int unsigned Entries = NUM_CHECKPOINTS;

  pointers_t                          current;
  pointers_t                          next;
  pointers_t                          settled;
  op_result_t                         result;
  logic          [         SlotW-1:0] slots;

  // Alloc and commit
  logic                               ring_full;
  logic                               retained;
  logic                               unsent;
  logic          [         SlotW-1:0] in_writing;

  // Grant, retransmit check and ACK point
  logic          [         SlotW-1:0] send_granted;
  logic                               grant_has;
  logic                               grant_stale;
  logic                               grant_wait;
  logic                               slot_path_ok;
  logic          [          SeqW-1:0] seq_distance;
  logic                               retx_unsent;
  logic                               retx_below_ack;
  logic                               ack_ahead;
  logic                               ack_within;
  logic                               base_ahead;
  logic                               base_within;

  // Age step
  logic                               age_expire;
  logic                               age_grant;
  checkpoint_t   [       Entries-1:0] age_checkpoint;
  logic          [CheckpointIdxW-1:0] age_head;
  logic          [CheckpointIdxW-1:0] age_count;
  logic          [       Entries-1:0] age_write;
  logic          [         SlotW-1:0] age_tail_next;
  logic                               age_release;
  logic                               age_uncovered;
  logic          [         SlotW-1:0] mark_send;

  assign current = pointers_i;
  assign slots = ring_slots(ring_i.slots_log2);

  // ========================================================================
  // Common terms
  // ========================================================================

  assign ring_full = (current.head - current.tail) >= slots;
  assign retained = current.tail != current.send;
  assign unsent = current.send != current.commit;

  // Packets allocated and not yet committed, all live when nothing is
  // left to discard
  assign in_writing = current.head - current.commit;

  assign send_granted = current.send + 1'b1;
  assign grant_has = unsent;

  // A data grant picked for a path other than that of its slot answers
  // GrantStale and leaves the stream as it was. Slot B exists only in a
  // two-path mode. So does a grant for a port other than that of the
  // stream's probe in flight, which would send the probe's sequence number
  // before the probe.
  assign slot_path_ok = op_i.path_slot ?
      (current.mode.two_path && (op_i.path == current.mode.path_b)) :
      (op_i.path == current.mode.path_a);
  assign grant_stale = (op_i.op == OpGrant) && (!slot_path_ok || probe_hold_i);
  assign grant_wait = (op_i.op == OpGrant) && !grant_stale && grant_wait_i;

  // Retained packets hold consecutive sequence numbers below send
  assign seq_distance = current.next_seq - op_i.value;

  // Serial-number order of the requested sequence number, ACK point and base
  assign retx_unsent = !serial_before(op_i.value, current.next_seq);
  assign retx_below_ack = serial_before(op_i.value, current.ack_point);
  assign ack_ahead = serial_after(op_i.value, current.ack_point);
  assign ack_within = !serial_before(current.next_seq, op_i.value);
  assign base_ahead = serial_after(op_i.base, current.window_base);
  assign base_within = !serial_before(current.next_seq, op_i.base);

  // ========================================================================
  // Age checkpoints
  // ========================================================================

  assign age_expire = op_i.op == OpScan;
  assign age_grant = (op_i.op == OpGrant) && grant_has && !grant_stale && !grant_wait;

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
      .skip_i      (1'b0),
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
            next.tail    = current.tail + 1'b1;
            result.early = 1'b1;
          end
        end else if ((current.mode.overflow == OvfDropOldest) && unsent) begin
          result.alloc_done = !victim_in_flight_i;
          if (result.alloc_done) begin
            next.tail           = current.tail + 1'b1;
            next.send           = current.send + 1'b1;
            result.event_valid  = 1'b1;
            result.event_kind   = EvDropOldest;
            result.event_number = current.send;
            result.event_count  = EventCountW'(1);
            result.note_valid   = 1'b1;
            result.note_dropped = 1'b1;
            result.count_drop   = 1'b1;
          end
        end
        if (result.alloc_done) begin
          next.head   = current.head + 1'b1;
          next.number = current.number + 1'b1;
        end
      end

      // Commit. Packets allocated after a failed one are discarded first,
      // in allocation order. A live packet that fails sets head back to its
      // slot, and a second failure of that slot stops the stream.
      OpCommit: begin
        result.slot        = current.commit;
        result.commit_done = 1'b1;
        if (current.discard != '0) begin
          result.commit_dropped = 1'b1;
          next.discard          = current.discard - 1'b1;
        end else if (!op_i.write_error) begin
          next.commit       = current.commit + 1'b1;
          next.watch        = 1'b0;
          result.note_valid = 1'b1;
        end else begin
          result.commit_dropped = 1'b1;
          result.commit_stop    = current.watch;
          next.head             = current.commit;
          next.discard          = DiscardW'(in_writing - 1'b1);
          next.watch            = 1'b1;
          result.event_valid    = 1'b1;
          result.event_kind     = current.watch ? EvDropWriteStop : EvDropWrite;
          result.event_number   = current.number - SeqW'(in_writing);
          result.event_count    = (in_writing > SlotW'({EventCountW{1'b1}})) ?
              '1 : EventCountW'(in_writing);
        end
      end

      // ACK point and window base
      OpAck: begin
        if (ack_ahead && ack_within) begin
          next.ack_point = op_i.value;
          if (seq_distance < (current.send - current.tail)) begin
            next.tail = current.send - seq_distance;
          end
        end
        if (base_ahead && base_within) next.window_base = op_i.base;
      end

      // Departure grant
      OpGrant: begin
        if (grant_stale) begin
          result.status = GrantStale;
        end else if (grant_wait) begin
          result.status = GrantWait;
        end else begin
          if (grant_has) begin
            result.status        = GrantOk;
            result.read_valid    = 1'b1;
            result.slot          = current.send;
            result.seq           = current.next_seq;
            result.count_granted = 1'b1;
            next.send            = send_granted;
            next.next_seq        = current.next_seq + 1'b1;
          end
          next.checkpoint_head  = age_head;
          next.checkpoint_count = age_count;
          checkpoint_o          = age_checkpoint;
          checkpoint_write_o    = age_write;
        end
      end

      // Retransmit check
      OpRetx: begin
        result.seq = op_i.value;
        if (retx_unsent || retx_below_ack) begin
          result.status = GrantBelowAck;
        end else if (seq_distance <= (current.send - current.tail)) begin
          result.status     = GrantOk;
          result.read_valid = 1'b1;
          result.slot       = current.send - seq_distance;
        end else begin
          result.status = GrantLeftRing;
        end
      end

      // Probe, answered with the next sequence number and no slot. A data
      // grant since the scheduler took N refuses it.
      OpProbe: begin
        result.seq = current.next_seq;
        if (op_i.value == current.next_seq) begin
          result.status     = GrantOk;
          result.read_valid = 1'b1;
        end
      end

      // Parity frame of a closed group, no slot and no read
      OpParity: begin
        if (parity_ok_i) begin
          result.status     = GrantOk;
          result.read_valid = 1'b1;
          result.seq        = parity_seq_i;
        end
      end

      // Initial sequence number
      OpSeq: begin
        next.next_seq    = op_i.value;
        next.ack_point   = op_i.value;
        next.window_base = op_i.value;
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
  // Checkpoint queue
  // ========================================================================

  // Checkpoints cover nothing once every retained packet has left, so the
  // queue is emptied and the stream drops out of the age scan
  always_comb begin
    settled = next;
    if (((next.tail != current.tail) || (next.send != current.send)) && (next.tail == next.send)) begin
      settled.checkpoint_count = '0;
    end
  end

  // ========================================================================
  // Scan eligibility
  // ========================================================================

  // A stream needs the age scan while it holds checkpoints or has granted
  // packets that no checkpoint covers yet. Operations other than grants
  // and scans leave the queue as it is but can move send and tail, and
  // empty it.
  assign mark_send = checkpoint_i[queue_position(
      (CheckpointIdxW + 2)'(current.checkpoint_head) + (CheckpointIdxW + 2)'(current.checkpoint_count) +
      (CheckpointIdxW + 2)'(Entries - 1),
      (CheckpointIdxW+2)'(Entries)
  )].send;

  always_comb begin
    result_o = result;
    if (age_expire || ((op_i.op == OpGrant) && !grant_stale && !grant_wait)) begin
      result_o.active = (settled.checkpoint_count != '0) || age_uncovered;
    end else begin
      result_o.active = (settled.checkpoint_count != '0) ||
          ((mark_send != settled.send) && (settled.tail != settled.send));
    end
  end

  assign pointers_o = settled;

endmodule
