-- ==========================================================================
-- jsn_bufmgr_pipe.m : buffer manager pipeline, cycle by cycle
-- ==========================================================================

-- ==========================================================================
-- Sizes
-- ==========================================================================

const
  SLOTS       : 2;
  PTR_MOD     : 4;
  SEQ_MOD     : 16;
  SEQ_HALF    : 8;
  ENTRIES     : 2;
  PORTS       : 2;
  OUTSTANDING : 1;

  -- packets allocated and not yet handed to the commit port, live ones
  -- and those to be discarded behind a write error
  WRITING     : 2 * SLOTS - 1;

  -- stream 0 takes every operation, stream 1 only grants and read done
  MAIN        : 0;
  OTHER       : 1;

-- ==========================================================================
-- Types
-- ==========================================================================

type
  stream_t  : 0..1;
  ptr_t     : 0..PTR_MOD-1;
  count_t   : 0..PTR_MOD-1;
  slot_t    : 0..SLOTS-1;
  seq_t     : 0..SEQ_MOD-1;
  entry_t   : 0..ENTRIES-1;
  port_t    : 0..PORTS-1;

  stage_t   : 1..4;
  kind_t    : enum { op_commit, op_ack, op_grant, op_retx_check, op_alloc, op_age_scan };
  policy_t  : enum { drop_oldest, backpressure };

  -- a held alloc waits for a read done of its tag or for another operation
  request_t : enum { req_idle, req_pending, req_issued, req_wait_read, req_wait_op };
  writing_t : 0..WRITING;

  pointers_t : record
    head      : ptr_t;
    commit    : ptr_t;
    send      : ptr_t;
    tail      : ptr_t;
    next_seq  : seq_t;
    ack       : seq_t;
    policy    : policy_t;
    discard   : count_t;
    watch     : boolean;
  end;

  -- one request source with one outstanding request
  source_t : record
    state     : request_t;
    stream    : stream_t;
    seq       : seq_t;
    entry     : entry_t;
    slot      : ptr_t;
    failed    : boolean;
  end;

  -- pipeline stage
  op_t : record
    valid     : boolean;
    kind      : kind_t;
    port      : port_t;
    stream    : stream_t;
    seq       : seq_t;
    entry     : entry_t;
    pointers  : pointers_t;
    hit       : boolean;
    hit_done  : boolean;
    fill      : boolean;
    slot      : ptr_t;
    failed    : boolean;
  end;

  flight_t : record
    valid     : boolean;
    reserved  : boolean;
    stream    : stream_t;
    slot      : slot_t;
  end;

  -- checker's view of slots and reads
  slot_state_t : enum { slot_free, slot_writing, slot_ready, slot_sent, slot_discarding };
  ghost_slot_t : record
    state     : slot_state_t;
    seq       : seq_t;
  end;
  read_state_t : enum { read_idle, read_busy, read_returned };

-- ==========================================================================
-- State
-- ==========================================================================

var
  pointers      : pointers_t;
  flight        : array [entry_t] of flight_t;
  stage         : array [stage_t] of op_t;

  -- read done of this cycle, the entry clears at its end
  done_valid    : boolean;
  done_entry    : entry_t;

  commit_source : source_t;
  ack_source    : source_t;
  grant_source  : array [port_t] of source_t;
  retx_source   : source_t;
  alloc_source  : source_t;
  age_source    : source_t;

  ghost_slot    : array [slot_t] of ghost_slot_t;
  ghost_read    : array [entry_t] of read_state_t;

  -- slots of the packets the segmenter is writing, in allocation order
  writing       : array [0..WRITING-1] of ptr_t;
  writing_count : writing_t;

-- ==========================================================================
-- Arithmetic
-- ==========================================================================

function ptr_diff(a : ptr_t; b : ptr_t) : count_t;
begin
  return (a + PTR_MOD - b) % PTR_MOD;
end;

function ptr_add(a : ptr_t; n : count_t) : ptr_t;
begin
  return (a + n) % PTR_MOD;
end;

