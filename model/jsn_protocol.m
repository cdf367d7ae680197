-- ==========================================================================
-- jsn_protocol.m : report, retransmit and ring protocol of one stream
-- ==========================================================================

-- ==========================================================================
-- Sizes
-- ==========================================================================

const
  SEQ_MOD    : 8;
  SEQ_HALF   : 4;
  WINDOW     : 2;
  MAP        : 3;
  SPAN       : 3;
  RETX_LIMIT : 2;
  PATHS      : 2;
  REPORTS    : 2;

-- ==========================================================================
-- Types
-- ==========================================================================

type
  seq_t     : 0..SEQ_MOD-1;
  dist_t    : 0..SEQ_MOD-1;
  path_t    : 0..PATHS-1;
  report_id : 0..REPORTS-1;
  window_t  : 0..WINDOW-1;
  map_t     : 0..MAP-1;

  kind_t    : enum { fr_data, fr_retx, fr_probe };

  -- retransmitted is split into granted and departed
  packet_t  : enum { pk_idle, pk_pending, pk_waiting, pk_granted, pk_departed, pk_closed };

  outcome_t : enum { out_open, out_delivered, out_unrecoverable, out_both };

  -- latest retransmission of a sequence number
  fate_t    : enum { rt_live, rt_arrived, rt_lost };

  frame_t : record
    valid   : boolean;
    kind    : kind_t;
    seq     : seq_t;
    release : seq_t;
  end;

  report_t : record
    valid   : boolean;
    useful  : boolean;
    path    : path_t;
    ack     : seq_t;
    lost    : array [map_t] of boolean;
    later   : array [window_t] of boolean;
  end;

-- ==========================================================================
-- State
-- ==========================================================================

var
  -- retransmit scheduler
  next_seq     : seq_t;
  ack          : seq_t;
  base         : seq_t;
  packet       : array [window_t] of packet_t;
  check_valid  : boolean;
  check_seq    : seq_t;
  queue_full   : boolean;

  -- buffer manager, one ring slot
  release_ack  : seq_t;
  retained     : boolean;
  slot_read    : boolean;
  retx_valid   : boolean;
  retx_seq     : seq_t;
  retx_release : seq_t;

  -- network, one frame in flight per path
  frame        : array [path_t] of frame_t;
  report       : array [report_id] of report_t;

  -- receiver
  receiver_ack : seq_t;
  seen         : seq_t;
  received     : array [seq_t] of boolean;
  echo_later   : array [window_t] of boolean;

  -- checker
  outcome      : array [seq_t] of outcome_t;
  fate         : array [seq_t] of fate_t;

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
  return a != b & (b + SEQ_MOD - a) % SEQ_MOD < SEQ_HALF;
end;

-- ==========================================================================
-- Helpers
-- ==========================================================================

function in_window(s : seq_t) : boolean;
var d : dist_t;
begin
  d := (s + SEQ_MOD - base) % SEQ_MOD;
  return d < WINDOW & d < (next_seq + SEQ_MOD - base) % SEQ_MOD;
end;

function packet_of(s : seq_t) : packet_t;
begin
  return packet[s % WINDOW];
end;

-- sequence number of window entry k
function seq_of(k : window_t) : seq_t;
begin
  return add(base, (k + WINDOW - base % WINDOW) % WINDOW);
end;

function state_is(s : seq_t; x : packet_t) : boolean;
begin
  return packet[s % WINDOW] = x & in_window(s);
end;

function retransmitted() : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for k : window_t do
    if packet[k] = pk_granted | packet[k] = pk_departed then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- distance of the oldest live sequence number behind next_seq
function span() : dist_t;
var m : dist_t;
begin
  m := dist(next_seq, receiver_ack);
  if dist(next_seq, seen) > m then m := dist(next_seq, seen); endif;
  if dist(next_seq, base) > m then m := dist(next_seq, base); endif;
  if dist(next_seq, ack) > m then m := dist(next_seq, ack); endif;
  if dist(next_seq, release_ack) > m then m := dist(next_seq, release_ack); endif;
  if check_valid & dist(next_seq, check_seq) > m then m := dist(next_seq, check_seq); endif;
  if retx_valid then
    if dist(next_seq, retx_seq) > m then m := dist(next_seq, retx_seq); endif;
    if dist(next_seq, retx_release) > m then m := dist(next_seq, retx_release); endif;
  endif;
  for p : path_t do
    if frame[p].valid then
      if dist(next_seq, frame[p].seq) > m then m := dist(next_seq, frame[p].seq); endif;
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

