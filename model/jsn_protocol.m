-- ==========================================================================
-- jsn_protocol.m : report, retransmit and ring protocol of one stream
-- ==========================================================================

-- ==========================================================================
-- Sizes
-- ==========================================================================

const
  SEQ_MOD  : 8;
  SEQ_HALF : 4;
  WINDOW   : 2;
  MAP      : 2;
  RETAIN   : 1;
  SPAN     : 3;
  PATHS    : 2;
  REPORTS  : 2;
  SESSIONS : 2;

-- ==========================================================================
-- Types
-- ==========================================================================

type
  seq_t      : 0..SEQ_MOD-1;
  dist_t     : 0..SEQ_MOD-1;
  path_t     : 0..PATHS-1;
  report_id  : 0..REPORTS-1;
  window_t   : 0..WINDOW-1;
  map_t      : 0..MAP-1;
  session_t  : 0..SESSIONS-1;
  retained_t : 0..RETAIN;

  -- departure time against the round mark
  stamp_t    : enum { stamp_before, stamp_mark, stamp_after };

  packet_t   : enum { pk_idle, pk_pending, pk_retransmitted, pk_closed };
  outcome_t  : enum { out_open, out_delivered, out_recovered, out_unrecoverable };

  frame_t : record
    valid    : boolean;
    probe    : boolean;
    session  : session_t;
    seq      : seq_t;
    release  : seq_t;
    stamp    : stamp_t;
  end;

  report_t : record
    valid    : boolean;
    useful   : boolean;
    session  : session_t;
    path     : path_t;
    ack      : seq_t;
    lost     : array [map_t] of boolean;
    echo     : stamp_t;
  end;

-- ==========================================================================
-- State
-- ==========================================================================

var
  -- sender
  session          : session_t;
  origin           : seq_t;
  next_seq         : seq_t;
  retained         : retained_t;
  ack              : seq_t;
  base             : seq_t;
  packet           : array [window_t] of packet_t;
  check_valid      : boolean;
  check_seq        : seq_t;
  retx_valid       : boolean;
  retx_seq         : seq_t;
  release_ack      : seq_t;

  -- network, one frame in flight per path
  frame            : array [path_t] of frame_t;
  report           : array [report_id] of report_t;

  -- receiver
  receiver_session : session_t;
  receiver_ack     : seq_t;
  received         : array [seq_t] of boolean;
  declared         : array [seq_t] of boolean;
  echo             : stamp_t;

  -- a reset or a parity recovery still in play
  special          : boolean;

  -- checker
  outcome          : array [seq_t] of outcome_t;

-- ==========================================================================
-- Arithmetic
-- ==========================================================================

function dist(a : seq_t; b : seq_t) : dist_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function add(a : seq_t; n : dist_t) : seq_t;
begin
  return (a + n) % SEQ_MOD;
end;

-- serial-number comparison, a earlier than b
function earlier(a : seq_t; b : seq_t) : boolean;
begin
  return dist(b, a) > 0 & dist(b, a) < SEQ_HALF;
end;

function stamp_rank(x : stamp_t) : 0..2;
begin
  switch x
  case stamp_before: return 0;
  case stamp_mark:   return 1;
  else               return 2;
  endswitch;
end;

-- ==========================================================================
-- Helpers
-- ==========================================================================

function in_flight(s : seq_t) : boolean;
begin
  for p : path_t do
    if frame[p].valid & frame[p].session = session & !frame[p].probe & frame[p].seq = s then
      return true;
    endif;
  endfor;
  return false;
end;

function in_window(s : seq_t) : boolean;
begin
  return !earlier(s, base) & dist(s, base) < WINDOW;
end;

function packet_of(s : seq_t) : packet_t;
begin
  return packet[s % WINDOW];
end;

-- no copy of s can still arrive, and none arrived
function gone(s : seq_t) : boolean;
begin
  return !in_flight(s) & !(retx_valid & retx_seq = s) & outcome[s] != out_delivered;
end;

