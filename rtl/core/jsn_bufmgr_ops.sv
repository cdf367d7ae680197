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

  // Alloc
  logic                               ring_full;
  logic                               retained;
  logic                               void_at_send;
  logic                               void_at_tail;
  logic                               unsent;

  // Void records
  logic          [   VoidRecords-1:0] void_run;
  logic                               unsent_void;
  logic                               record_free;
  logic                               record_needed;
  logic                               oldest_retained;
  void_records_t                      records;
  logic                               trailing_void;
  logic          [   VoidRecords-1:0] record_passed;

  // Grant, retransmit check and ACK point
  logic          [         SlotW-1:0] send_skipped;
  logic          [         SlotW-1:0] send_granted;
  logic                               grant_has;
  logic                               grant_stale;
  logic                               grant_wait;
  logic                               slot_path_ok;
  logic          [          SeqW-1:0] seq_distance;
  logic          [         SlotW-1:0] void_newer;
  logic          [         SlotW-1:0] void_older;
  logic          [         SlotW-1:0] slot_distance;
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

  function automatic logic is_void(input void_records_t voids, input logic [SlotW-1:0] slot);
    logic hit;
    hit = 1'b0;
    for (int record = 0; record < VoidRecords; record++) begin
      if (voids.valid[record] && (voids.slot[record] == slot)) hit = 1'b1;
    end
    return hit;
  endfunction

  assign current = pointers_i;
  assign slots = ring_slots(ring_i.slots_log2);

  // ========================================================================
  // Common terms
  // ========================================================================

  assign ring_full = (current.head - current.tail) >= slots;
  assign retained = current.tail != current.send;
  assign unsent = current.send != current.commit;

  // Run of void slots at send, at most one per record
  assign void_run[0] = is_void(current.voids, current.send);
  assign void_run[1] = void_run[0] && is_void(current.voids, current.send + 1'b1);
  assign void_at_send = void_run[0];
  assign void_at_tail = is_void(current.voids, current.tail);

  assign send_skipped = current.send + SlotW'(void_run[0]) + SlotW'(void_run[1]);
  assign send_granted = send_skipped + 1'b1;
  assign grant_has = send_skipped != current.commit;

  // A data grant picked for a path other than that of its slot answers
  // GrantStale and leaves the stream as it was, void slots at send included.
  // Slot B exists only in a two-path mode.
  assign slot_path_ok = op_i.path_slot ?
      (current.mode.two_path && (op_i.path == current.mode.path_b)) :
      (op_i.path == current.mode.path_a);
  assign grant_stale = (op_i.op == OpGrant) && !slot_path_ok;
  assign grant_wait = (op_i.op == OpGrant) && !grant_stale && grant_wait_i;

  // A write error needs no record when nothing is retained and only void
  // slots are unsent, because send and tail then pass them all
  assign unsent_void = !grant_has;
  assign record_free = !current.voids.valid[VoidRecords-1];
  assign record_needed = retained || !unsent_void;
  assign oldest_retained = (current.voids.slot[0] - current.tail) < (current.send - current.tail);

  // Sequence number to slot: step down from send, one more slot for every
  // void record passed, newest record first
  assign seq_distance = current.next_seq - op_i.value;
  assign void_newer = SlotW'(current.voids.valid[1] &&
                             ((current.send - current.voids.slot[1] - 1'b1) < seq_distance));
  assign void_older = SlotW'(current.voids.valid[0] &&
                             ((current.send - current.voids.slot[0] - 1'b1) <
                              (seq_distance + void_newer)));
  assign slot_distance = seq_distance + void_newer + void_older;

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
            next.tail          = current.tail + 1'b1;
            result.early_count = SlotW'(!void_at_tail);
          end
        end else if (void_at_send) begin
          // The void slot holds no packet, so it is reused without a drop
          result.alloc_done = !victim_in_flight_i;
          if (result.alloc_done) begin
            next.tail = current.tail + 1'b1;
            next.send = current.send + 1'b1;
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
        end else if (!record_needed || record_free) begin
          result.commit_done = 1'b1;
          result.void_record = record_needed;
          next.commit        = current.commit + 1'b1;
          if (!record_needed) begin
            next.send = current.commit + 1'b1;
            next.tail = current.commit + 1'b1;
          end
          result.event_valid  = 1'b1;
          result.event_kind   = EvDropWrite;
          result.event_number = current.commit;
        end else if (oldest_retained) begin
          // The retained packets below the oldest void slot are released
          // early and its record is reused. When both void slots are still
          // unsent, the commit waits for a grant or a drop-oldest instead.
          result.commit_done  = 1'b1;
          result.void_record  = 1'b1;
          result.early_count  = current.voids.slot[0] - current.tail;
          next.commit         = current.commit + 1'b1;
          next.tail           = current.voids.slot[0] + 1'b1;
          result.event_valid  = 1'b1;
          result.event_kind   = EvDropWrite;
          result.event_number = current.commit;
        end
      end

      // ACK point and window base
      OpAck: begin
        if (ack_ahead && ack_within) begin
          next.ack_point = op_i.value;
          if (slot_distance < (current.send - current.tail)) begin
            next.tail = current.send - slot_distance;
          end
        end
        if (base_ahead && base_within) next.window_base = op_i.base;
      end

      // Departure grant, which passes the void slots at send
      OpGrant: begin
        if (grant_stale) begin
          result.status = GrantStale;
        end else if (grant_wait) begin
          result.status = GrantWait;
        end else begin
          next.send = send_skipped;
          if (grant_has) begin
            result.status        = GrantOk;
            result.read_valid    = 1'b1;
            result.slot          = send_skipped;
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
        end else if (slot_distance <= (current.send - current.tail)) begin
          result.status     = GrantOk;
          result.read_valid = 1'b1;
          result.slot       = current.send - slot_distance;
        end else begin
          result.status = GrantLeftRing;
        end
      end

      // Probe, answered with the next sequence number and no slot
      OpProbe: begin
        result.status     = GrantOk;
        result.read_valid = 1'b1;
        result.seq        = current.next_seq;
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
  // Void records
  // ========================================================================

  // A new void slot lies above every record. When both are taken, the
  // oldest has been released with the commit and record 1 moves down. When
  // only void slots are left unsent, send passes them, and tail too when
  // nothing is retained, so no void slot waits at send for a later commit.
  // Records that tail passes are freed, oldest first.
  always_comb begin
    records = current.voids;
    if (result.void_record) begin
      if (records.valid[1]) begin
        records.slot[0] = records.slot[1];
        records.slot[1] = current.commit;
      end else if (!records.valid[0]) begin
        records.valid[0] = 1'b1;
        records.slot[0]  = current.commit;
      end else begin
        records.valid[1] = 1'b1;
        records.slot[1]  = current.commit;
      end
    end

    settled = next;
    trailing_void = ((next.commit - next.send) == SlotW'(1) && is_void(records, next.send)) ||
        ((next.commit - next.send) == SlotW'(2) && is_void(records, next.send) &&
         is_void(records, next.send + 1'b1));
    if (trailing_void) begin
      settled.send = next.commit;
      if (next.tail == next.send) settled.tail = next.commit;
    end

    for (int record = 0; record < VoidRecords; record++) begin
      record_passed[record] = records.valid[record] &&
          ((records.slot[record] - current.tail) < (settled.tail - current.tail));
    end
    settled.voids = records;
    if (record_passed[1]) begin
      settled.voids.valid = '0;
    end else if (record_passed[0]) begin
      settled.voids.valid[0] = records.valid[1];
      settled.voids.valid[1] = 1'b0;
      settled.voids.slot[0]  = records.slot[1];
    end

    // Checkpoints cover nothing once every retained packet has left, so
    // the queue is emptied and the stream drops out of the age scan
    if (((settled.tail != current.tail) || (settled.send != current.send)) &&
        (settled.tail == settled.send)) begin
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