-- a report that can still change the ACK point or a packet state
function can_act(var r : report_t) : boolean;
begin
  if earlier(ack, r.ack) then
    return true;
  endif;
  for i : map_t do
    if in_window(add(r.ack, i)) then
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

-- Sequence numbers are rotated so that next_seq is zero, fields that can
-- no longer matter are undefined and the report bag is sorted. Only
-- differences and serial comparisons are used, so no behaviour is lost.

function report_greater(var a : report_t; var b : report_t) : boolean;
begin
  if a.valid != b.valid then return !a.valid; endif;
  if !a.valid then return false; endif;
  if a.useful != b.useful then return !a.useful; endif;
  if !a.useful then return false; endif;
  if a.path != b.path then return a.path > b.path; endif;
  if a.ack != b.ack then return a.ack > b.ack; endif;
  for i : map_t do
    if a.lost[i] != b.lost[i] then return a.lost[i]; endif;
  endfor;
  for k : window_t do
    if isundefined(a.later[k]) != isundefined(b.later[k]) then
      return isundefined(a.later[k]);
    endif;
    if !isundefined(a.later[k]) & a.later[k] != b.later[k] then
      return a.later[k];
    endif;
  endfor;
  return false;
end;

procedure normalize();
var j    : seq_t;
    s    : seq_t;
    w    : array [window_t] of packet_t;
    el   : array [window_t] of boolean;
    lt   : array [window_t] of boolean;
    rx   : array [seq_t] of boolean;
    oc   : array [seq_t] of outcome_t;
    ft   : array [seq_t] of fate_t;
    keep : boolean;
    swap : report_t;
begin
  -- rotation
  j := next_seq;
  if j != 0 then
    next_seq     := 0;
    ack          := dist(ack, j);
    base         := dist(base, j);
    release_ack  := dist(release_ack, j);
    receiver_ack := dist(receiver_ack, j);
    seen         := dist(seen, j);
    if check_valid then check_seq := dist(check_seq, j); endif;
    if retx_valid then
      retx_seq     := dist(retx_seq, j);
      retx_release := dist(retx_release, j);
    endif;
    for p : path_t do
      if frame[p].valid then
        frame[p].seq     := dist(frame[p].seq, j);
        frame[p].release := dist(frame[p].release, j);
      endif;
    endfor;

    w  := packet;
    el := echo_later;
    for k : window_t do
      packet[k] := w[(k + j) % WINDOW];
      if isundefined(el[(k + j) % WINDOW]) then
        undefine echo_later[k];
      else
        echo_later[k] := el[(k + j) % WINDOW];
      endif;
    endfor;

    rx := received;
    oc := outcome;
    ft := fate;
    for x : seq_t do
      received[x] := rx[add(x, j)];
      if isundefined(oc[add(x, j)]) then undefine outcome[x]; else outcome[x] := oc[add(x, j)]; endif;
      if isundefined(ft[add(x, j)]) then undefine fate[x]; else fate[x] := ft[add(x, j)]; endif;
    endfor;

    for r : report_id do
      if report[r].valid & report[r].useful then
        report[r].ack := dist(report[r].ack, j);
        if report[r].path = 0 then
          lt := report[r].later;
          for k : window_t do
            if isundefined(lt[(k + j) % WINDOW]) then
              undefine report[r].later[k];
            else
              report[r].later[k] := lt[(k + j) % WINDOW];
            endif;
          endfor;
        endif;
      endif;
    endfor;
  endif;

  -- event queue, kept only while a packet waits for it
  keep := false;
  for k : window_t do
    s := seq_of(k);
    if !in_window(s) then
      packet[k] := pk_idle;
    endif;
    if packet[k] = pk_waiting then
      keep := true;
    endif;
    if packet[k] != pk_departed then
      undefine echo_later[k];
      for r : report_id do
        if report[r].valid & report[r].useful & report[r].path = 0 then
          undefine report[r].later[k];
        endif;
      endfor;
    endif;
  endfor;
  if !keep then
    queue_full := false;
  endif;

  -- frames that can no longer deliver or release
  for p : path_t do
    if frame[p].valid then
      if !earlier(receiver_ack, frame[p].release) then
        frame[p].release := receiver_ack;
      endif;
      if frame[p].kind = fr_data & earlier(frame[p].seq, receiver_ack) then
        frame[p].kind := fr_probe;
      endif;
      if frame[p].kind = fr_probe & !earlier(seen, frame[p].seq) then
        frame[p].seq := seen;
      endif;
    endif;
  endfor;
  if retx_valid & !earlier(receiver_ack, retx_release) then
    retx_release := receiver_ack;
  endif;

  -- receiver and checker
  for x : seq_t do
    if earlier(x, receiver_ack) | !earlier(x, seen) then
      received[x] := false;
    endif;
    if isundefined(outcome[x])
       | (earlier(x, base) & !(check_valid & check_seq = x)) then
      undefine fate[x];
    endif;
  endfor;

  -- Loss bits below the base or of a closed packet can never act, and a
  -- report of the retransmit path that re-arms nothing is taken like one
  -- of the other path.
  for r : report_id do
    if report[r].valid & report[r].useful then
      for i : map_t do
        s := add(report[r].ack, i);
        if earlier(s, base) | state_is(s, pk_closed) then
          report[r].lost[i] := false;
        endif;
      endfor;
      if report[r].path = 0
         & !exists k : window_t do !isundefined(report[r].later[k]) & report[r].later[k] endexists then
        report[r].path := 1;
        undefine report[r].later;
      endif;
      if !can_act(report[r]) then
        undefine report[r];
        report[r].valid  := true;
        report[r].useful := false;
      endif;
    endif;
  endfor;

  -- report bag
  if report_greater(report[0], report[1]) then
    swap      := report[0];
    report[0] := report[1];
    report[1] := swap;
  endif;