-- distance of the oldest live sequence number behind next_seq
function span() : dist_t;
var m : dist_t;
begin
  if receiver_session = session then
    m := dist(next_seq, receiver_ack);
  else
    m := dist(next_seq, origin);
  endif;
  if dist(next_seq, base) > m then m := dist(next_seq, base); endif;
  if dist(next_seq, ack) > m then m := dist(next_seq, ack); endif;
  if dist(next_seq, release_ack) > m then m := dist(next_seq, release_ack); endif;
  if check_valid & dist(next_seq, check_seq) > m then m := dist(next_seq, check_seq); endif;
  if retx_valid & dist(next_seq, retx_seq) > m then m := dist(next_seq, retx_seq); endif;
  for p : path_t do
    if frame[p].valid & frame[p].session = session then
      if !frame[p].probe & dist(next_seq, frame[p].seq) > m then m := dist(next_seq, frame[p].seq); endif;
      if dist(next_seq, frame[p].release) > m then m := dist(next_seq, frame[p].release); endif;
    endif;
  endfor;
  for r : report_id do
    if report[r].valid & report[r].useful & dist(next_seq, report[r].ack) > m then
      m := dist(next_seq, report[r].ack);
    endif;
  endfor;
  for s : seq_t do
    if !isundefined(outcome[s]) & dist(next_seq, s) > m then
      m := dist(next_seq, s);
    endif;
  endfor;
  return m;
end;

-- sort key that keeps the report bag in one order
function report_key(r : report_t) : 0..2047;
var k : 0..2047;
begin
  if !r.valid then
    return 2047;
  endif;
  if !r.useful then
    return 2044 + r.session;
  endif;
  k := (r.session * PATHS + r.path) * SEQ_MOD + r.ack;
  for i : map_t do
    k := k * 2;
    if r.lost[i] then k := k + 1; endif;
  endfor;
  if r.path != 0 then
    return k * 3;
  endif;
  return k * 3 + stamp_rank(r.echo);
end;

function can_act(r : report_t) : boolean;
begin
  if r.session != session then
    return false;
  endif;
  if earlier(ack, r.ack) then
    return true;
  endif;
  for i : map_t do
    if r.lost[i] & !earlier(add(r.ack, i), base) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure clear_frame(p : path_t);
begin
  undefine frame[p];
  frame[p].valid := false;
end;

procedure clear_report(r : report_id);
begin
  undefine report[r];
  report[r].valid := false;
end;

-- ==========================================================================
-- Canonical form
-- ==========================================================================

-- Every rule that can move them ends by rotating all sequence numbers so
-- that next_seq is zero and by sorting the report bag. Only differences
-- and serial comparisons are used, so no behaviour is lost.

procedure normalize();
var j     : seq_t;
    w     : array [window_t] of packet_t;
    rx    : array [seq_t] of boolean;
    dc    : array [seq_t] of boolean;
    oc    : array [seq_t] of outcome_t;
    swap  : report_t;
    x     : session_t;
