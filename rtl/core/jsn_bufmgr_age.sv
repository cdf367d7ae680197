// ==========================================================================
// jsn_bufmgr_age.sv : age checkpoint queue step of one stream
// ==========================================================================

module jsn_bufmgr_age
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter int unsigned NUM_CHECKPOINTS = 5
) (
    input  checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_i,
    input  logic        [ CheckpointIdxW-1:0] head_i,
    input  logic        [ CheckpointIdxW-1:0] count_i,
    input  logic        [          TickW-1:0] now_i,
    input  logic        [     RetentionW-1:0] retention_i,
    input  logic        [       QuantumW-1:0] quantum_i,
    input  logic        [          SlotW-1:0] send_i,
    input  logic        [          SlotW-1:0] tail_i,
    input  logic                              expire_i,
    input  logic                              grant_i,
    input  logic                              skip_i,
    input  logic        [          SlotW-1:0] granted_i,
    output checkpoint_t [NUM_CHECKPOINTS-1:0] checkpoint_o,
    output logic        [ CheckpointIdxW-1:0] head_o,
    output logic        [ CheckpointIdxW-1:0] count_o,
    output logic        [          SlotW-1:0] tail_o,
    output logic        [NUM_CHECKPOINTS-1:0] write_o,
    output logic                              release_o,
    output logic                              uncovered_o
);

  localparam int unsigned Entries = NUM_CHECKPOINTS;
  localparam int unsigned SumW = CheckpointIdxW + 2;

  function automatic logic [CheckpointIdxW-1:0] wrap(input logic [SumW-1:0] index);
    return queue_position(index, SumW'(Entries));
  endfunction

  // Per entry, all compared in parallel
  logic [       Entries-1:0] past_retention;
  logic [       Entries-1:0] past_quantum;
  logic [       Entries-1:0] past_two_quanta;
  logic [       Entries-1:0] at_send;
  logic [       Entries-1:0] above_tail;

  // Queue positions
  logic [       Entries-1:0] expired;
  logic [CheckpointIdxW-1:0] expired_count;
  logic [CheckpointIdxW-1:0] last_expired;
  logic [CheckpointIdxW-1:0] newest;
  logic [CheckpointIdxW-1:0] first_free;
  logic [CheckpointIdxW-1:0] second_free;
  logic [CheckpointIdxW-1:0] count_expired;
  logic [CheckpointIdxW-1:0] count_closed;
  logic [CheckpointIdxW-1:0] close_position;
  logic [CheckpointIdxW-1:0] grant_position;
  logic                      full_expired;
  logic                      full_closed;

  // Decisions
  logic                      tail_at_send;
  logic                      uncovered;
  logic                      close_window;
  logic                      push_grant;
  logic [         TickW-1:0] close_tick;

  // ========================================================================
  // Parallel compares
  // ========================================================================

  // A tick at or before now - span has aged by span. Two quanta cover the
  // check against a closed window, whose tick is the newest tick plus one
  // quantum.
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      past_retention[entry]  = (now_i - checkpoint_i[entry].tick) >= TickW'(retention_i);
      past_quantum[entry]    = (now_i - checkpoint_i[entry].tick) >= TickW'(quantum_i);
      past_two_quanta[entry] = (now_i - checkpoint_i[entry].tick) >= TickW'({quantum_i, 1'b0});
      at_send[entry]         = checkpoint_i[entry].send == send_i;
      above_tail[entry]      = (send_i - checkpoint_i[entry].send) < (send_i - tail_i);
    end
  end

  // ========================================================================
  // Expiry
  // ========================================================================

  // Checkpoint ticks rise from head to newest, so the expired entries form
  // a prefix of the queue
  always_comb begin
    for (int position = 0; position < Entries; position++) begin
      expired[position] = expire_i && (CheckpointIdxW'(position) < count_i) &&
          past_retention[wrap(SumW'(head_i)+SumW'(position))];
    end

    expired_count = '0;
    for (int position = 0; position < Entries; position++) begin
      if (expired[position] && (expired_count == CheckpointIdxW'(position))) begin
        expired_count = CheckpointIdxW'(position + 1);
      end
    end

    last_expired = wrap(SumW'(head_i) + SumW'(expired_count) + SumW'(Entries - 1));
    release_o    = (expired_count != '0) && above_tail[last_expired];
    tail_o       = release_o ? checkpoint_i[last_expired].send : tail_i;
  end

  // ========================================================================
  // Window close and grant push
  // ========================================================================

  // Expiry removes entries at the head, so the newest entry and the first
  // free position do not depend on it. Packets granted since the newest
  // checkpoint all left within one quantum of it, and a checkpoint at the
  // end of that window covers them.
  always_comb begin
    newest = wrap(SumW'(head_i) + SumW'(count_i) + SumW'(Entries - 1));
    first_free = wrap(SumW'(head_i) + SumW'(count_i));
    second_free = wrap(SumW'(head_i) + SumW'(count_i) + SumW'(1));
    count_expired = count_i - expired_count;
    full_expired = count_expired == CheckpointIdxW'(Entries);

    // A grant that steps over a void slot first releases every retained
    // packet, which leaves nothing uncovered
    tail_at_send = release_o ? at_send[last_expired] : (tail_i == send_i);
    uncovered = !skip_i && !at_send[newest] && !tail_at_send;
    close_window = uncovered && past_quantum[newest];
    close_tick = checkpoint_i[newest].tick + TickW'(quantum_i);

    // A full queue moves its newest entry up instead of growing. The entry
    // then covers later packets only, so nothing is released early.
    close_position = full_expired ? newest : first_free;
    count_closed = count_expired + CheckpointIdxW'(close_window && !full_expired);
    full_closed = count_closed == CheckpointIdxW'(Entries);

    push_grant     = grant_i && ((count_closed == '0) ||
                                 (close_window ? past_two_quanta[newest] : past_quantum[newest]));
    if (full_closed) grant_position = close_window ? close_position : newest;
    else grant_position = close_window ? second_free : first_free;
  end

  always_comb begin
    checkpoint_o = checkpoint_i;
    write_o      = '0;
    if (close_window) begin
      checkpoint_o[close_position] = '{send: send_i, tick: close_tick};
      write_o[close_position]      = 1'b1;
    end
    if (push_grant) begin
      checkpoint_o[grant_position] = '{send: granted_i, tick: now_i};
      write_o[grant_position]      = 1'b1;
    end
    head_o  = wrap(SumW'(head_i) + SumW'(expired_count));
    count_o = count_closed + CheckpointIdxW'(push_grant && !full_closed);
  end

  // Granted packets left without a checkpoint; a grant push covers every
  // packet below it
  assign uncovered_o = !push_grant && ((uncovered && !close_window) || grant_i);

endmodule