function ptr_sub(a : ptr_t; n : count_t) : ptr_t;
begin
  return (a + PTR_MOD - n) % PTR_MOD;
end;

function slot_of(a : ptr_t) : slot_t;
begin
  return a % SLOTS;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_add(a : seq_t; n : seq_t) : seq_t;
begin
  return (a + n) % SEQ_MOD;
end;

function seq_sub(a : seq_t; n : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - n) % SEQ_MOD;
end;

-- serial-number comparison, a later than b
function seq_after(a : seq_t; b : seq_t) : boolean;
begin
  return seq_diff(a, b) > 0 & seq_diff(a, b) < SEQ_HALF;
end;

-- ==========================================================================
-- Helpers
-- ==========================================================================

-- The address, read and operation stages hold their stream. A stream in
-- the write stage may be issued again, because its table write lands
-- before the new operation reads the table.
function stream_busy(s : stream_t) : boolean;
begin
  return (stage[1].valid & stage[1].stream = s) | (stage[2].valid & stage[2].stream = s)
       | (stage[3].valid & stage[3].stream = s);
end;

function entry_free(e : entry_t) : boolean;
begin
  return !flight[e].valid & !flight[e].reserved;
end;

function any_entry_free() : boolean;
begin
  return exists e : entry_t do entry_free(e) endexists;
end;

function outstanding() : 0..8;
var n : 0..8;
begin
  n := 0;
  if commit_source.state   != req_idle then n := n + 1; endif;
  if ack_source.state      != req_idle then n := n + 1; endif;
  if grant_source[0].state != req_idle then n := n + 1; endif;
  if grant_source[1].state != req_idle then n := n + 1; endif;
  if retx_source.state     != req_idle then n := n + 1; endif;
  if alloc_source.state    != req_idle then n := n + 1; endif;
  if age_source.state      != req_idle then n := n + 1; endif;
  return n;
end;

-- The pacer is held while the ACK point or a pending retransmit sequence
-- number lags next_seq by more than two, which keeps serial comparison
-- valid in the small sequence space.
function in_range() : boolean;
begin
  return seq_diff(pointers.next_seq, pointers.ack) <= 2
    & (retx_source.state = req_idle | seq_diff(pointers.next_seq, retx_source.seq) <= 2);
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure clear_source(var source : source_t);
begin
  undefine source;
  source.state := req_idle;
end;

procedure release_slot(a : ptr_t);
begin
  undefine ghost_slot[slot_of(a)];
  ghost_slot[slot_of(a)].state := slot_free;
end;

-- ==========================================================================
-- Stage 1 : table read
-- ==========================================================================

procedure table_read(var op : op_t);
begin
  if op.stream = MAIN then
    for k : 2..4 do
      assert !(stage[k].valid & stage[k].stream = MAIN) "table read before the stream's last write";
    endfor;
    op.pointers := pointers;
  endif;
end;

-- ==========================================================================
-- Stage 3 : search of reads in flight, operation
-- ==========================================================================

-- The victim slot head - N has the index of head.
procedure search(var op : op_t);
begin
  op.hit      := false;
  op.hit_done := false;
  for e : entry_t do
    if flight[e].valid & flight[e].stream = MAIN & flight[e].slot = slot_of(op.pointers.head) then
      op.hit := true;
      if done_valid & done_entry = e then
        op.hit_done := true;
      endif;
    endif;
  endfor;
end;

procedure mark_sent(var op : op_t; a : ptr_t);
begin
  op.fill := true;
  op.slot := a;
end;

-- The pointer table of the main stream is written here rather than in
-- stage 4. No operation of the stream reads it in between, which
-- table_read asserts, so the two are the same.
procedure operate(var op : op_t);
var d        : seq_t;
    retained : count_t;
    a        : ptr_t;
    retry    : boolean;