begin
  j := next_seq;
  if j != 0 then
    next_seq     := 0;
    ack          := dist(ack, j);
    base         := dist(base, j);
    release_ack  := dist(release_ack, j);
    receiver_ack := dist(receiver_ack, j);
    if !isundefined(origin) then origin := dist(origin, j); endif;
    if check_valid then check_seq := dist(check_seq, j); endif;
    if retx_valid then retx_seq := dist(retx_seq, j); endif;
    for p : path_t do
      if frame[p].valid & !isundefined(frame[p].release) then
        if !frame[p].probe then
          frame[p].seq := dist(frame[p].seq, j);
        endif;
        frame[p].release := dist(frame[p].release, j);
      endif;
    endfor;
    for r : report_id do
      if report[r].valid & report[r].useful then
        report[r].ack := dist(report[r].ack, j);
      endif;
    endfor;

    w := packet;
    for i : window_t do
      packet[i] := w[(i + j) % WINDOW];
    endfor;

    rx := received;
    dc := declared;
    oc := outcome;
    for s : seq_t do
      received[s] := rx[add(s, j)];
      declared[s] := dc[add(s, j)];
      if isundefined(oc[add(s, j)]) then
        undefine outcome[s];
      else
        outcome[s] := oc[add(s, j)];
      endif;
    endfor;
  endif;

  -- While the receiver is in the old session, its state and the old
  -- frames are compared only with each other, so they are rotated on
  -- their own to put its ACK point at zero.
  if receiver_session != session & receiver_ack != 0 then
    j := receiver_ack;
    receiver_ack := 0;
    for p : path_t do
      if frame[p].valid & frame[p].session != session then
        if !frame[p].probe then
          frame[p].seq := dist(frame[p].seq, j);
        endif;
        frame[p].release := dist(frame[p].release, j);
      endif;
    endfor;
    rx := received;
    dc := declared;
    for s : seq_t do
      received[s] := rx[add(s, j)];
      declared[s] := dc[add(s, j)];
    endfor;
  endif;

  -- Frames of the old session and reports that can no longer act are
  -- kept only as present, because the ACK point and the base never move
  -- back.
  for p : path_t do
    if frame[p].valid & frame[p].session != session & receiver_session = session then
      undefine frame[p];
      frame[p].valid   := true;
      frame[p].session := 1 - session;
    endif;
  endfor;
  for r : report_id do
    if report[r].valid & report[r].useful & !can_act(report[r]) then
      x := report[r].session;
      undefine report[r];
      report[r].valid   := true;
      report[r].useful  := false;
      report[r].session := x;
    endif;
  endfor;

  -- Once a reset or a recovery has played out and every packet has
  -- settled, the state is one of a run without it and the session number
  -- is free again. Until then no other reset or recovery can happen, so
  -- neither can get a stuck run out of trouble.
  if special & receiver_session = session
     & receiver_ack = next_seq & ack = next_seq & base = next_seq
     & !exists p : path_t do frame[p].valid & frame[p].session != session endexists
     & !exists r : report_id do report[r].valid & report[r].session != session endexists
     & !exists s : seq_t do !isundefined(outcome[s]) & outcome[s] = out_recovered endexists then
    special := false;
    session := 0;
    receiver_session := 0;
    for p : path_t do
      if frame[p].valid then frame[p].session := 0; endif;
    endfor;
    for r : report_id do
      if report[r].valid then report[r].session := 0; endif;
    endfor;
  endif;

  if report_key(report[0]) > report_key(report[1]) then
    swap      := report[0];
    report[0] := report[1];
    report[1] := swap;
  endif;
end;

-- A sequence number below both the receiver's ACK point and the window
-- base can see no further event, so its outcome is final.
procedure retire();
begin
  if receiver_session != session then
    return;
  endif;
  for s : seq_t do
    if !isundefined(outcome[s]) & earlier(s, receiver_ack) & earlier(s, base) then
      assert outcome[s] != out_open "sequence number neither delivered nor reported unrecoverable";
      undefine outcome[s];
    endif;
  endfor;
end;

-- ==========================================================================
-- Sender
-- ==========================================================================

procedure advance_base();
begin
  while earlier(base, ack) do
    packet[base % WINDOW] := pk_idle;
    base := add(base, 1);
  endwhile;
  while base != next_seq & packet[base % WINDOW] = pk_closed do
    packet[base % WINDOW] := pk_idle;
    base := add(base, 1);
  endwhile;
end;

procedure close_packet(s : seq_t);
begin
  assert !earlier(s, ack) "unrecoverable event for an acknowledged packet";
  assert outcome[s] = out_open | outcome[s] = out_recovered
    "unrecoverable event for a sequence number already settled";
  outcome[s] := out_unrecoverable;
  packet[s % WINDOW] := pk_closed;
  advance_base();
end;

procedure take_report(r : report_t);
var s   : seq_t;
    old : seq_t;
begin
  -- ACK point, never back and never past next_seq
  old := ack;
  if earlier(ack, r.ack) & !earlier(next_seq, r.ack) then
    ack := r.ack;
  endif;
  assert !earlier(ack, old) "ACK point moved back";
  assert !earlier(next_seq, r.ack) "ACK point beyond next_seq";
  advance_base();

  -- loss map
  for i : map_t do
    s := add(r.ack, i);
    if r.lost[i] & in_window(s) then
      assert earlier(s, next_seq) "loss reported for a sequence number not sent";
      switch packet[s % WINDOW]
      case pk_idle:
        packet[s % WINDOW] := pk_pending;
      case pk_retransmitted:
        if r.path = 0 & !retx_valid & r.echo = stamp_after then
          assert gone(s) "retransmission repeated while the last one may arrive";
          packet[s % WINDOW] := pk_pending;
        endif;
      else
      endswitch;
    endif;
  endfor;
