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
    bit     [31:0] number;
    int unsigned   discard;
    bit            watch;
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
      number      = 0;
      discard     = 0;
      watch       = 0;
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

    // Packets released from the tail are forgotten
    function void move_tail(bit [31:0] new_tail);
      while (tail != new_tail) begin
        grant_tick.delete(tail);
        tail++;
      end
    endfunction

    // Slot of the retained packet d sequence numbers below next_seq, found
    // by walking down from send; returns 0 when the walk leaves [tail, send)
    function bit slot_of(bit [31:0] distance, output bit [31:0] slot);
      slot = send;
      for (bit [31:0] packets = 0; packets != distance; packets++) begin
        if (slot == tail) return 0;
        slot--;
      end
      return 1;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Buffer manager
  // ------------------------------------------------------------------------

  class bufmgr_model;
    int unsigned num_streams;
    int unsigned num_reads;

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
    longint      count_write_error;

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
    longint      seen_rewind;
    longint      seen_rewind_behind;
    longint      seen_rewind_retained;
    longint      seen_discard;
    longint      seen_discard_error;
    longint      seen_stop;
    longint      seen_watch_cleared;
    longint      seen_rewind_full;
    int unsigned rewind_count_most;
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
    longint      seen_age_release;
    longint      seen_age_packets;
    longint      seen_write_error;

    function new(int unsigned streams_count, int unsigned reads_count);
      num_streams      = streams_count;
      num_reads        = reads_count;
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
      count_write_error = 0;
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
    // Alloc
    // ----------------------------------------------------------------------

    function alloc_action_e alloc_action(int unsigned s);
      stream_model   st;
      alloc_action_e action;
      st = streams[s];
      if (st.head - st.tail < st.slots()) action = AllocPlain;
      else if (st.tail != st.send) action = AllocReclaim;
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
          count_early++;
          early_amounts[s].push_back(1);
          if (retention_strict)
            retention_breach = $sformatf(
                "stream %0d slot %0d released early for a new packet", s, st.tail);
          st.move_tail(st.tail + 1);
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
        end
        default: ;
      endcase
      rsp.stream = StreamW'(s);
      rsp.slot   = st.head;
      rsp.addr   = st.address(st.head);
      rsp.number = st.number;
      st.head++;
      st.number++;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Commit
    // ----------------------------------------------------------------------

    // A commit never waits. After a write error of a live packet the
    // packets of its stream allocated behind it are discarded at their
    // commits, whatever their own write responses. A write error of a live
    // packet sets head back to its slot, and the slot is watched until a
    // packet commits in it; a second failure there stops the stream.
    function string commit_complete(int unsigned s, bit [31:0] slot, bit write_error,
                                    output bit note, output commit_rsp_t rsp,
                                    output bit drop_valid, output event_t drop_event);
      stream_model st;
      bit [31:0]   lost;
      st         = streams[s];
      note       = 0;
      drop_valid = 0;
      drop_event = '0;
      rsp        = '0;
      rsp.stream = StreamW'(s);
      if (st.discard != 0) begin
        seen_discard++;
        if (write_error) seen_discard_error++;
        st.discard--;
        rsp.dropped = 1;
        count_write_error++;
        return "";
      end
      if (slot != st.commit)
        return $sformatf("commit of stream %0d slot %0d, expected slot %0d", s, slot, st.commit);
      if (!write_error) begin
        if (st.watch) seen_watch_cleared++;
        st.watch = 0;
        st.commit++;
        st.unsent_notes++;
        note = 1;
        return "";
      end
      lost = st.head - st.commit;
      seen_rewind++;
      if (lost > 1) seen_rewind_behind++;
      if (st.tail != st.send) seen_rewind_retained++;
      if (st.head - st.tail == st.slots()) seen_rewind_full++;
      if (lost > rewind_count_most) rewind_count_most = lost;
      drop_valid        = 1;
      drop_event.kind   = st.watch ? EvDropWriteStop : EvDropWrite;
      drop_event.stream = StreamW'(s);
      drop_event.number = st.number - lost;
      drop_event.count  = (lost > 4095) ? EventCountW'(4095) : EventCountW'(lost);
      rsp.dropped       = 1;
      rsp.stopped       = st.watch;
      if (st.watch) seen_stop++;
      count_write_error++;
      st.head    = st.commit;
      st.discard = lost - 1;
      st.watch   = 1;
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // Departure grant    // ----------------------------------------------------------------------
    // Departure grant
    // ----------------------------------------------------------------------

    // A grant picked for a path other than that of its slot takes nothing
    // and moves no pointer. Slot B needs a two-path mode.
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
      return rsp;
    endfunction

    // A probe reads nothing and moves no pointer. It is refused when a data
    // grant has moved next_seq past the number it asks for.
    function grant_rsp_t probe(int unsigned s, bit [PortW-1:0] port, bit [PathW-1:0] path,
                               bit [SeqW-1:0] seq);
      stream_model st;
      grant_rsp_t  rsp;
      st                      = streams[s];
      rsp                     = '0;
      rsp.frame.port          = port;
      rsp.frame.kind          = KindProbe;
      rsp.frame.stream        = StreamW'(s);
      rsp.frame.seq           = st.next_seq;
      if (seq != st.next_seq) begin
        rsp.status = GrantEmpty;
        return rsp;
      end
      rsp.status              = GrantOk;
      rsp.frame.path          = path;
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
        if (st.unsent_notes != longint'(unsent))
          return $sformatf("stream %0d holds %0d noted packets in %0d unsent", s,
                           st.unsent_notes, unsent);
        if (st.discard >= st.slots())
          return $sformatf("stream %0d has %0d commits to discard", s, st.discard);
      end
      return "";
    endfunction
  endclass

endpackage
