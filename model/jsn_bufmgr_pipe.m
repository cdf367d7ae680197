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
  OUTSTANDING : 2;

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

  kind_t    : enum { op_read_done, op_commit, op_ack, op_grant,
                     op_retx_check, op_alloc, op_age_scan };
  policy_t  : enum { drop_oldest, backpressure };
  request_t : enum { req_idle, req_pending, req_issued };

  pointers_t : record
    head      : ptr_t;
    commit    : ptr_t;
    send      : ptr_t;
    tail      : ptr_t;
    next_seq  : seq_t;
    ack       : seq_t;
    policy    : policy_t;
  end;

  -- one request source with one outstanding request
  source_t : record
    state     : request_t;
    stream    : stream_t;
    seq       : seq_t;
    entry     : entry_t;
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
    no_entry  : boolean;
  end;

  flight_t : record
    valid     : boolean;
    stream    : stream_t;
    slot      : slot_t;
  end;

  -- checker's view of slots and reads
  slot_state_t : enum { slot_free, slot_writing, slot_ready, slot_sent };
  ghost_slot_t : record
    state     : slot_state_t;
    seq       : seq_t;
  end;
  read_state_t : enum { read_idle, read_busy, read_returned, read_reported };

-- ==========================================================================
-- State
-- ==========================================================================

var
  pointers      : pointers_t;
  flight        : array [entry_t] of flight_t;
  stage1        : op_t;
  stage2        : op_t;

  done_source   : source_t;
  commit_source : source_t;
  ack_source    : source_t;
  grant_source  : array [port_t] of source_t;
  retx_source   : source_t;
  alloc_source  : source_t;
  age_source    : source_t;

  ghost_slot    : array [slot_t] of ghost_slot_t;
  ghost_read    : array [entry_t] of read_state_t;
  uncommitted   : count_t;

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

function stream_busy(s : stream_t) : boolean;
begin
  return (stage1.valid & stage1.stream = s) | (stage2.valid & stage2.stream = s);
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
-- Stage 1 : pointer read and table search
-- ==========================================================================

-- Stage 1 skips the entry that stage 2 is about to write, because the
-- table write lands only at the end of this cycle.
function reserved_by_stage2(e : entry_t) : boolean;
begin
  return stage2.valid & (stage2.kind = op_grant | stage2.kind = op_retx_check)
       & !stage2.no_entry & stage2.entry = e;
end;

procedure stage1_read(var op : op_t);
begin
  if op.stream = MAIN then
    op.pointers := pointers;
  endif;

  if op.kind = op_alloc then
    op.hit := false;
    for e : entry_t do
      if flight[e].valid & flight[e].stream = MAIN & flight[e].slot = slot_of(pointers.head) then
        op.hit := true;
      endif;
    endfor;
  endif;

  if op.kind = op_grant | op.kind = op_retx_check then
    op.no_entry := true;
    for e : entry_t do
      if op.no_entry & !flight[e].valid & !reserved_by_stage2(e) then
        op.no_entry := false;
        op.entry    := e;
      endif;
    endfor;
  endif;
end;

-- ==========================================================================
-- Stage 2 : pointer write and table update
-- ==========================================================================

procedure register_read(s : stream_t; e : entry_t; a : ptr_t);
begin
  assert !flight[e].valid "in-flight entry taken twice";
  flight[e].valid  := true;
  flight[e].stream := s;
  flight[e].slot   := slot_of(a);
  ghost_read[e]    := read_busy;
end;

procedure stage2_write(var op : op_t);
var d        : seq_t;
    retained : count_t;
    a        : ptr_t;
    retry    : boolean;