end;

-- ==========================================================================
-- Receiver
-- ==========================================================================

procedure take_frame(p : path_t; f : frame_t);
begin
  -- a frame of a newer session restarts the window at zero
  if f.session != receiver_session then
    if f.session != session then
      return;
    endif;
    receiver_session := session;
    receiver_ack := origin;
    undefine origin;
    for s : seq_t do
      received[s] := false;
      declared[s] := !earlier(s, receiver_ack) & earlier(s, next_seq) & !in_flight(s);
    endfor;
    echo := stamp_before;
  endif;

  if p = 0 & stamp_rank(f.stamp) > stamp_rank(echo) then
    echo := f.stamp;
  endif;

  -- data
  if !f.probe & !earlier(f.seq, receiver_ack) & !received[f.seq] then
    if f.session = session then
      assert outcome[f.seq] = out_open "delivered after it was reported unrecoverable";
      outcome[f.seq] := out_delivered;
    endif;
    received[f.seq] := true;
    declared[f.seq] := false;
  endif;

  -- release point
  while earlier(receiver_ack, f.release) do
    if !received[receiver_ack] & f.session = session then
      assert outcome[receiver_ack] = out_unrecoverable "released without an unrecoverable event";
    endif;
    received[receiver_ack] := false;
    declared[receiver_ack] := false;
    receiver_ack := add(receiver_ack, 1);
  endwhile;

  -- ACK point
  while received[receiver_ack] do
    received[receiver_ack] := false;
    declared[receiver_ack] := false;
    receiver_ack := add(receiver_ack, 1);
  endwhile;
end;

-- ==========================================================================
-- Start
-- ==========================================================================

startstate
begin
  session          := 0;
  receiver_session := 0;
  special          := false;
  next_seq         := 0;
  retained         := 0;
  ack              := 0;
  base             := 0;
  release_ack      := 0;
  receiver_ack     := 0;
  check_valid      := false;
  retx_valid       := false;
  undefine origin;
  undefine check_seq;
  undefine retx_seq;
  for i : window_t do
    packet[i] := pk_idle;
  endfor;
  for p : path_t do
    clear_frame(p);
  endfor;
  echo := stamp_before;
  for r : report_id do
    clear_report(r);
  endfor;
  for s : seq_t do
    received[s] := false;
    declared[s] := false;
    undefine outcome[s];
  endfor;
end;

-- ==========================================================================
-- Sender rules
-- ==========================================================================

ruleset p : path_t do
  rule "send new packet"
    !frame[p].valid & span() < SPAN & isundefined(outcome[next_seq])
  ==>
  begin
    if retained = RETAIN then
      retained := retained - 1;
    endif;
    retained := retained + 1;
    frame[p].valid   := true;
    frame[p].probe   := false;
    frame[p].session := session;
    frame[p].seq     := next_seq;
    frame[p].release := base;
    if p = 0 then
      frame[p].stamp := stamp_after;
    endif;
    outcome[next_seq] := out_open;
    next_seq := add(next_seq, 1);
    normalize();
  end;
endruleset;

rule "age release"
  retained > 0
==>
begin
  retained := retained - 1;
end;

rule "ACK release"
  release_ack != ack
==>
begin
  release_ack := ack;
  if dist(next_seq, ack) < retained then
    retained := dist(next_seq, ack);
  endif;
end;

-- one retransmission of the stream in progress at a time
rule "select oldest pending"
  !check_valid & !retx_valid
  & exists k : window_t do packet_of(add(base, k)) = pk_pending endexists
==>
begin
  check_valid := true;
  for k : window_t do
    if packet_of(add(base, WINDOW - 1 - k)) = pk_pending then
      check_seq := add(base, WINDOW - 1 - k);
    endif;
  endfor;
end;

rule "retransmit check"
  check_valid