end;

-- A sequence number below both the receiver's ACK point and the window
-- base can see no further event, so its outcome is final.
procedure retire();
begin
  for s : seq_t do
    if !isundefined(outcome[s]) & earlier(s, receiver_ack) & earlier(s, base) then
      assert outcome[s] != out_open "sequence number neither delivered nor reported unrecoverable";
      undefine outcome[s];
      undefine fate[s];
    endif;
  endfor;
end;

-- ==========================================================================
-- Retransmit scheduler
-- ==========================================================================

procedure advance_base();
begin
  while earlier(base, ack) do
    packet[base % WINDOW] := pk_idle;
    base := add(base, 1);
  endwhile;
  while base != next_seq & packet_of(base) = pk_closed do
    packet[base % WINDOW] := pk_idle;
    base := add(base, 1);
  endwhile;
end;

procedure take_report(var r : report_t);
var s   : seq_t;
    old : seq_t;
begin
  -- ACK point
  assert !earlier(next_seq, r.ack) "ACK point beyond next_seq";
  old := ack;
  if earlier(ack, r.ack) & !earlier(next_seq, r.ack) then
    ack := r.ack;
  endif;
  assert !earlier(ack, old) "ACK point moved back";
  advance_base();

  -- loss map
  for i : map_t do
    s := add(r.ack, i);
    if r.lost[i] then
      assert earlier(s, next_seq) "loss reported for a sequence number not sent";
    endif;
    if in_window(s) then
      switch packet_of(s)
      case pk_idle:
        if r.lost[i] then
          packet[s % WINDOW] := pk_pending;
        endif;
      case pk_departed:
        if r.path = 0 & r.later[s % WINDOW] then
          if r.lost[i] then
            packet[s % WINDOW] := pk_pending;
          else
            packet[s % WINDOW] := pk_closed;
            advance_base();
          endif;
        endif;
      else
      endswitch;
    endif;
  endfor;
end;

-- ==========================================================================
-- Receiver
-- ==========================================================================