begin
  retry := false;
  op.fill := false;

  switch op.kind

  -- commit. Packets behind a failed one are discarded first. A write
  -- error of a live packet sets head back to its slot, and a second
  -- failure of that slot stops the stream.
  case op_commit:
    if op.pointers.discard != 0 then
      assert op.slot != op.pointers.commit "discarded packet at the commit point";
      if ghost_slot[slot_of(op.slot)].state = slot_discarding then
        release_slot(op.slot);
      endif;
      pointers.discard := op.pointers.discard - 1;
    else
      assert op.slot = op.pointers.commit "live commit of a slot other than the commit point";
      assert op.pointers.commit != op.pointers.head "commit with no slot allocated";
      assert ghost_slot[slot_of(op.pointers.commit)].state = slot_writing "commit of a slot not written";
      if op.failed then
        a := op.pointers.commit;
        while a != op.pointers.head do
          undefine ghost_slot[slot_of(a)];
          ghost_slot[slot_of(a)].state := slot_discarding;
          a := ptr_add(a, 1);
        endwhile;
        release_slot(op.pointers.commit);
        pointers.discard := ptr_diff(op.pointers.head, op.pointers.commit) - 1;
        pointers.head    := op.pointers.commit;
        pointers.watch := true;
      else
        ghost_slot[slot_of(op.pointers.commit)].state := slot_ready;
        pointers.commit := ptr_add(op.pointers.commit, 1);
        pointers.watch  := false;
      endif;
    endif;
    clear_source(commit_source);

  -- ACK release
  case op_ack:
    if seq_after(op.seq, op.pointers.ack) & !seq_after(op.seq, op.pointers.next_seq) then
      pointers.ack := op.seq;
      d := seq_diff(op.pointers.next_seq, op.seq);
      retained := ptr_diff(op.pointers.send, op.pointers.tail);
      if d < retained then
        a := op.pointers.tail;
        while a != ptr_sub(op.pointers.send, d) do
          release_slot(a);
          a := ptr_add(a, 1);
        endwhile;
        pointers.tail := ptr_sub(op.pointers.send, d);
      endif;
    endif;
    clear_source(ack_source);

  -- departure grant, the other stream always has a packet in slot 0
  case op_grant:
    if op.stream = OTHER then
      mark_sent(op, 0);
    elsif op.pointers.send != op.pointers.commit then
      assert ghost_slot[slot_of(op.pointers.send)].state = slot_ready "grant of a slot not committed";
      ghost_slot[slot_of(op.pointers.send)].state := slot_sent;
      ghost_slot[slot_of(op.pointers.send)].seq   := op.pointers.next_seq;
      mark_sent(op, op.pointers.send);
      pointers.send     := ptr_add(op.pointers.send, 1);
      pointers.next_seq := seq_add(op.pointers.next_seq, 1);
    endif;
    clear_source(grant_source[op.port]);

  -- retransmit check
  case op_retx_check:
    d := seq_diff(op.pointers.next_seq, op.seq);
    assert d > 0 & d < SEQ_HALF "retransmit check outside the modelled sequence range";
    retained := ptr_diff(op.pointers.send, op.pointers.tail);
    if d <= retained then
      a := ptr_sub(op.pointers.send, d);
      assert ghost_slot[slot_of(a)].state = slot_sent & ghost_slot[slot_of(a)].seq = op.seq
        "retained slot does not hold the sequence number";
      mark_sent(op, a);
    endif;
    clear_source(retx_source);

  -- slot allocation
  case op_alloc:
    if op.hit then
      if op.hit_done then
        alloc_source.state := req_pending;
      else
        alloc_source.state := req_wait_read;
        for e : entry_t do
          if flight[e].valid & flight[e].stream = MAIN & flight[e].slot = slot_of(op.pointers.head) then
            alloc_source.entry := e;
          endif;
        endfor;
      endif;
      retry := true;
    elsif ptr_diff(op.pointers.head, op.pointers.tail) = SLOTS then
      if op.pointers.tail != op.pointers.send then
        release_slot(op.pointers.tail);
        pointers.tail := ptr_add(op.pointers.tail, 1);
      elsif op.pointers.policy = drop_oldest & op.pointers.send != op.pointers.commit then
        assert ghost_slot[slot_of(op.pointers.send)].state = slot_ready "drop of a packet still being written";
        release_slot(op.pointers.send);
        pointers.tail := ptr_add(op.pointers.tail, 1);
        pointers.send := ptr_add(op.pointers.send, 1);
      else
        -- backpressure, or nothing committed to drop yet
        alloc_source.state := req_wait_op;
        retry := true;
      endif;
    endif;
    if !retry then
      for e : entry_t do
        assert !(ghost_read[e] = read_busy & flight[e].stream = MAIN
                 & flight[e].slot = slot_of(op.pointers.head))
          "slot overwritten while its read is in flight";
      endfor;
      undefine ghost_slot[slot_of(op.pointers.head)];
      ghost_slot[slot_of(op.pointers.head)].state := slot_writing;
      pointers.head := ptr_add(op.pointers.head, 1);
      writing[writing_count] := op.pointers.head;
      writing_count := writing_count + 1;
      clear_source(alloc_source);
    endif;

  -- age release of the oldest retained slot
  case op_age_scan:
    if op.pointers.tail != op.pointers.send then
      release_slot(op.pointers.tail);
      pointers.tail := ptr_add(op.pointers.tail, 1);
    endif;
    clear_source(age_source);

  endswitch;