==>
var s : seq_t;
begin
  s := check_seq;
  check_valid := false;
  undefine check_seq;
  assert dist(next_seq, s) > 0 "check of a sequence number not sent";

  if dist(next_seq, s) <= retained then
    -- retained, the read is registered and the frame will leave
    retx_valid := true;
    retx_seq   := s;
    if in_window(s) & packet_of(s) = pk_pending then
      packet[s % WINDOW] := pk_retransmitted;
    endif;
  elsif earlier(s, release_ack) then
    -- below the ACK point, dropped
  elsif in_window(s) & packet_of(s) = pk_pending then
    close_packet(s);
  else
    -- The scheduler took a newer ACK point while the check was in the
    -- buffer manager, whose own ACK point still lags, so the result is
    -- dropped like a packet below the ACK point.
  endif;
  retire();
  normalize();
end;

rule "retransmission departs"
  retx_valid & !frame[0].valid
==>
begin
  -- every earlier departure is now before the round mark
  echo := stamp_before;
  for r : report_id do
    if report[r].valid & report[r].useful & report[r].path = 0 then
      report[r].echo := stamp_before;
    endif;
  endfor;
  frame[0].valid   := true;
  frame[0].probe   := false;
  frame[0].session := session;
  frame[0].seq     := retx_seq;
  frame[0].release := base;
  frame[0].stamp   := stamp_mark;
  retx_valid := false;
  undefine retx_seq;
  normalize();
end;

-- Reset in mid-traffic. Frames and reports already in flight stay in the
-- network and the receiver is not reset. Sequence numbers restart at
-- zero, which can lie anywhere against the old ones. A reset or a parity
-- recovery waits until the last one has played out, which keeps the state
-- count within reach and the progress check honest.
ruleset zero : seq_t do
rule "sender reset"
  !special
==>
begin
  special     := true;
  session     := 1 - session;
  next_seq    := zero;
  origin      := zero;
  retained    := 0;
  ack         := zero;
  base        := zero;
  release_ack := zero;
  for i : window_t do
    packet[i] := pk_idle;
  endfor;
  check_valid := false;
  undefine check_seq;
  retx_valid  := false;
  undefine retx_seq;
  for s : seq_t do
    undefine outcome[s];
  endfor;
  normalize();
end;
endruleset;

-- A stream with packets not yet acknowledged and no new data sends a
-- probe on its retransmit path, which the model allows at any time.
-- Without it the receiver never sees the release point or a departure
-- after the round mark.
rule "probe departs"
  !frame[0].valid & ack != next_seq
==>
begin
  frame[0].valid   := true;
  frame[0].probe   := true;
  frame[0].session := session;
  frame[0].release := base;
  frame[0].stamp   := stamp_after;
end;

ruleset r : report_id do
  rule "report arrives"
    report[r].valid
  ==>
  var copy : report_t;
  begin
    copy := report[r];
    clear_report(r);
    -- a report of another session goes to software
    if copy.useful & copy.session = session then
      take_report(copy);
      retire();
    endif;
    normalize();
  end;

  rule "report lost"
    report[r].valid
  ==>
  begin
    clear_report(r);
    normalize();
  end;
endruleset;

-- ==========================================================================
-- Network and receiver rules
-- ==========================================================================

ruleset p : path_t do
  rule "frame arrives"
    frame[p].valid
  ==>
  var copy : frame_t;
  begin
    copy := frame[p];
    clear_frame(p);
    take_frame(p, copy);
    retire();
    normalize();
  end;

  -- The receiver notices a loss once no copy is left in flight. Its lost
  -- flags stay set until the packet arrives, so noticing at once covers
  -- every slower receiver.
  rule "frame lost"
    frame[p].valid
  ==>
  var s : seq_t;
  begin
    if frame[p].session = session & !frame[p].probe & receiver_session = session then
      s := frame[p].seq;
      if !earlier(s, receiver_ack) & !received[s] then
        declared[s] := true;
      endif;
    endif;
    clear_frame(p);
    normalize();
  end;

  rule "report sent"
    exists r : report_id do !report[r].valid endexists
  ==>
  var slot : report_id;
  begin
    for r : report_id do
      if !report[r].valid then
        slot := r;
      endif;
    endfor;
    report[slot].valid   := true;
    report[slot].useful  := true;
    report[slot].session := receiver_session;
    report[slot].path    := p;
    report[slot].ack     := receiver_ack;
    for i : map_t do
      report[slot].lost[i] := declared[add(receiver_ack, i)];
    endfor;
    if p = 0 then
      report[slot].echo := echo;
    endif;
    normalize();
  end;