begin
  retry := false;

  switch op.kind

  -- read done
  case op_read_done:
    assert flight[op.entry].valid "read done on a free entry";
    assert ghost_read[op.entry] = read_reported "read done before the last beat";
    undefine flight[op.entry];
    flight[op.entry].valid := false;
    ghost_read[op.entry] := read_idle;
    clear_source(done_source);

  -- commit
  case op_commit:
    assert op.pointers.commit != op.pointers.head "commit with no slot allocated";
    assert ghost_slot[slot_of(op.pointers.commit)].state = slot_writing "commit of a slot not written";
    ghost_slot[slot_of(op.pointers.commit)].state := slot_ready;
    pointers.commit := ptr_add(op.pointers.commit, 1);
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
      if op.no_entry then
        retry := true;
      else
        register_read(OTHER, op.entry, 0);
      endif;
    elsif op.pointers.send = op.pointers.commit then
      -- nothing to send any more
    elsif op.no_entry then
      retry := true;
    else
      assert ghost_slot[slot_of(op.pointers.send)].state = slot_ready "grant of a slot not committed";
      register_read(MAIN, op.entry, op.pointers.send);
      ghost_slot[slot_of(op.pointers.send)].state := slot_sent;
      ghost_slot[slot_of(op.pointers.send)].seq   := op.pointers.next_seq;
      pointers.send     := ptr_add(op.pointers.send, 1);
      pointers.next_seq := seq_add(op.pointers.next_seq, 1);
    endif;
    if retry then
      grant_source[op.port].state := req_pending;
    else
      clear_source(grant_source[op.port]);
    endif;

  -- retransmit check
  case op_retx_check:
    d := seq_diff(op.pointers.next_seq, op.seq);
    assert d > 0 & d < SEQ_HALF "retransmit check outside the modelled sequence range";
    retained := ptr_diff(op.pointers.send, op.pointers.tail);
    if d <= retained then
      if op.no_entry then
        retx_source.state := req_pending;
      else
        a := ptr_sub(op.pointers.send, d);
        assert ghost_slot[slot_of(a)].state = slot_sent & ghost_slot[slot_of(a)].seq = op.seq
          "retained slot does not hold the sequence number";
        register_read(MAIN, op.entry, a);
        clear_source(retx_source);
      endif;
    else
      -- below the ACK point or left the ring, no table change
      clear_source(retx_source);
    endif;

  -- slot allocation
  case op_alloc:
    if op.hit then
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
        retry := true;
      endif;
    endif;
    if retry then
      alloc_source.state := req_pending;
    else
      for e : entry_t do
        assert !(ghost_read[e] = read_busy & flight[e].stream = MAIN
                 & flight[e].slot = slot_of(op.pointers.head))
          "slot overwritten while its read is in flight";
      endfor;
      ghost_slot[slot_of(op.pointers.head)].state := slot_writing;
      pointers.head := ptr_add(op.pointers.head, 1);
      uncommitted := uncommitted + 1;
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
-- Issue : fixed priority, per-stream stall
-- ==========================================================================

procedure take(var source : source_t; k : kind_t; port : port_t; var op : op_t);
begin
  op.valid  := true;
  op.kind   := k;
  op.port   := port;
  op.stream := source.stream;
  if k = op_ack | k = op_retx_check then
    op.seq := source.seq;
  endif;
  if k = op_read_done then
    op.entry := source.entry;
  endif;
  source.state := req_issued;
end;

procedure issue(var op : op_t);
begin
  clear_op(op);
  if done_source.state = req_pending & !stream_busy(done_source.stream) then
    take(done_source, op_read_done, 0, op);
  elsif commit_source.state = req_pending & !stream_busy(MAIN) then
    take(commit_source, op_commit, 0, op);
  elsif ack_source.state = req_pending & !stream_busy(MAIN) then
    take(ack_source, op_ack, 0, op);
  elsif grant_source[0].state = req_pending & !stream_busy(grant_source[0].stream) then
    take(grant_source[0], op_grant, 0, op);
  elsif grant_source[1].state = req_pending & !stream_busy(grant_source[1].stream) then
    take(grant_source[1], op_grant, 1, op);
  elsif retx_source.state = req_pending & !stream_busy(MAIN) then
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

    rotate_op(stage1, k, j);
    rotate_op(stage2, k, j);
    if ack_source.state != req_idle then
      ack_source.seq := seq_sub(ack_source.seq, j);
    endif;
    if retx_source.state != req_idle then
      retx_source.seq := seq_sub(retx_source.seq, j);
    endif;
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
  for i : slot_t do
    undefine ghost_slot[i];
    ghost_slot[i].state := slot_free;
  endfor;
  uncommitted := 0;
  for e : entry_t do
    undefine flight[e];
    flight[e].valid := false;
    ghost_read[e]   := read_idle;
  endfor;
  clear_op(stage1);
  clear_op(stage2);
  clear_source(done_source);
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
  stage1.valid | stage2.valid
  | done_source.state = req_pending | commit_source.state = req_pending
  | ack_source.state = req_pending | grant_source[0].state = req_pending
  | grant_source[1].state = req_pending | retx_source.state = req_pending
  | alloc_source.state = req_pending | age_source.state = req_pending
==>
var next : op_t;
begin
  -- stage 1 reads the tables before stage 2 writes them
  if stage1.valid then
    stage1_read(stage1);
  endif;

  if stage2.valid then
    stage2_write(stage2);
  endif;

  issue(next);
  stage2 := stage1;
  stage1 := next;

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

  rule "read done request"
    ghost_read[e] = read_returned & done_source.state = req_idle
  ==>
  begin
    ghost_read[e]      := read_reported;
    done_source.state  := req_pending;
    done_source.stream := flight[e].stream;
    done_source.entry  := e;
  end;
endruleset;

-- ==========================================================================
-- Segmenter, pacer, report path, age scanner
-- ==========================================================================

-- Allocs, retransmit checks, age scans and grants of the other stream
-- start only while fewer than OUTSTANDING requests wait, which still fills
-- both stages and the issue slot. Commits, grants of the main stream and
-- ACKs are never held, because a refused alloc waits for them and the
-- pacer waits for an ACK.