end;

-- ==========================================================================
-- Stage 4 : read table write
-- ==========================================================================

procedure table_write(var op : op_t);
begin
  if op.kind = op_grant | op.kind = op_retx_check then
    assert flight[op.entry].reserved & !flight[op.entry].valid "entry not reserved at write";
    flight[op.entry].reserved := false;
    if op.fill then
      flight[op.entry].valid  := true;
      flight[op.entry].stream := op.stream;
      flight[op.entry].slot   := slot_of(op.slot);
      ghost_read[op.entry]    := read_busy;
    else
      undefine flight[op.entry].stream;
      undefine flight[op.entry].slot;
    endif;
  endif;
end;

-- ==========================================================================
-- Issue : fixed priority, per-stream stall
-- ==========================================================================

procedure take(var source : source_t; k : kind_t; port : port_t; var op : op_t);
var found : boolean;
begin
  op.valid  := true;
  op.kind   := k;
  op.port   := port;
  op.stream := source.stream;
  if k = op_ack | k = op_retx_check then
    op.seq := source.seq;
  endif;
  if k = op_commit then
    op.slot  := source.slot;
    op.failed := source.failed;
  endif;
  if k = op_grant | k = op_retx_check then
    found := false;
    for e : entry_t do
      if !found & entry_free(e) then
        found := true;
        op.entry := e;
        flight[e].reserved := true;
      endif;
    endfor;
  endif;
  source.state := req_issued;
end;

procedure issue(var op : op_t);
begin
  clear_op(op);
  if commit_source.state = req_pending & !stream_busy(MAIN) then
    take(commit_source, op_commit, 0, op);
  elsif ack_source.state = req_pending & !stream_busy(MAIN) then
    take(ack_source, op_ack, 0, op);
  elsif grant_source[0].state = req_pending & !stream_busy(grant_source[0].stream) & any_entry_free() then
    take(grant_source[0], op_grant, 0, op);
  elsif grant_source[1].state = req_pending & !stream_busy(grant_source[1].stream) & any_entry_free() then
    take(grant_source[1], op_grant, 1, op);
  elsif retx_source.state = req_pending & !stream_busy(MAIN) & any_entry_free() then
    take(retx_source, op_retx_check, 0, op);
  elsif alloc_source.state = req_pending & !stream_busy(MAIN) then
    take(alloc_source, op_alloc, 0, op);
  elsif age_source.state = req_pending & !stream_busy(MAIN) then
    take(age_source, op_age_scan, 0, op);
  endif;
end;

-- ==========================================================================
-- Rotation
-- ==========================================================================

-- Every clock ends by rotating the main stream so that tail and next_seq
-- are zero. The design only uses differences modulo the counter width,
-- so the rotation keeps every behaviour and removes copies of each state.