endruleset;

-- Parity recovery of the packet at the ACK point while the sender holds
-- it pending or checks it. At any other time a recovery looks to the
-- sender like a reception.
rule "recovered from parity"
  !special & declared[receiver_ack]
  & ((check_valid & check_seq = receiver_ack)
     | (in_window(receiver_ack) & packet_of(receiver_ack) = pk_pending))
==>
begin
  special := true;
  if outcome[receiver_ack] = out_open then
    outcome[receiver_ack] := out_recovered;
  endif;
  declared[receiver_ack] := false;
  receiver_ack := add(receiver_ack, 1);
  while received[receiver_ack] do
    received[receiver_ack] := false;
    declared[receiver_ack] := false;
    receiver_ack := add(receiver_ack, 1);
  endwhile;
  retire();
  normalize();
end;

-- ==========================================================================
-- Invariants
-- ==========================================================================

invariant "sender ACK point not past the receiver's"
  receiver_session != session | !earlier(receiver_ack, ack);

invariant "window base not past next_seq"
  !earlier(next_seq, base) & !earlier(base, ack);

invariant "pending packet is lost"
  forall k : window_t do
    receiver_session != session
    | packet_of(add(base, k)) != pk_pending | gone(add(base, k))
  endforall;

invariant "closed packet reported unrecoverable"
  forall k : window_t do
    packet_of(add(base, k)) != pk_closed | outcome[add(base, k)] = out_unrecoverable
  endforall;

-- ==========================================================================
-- Cases reached
-- ==========================================================================

function current(r : report_id) : boolean;
begin
  return report[r].valid & report[r].useful;
end;

-- report r marks a loss of a packet in state x
function marks(r : report_id; x : packet_t) : boolean;
begin
  return current(r)
    & exists i : map_t do
        report[r].lost[i] & in_window(add(report[r].ack, i)) & packet_of(add(report[r].ack, i)) = x
      endexists;
end;

cover "late report with an older ACK point"
  exists r : report_id do current(r) & earlier(report[r].ack, ack) endexists;

cover "loss bit below the window base"
  exists r : report_id do
    current(r) & exists i : map_t do report[r].lost[i] & earlier(add(report[r].ack, i), base) endexists
  endexists;

cover "loss map across the sequence wrap"
  exists r : report_id do current(r) & report[r].ack > next_seq & report[r].lost[0] endexists;

cover "report for a retransmission granted but not departed"
  retx_valid & exists r : report_id do marks(r, pk_retransmitted) endexists;

cover "stale report against a retransmission that left"
  !retx_valid & exists r : report_id do
    marks(r, pk_retransmitted) & report[r].path = 0 & report[r].echo != stamp_after
  endexists;

cover "other path reports a retransmitted packet"
  exists r : report_id do marks(r, pk_retransmitted) & report[r].path = 1 endexists;

cover "report re-arms a lost retransmission"
  !retx_valid & exists r : report_id do
    marks(r, pk_retransmitted) & report[r].path = 0 & report[r].echo = stamp_after
  endexists;

cover "loss bit for a closed packet"
  exists r : report_id do marks(r, pk_closed) endexists;

cover "retransmit check below the ACK point"
  check_valid & dist(next_seq, check_seq) > retained & earlier(check_seq, release_ack);

cover "retransmit check of a packet that left the ring"
  check_valid & dist(next_seq, check_seq) > retained & !earlier(check_seq, release_ack);

cover "retransmission of an acknowledged packet granted"
  retx_valid & earlier(retx_seq, ack);

cover "receiver waits on a closed packet"
  receiver_session = session & earlier(receiver_ack, base)
  & outcome[receiver_ack] = out_unrecoverable;

cover "old session frame reaches the receiver"
  exists p : path_t do frame[p].valid & frame[p].session != session & receiver_session != session endexists;

cover "old session report reaches the sender"
  exists r : report_id do report[r].valid & report[r].session != session endexists;

-- ==========================================================================
-- Progress
-- ==========================================================================

liveness "every packet settled"
  receiver_session = session & receiver_ack = next_seq & ack = next_seq & base = next_seq
  & !check_valid & !retx_valid;