procedure pass_ack();
begin
  while earlier(receiver_ack, seen) & received[receiver_ack] do
    received[receiver_ack] := false;
    receiver_ack := add(receiver_ack, 1);
  endwhile;
end;

procedure take_frame(p : path_t; f : frame_t);
var s : seq_t;
begin
  -- echo of the retransmit path
  if p = 0 then
    for k : window_t do
      if !isundefined(echo_later[k]) then
        echo_later[k] := !(f.kind = fr_retx & f.seq = seq_of(k));
      endif;
    endfor;
  endif;

  -- data and retransmissions
  if f.kind != fr_probe then
    s := f.seq;
    if f.kind = fr_retx & !isundefined(fate[s]) then
      fate[s] := rt_arrived;
    endif;
    if !earlier(s, receiver_ack) & !received[s] then
      switch outcome[s]
      case out_open:          outcome[s] := out_delivered;
      case out_unrecoverable: outcome[s] := out_both;
      else                    error "sequence number delivered twice";
      endswitch;
      received[s] := true;
      if !earlier(s, seen) then
        seen := add(s, 1);
      endif;
    endif;
  elsif earlier(seen, f.seq) then
    -- a probe shows the numbers below its own
    seen := f.seq;
  endif;

  -- release point
  while earlier(receiver_ack, f.release) do
    if !received[receiver_ack] then
      assert outcome[receiver_ack] = out_unrecoverable | outcome[receiver_ack] = out_both
        "released without an unrecoverable event";
    endif;
    received[receiver_ack] := false;
    receiver_ack := add(receiver_ack, 1);
  endwhile;
  if earlier(seen, receiver_ack) then
    seen := receiver_ack;
  endif;

  pass_ack();
end;

-- ==========================================================================
-- Start
-- ==========================================================================

startstate
begin
  next_seq     := 0;
  ack          := 0;
  base         := 0;
  for k : window_t do
    packet[k] := pk_idle;
  endfor;
  check_valid  := false;
  undefine check_seq;
  queue_full   := false;
  release_ack  := 0;
  retained     := false;
  slot_read    := false;
  retx_valid   := false;
  undefine retx_seq;
  undefine retx_release;
  for p : path_t do
    clear_frame(p);
  endfor;
  for r : report_id do
    clear_report(r);
  endfor;
  receiver_ack := 0;
  seen         := 0;
  for s : seq_t do
    received[s] := false;
    undefine outcome[s];
    undefine fate[s];
  endfor;
  for k : window_t do
    undefine echo_later[k];
  endfor;
end;

-- ==========================================================================
-- Sender rules
-- ==========================================================================

-- The new packet takes the only ring slot, which releases the retained
-- packet early. It waits while a retransmission reads that slot.
ruleset p : path_t do
  rule "send new packet"
    !frame[p].valid & !slot_read & span() < SPAN & isundefined(outcome[next_seq])
  ==>
  begin
    retained         := true;
    frame[p].valid   := true;
    frame[p].kind    := fr_data;
    frame[p].seq     := next_seq;
    frame[p].release := base;
    outcome[next_seq] := out_open;
    next_seq := add(next_seq, 1);
    normalize();
  end;
endruleset;

rule "age release"
  retained
==>
begin
  retained := false;
end;

rule "ACK release"
  release_ack != ack
==>
begin
  release_ack := ack;
  if ack = next_seq then
    retained := false;
  endif;
  normalize();
end;

rule "select oldest pending"
  !check_valid & retransmitted() < RETX_LIMIT
  & exists k : window_t do state_is(add(base, k), pk_pending) endexists
==>
begin
  check_valid := true;
  for k : window_t do
    if state_is(add(base, WINDOW - 1 - k), pk_pending) then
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
  assert earlier(s, next_seq) "check of a sequence number not sent";

  if retained & add(s, 1) = next_seq then
    -- retained, the read is registered and the frame will leave
    assert !retx_valid "second retransmission read of the only slot";
    if !isundefined(fate[s]) then
      assert fate[s] = rt_lost "retransmission repeated while an earlier one arrived or may arrive";
    endif;
    if !isundefined(outcome[s]) then
      fate[s] := rt_live;
    endif;
    slot_read    := true;
    retx_valid   := true;
    retx_seq     := s;
    retx_release := base;
    if state_is(s, pk_pending) then
      packet[s % WINDOW] := pk_granted;
    endif;
  elsif earlier(s, release_ack) then
    if state_is(s, pk_pending) then
      packet[s % WINDOW] := pk_idle;
    endif;
  elsif state_is(s, pk_pending) then
    packet[s % WINDOW] := pk_waiting;
  else
    -- The scheduler took a newer ACK point while the check was in the
    -- buffer manager, whose own ACK point still lags. The answer is
    -- dropped like one below the ACK point.
  endif;
  normalize();