procedure rotate_op(var op : op_t; k : ptr_t; j : seq_t);
begin
  if op.valid & op.stream = MAIN then
    if op.kind = op_ack | op.kind = op_retx_check then
      op.seq := seq_sub(op.seq, j);
    endif;
    if (op.kind = op_commit | !isundefined(op.fill) & op.fill) & !isundefined(op.slot) then
      op.slot := ptr_sub(op.slot, k);
    endif;
    if !isundefined(op.pointers.head) then
      op.pointers.head     := ptr_sub(op.pointers.head, k);
      op.pointers.commit   := ptr_sub(op.pointers.commit, k);
      op.pointers.send     := ptr_sub(op.pointers.send, k);
      op.pointers.tail     := ptr_sub(op.pointers.tail, k);
      op.pointers.next_seq := seq_sub(op.pointers.next_seq, j);
      op.pointers.ack      := seq_sub(op.pointers.ack, j);
    endif;
  endif;
end;

procedure normalize();
var k     : ptr_t;
    j     : seq_t;
    slots : array [slot_t] of ghost_slot_t;
begin
  k := pointers.tail;
  j := pointers.next_seq;
  if k != 0 | j != 0 then
    pointers.head     := ptr_sub(pointers.head, k);
    pointers.commit   := ptr_sub(pointers.commit, k);
    pointers.send     := ptr_sub(pointers.send, k);
    pointers.tail     := 0;
    pointers.next_seq := 0;
    pointers.ack      := seq_sub(pointers.ack, j);

    slots := ghost_slot;
    for i : slot_t do
      ghost_slot[i] := slots[(i + k) % SLOTS];
      if ghost_slot[i].state = slot_sent then
        ghost_slot[i].seq := seq_sub(ghost_slot[i].seq, j);
      endif;
    endfor;

    for e : entry_t do
      if flight[e].valid & flight[e].stream = MAIN then
        flight[e].slot := (flight[e].slot + SLOTS - (k % SLOTS)) % SLOTS;
      endif;
    endfor;

    for s : stage_t do
      rotate_op(stage[s], k, j);
    endfor;
    if ack_source.state != req_idle then
      ack_source.seq := seq_sub(ack_source.seq, j);
    endif;
    if retx_source.state != req_idle then
      retx_source.seq := seq_sub(retx_source.seq, j);
    endif;
    if commit_source.state = req_pending then
      commit_source.slot := ptr_sub(commit_source.slot, k);
    endif;
    for i : 0..WRITING-1 do
      if i < writing_count then
        writing[i] := ptr_sub(writing[i], k);
      endif;
    endfor;
  endif;
end;

-- ==========================================================================
-- Start
-- ==========================================================================

ruleset policy : policy_t do
startstate
begin
  pointers.head     := 0;
  pointers.commit   := 0;
  pointers.send     := 0;
  pointers.tail     := 0;
  pointers.next_seq := 0;
  pointers.ack      := 0;
  pointers.policy   := policy;
  pointers.discard  := 0;
  pointers.watch    := false;
  for i : slot_t do
    undefine ghost_slot[i];
    ghost_slot[i].state := slot_free;
  endfor;
  undefine writing;
  writing_count := 0;
  for e : entry_t do
    undefine flight[e];
    flight[e].valid    := false;
    flight[e].reserved := false;
    ghost_read[e]      := read_idle;
  endfor;
  for s : stage_t do
    clear_op(stage[s]);
  endfor;
  done_valid := false;
  undefine done_entry;
  clear_source(commit_source);
  clear_source(ack_source);
  clear_source(grant_source[0]);
  clear_source(grant_source[1]);
  clear_source(retx_source);
  clear_source(alloc_source);
  clear_source(age_source);
end;
endruleset;

-- ==========================================================================
-- Clock
-- ==========================================================================