rule "alloc request"
  alloc_source.state = req_idle & outstanding() < OUTSTANDING
==>
begin
  alloc_source.state  := req_pending;
  alloc_source.stream := MAIN;
end;

rule "commit request"
  commit_source.state = req_idle & uncommitted > 0
==>
begin
  uncommitted          := uncommitted - 1;
  commit_source.state  := req_pending;
  commit_source.stream := MAIN;
end;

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
    | ghost_slot[flight[e].slot].state != slot_writing
  endforall;

invariant "every registered read holds an entry"
  forall e : entry_t do
    (ghost_read[e] = read_idle) = !flight[e].valid
  endforall;

function in_stage(k : kind_t; p : port_t) : boolean;
begin
  return (stage1.valid & stage1.kind = k & (k != op_grant | stage1.port = p))
       | (stage2.valid & stage2.kind = k & (k != op_grant | stage2.port = p));
end;

invariant "no op lost"
  (done_source.state     = req_issued) = in_stage(op_read_done, 0)
  & (commit_source.state   = req_issued) = in_stage(op_commit, 0)
  & (ack_source.state      = req_issued) = in_stage(op_ack, 0)
  & (grant_source[0].state = req_issued) = in_stage(op_grant, 0)
  & (grant_source[1].state = req_issued) = in_stage(op_grant, 1)
  & (retx_source.state     = req_issued) = in_stage(op_retx_check, 0)
  & (alloc_source.state    = req_issued) = in_stage(op_alloc, 0)
  & (age_source.state      = req_issued) = in_stage(op_age_scan, 0);

-- ==========================================================================
-- Cases reached
-- ==========================================================================

function alloc_in_stage2() : boolean;
begin
  return stage2.valid & stage2.kind = op_alloc;
end;

function full_in_stage2() : boolean;
begin
  return alloc_in_stage2() & !stage2.hit
       & ptr_diff(stage2.pointers.head, stage2.pointers.tail) = SLOTS;
end;

cover "alloc refused while a read of its slot is in flight"
  alloc_in_stage2() & stage2.hit;

cover "reclaim of the oldest retained slot"
  full_in_stage2() & stage2.pointers.tail != stage2.pointers.send;

cover "drop of the oldest unsent packet"
  full_in_stage2() & stage2.pointers.tail = stage2.pointers.send
  & stage2.pointers.send != stage2.pointers.commit & stage2.pointers.policy = drop_oldest;

cover "drop-oldest waits for a commit"
  full_in_stage2() & stage2.pointers.tail = stage2.pointers.send
  & stage2.pointers.send = stage2.pointers.commit & stage2.pointers.policy = drop_oldest;

cover "alloc refused under backpressure"
  full_in_stage2() & stage2.pointers.tail = stage2.pointers.send
  & stage2.pointers.policy = backpressure;

cover "stage 1 meets the entry reserved by stage 2"
  stage1.valid & (stage1.kind = op_grant | stage1.kind = op_retx_check)
  & stage2.valid & (stage2.kind = op_grant | stage2.kind = op_retx_check)
  & !stage2.no_entry & !flight[stage2.entry].valid;

cover "grant refused, no free entry"
  stage2.valid & stage2.kind = op_grant & stage2.no_entry;

cover "grant finds nothing to send"
  stage2.valid & stage2.kind = op_grant & stage2.stream = MAIN
  & stage2.pointers.send = stage2.pointers.commit;

cover "retransmit check of a retained packet"
  stage2.valid & stage2.kind = op_retx_check
  & seq_diff(stage2.pointers.next_seq, stage2.seq) <= ptr_diff(stage2.pointers.send, stage2.pointers.tail);

cover "retransmit check of a packet no longer retained"
  stage2.valid & stage2.kind = op_retx_check
  & seq_diff(stage2.pointers.next_seq, stage2.seq) > ptr_diff(stage2.pointers.send, stage2.pointers.tail);

cover "slot released while its read is in flight"
  exists e : entry_t do
    ghost_read[e] = read_busy & flight[e].stream = MAIN & ghost_slot[flight[e].slot].state = slot_free
  endexists;

cover "back-to-back operations of the two streams"
  stage1.valid & stage2.valid & stage1.stream != stage2.stream;

-- ==========================================================================
-- Progress
-- ==========================================================================

liveness "quiescent state reachable"
  !stage1.valid & !stage2.valid
  & done_source.state = req_idle & commit_source.state = req_idle
  & ack_source.state = req_idle & grant_source[0].state = req_idle
  & grant_source[1].state = req_idle & retx_source.state = req_idle
  & alloc_source.state = req_idle & age_source.state = req_idle
  & forall e : entry_t do ghost_read[e] = read_idle endforall;