end;

ruleset k : window_t do
  rule "unrecoverable event accepted"
    !queue_full & state_is(add(base, k), pk_waiting)
  ==>
  var s : seq_t;
  begin
    s := add(base, k);
    assert !earlier(s, ack) "unrecoverable event for an acknowledged packet";
    switch outcome[s]
    case out_open:      outcome[s] := out_unrecoverable;
    case out_delivered: outcome[s] := out_both;
    else                error "second unrecoverable event";
    endswitch;
    queue_full := true;
    packet[s % WINDOW] := pk_closed;
    advance_base();
    retire();
    normalize();
  end;
endruleset;

-- Software reads an event, or another stream queues one. The queue is
-- only kept while a packet waits for it.
rule "event queue changes"
  exists k : window_t do state_is(add(base, k), pk_waiting) endexists
==>
begin
  queue_full := !queue_full;
end;

rule "retransmission departs"
  retx_valid & !frame[0].valid
==>
var s : seq_t;
begin
  s := retx_seq;
  assert add(s, 1) = next_seq "ring slot overwritten while its read is in flight";
  frame[0].valid   := true;
  frame[0].kind    := fr_retx;
  frame[0].seq     := s;
  frame[0].release := retx_release;
  slot_read := false;
  retx_valid := false;
  undefine retx_seq;
  undefine retx_release;
  if state_is(s, pk_granted) then
    packet[s % WINDOW] := pk_departed;
    echo_later[s % WINDOW] := false;
    for r : report_id do
      if report[r].valid & report[r].useful & report[r].path = 0 then
        report[r].later[s % WINDOW] := false;
      endif;
    endfor;
  endif;
  normalize();
end;

rule "probe departs"
  !frame[0].valid & ack != next_seq
==>
begin
  frame[0].valid   := true;
  frame[0].kind    := fr_probe;
  frame[0].seq     := next_seq;
  frame[0].release := base;
  normalize();
end;

ruleset r : report_id do
  rule "report arrives"
    report[r].valid
  ==>
  var copy : report_t;
  begin
    copy := report[r];
    clear_report(r);
    if copy.useful then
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

  rule "frame lost"
    frame[p].valid
  ==>
  var s : seq_t;
  begin
    if frame[p].kind = fr_retx then
      s := frame[p].seq;
      if !isundefined(fate[s]) then
        fate[s] := rt_lost;
      endif;
    endif;
    clear_frame(p);
    normalize();
  end;

  -- The map marks every number from the ACK point up to the highest seen
  -- that has not arrived, including copies still in flight.
  rule "report sent"
    exists r : report_id do !report[r].valid endexists
  ==>
  var slot : report_id;
      s    : seq_t;
  begin
    for r : report_id do
      if !report[r].valid then
        slot := r;
      endif;
    endfor;
    report[slot].valid  := true;
    report[slot].useful := true;
    report[slot].path   := p;
    report[slot].ack    := receiver_ack;
    for i : map_t do
      s := add(receiver_ack, i);
      report[slot].lost[i] := earlier(s, seen) & !received[s];
    endfor;
    if p = 0 then
      report[slot].later := echo_later;
    endif;
    normalize();
  end;
endruleset;

-- ==========================================================================
-- Invariants
-- ==========================================================================

invariant "sender ACK point not past the receiver's"
  !earlier(receiver_ack, ack);

invariant "window base between ACK point and next_seq"
  !earlier(next_seq, base) & !earlier(base, ack);

invariant "closed packet reported unrecoverable or delivered"
  forall k : window_t do
    !state_is(add(base, k), pk_closed) | outcome[add(base, k)] != out_open
  endforall;