rule "clock"
  stage[1].valid | stage[2].valid | stage[3].valid | stage[4].valid | done_valid
  | commit_source.state = req_pending | ack_source.state = req_pending
  | grant_source[0].state = req_pending | grant_source[1].state = req_pending
  | retx_source.state = req_pending | alloc_source.state = req_pending
  | age_source.state = req_pending
==>
var next : op_t;
    wake : boolean;
begin
  if stage[1].valid then
    table_read(stage[1]);
  endif;

  if stage[3].valid then
    if stage[3].kind = op_alloc then
      search(stage[3]);
    endif;
    operate(stage[3]);
  endif;

  -- holding register wake
  wake := stage[4].valid & stage[4].stream = MAIN & stage[4].kind != op_alloc;
  if alloc_source.state = req_wait_op & wake then
    alloc_source.state := req_pending;
  endif;
  if alloc_source.state = req_wait_read & done_valid & done_entry = alloc_source.entry then
    alloc_source.state := req_pending;
    undefine alloc_source.entry;
  endif;

  if stage[4].valid then
    table_write(stage[4]);
  endif;

  -- read done clears its entry at the end of the cycle
  if done_valid then
    undefine flight[done_entry];
    flight[done_entry].valid    := false;
    flight[done_entry].reserved := false;
    ghost_read[done_entry] := read_idle;
    done_valid := false;
    undefine done_entry;
  endif;

  issue(next);
  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := stage[1];
  stage[1] := next;

  normalize();
end;

-- ==========================================================================
-- Read engine
-- ==========================================================================

ruleset e : entry_t do
  rule "last beat returns"
    ghost_read[e] = read_busy
  ==>
  begin
    ghost_read[e] := read_returned;
  end;

  rule "read done"
    ghost_read[e] = read_returned & !done_valid
  ==>
  begin
    done_valid := true;
    done_entry := e;
  end;
endruleset;
-- ==========================================================================
-- Segmenter, pacer, report path, age scanner
-- ==========================================================================

-- Allocs, retransmit checks, age scans and grants of the other stream
-- start only while fewer than OUTSTANDING of them wait. Two at once ran
-- close to the time limit. Commits, grants of the main stream and ACKs are
-- never held, because a held alloc waits for them and the pacer waits for
-- an ACK.

rule "alloc request"
  alloc_source.state = req_idle & outstanding() < OUTSTANDING
==>
begin
  alloc_source.state  := req_pending;
  alloc_source.stream := MAIN;
end;

-- The segmenter hands commits over in allocation order, each with or
-- without a write error
ruleset failed : boolean do
  rule "commit request"
    commit_source.state = req_idle & writing_count > 0
  ==>
  begin
    commit_source.state  := req_pending;
    commit_source.stream := MAIN;
    commit_source.slot   := writing[0];
    commit_source.failed := failed;
    for i : 0..WRITING-2 do
      if i + 1 < writing_count then
        writing[i] := writing[i + 1];
      endif;
    endfor;
    writing_count := writing_count - 1;
    undefine writing[writing_count];
  end;
endruleset;

ruleset p : port_t do
  rule "grant request"
    grant_source[p].state = req_idle & pointers.commit != pointers.send & in_range()
  ==>
  begin
    grant_source[p].state  := req_pending;
    grant_source[p].stream := MAIN;
  end;

  rule "other stream grant request"
    grant_source[p].state = req_idle & outstanding() < OUTSTANDING
  ==>
  begin
    grant_source[p].state  := req_pending;
    grant_source[p].stream := OTHER;
  end;
endruleset;

ruleset d : 1..2 do
  rule "ack request"
    ack_source.state = req_idle & seq_diff(pointers.next_seq, pointers.ack) >= d
  ==>
  begin
    ack_source.state  := req_pending;
    ack_source.stream := MAIN;
    ack_source.seq    := seq_add(pointers.ack, d);
  end;

  -- older sequence numbers left the ring before the start state
  rule "retransmit request"
    retx_source.state = req_idle & outstanding() < OUTSTANDING
    & !seq_after(pointers.ack, seq_sub(pointers.next_seq, d))
  ==>
  begin
    retx_source.state  := req_pending;
    retx_source.stream := MAIN;
    retx_source.seq    := seq_sub(pointers.next_seq, d);
  end;
