// ==========================================================================
// jsn_bufmgr_ref_pkg.sv : reference model of the buffer manager
// ==========================================================================

package jsn_bufmgr_ref_pkg;

  import jsn_pkg::*;

  // ------------------------------------------------------------------------
  // Types
  // ------------------------------------------------------------------------

  typedef enum int {
    AllocWait,
    AllocPlain,
    AllocReclaim,
    AllocVoid,
    AllocDrop
  } alloc_action_e;

  typedef struct {
    int unsigned stream;
    bit [31:0]   slot;
    int          tag;
  } read_entry_t;

  // Serial-number order, a before b when b - a is positive as signed
  function automatic bit seq_before(bit [31:0] a, bit [31:0] b);
    return signed'(a - b) < 0;
  endfunction

  function automatic bit [15:0] distance16(bit [31:0] distance);
    return (distance > 32'hFFFF) ? 16'hFFFF : distance[15:0];
  endfunction

  // ------------------------------------------------------------------------
  // One stream
  // ------------------------------------------------------------------------

  class stream_model;
    bit     [31:0] head;
    bit     [31:0] commit;
    bit     [31:0] send;
    bit     [31:0] tail;
    bit     [31:0] next_seq;
    bit     [31:0] ack_point;
    bit            void_slots[bit [31:0]];
    longint        unsent_notes;
    mode_t         mode;
    bit     [33:0] base;
    bit     [ 4:0] slots_log2;
    bit     [11:0] stride;
    bit     [23:0] retention;
    bit     [31:0] grant_tick[bit [31:0]];

    function new();
      reset();
    endfunction

    function void reset();
      head      = 0;
      commit    = 0;
      send      = 0;
      tail      = 0;
      next_seq  = 0;
      ack_point = 0;
      void_slots.delete();
      unsent_notes = 0;
      mode         = '0;
      base         = 0;
      slots_log2   = 0;
      stride       = 12'd129;
      retention    = 0;
      grant_tick.delete();
    endfunction

    function bit [31:0] slots();
      return 32'd1 << slots_log2;
    endfunction

    function bit [39:0] address(bit [31:0] slot);
      bit [31:0] index;
      index = slot & (slots() - 32'd1);
      return (40'(base) << 6) + 40'(index) * 40'(stride) * 40'd64;
    endfunction

    // Void slots from send onwards without a packet between them
    function int unsigned void_run();
      int unsigned run;
      run = 0;
      while (void_slots.exists(send + run)) run++;
      return run;
    endfunction

    // Every slot in [send, commit) is void
    function bit only_voids_unsent();
      return send + void_run() == commit;
    endfunction

    // Moves send past the void slots at send. [tail, send) must keep
    // consecutive sequence numbers, so the retained packets below them are
    // released; returns their number.
    function longint skip_voids();
      bit [31:0] released;
      released = send - tail;
      while (void_slots.exists(
          send
      )) begin
        void_slots.delete(send);
        send++;
      end
      move_tail(send);
      return longint'(released);
    endfunction

    // Packets released from the tail forget their departure tick
    function void move_tail(bit [31:0] new_tail);
      while (tail != new_tail) begin
        grant_tick.delete(tail);
        tail++;
      end
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Buffer manager
  // ------------------------------------------------------------------------

  class bufmgr_model;
    int unsigned num_streams;
    int unsigned num_reads;
    int unsigned num_void_slots;
    stream_model streams               [];
    read_entry_t reads                 [$             ];

    // Expected counter totals
    longint      count_granted;
    longint      count_drop;
    longint      count_early;

    // Statistics for coverage
    longint      seen_alloc            [alloc_action_e];
    longint      seen_void_skip;
    longint      seen_void_record;
    longint      seen_void_commit_skip;
    longint      seen_void_run;
    longint      seen_grant_empty;
    longint      seen_retx_ok;
    longint      seen_retx_below;
    longint      seen_retx_left;
    longint      seen_ack_taken;
    longint      seen_ack_ignored;
    longint      seen_ack_release;
    longint      seen_age_release;
    longint      seen_age_packets;
    longint      seen_write_error;

    function new(int unsigned streams_count, int unsigned reads_count,
                 int unsigned void_slots_count);
      num_streams    = streams_count;
      num_reads      = reads_count;
      num_void_slots = void_slots_count;
      streams        = new[streams_count];
      foreach (streams[s]) streams[s] = new();
      reset();
    endfunction

    function void reset();
      foreach (streams[s]) streams[s].reset();
      reads.delete();
      count_granted = 0;
      count_drop    = 0;
      count_early   = 0;
    endfunction

    // ----------------------------------------------------------------------
    // Configuration bus
    // ----------------------------------------------------------------------

    function void cfg_write(bit [19:0] addr, bit [31:0] data);
      int unsigned stream;
      bit [5:0]    offset;
      if (addr < 20'h4000 || addr >= 20'h6000) return;
      stream = (32'(addr) - 32'h4000) >> 6;
      offset = addr[5:0];
      if (stream >= num_streams) return;
      case (offset)
        6'h08:   streams[stream].base[25:0] = data[31:6];
        6'h0C:   streams[stream].base[33:26] = data[7:0];
        6'h10:   streams[stream].slots_log2 = data[4:0];
        6'h14:   streams[stream].stride = data[11:0];
        6'h1C:   streams[stream].retention = data[23:0];
        default: ;
      endcase
    endfunction

    // ----------------------------------------------------------------------
    // Reads in flight
    // ----------------------------------------------------------------------

    function bit in_flight(int unsigned stream, bit [31:0] slot);
      foreach (reads[i]) if (reads[i].stream == stream && reads[i].slot == slot) return 1;
      return 0;
    endfunction

    function int reads_count();
      return reads.size();
    endfunction

    function void add_read(int unsigned stream, bit [31:0] slot);
      read_entry_t entry;
      entry.stream = stream;
      entry.slot   = slot;
      entry.tag    = -1;
      reads.push_back(entry);
    endfunction

    // The read engine reports the tag that the grant carried
    function string bind_tag(int unsigned stream, bit [31:0] slot, int tag);
      foreach (reads[i]) begin
        if (reads[i].tag == tag) return $sformatf("tag %0d given to two reads in flight", tag);
      end
      foreach (reads[i]) begin
        if (reads[i].tag < 0 && reads[i].stream == stream && reads[i].slot == slot) begin
          reads[i].tag = tag;
          return "";
        end
      end
      return $sformatf("read of stream %0d slot %0d was not granted", stream, slot);
    endfunction

    function string read_done(int tag);
      foreach (reads[i]) begin
        if (reads[i].tag == tag) begin
          reads.delete(i);
          return "";
        end
      end
      return $sformatf("read done for tag %0d with no read in flight", tag);
    endfunction

    // ----------------------------------------------------------------------
    // Void slots
    // ----------------------------------------------------------------------

    function int unsigned void_total();
      int unsigned total;
      total = 0;
      foreach (streams[s]) total += streams[s].void_slots.num();
      return total;
    endfunction

    // ----------------------------------------------------------------------
    // Alloc
    // ----------------------------------------------------------------------

    function alloc_action_e alloc_action(int unsigned s);
      stream_model   st;
      alloc_action_e action;
      st = streams[s];
      if (st.head - st.tail < st.slots()) action = AllocPlain;
      else if (st.tail != st.send) action = AllocReclaim;
      else if (st.void_slots.exists(st.send)) action = AllocVoid;
      else if (st.mode.overflow == OvfDropOldest && st.send != st.commit) action = AllocDrop;
      else return AllocWait;
      if (in_flight(s, st.head - st.slots())) return AllocWait;
      return action;
    endfunction

    // Applies a completed alloc; returns an error text when it was not due
    function string alloc_complete(int unsigned s, output alloc_rsp_t rsp, output bit drop,
                                   output event_t drop_event);
      stream_model   st;
      alloc_action_e action;
      st         = streams[s];
      drop       = 0;
      drop_event = '0;
      rsp        = '0;
      action     = alloc_action(s);
      if (action == AllocWait) begin
        if (in_flight(s, st.head - st.slots()))
          return $sformatf(
              "alloc of stream %0d slot %0d while slot %0d has a read in flight",
              s,
              st.head,
              st.head - st.slots()
          );
        return $sformatf(
            "alloc of stream %0d completed with the ring full (head %0d tail %0d)",
            s,
            st.head,
            st.tail
        );
      end
      seen_alloc[action]++;
      case (action)
        AllocReclaim: begin
          st.move_tail(st.tail + 1);
          count_early++;
        end
        AllocVoid: begin
          st.void_slots.delete(st.send);
          st.move_tail(st.tail + 1);
          st.send++;
        end
        AllocDrop: begin
          drop              = 1;
          drop_event.kind   = EvDropOldest;
          drop_event.stream = StreamW'(s);
          drop_event.number = st.send;
          st.move_tail(st.tail + 1);
          st.send++;
          st.unsent_notes--;
          count_drop++;
        end
        default: ;
      endcase
      rsp.stream = StreamW'(s);
      rsp.slot   = st.head;
      rsp.addr   = st.address(st.head);
      st.head++;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Commit
    // ----------------------------------------------------------------------

    // A write-error commit waits only while every void slot of the table
    // is taken and its stream has a packet before it that can be granted
    function bit commit_can(int unsigned s, bit write_error);
      stream_model st;
      st = streams[s];
      if (!write_error || st.only_voids_unsent()) return 1;
      return void_total() < num_void_slots;
    endfunction

    function string commit_complete(int unsigned s, bit [31:0] slot, bit write_error,
                                    output bit note, output bit drop_write);
      stream_model st;
      st         = streams[s];
      note       = 0;
      drop_write = 0;
      if (slot != st.commit)
        return $sformatf("commit of stream %0d slot %0d, expected slot %0d", s, slot, st.commit);
      if (!commit_can(s, write_error))
        return $sformatf(
            "write-error commit of stream %0d slot %0d completed with %0d void slots waiting",
            s,
            slot,
            void_total()
        );
      if (!write_error) begin
        st.commit++;
        st.unsent_notes++;
        note = 1;
        return "";
      end
      seen_write_error++;
      if (st.only_voids_unsent()) begin
        seen_void_commit_skip++;
        count_early += st.skip_voids();
        st.send++;
        st.move_tail(st.send);
      end else begin
        seen_void_record++;
        st.void_slots[st.commit] = 1;
      end
      st.commit++;
      drop_write = 1;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Departure grant
    // ----------------------------------------------------------------------

    function grant_rsp_t grant(int unsigned s, bit [PortW-1:0] port, bit [31:0] now);
      stream_model st;
      grant_rsp_t  rsp;
      st               = streams[s];
      rsp              = '0;
      rsp.frame.port   = port;
      rsp.frame.kind   = KindData;
      rsp.frame.stream = StreamW'(s);
      if (st.void_run() > 0) begin
        if (st.void_run() > 1) seen_void_run++;
        seen_void_skip++;
        count_early += st.skip_voids();
      end
      if (st.send == st.commit) begin
        rsp.status = GrantEmpty;
        seen_grant_empty++;
        return rsp;
      end
      rsp.status             = GrantOk;
      rsp.frame.path         = st.mode.path_a;
      rsp.frame.seq          = st.next_seq;
      rsp.frame.release_dist = distance16(st.next_seq - st.ack_point);
      rsp.frame.mode         = st.mode;
      rsp.frame.slot         = st.send;
      rsp.frame.addr         = st.address(st.send);
      st.grant_tick[st.send] = now;
      add_read(s, st.send);
      st.next_seq++;
      st.send++;
      st.unsent_notes--;
      count_granted++;
      return rsp;
    endfunction

    // ----------------------------------------------------------------------
    // Retransmit check
    // ----------------------------------------------------------------------

    function grant_rsp_t retx(int unsigned s, bit [PortW-1:0] port, bit [31:0] seq);
      stream_model st;
      grant_rsp_t rsp;
      bit [31:0] distance;
      bit [31:0] slot;
      st               = streams[s];
      rsp              = '0;
      rsp.frame.port   = port;
      rsp.frame.kind   = KindRetx;
      rsp.frame.stream = StreamW'(s);
      rsp.frame.seq    = seq;
      if (!seq_before(seq, st.next_seq) || seq_before(seq, st.ack_point)) begin
        rsp.status = GrantBelowAck;
        seen_retx_below++;
        return rsp;
      end
      distance = st.next_seq - seq;
      slot     = st.send - distance;
      if (distance > st.send - st.tail) begin
        rsp.status = GrantLeftRing;
        seen_retx_left++;
        return rsp;
      end
      rsp.status             = GrantOk;
      rsp.frame.path         = st.mode.path_a;
      rsp.frame.release_dist = distance16(seq - st.ack_point);
      rsp.frame.mode         = st.mode;
      rsp.frame.slot         = slot;
      rsp.frame.addr         = st.address(slot);
      add_read(s, slot);
      seen_retx_ok++;
      return rsp;
    endfunction

    // ----------------------------------------------------------------------
    // ACK point, mode commit, status
    // ----------------------------------------------------------------------

    function void ack(int unsigned s, bit [31:0] ack_point);
      stream_model st;
      bit [31:0] unacked;
      st = streams[s];
      if (!seq_before(st.ack_point, ack_point) || seq_before(st.next_seq, ack_point)) begin
        seen_ack_ignored++;
        return;
      end
      seen_ack_taken++;
      st.ack_point = ack_point;
      unacked      = st.next_seq - ack_point;
      if (unacked < st.send - st.tail) begin
        seen_ack_release++;
        st.move_tail(st.send - unacked);
      end
    endfunction

    function void mode_commit(int unsigned s, mode_t mode);
      streams[s].mode = mode;
    endfunction

    function stream_state_t status(int unsigned s);
      stream_state_t state;
      state.head     = streams[s].head;
      state.commit   = streams[s].commit;
      state.send     = streams[s].send;
      state.tail     = streams[s].tail;
      state.next_seq = streams[s].next_seq;
      return state;
    endfunction

    // ----------------------------------------------------------------------
    // Release by age
    // ----------------------------------------------------------------------

    // The time of a release by age is the design's choice; it is accepted
    // when every packet it releases has been retained for R ticks or more
    // and for no more than 1.25 R ticks.
    function string age_release(int unsigned s, bit [31:0] new_tail, bit [31:0] now,
                                bit check_late);
      stream_model st;
      bit [31:0] slot;
      bit [31:0] age;
      st = streams[s];
      if (new_tail - st.tail == 0 || new_tail - st.tail > st.send - st.tail)
        return $sformatf(
            "age release of stream %0d to %0d outside tail %0d send %0d",
            s,
            new_tail,
            st.tail,
            st.send
        );
      slot = st.tail;
      while (slot != new_tail) begin
        if (!st.grant_tick.exists(slot))
          return $sformatf("age release of stream %0d slot %0d that was never granted", s, slot);
        age = now - st.grant_tick[slot];
        if (age < 32'(st.retention))
          return $sformatf(
              "stream %0d slot %0d released by age after %0d ticks, R is %0d",
              s,
              slot,
              age,
              st.retention
          );
        if (check_late && age > 32'(st.retention) + 32'(st.retention / 4))
          return $sformatf(
              "stream %0d slot %0d released by age after %0d ticks, R is %0d",
              s,
              slot,
              age,
              st.retention
          );
        slot++;
      end
      slot = new_tail - st.tail;
      seen_age_release++;
      seen_age_packets += longint'(slot);
      st.move_tail(new_tail);
      return "";
    endfunction

    // Every retained packet must be gone by 1.25 R, plus one tick for the
    // cycles between the scan decision and its write
    function string age_overdue(bit [31:0] now);
      foreach (streams[s]) begin
        stream_model st;
        bit [31:0] age;
        st = streams[s];
        if (st.tail != st.send && st.grant_tick.exists(st.tail)) begin
          age = now - st.grant_tick[st.tail];
          if (age > 32'(st.retention) + 32'(st.retention / 4) + 1)
            return $sformatf(
                "stream %0d slot %0d still retained after %0d ticks, R is %0d",
                s,
                st.tail,
                age,
                st.retention
            );
        end
      end
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Invariants
    // ----------------------------------------------------------------------

    function string invariants();
      foreach (streams[s]) begin
        stream_model st;
        bit [31:0] unsent;
        st     = streams[s];
        unsent = st.commit - st.send;
        if (!(st.send - st.tail <= st.commit - st.tail && st.commit - st.tail <= st.head - st.tail))
          return $sformatf("stream %0d pointers out of order", s);
        if (st.head - st.tail > st.slots())
          return $sformatf(
              "stream %0d holds %0d packets in %0d slots", s, st.head - st.tail, st.slots()
          );
        if (st.next_seq - st.ack_point > 32'h7FFF_FFFF)
          return $sformatf("stream %0d ACK point beyond the next sequence number", s);
        foreach (st.void_slots[slot]) begin
          if (slot - st.send >= st.commit - st.send)
            return $sformatf("stream %0d void slot %0d outside the unsent packets", s, slot);
        end
        if (st.unsent_notes + longint'(st.void_slots.num()) != longint'(unsent))
          return $sformatf(
              "stream %0d holds %0d noted and %0d void slots in %0d unsent",
              s,
              st.unsent_notes,
              st.void_slots.num(),
              unsent
          );
      end
      if (void_total() > num_void_slots)
        return $sformatf("%0d void slots waiting, %0d entries", void_total(), num_void_slots);
      return "";
    endfunction
  endclass

endpackage