invariant "retransmission limit"
  retransmitted() <= RETX_LIMIT;

-- ==========================================================================
-- Cases reached
-- ==========================================================================

function current(r : report_id) : boolean;
begin
  return report[r].valid & report[r].useful;
end;

-- report r has bit i for a packet in state x
function marks(r : report_id; x : packet_t; bit : boolean) : boolean;
begin
  return current(r)
    & exists i : map_t do
        report[r].lost[i] = bit & state_is(add(report[r].ack, i), x)
      endexists;
end;

cover "late report with an older ACK point"
  exists r : report_id do current(r) & earlier(report[r].ack, ack) endexists;

cover "loss map that starts below the window base"
  exists r : report_id do current(r) & earlier(report[r].ack, base) endexists;

cover "loss bit at or beyond base plus the window"
  exists r : report_id do
    current(r) & exists i : map_t do
      report[r].lost[i] & !earlier(add(report[r].ack, i), base)
      & dist(add(report[r].ack, i), base) >= WINDOW
      & earlier(add(report[r].ack, i), next_seq)
    endexists
  endexists;

cover "loss map across the sequence wrap"
  exists r : report_id do current(r) & report[r].ack > next_seq & report[r].lost[0] endexists;

cover "report for a retransmission granted but not departed"
  exists r : report_id do marks(r, pk_granted, true) endexists;

cover "stale report against a retransmission that left"
  exists r : report_id do
    current(r) & exists i : map_t do
      report[r].lost[i] & state_is(add(report[r].ack, i), pk_departed)
      & (report[r].path = 1 | !report[r].later[add(report[r].ack, i) % WINDOW])
    endexists
  endexists;

cover "report re-arms a lost retransmission"
  exists r : report_id do
    current(r) & report[r].path = 0 & exists i : map_t do
      report[r].lost[i] & state_is(add(report[r].ack, i), pk_departed)
      & report[r].later[add(report[r].ack, i) % WINDOW]
    endexists
  endexists;

cover "report shows a retransmission delivered"
  exists r : report_id do
    current(r) & report[r].path = 0 & exists i : map_t do
      !report[r].lost[i] & state_is(add(report[r].ack, i), pk_departed)
      & report[r].later[add(report[r].ack, i) % WINDOW]
    endexists
  endexists;

cover "two retransmissions awaiting outcome"
  retransmitted() = 2;

cover "two departure records"
  forall k : window_t do state_is(add(base, k), pk_departed) endforall;

cover "loss map that covers a closed packet"
  exists r : report_id do
    current(r) & exists i : map_t do state_is(add(report[r].ack, i), pk_closed) endexists
  endexists;

cover "event waits for the queue"
  queue_full & exists k : window_t do state_is(add(base, k), pk_waiting) endexists;

cover "ACK point passes a packet waiting for the queue"
  exists r : report_id do
    current(r) & exists k : window_t do
      state_is(add(base, k), pk_waiting) & earlier(add(base, k), report[r].ack)
    endexists
  endexists;

cover "retransmit check below the ACK point"
  check_valid & !(retained & add(check_seq, 1) = next_seq) & earlier(check_seq, release_ack);

cover "retransmit check of a packet that left the ring"
  check_valid & !(retained & add(check_seq, 1) = next_seq) & !earlier(check_seq, release_ack);

cover "retransmission of an acknowledged packet granted"
  retx_valid & earlier(retx_seq, ack);

cover "new packet waits for a retransmission read"
  slot_read & !frame[1].valid;

cover "receiver waits on a closed packet"
  earlier(receiver_ack, base) & outcome[receiver_ack] = out_unrecoverable;

cover "unrecoverable packet delivered by a late copy"
  exists s : seq_t do !isundefined(outcome[s]) & outcome[s] = out_both endexists;

cover "first retransmission while the original is in flight"
  retx_valid & exists p : path_t do frame[p].valid & frame[p].kind = fr_data & frame[p].seq = retx_seq endexists;

-- ==========================================================================
-- Progress
-- ==========================================================================

liveness "every packet settled"
  receiver_ack = next_seq & ack = next_seq & base = next_seq & !check_valid & !retx_valid;