endruleset;

rule "age scan request"
  age_source.state = req_idle & pointers.tail != pointers.send & outstanding() < OUTSTANDING
==>
begin
  age_source.state  := req_pending;
  age_source.stream := MAIN;
end;

-- ==========================================================================
-- Invariants
-- ==========================================================================

invariant "counter order"
  ptr_diff(pointers.send, pointers.tail)
  + ptr_diff(pointers.commit, pointers.send)
  + ptr_diff(pointers.head, pointers.commit) <= SLOTS;

invariant "retained slots carry consecutive sequence numbers"
  forall k : 0..SLOTS-1 do
    k >= ptr_diff(pointers.send, pointers.tail)
    | (ghost_slot[slot_of(ptr_add(pointers.tail, k))].state = slot_sent
       & ghost_slot[slot_of(ptr_add(pointers.tail, k))].seq
         = seq_sub(pointers.next_seq, ptr_diff(pointers.send, pointers.tail) - k))
  endforall;

invariant "unsent slots are committed or being written"
  forall k : 0..SLOTS-1 do
    (k >= ptr_diff(pointers.commit, pointers.send)
     | ghost_slot[slot_of(ptr_add(pointers.send, k))].state = slot_ready)
    & (k >= ptr_diff(pointers.head, pointers.commit)
     | ghost_slot[slot_of(ptr_add(pointers.commit, k))].state = slot_writing)
  endforall;

invariant "no slot written while its read is in flight"
  forall e : entry_t do
    ghost_read[e] != read_busy | flight[e].stream != MAIN
    | (ghost_slot[flight[e].slot].state != slot_writing
       & ghost_slot[flight[e].slot].state != slot_discarding)
  endforall;

invariant "every packet being written is live or to be discarded"
  writing_count + (commit_source.state = req_idle ? 0 : 1)
  = ptr_diff(pointers.head, pointers.commit) + pointers.discard;

invariant "every registered read holds an entry"
  forall e : entry_t do
    (ghost_read[e] = read_idle) = !flight[e].valid
    & !(flight[e].valid & flight[e].reserved)
  endforall;

function in_stage(k : kind_t; p : port_t) : boolean;
begin
  return exists s : 1..3 do
    stage[s].valid & stage[s].kind = k & (k != op_grant | stage[s].port = p)
  endexists;
end;

invariant "no op lost"
  (commit_source.state   = req_issued) = in_stage(op_commit, 0)
  & (ack_source.state      = req_issued) = in_stage(op_ack, 0)
  & (grant_source[0].state = req_issued) = in_stage(op_grant, 0)
  & (grant_source[1].state = req_issued) = in_stage(op_grant, 1)
  & (retx_source.state     = req_issued) = in_stage(op_retx_check, 0)
  & (alloc_source.state    = req_issued) = in_stage(op_alloc, 0)
  & (age_source.state      = req_issued) = in_stage(op_age_scan, 0);

invariant "reserved entry held by a grant or check in flight"
  forall e : entry_t do
    !flight[e].reserved
    | exists s : stage_t do
        stage[s].valid & (stage[s].kind = op_grant | stage[s].kind = op_retx_check) & stage[s].entry = e
      endexists
  endforall;

-- ==========================================================================
-- Cases reached
-- ==========================================================================

function alloc_operates() : boolean;
begin
  return stage[3].valid & stage[3].kind = op_alloc;
end;

function victim_busy() : boolean;
begin
  return exists e : entry_t do
    flight[e].valid & flight[e].stream = MAIN & flight[e].slot = slot_of(stage[3].pointers.head)
  endexists;
end;

function full_operates() : boolean;
begin
  return alloc_operates() & !victim_busy()
       & ptr_diff(stage[3].pointers.head, stage[3].pointers.tail) = SLOTS;
end;

cover "alloc waits for the read done of its victim"
  alloc_operates() & victim_busy() & !done_valid;

