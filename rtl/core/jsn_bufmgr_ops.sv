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
  logic          [   VoidRecords-1:0] record_at_send;
  logic          [   VoidRecords-1:0] record_at_tail;
  logic          [   VoidRecords-1:0] record_retained;
  logic          [   VoidRecords-1:0] record_above;
  logic          [VoidRecords-1:0][SlotW-1:0] record_end;
  logic          [    VoidCountW-1:0] record_count;
  logic          [         SlotW-1:0] newest_end;
  logic                               record_extend;
  logic                               unsent_void;
  logic                               record_free;
  logic                               record_needed;
  logic                               oldest_retained;
  logic          [         SlotW-1:0] void_newer;
  logic          [         SlotW-1:0] void_above;

  // Records with the new run, then as settled
  logic          [     VoidRecords:0] run_valid;
  logic          [VoidRecords:0][SlotW-1:0] run_start;
  logic          [VoidRecords:0][SlotW-1:0] run_end;
  logic          [     VoidRecords:0] run_passed;
  logic          [    VoidCountW-1:0] passed_count;
  logic                               trailing_void;

  // Grant, retransmit check and ACK point
  logic          [         SlotW-1:0] send_skipped;
  logic          [         SlotW-1:0] send_granted;
  logic                               grant_has;
  logic                               grant_stale;
  logic                               grant_wait;
  logic                               slot_path_ok;
  logic          [          SeqW-1:0] seq_distance;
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

  assign current = pointers_i;
  assign slots = ring_slots(ring_i.slots_log2);

  // ========================================================================
  // Common terms
  // ========================================================================

  assign ring_full = (current.head - current.tail) >= slots;
  assign retained = current.tail != current.send;
  assign unsent = current.send != current.commit;

  // Position of every record against send and tail. A run starts at or
  // above tail, and send is never strictly inside one.
  always_comb begin
    record_count = '0;
    for (int record = 0; record < VoidRecords; record++) begin
      record_end[record] = current.voids.start[record] + SlotW'(current.voids.length[record]);
      record_at_send[record] = current.voids.valid[record] &&
          ((current.send - current.voids.start[record]) < SlotW'(current.voids.length[record]));
      record_at_tail[record] = current.voids.valid[record] &&
          ((current.tail - current.voids.start[record]) < SlotW'(current.voids.length[record]));
      record_retained[record] = current.voids.valid[record] &&
          ((current.voids.start[record] - current.tail) < (current.send - current.tail));
      if (current.voids.valid[record]) record_count = VoidCountW'(record + 1);
    end
  end

  assign void_at_send = record_at_send != '0;
  assign void_at_tail = record_at_tail != '0;

  // A grant passes the whole run at send
  always_comb begin
    send_skipped = current.send;
    for (int record = 0; record < VoidRecords; record++) begin
      if (record_at_send[record]) send_skipped = record_end[record];
    end
  end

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
  // slots are unsent, because send and tail then pass them all. A write
  // error right after the newest run makes that run longer.
  assign unsent_void = !grant_has;
  assign record_free = !current.voids.valid[VoidRecords-1];
  assign record_needed = retained || !unsent_void;
  assign oldest_retained = record_retained[0];
  assign record_extend = (record_count != '0) && (newest_end == current.commit);

  always_comb begin
    newest_end = '0;
    for (int record = 0; record < VoidRecords; record++) begin
      if (current.voids.valid[record]) newest_end = record_end[record];
    end
  end

  // Sequence number to slot. A retained run lies above the slot sought when
  // fewer than the distance of packets lie between its end and send.
  always_comb begin
    void_newer = '0;
    void_above = '0;
    for (int record = VoidRecords - 1; record >= 0; record--) begin
      record_above[record] = record_retained[record] &&
          ((current.send - record_end[record] - void_newer) < seq_distance);
      if (record_retained[record]) void_newer = void_newer + SlotW'(current.voids.length[record]);
      if (record_above[record]) void_above = void_above + SlotW'(current.voids.length[record]);
    end
  end

  assign seq_distance = current.next_seq - op_i.value;
  assign slot_distance = seq_distance + void_above;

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
        end else if (!record_needed || record_extend || record_free) begin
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
          // Every record is taken and the oldest run was sent past. The
          // packets below it are released early and tail passes the run.
          // When every run is still unsent, the commit waits instead.
          result.commit_done  = 1'b1;
          result.void_record  = 1'b1;
          result.early_count  = current.voids.start[0] - current.tail;
          next.commit         = current.commit + 1'b1;
          next.tail           = record_end[0];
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

  // A new void slot lies above every record and either extends the newest
  // run or opens one after it, in a fifth entry when every record is taken.
  // When only void slots are left unsent, send passes them, and tail too
  // when nothing is retained, so no void slot waits at send for a later
  // commit. Runs that tail passes are freed and one that it enters is cut.
  always_comb begin
    for (int record = 0; record < VoidRecords; record++) begin
      run_valid[record] = current.voids.valid[record];
      run_start[record] = current.voids.start[record];
      run_end[record]   = record_end[record];
    end
    run_valid[VoidRecords] = 1'b0;
    run_start[VoidRecords] = current.commit;
    run_end[VoidRecords]   = current.commit + 1'b1;
    if (result.void_record) begin
      for (int record = 0; record <= VoidRecords; record++) begin
        if (record_extend && (record_count == VoidCountW'(record + 1))) begin
          run_end[record] = current.commit + 1'b1;
        end
        if (!record_extend && (record_count == VoidCountW'(record))) begin
          run_valid[record] = 1'b1;
          run_start[record] = current.commit;
          run_end[record]   = current.commit + 1'b1;
        end
      end
    end

    settled = next;
    trailing_void = 1'b0;
    for (int record = 0; record <= VoidRecords; record++) begin
      if (run_valid[record] && (next.send != next.commit) &&
          ((next.send - run_start[record]) < (run_end[record] - run_start[record])) &&
          (run_end[record] == next.commit)) begin
        trailing_void = 1'b1;
      end
    end
    if (trailing_void) begin
      settled.send = next.commit;
      if (next.tail == next.send) settled.tail = next.commit;
    end

    passed_count = '0;
    for (int record = 0; record <= VoidRecords; record++) begin
      run_passed[record] = run_valid[record] &&
          ((run_end[record] - current.tail) <= (settled.tail - current.tail));
      if (run_passed[record]) passed_count = VoidCountW'(record + 1);
      if (run_valid[record] && !run_passed[record] &&
          ((run_start[record] - current.tail) < (settled.tail - current.tail))) begin
        run_start[record] = settled.tail;
      end
    end

    settled.voids = '0;
    for (int record = 0; record < VoidRecords; record++) begin
      for (int source = 0; source <= VoidRecords; source++) begin
        if (32'(source) == 32'(record) + 32'(passed_count)) begin
          settled.voids.valid[record]  = run_valid[source];
          settled.voids.start[record]  = run_start[source];
          settled.voids.length[record] = RunLengthW'(run_end[source] - run_start[source]);
        end
      end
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
