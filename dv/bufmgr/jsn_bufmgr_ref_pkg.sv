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

  // Parity group of one path slot
  typedef struct {
    bit          open;
    bit          waiting;
    bit [15:0]   number;
    int unsigned members;
    bit [31:0]   first_seq;
    int unsigned k;
    int unsigned r;
    int unsigned ctx;
    int unsigned path;
    int unsigned port;
    int unsigned owed;
    int unsigned outstanding;
    bit [31:0]   last_tick;
    longint      eligible_since;
  } group_t;

  // Context binding of one port and context. A binding whose end is due
  // is free for commits issued from cycle free_from on.
  typedef struct {
    bit          bound;
    int unsigned owner;
    bit          named;
    bit          busy;
    bit          releasing;
    longint      free_from;
  } binding_t;

  typedef struct {
    int unsigned stream;
    int unsigned slot;
    int unsigned path;
    int unsigned count;
    longint      due;
  } close_t;

  // Serial-number order, a before b when b - a is positive as signed
  function automatic bit seq_before(bit [31:0] a, bit [31:0] b);
    return signed'(a - b) < 0;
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
    bit     [31:0] window_base;
    bit            void_slots[bit [31:0]];
    longint        unsent_notes;
    mode_t         mode;
    bit     [33:0] base;
    bit     [ 4:0] slots_log2;
    bit     [11:0] stride;
    bit     [23:0] retention;
    bit     [31:0] grant_tick[bit [31:0]];
    group_t        groups    [2];
    bit     [15:0] last_number;

    function new();
      reset();
    endfunction

    function void reset();
      head        = 0;
      commit      = 0;
      send        = 0;
      tail        = 0;
      next_seq    = 0;
      ack_point   = 0;
      window_base = 0;
      void_slots.delete();
      unsent_notes = 0;
      mode         = '0;
      base         = 0;
      slots_log2   = 0;
      stride       = 12'd129;
      retention    = 0;
      grant_tick.delete();
      last_number  = 0;
      foreach (groups[slot]) begin
        groups[slot]                = '{default: 0};
        groups[slot].eligible_since = -1;
      end
    endfunction

    function bit [PathW-1:0] slot_path(int unsigned slot);
      return (slot != 0) ? mode.path_b : mode.path_a;
    endfunction

    function int unsigned slot_ctx(int unsigned slot);
      return (slot != 0) ? int'(mode.ctx_b) : int'(mode.ctx_a);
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

    // Void slots at send are passed and stay recorded below send
    function void skip_voids();
      while (void_slots.exists(send)) send++;
    endfunction

    // With only void slots unsent, send passes them, and tail as well when
    // nothing is retained
    function void settle();
      if (send == commit || !only_voids_unsent()) return;
      if (tail == send) begin
        send = commit;
        move_tail(commit);
      end else begin
        send = commit;
      end
    endfunction

    // Packets and void slots released from the tail are forgotten
    function void move_tail(bit [31:0] new_tail);
      while (tail != new_tail) begin
        grant_tick.delete(tail);
        void_slots.delete(tail);
        tail++;
      end
    endfunction

    // Slot of the retained packet d sequence numbers below next_seq, found
    // by walking down from send over the void slots; returns 0 when the
    // walk leaves [tail, send)
    function bit slot_of(bit [31:0] distance, output bit [31:0] slot);
      bit [31:0] packets;
      slot    = send;
      packets = 0;
      while (packets != distance) begin
        if (slot == tail) return 0;
        slot--;
        if (!void_slots.exists(slot)) packets++;
      end
      return 1;
    endfunction

    // Write errors of the stream that need a record now
    function bit needs_record();
      return tail != send || !only_voids_unsent();
    endfunction

    // A void slot right below commit takes the new one into its run
    function bit extends_run();
      return commit != tail && void_slots.exists(commit - 1);
    endfunction

    // Runs of consecutive void slots in [tail, commit)
    function int unsigned void_runs();
      int unsigned runs;
      runs = 0;
      foreach (void_slots[slot]) if (slot == tail || !void_slots.exists(slot - 1)) runs++;
      return runs;
    endfunction

    // Void slot nearest above tail, or commit when there is none
    function bit [31:0] oldest_void();
      bit [31:0] oldest;
      oldest = commit;
      foreach (void_slots[slot]) if (slot - tail < oldest - tail) oldest = slot;
      return oldest;
    endfunction

    // Void slot sent past, so it lies in [tail, send)
    function bit is_retained(bit [31:0] slot);
      return slot - tail < send - tail;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Buffer manager
  // ------------------------------------------------------------------------

  class bufmgr_model;
    int unsigned num_streams;
    int unsigned num_reads;
    int unsigned num_void_records;

    // With retention_strict set, a packet released other than by its ACK
    // point or its age is recorded here for the testbench to report
    bit          retention_strict;
    string       retention_breach;
    stream_model streams                   [];
    read_entry_t reads                     [$             ];

    // Expected counter totals
    longint      count_granted;
    longint      count_drop;
    longint      count_early;
    longint      count_refused;

    // Packets released early by each operation, per stream, in order
    int unsigned early_amounts             [][$];

    // Parity groups
    int unsigned num_ports;
    int unsigned num_contexts;
    int unsigned path_port                 [];
    binding_t    bindings                  [][];
    bit   [23:0] group_timeout;
    longint      cycle_now;
    close_t      expect_close              [$];
    longint      seen_member;
    longint      seen_close_k;
    longint      seen_close_commit;
    longint      seen_close_timeout;
    longint      seen_grant_wait;
    longint      seen_parity_ok;
    longint      seen_parity_empty;
    longint      seen_refused_foreign;
    longint      seen_refused_paths;
    longint      seen_refused_twice;
    longint      seen_binding_held;
    longint      seen_two_path_member;
    longint      seen_ctx_handover_wait;

    // Statistics for coverage
    longint      seen_alloc                [alloc_action_e];
    longint      seen_void_skip;
    longint      seen_void_record;
    longint      seen_void_commit_skip;
    longint      seen_void_release;
    longint      seen_void_release_packets;
    longint      seen_void_run;
    longint      seen_void_extend;
    int unsigned void_runs_most;
    longint      seen_grant_empty;
    longint      seen_grant_stale;
    longint      seen_retx_ok;
    longint      seen_retx_below;
    longint      seen_retx_left;
    longint      seen_ack_taken;
    longint      seen_ack_ignored;
    longint      seen_ack_release;
    longint      seen_base_taken;
    longint      seen_probe;
    longint      seen_retx_over_void;
    longint      seen_void_retained;
    longint      seen_trailing_void;
    longint      seen_age_release;
    longint      seen_age_packets;
    longint      seen_write_error;

    function new(int unsigned streams_count, int unsigned reads_count,
                 int unsigned void_records_count);
      num_streams      = streams_count;
      num_reads        = reads_count;
      num_void_records = void_records_count;
      retention_strict = 1'b0;
      retention_breach = "";
      streams          = new[streams_count];
      foreach (streams[s]) streams[s] = new();
      early_amounts    = new[streams_count];
      reset();
    endfunction

    function void set_ports(int unsigned ports, int unsigned contexts, int unsigned port_of_path[]);
      num_ports    = ports;
      num_contexts = contexts;
      path_port    = port_of_path;
      bindings     = new[ports];
      foreach (bindings[p]) bindings[p] = new[contexts];
      foreach (bindings[p, c]) bindings[p][c] = '{default: 0};
    endfunction

    function void reset();
      foreach (streams[s]) streams[s].reset();
      reads.delete();
      count_granted = 0;
      count_drop    = 0;
      count_early   = 0;
      count_refused = 0;
      foreach (early_amounts[s]) early_amounts[s].delete();
      group_timeout = 0;
      cycle_now     = 0;
      expect_close.delete();
      foreach (bindings[p, c]) bindings[p][c] = '{default: 0};
    endfunction

    // ----------------------------------------------------------------------
    // Configuration bus
    // ----------------------------------------------------------------------

    function void cfg_write(bit [19:0] addr, bit [31:0] data);
      int unsigned stream;
      bit [5:0]    offset;
      if (addr == RegGroupTimeout) group_timeout = data[23:0];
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
          if (!st.void_slots.exists(st.tail)) begin
            count_early++;
            early_amounts[s].push_back(1);
            if (retention_strict)
              retention_breach = $sformatf(
                  "stream %0d slot %0d released early for a new packet", s, st.tail);
          end
          st.move_tail(st.tail + 1);
        end
        AllocVoid: begin
          st.send++;
          st.move_tail(st.tail + 1);
          st.settle();
        end
        AllocDrop: begin
          drop              = 1;
          drop_event.kind   = EvDropOldest;
          drop_event.stream = StreamW'(s);
          drop_event.number = st.send;
          drop_event.count  = EventCountW'(1);
          st.send++;
          st.move_tail(st.tail + 1);
          st.unsent_notes--;
          count_drop++;
          st.settle();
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

    // A write-error commit waits only while its stream needs a new run, has
    // a run in every record and has not sent past its oldest void slot
    function bit commit_can(int unsigned s, bit write_error);
      stream_model st;
      st = streams[s];
      if (!write_error || !st.needs_record() || st.extends_run()) return 1;
      if (st.void_runs() < num_void_records) return 1;
      return st.is_retained(st.oldest_void());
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
            "write-error commit of stream %0d slot %0d completed with %0d void runs, the oldest unsent",
            s,
            slot,
            st.void_runs()
        );
      if (!write_error) begin
        st.commit++;
        st.unsent_notes++;
        note = 1;
        return "";
      end
      seen_write_error++;
      if (!st.needs_record()) begin
        seen_void_commit_skip++;
        st.commit++;
        st.send = st.commit;
        st.move_tail(st.commit);
      end else begin
        seen_void_record++;
        if (st.tail != st.send) seen_void_retained++;

        // With every record taken, the retained packets up to the oldest
        // run leave early, and the run with them
        if (!st.extends_run() && st.void_runs() >= num_void_records) begin
          bit [31:0]   oldest;
          int unsigned released;
          oldest   = st.oldest_void();
          released = 0;
          seen_void_release++;
          for (bit [31:0] packet = st.tail; packet != oldest; packet++) begin
            if (!st.void_slots.exists(packet)) begin
              count_early++;
              seen_void_release_packets++;
              released++;
            end
          end
          if (released != 0) early_amounts[s].push_back(released);
          if (released != 0 && retention_strict)
            retention_breach = $sformatf(
                "stream %0d: %0d retained packets released early by a write error", s, released);
          while (st.void_slots.exists(oldest)) oldest++;
          st.move_tail(oldest);
        end
        if (st.extends_run()) seen_void_extend++;
        st.void_slots[st.commit] = 1;
        st.commit++;
        if (st.only_voids_unsent()) seen_trailing_void++;
        st.settle();
      end
      drop_write = 1;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Departure grant
    // ----------------------------------------------------------------------

    // A grant picked for a path other than that of its slot takes nothing
    // and moves no pointer, not even past void slots. Slot B needs a
    // two-path mode.
    function grant_rsp_t grant(int unsigned s, bit [PortW-1:0] port, bit [PathW-1:0] path,
                               bit [31:0] deadline, bit [31:0] now, int unsigned slot = 0);
      stream_model st;
      grant_rsp_t  rsp;
      st               = streams[s];
      rsp              = '0;
      rsp.frame.port   = port;
      rsp.frame.kind   = KindData;
      rsp.frame.stream = StreamW'(s);
      if ((slot != 0 && !st.mode.two_path) || path != st.slot_path(slot)) begin
        rsp.status = GrantStale;
        seen_grant_stale++;
        return rsp;
      end
      if (grant_waits(s, slot)) begin
        rsp.status = GrantWait;
        seen_grant_wait++;
        return rsp;
      end
      if (st.void_run() > 0) begin
        if (st.void_run() > 1) seen_void_run++;
        if (st.tail != st.send) seen_void_retained++;
        seen_void_skip++;
        st.skip_voids();
      end
      if (st.send == st.commit) begin
        rsp.status = GrantEmpty;
        seen_grant_empty++;
        return rsp;
      end
      rsp.status              = GrantOk;
      rsp.frame.path          = st.slot_path(slot);
      rsp.frame.seq           = st.next_seq;
      rsp.frame.release_point = st.window_base;
      rsp.frame.deadline      = deadline;
      rsp.frame.mode          = st.mode;
      rsp.frame.slot          = st.send;
      rsp.frame.addr          = st.address(st.send);
      rsp.frame.group_slot    = 1'(slot);
      if (st.mode.r != 0 && st.mode.k != 0) rsp.frame = join_group(s, slot, rsp.frame, now);
      st.grant_tick[st.send]  = now;
      add_read(s, st.send);
      st.next_seq++;
      st.send++;
      st.unsent_notes--;
      count_granted++;
      if (st.send != st.commit && st.only_voids_unsent()) seen_trailing_void++;
      st.settle();
      return rsp;
    endfunction

    // A probe reads nothing and moves no pointer
    function grant_rsp_t probe(int unsigned s, bit [PortW-1:0] port, bit [PathW-1:0] path);
      stream_model st;
      grant_rsp_t  rsp;
      st                      = streams[s];
      rsp                     = '0;
      rsp.status              = GrantOk;
      rsp.frame.port          = port;
      rsp.frame.kind          = KindProbe;
      rsp.frame.stream        = StreamW'(s);
      rsp.frame.path          = path;
      rsp.frame.seq           = st.next_seq;
      rsp.frame.release_point = st.window_base;
      rsp.frame.mode          = st.mode;
      seen_probe++;
      return rsp;
    endfunction

    // ----------------------------------------------------------------------
    // Retransmit check
    // ----------------------------------------------------------------------

    function grant_rsp_t retx(int unsigned s, bit [PortW-1:0] port, bit [31:0] seq,
                             bit [PathW-1:0] path);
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
      if (!st.slot_of(distance, slot)) begin
        rsp.status = GrantLeftRing;
        seen_retx_left++;
        return rsp;
      end
      foreach (st.void_slots[void_slot]) begin
        if (void_slot - slot < st.send - slot) seen_retx_over_void++;
      end
      rsp.status              = GrantOk;
      rsp.frame.path          = path;
      rsp.frame.release_point = st.window_base;
      rsp.frame.mode          = st.mode;
      rsp.frame.slot          = slot;
      rsp.frame.addr          = st.address(slot);
      add_read(s, slot);
      seen_retx_ok++;
      return rsp;
    endfunction

    // ----------------------------------------------------------------------
    // ACK point, mode commit, status
    // ----------------------------------------------------------------------

    function void ack(int unsigned s, bit [31:0] ack_point, bit [31:0] base);
      stream_model st;
      bit [31:0] slot;
      st = streams[s];
      if (seq_before(st.window_base, base) && !seq_before(st.next_seq, base)) begin
        seen_base_taken++;
        st.window_base = base;
      end
      if (!seq_before(st.ack_point, ack_point) || seq_before(st.next_seq, ack_point)) begin
        seen_ack_ignored++;
        return;
      end
      seen_ack_taken++;
      st.ack_point = ack_point;
      if (st.slot_of(st.next_seq - ack_point, slot) && slot != st.tail) begin
        seen_ack_release++;
        st.move_tail(slot);
      end
    endfunction

    // NEXT_SEQ is written only with the ring empty
    function string next_seq_write(int unsigned s, bit [31:0] value);
      stream_model st;
      st = streams[s];
      if (st.head != st.tail)
        return $sformatf(
            "NEXT_SEQ write of stream %0d with %0d slots in use", s, st.head - st.tail
        );
      st.next_seq    = value;
      st.ack_point   = value;
      st.window_base = value;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Parity groups
    // ----------------------------------------------------------------------

    function int unsigned port_of(bit [PathW-1:0] path);
      int unsigned index;
      index = int'(path);
      return path_port[index];
    endfunction

    // Bindings whose end has come by the cycle are freed
    function void settle_bindings(longint now_cycle);
      foreach (bindings[p, c]) begin
        if (bindings[p][c].releasing && bindings[p][c].free_from <= now_cycle)
          bindings[p][c] = '{default: 0};
      end
    endfunction

    function void maybe_release(int unsigned p, int unsigned c, longint event_cycle);
      if (bindings[p][c].bound && !bindings[p][c].named && !bindings[p][c].busy &&
          !bindings[p][c].releasing) begin
        bindings[p][c].releasing = 1;
        bindings[p][c].free_from = event_cycle + 2;
      end
    endfunction

    // The slot waits for the parity frames of its own group, and a slot with
    // no open group also for another group still holding its context
    function bit grant_waits(int unsigned s, int unsigned slot);
      stream_model st;
      int unsigned p;
      int unsigned c;
      st = streams[s];
      if (st.groups[slot].waiting) return 1;
      if (st.mode.r == 0 || st.groups[slot].open) return 0;
      p = port_of(st.slot_path(slot));
      c = st.slot_ctx(slot);
      if (bindings[p][c].busy) begin
        seen_ctx_handover_wait++;
        return 1;
      end
      return 0;
    endfunction

    function void close_group(int unsigned s, int unsigned slot);
      group_t g;
      g = streams[s].groups[slot];
      g.open           = 0;
      g.waiting        = 1;
      g.owed           = g.r;
      g.eligible_since = -1;
      streams[s].groups[slot] = g;
      expect_close.push_back('{stream: s, slot: slot, path: g.path, count: g.r, due: cycle_now});
    endfunction

    function frame_req_t join_group(int unsigned s, int unsigned slot, frame_req_t frame,
                                    bit [31:0] now);
      stream_model st;
      group_t      g;
      st = streams[s];
      g  = st.groups[slot];
      if (!g.open) begin
        st.last_number = st.last_number + 1;
        if (st.last_number == 0) st.last_number = 1;
        g.open      = 1;
        g.number    = st.last_number;
        g.members   = 0;
        g.first_seq = st.next_seq;
        g.k         = int'(st.mode.k);
        g.r         = int'(st.mode.r);
        g.ctx       = st.slot_ctx(slot);
        g.path      = int'(st.slot_path(slot));
        g.port      = port_of(st.slot_path(slot));
        g.owed      = 0;
        bindings[g.port][g.ctx].busy = 1;
      end
      frame.group       = g.number;
      frame.group_index = GroupIndexW'(g.members);
      frame.group_last  = g.members == g.k - 1;
      frame.group_k     = KW'(g.k);
      frame.group_r     = RW'(g.r);
      frame.group_ctx   = CtxW'(g.ctx);
      g.members++;
      g.outstanding++;
      g.last_tick      = now;
      g.eligible_since = -1;
      st.groups[slot]  = g;
      seen_member++;
      if (slot != 0) seen_two_path_member++;
      if (frame.group_last) begin
        seen_close_k++;
        close_group(s, slot);
      end
      return frame;
    endfunction

    function grant_rsp_t parity_grant(int unsigned s, int unsigned slot, bit [PortW-1:0] port,
                                      bit [31:0] deadline);
      stream_model st;
      grant_rsp_t  rsp;
      group_t      g;
      st               = streams[s];
      g                = st.groups[slot];
      rsp              = '0;
      rsp.frame.port   = port;
      rsp.frame.kind   = KindParity;
      rsp.frame.stream = StreamW'(s);
      if (!g.waiting || g.owed == 0) begin
        rsp.status = GrantEmpty;
        seen_parity_empty++;
        return rsp;
      end
      rsp.status              = GrantOk;
      rsp.frame.path          = PathW'(g.path);
      rsp.frame.seq           = g.first_seq;
      rsp.frame.release_point = st.window_base;
      rsp.frame.deadline      = deadline;
      rsp.frame.mode          = st.mode;
      rsp.frame.group         = g.number;
      rsp.frame.group_index   = GroupIndexW'(g.k + g.r - g.owed);
      rsp.frame.group_last    = g.owed == 1;
      rsp.frame.group_slot    = 1'(slot);
      rsp.frame.group_k       = KW'(g.k);
      rsp.frame.group_r       = RW'(g.r);
      rsp.frame.group_ctx     = CtxW'(g.ctx);
      rsp.frame.group_sent    = GroupIndexW'(g.members);
      g.owed--;
      st.groups[slot] = g;
      seen_parity_ok++;
      return rsp;
    endfunction

    // Commit refusal and binding, in the cycle the commit is issued
    function bit commit_refused(int unsigned s, mode_t mode, longint now_cycle);
      int unsigned ports[2];
      int unsigned ctxs [2];
      bit          names[2];
      settle_bindings(now_cycle);
      ports[0] = port_of(mode.path_a);
      ports[1] = port_of(mode.path_b);
      ctxs[0]  = int'(mode.ctx_a);
      ctxs[1]  = int'(mode.ctx_b);
      names[0] = mode.r != 0;
      names[1] = mode.r != 0 && mode.two_path;
      if (mode.two_path && mode.path_a == mode.path_b) begin
        seen_refused_paths++;
        return 1;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (names[slot] && bindings[ports[slot]][ctxs[slot]].bound &&
            bindings[ports[slot]][ctxs[slot]].owner != s) begin
          seen_refused_foreign++;
          if (!bindings[ports[slot]][ctxs[slot]].named) seen_binding_held++;
          return 1;
        end
      end
      if (names[1] && ports[0] == ports[1] && ctxs[0] == ctxs[1]) begin
        seen_refused_twice++;
        return 1;
      end
      return 0;
    endfunction

    // Returns 1 when the commit is refused, which changes nothing
    function bit mode_commit(int unsigned s, mode_t mode, longint now_cycle = 0);
      stream_model st;
      bit          named[][];
      st = streams[s];
      if (commit_refused(s, mode, now_cycle)) begin
        count_refused++;
        return 1;
      end
      named = new[num_ports];
      foreach (named[p]) named[p] = new[num_contexts];
      if (mode.r != 0) begin
        named[port_of(mode.path_a)][mode.ctx_a] = 1;
        if (mode.two_path) named[port_of(mode.path_b)][mode.ctx_b] = 1;
      end
      foreach (bindings[p, c]) begin
        if (named[p][c]) begin
          bindings[p][c].bound     = 1;
          bindings[p][c].owner     = s;
          bindings[p][c].named     = 1;
          bindings[p][c].releasing = 0;
        end else if (bindings[p][c].bound && bindings[p][c].owner == s) begin
          bindings[p][c].named = 0;
          maybe_release(p, c, now_cycle);
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (st.groups[slot].open) begin
          seen_close_commit++;
          close_group(s, slot);
        end
      end
      st.mode = mode;
      return 0;
    endfunction

    function string depart(int unsigned s, int unsigned slot);
      if (streams[s].groups[slot].outstanding == 0)
        return $sformatf("departure of stream %0d slot %0d with no member outstanding", s, slot);
      streams[s].groups[slot].outstanding--;
      return "";
    endfunction

    function string parity_done(int unsigned port, int unsigned s, int unsigned slot,
                                int unsigned ctx, longint now_cycle);
      group_t g;
      g = streams[s].groups[slot];
      if (!g.waiting)
        return $sformatf("parity done of stream %0d slot %0d, which does not wait", s, slot);
      if (g.owed != 0 || g.ctx != ctx || g.port != port)
        return $sformatf("parity done of stream %0d slot %0d before its frames", s, slot);
      streams[s].groups[slot].waiting = 0;
      bindings[port][ctx].busy = 0;
      maybe_release(port, ctx, now_cycle);
      return "";
    endfunction

    // A timeout close is the design's choice of time. It is accepted when
    // every member has departed and no member was granted for the timeout.
    function string timeout_close(int unsigned s, int unsigned slot, bit [31:0] now);
      group_t g;
      g = streams[s].groups[slot];
      if (group_timeout == 0) return $sformatf("timeout close of stream %0d with the timeout off", s);
      if (!g.open) return $sformatf("timeout close of stream %0d slot %0d with no group", s, slot);
      if (g.outstanding != 0)
        return $sformatf(
            "timeout close of stream %0d slot %0d with %0d members not departed",
            s,
            slot,
            g.outstanding
        );
      if (now - g.last_tick < 32'(group_timeout))
        return $sformatf(
            "timeout close of stream %0d slot %0d after %0d ticks, timeout %0d",
            s,
            slot,
            now - g.last_tick,
            group_timeout
        );
      seen_close_timeout++;
      close_group(s, slot);
      return "";
    endfunction

    // Open groups that the timeout should have closed by now. Returns the
    // longest time a group has been due.
    function string timeout_overdue(bit [31:0] now, longint now_cycle, longint bound,
                                    inout longint longest);
      if (group_timeout == 0) return "";
      foreach (streams[s]) begin
        for (int slot = 0; slot < 2; slot++) begin
          group_t g;
          g = streams[s].groups[slot];
          if (!g.open) continue;
          if (g.outstanding == 0 && now - g.last_tick >= 32'(group_timeout)) begin
            if (g.eligible_since < 0) streams[s].groups[slot].eligible_since = now_cycle;
            else begin
              if (now_cycle - g.eligible_since > longest) longest = now_cycle - g.eligible_since;
              if (now_cycle - g.eligible_since > bound)
                return $sformatf(
                    "stream %0d slot %0d due for its timeout close for %0d cycles",
                    s,
                    slot,
                    now_cycle - g.eligible_since
                );
            end
          end else begin
            streams[s].groups[slot].eligible_since = -1;
          end
        end
      end
      return "";
    endfunction

    function string match_close(group_close_t close);
      foreach (expect_close[i]) begin
        if (expect_close[i].stream == int'(close.stream) && expect_close[i].slot == int'(close.slot))
        begin
          if (expect_close[i].path != int'(close.path) || expect_close[i].count != int'(close.count))
            return $sformatf(
                "close %p, expected path %0d count %0d",
                close,
                expect_close[i].path,
                expect_close[i].count
            );
          expect_close.delete(i);
          return "";
        end
      end
      return $sformatf("close %p not expected", close);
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
        if (st.void_slots.exists(slot)) begin
          slot++;
          continue;
        end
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
        begin
          int unsigned unsent_voids;
          unsent_voids = 0;
          foreach (st.void_slots[slot]) begin
            if (slot - st.tail >= st.commit - st.tail)
              return $sformatf("stream %0d void slot %0d outside [tail, commit)", s, slot);
            if (slot - st.send < st.commit - st.send) unsent_voids++;
          end
          if (st.unsent_notes + longint'(unsent_voids) != longint'(unsent))
            return $sformatf(
                "stream %0d holds %0d noted and %0d void slots in %0d unsent",
                s,
                st.unsent_notes,
                unsent_voids,
                unsent
            );
          if (st.send != st.commit && st.only_voids_unsent())
            return $sformatf("stream %0d has only void slots unsent", s);
        end
        if (st.void_runs() > num_void_records)
          return $sformatf("stream %0d holds %0d void runs", s, st.void_runs());
        if (st.void_runs() > void_runs_most) void_runs_most = st.void_runs();
      end
      return "";
    endfunction
  endclass

endpackage