cover "read done in the cycle of the alloc search"
  alloc_operates() & victim_busy() & done_valid;

cover "held alloc woken by a read done"
  alloc_source.state = req_wait_read & done_valid & done_entry = alloc_source.entry;

cover "held alloc woken by another operation"
  alloc_source.state = req_wait_op & stage[4].valid & stage[4].stream = MAIN;

cover "reclaim of the oldest retained slot"
  full_operates() & stage[3].pointers.tail != stage[3].pointers.send;

cover "drop of the oldest unsent packet"
  full_operates() & stage[3].pointers.tail = stage[3].pointers.send
  & stage[3].pointers.send != stage[3].pointers.commit & stage[3].pointers.policy = drop_oldest;

cover "drop-oldest waits for a commit"
  full_operates() & stage[3].pointers.tail = stage[3].pointers.send
  & stage[3].pointers.send = stage[3].pointers.commit & stage[3].pointers.policy = drop_oldest;

cover "alloc refused under backpressure"
  full_operates() & stage[3].pointers.tail = stage[3].pointers.send
  & stage[3].pointers.policy = backpressure;

function commit_fails() : boolean;
begin
  return stage[3].valid & stage[3].kind = op_commit & stage[3].failed;
end;

cover "write error with a packet behind it"
  commit_fails() & stage[3].pointers.discard = 0
  & ptr_diff(stage[3].pointers.head, stage[3].pointers.commit) > 1;

cover "write error of a packet being discarded"
  commit_fails() & stage[3].pointers.discard != 0;

cover "failed slot fails again"
  commit_fails() & stage[3].pointers.discard = 0 & stage[3].pointers.watch;

cover "write error frees the slot a drop-oldest alloc waits for"
  commit_fails() & stage[3].pointers.discard = 0 & alloc_source.state = req_wait_op
  & stage[3].pointers.policy = drop_oldest
  & ptr_diff(stage[3].pointers.head, stage[3].pointers.tail) = SLOTS;

cover "alloc of the failed slot"
  alloc_operates() & stage[3].pointers.watch & stage[3].pointers.head = stage[3].pointers.commit;

cover "grant held, every entry valid or reserved"
  grant_source[0].state = req_pending & !any_entry_free();

cover "two reservations in flight"
  forall e : entry_t do flight[e].reserved endforall;

cover "grant finds nothing to send"
  stage[3].valid & stage[3].kind = op_grant & stage[3].stream = MAIN
  & stage[3].pointers.send = stage[3].pointers.commit;

cover "retransmit check of a retained packet"
  stage[3].valid & stage[3].kind = op_retx_check
  & seq_diff(stage[3].pointers.next_seq, stage[3].seq) <= ptr_diff(stage[3].pointers.send, stage[3].pointers.tail);

cover "retransmit check of a packet no longer retained"
  stage[3].valid & stage[3].kind = op_retx_check
  & seq_diff(stage[3].pointers.next_seq, stage[3].seq) > ptr_diff(stage[3].pointers.send, stage[3].pointers.tail);

cover "slot released while its read is in flight"
  exists e : entry_t do
    ghost_read[e] = read_busy & flight[e].stream = MAIN & ghost_slot[flight[e].slot].state = slot_free
  endexists;

cover "main stream issued again in its write stage"
  stage[4].valid & stage[4].stream = MAIN & !stream_busy(MAIN)
  & (commit_source.state = req_pending | ack_source.state = req_pending | age_source.state = req_pending);

-- ==========================================================================
-- Progress
-- ==========================================================================

liveness "quiescent state reachable"
  !stage[1].valid & !stage[2].valid & !stage[3].valid & !stage[4].valid & !done_valid
  & commit_source.state = req_idle
  & ack_source.state = req_idle & grant_source[0].state = req_idle
  & grant_source[1].state = req_idle & retx_source.state = req_idle
  & alloc_source.state = req_idle & age_source.state = req_idle
  & forall e : entry_t do ghost_read[e] = read_idle endforall;
