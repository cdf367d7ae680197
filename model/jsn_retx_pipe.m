-- ==========================================================================
-- jsn_retx_pipe.m : retransmit scheduler pipeline, cycle by cycle
-- ==========================================================================

-- ==========================================================================
-- Sizes
-- ==========================================================================

const
  SEQS    : 2;
  RECORDS : 1;
  PORTS   : 2;
  TIMES   : 12;

  -- stream 0 takes every operation, stream 1 only grants and reports
  MAIN    : 0;
  OTHER   : 1;

-- ==========================================================================
-- Types
-- ==========================================================================

type
  stream_t : 0..1;
  seq_t    : 0..SEQS-1;
  count_t  : 0..SEQS;
  record_t : 0..RECORDS-1;
  port_t   : 0..PORTS-1;
  time_t   : 0..TIMES-1;

  code_t   : enum { code_idle, code_pending, code_closed, code_retx };
  op_t     : enum { op_none, op_close, op_answer, op_report, op_select };
  stage_t  : enum { st_choice, st_load1, st_load2, st_exec0, st_exec1 };
  status_t : enum { ans_ok, ans_left };

  -- context row of the main stream, N kept apart
  context_t : record
    ack       : count_t;
    base      : count_t;
    busy      : array [record_t] of boolean;
    waiting   : boolean;
    wait_seq  : seq_t;
  end;

  -- record RAM entry
  entry_t : record
    index     : seq_t;
    path      : port_t;
    departed  : boolean;
    stamp     : time_t;
  end;

  report_in_t : record
    valid     : boolean;
    stream    : stream_t;
    ack       : count_t;
    map       : array [seq_t] of boolean;
    path      : port_t;
    echo      : time_t;
  end;

  -- check held by a port from its request until its departure
  port_hold_t : record
    valid     : boolean;
    seq       : seq_t;
    rec       : record_t;
    answered  : boolean;
    live      : boolean;
  end;

  stamp_t : record
    valid     : boolean;
    rec       : record_t;
    seq       : seq_t;
    stamp     : time_t;
  end;

-- ==========================================================================
-- State
-- ==========================================================================

var
  -- engine
  stage        : stage_t;
  op           : op_t;
  op_stream    : stream_t;
  reg_stream   : stream_t;
  reg_changed  : boolean;
  reg          : context_t;
  reg_next     : array [stream_t] of count_t;
  load_ctx     : context_t;
  load_next    : count_t;
  load_grant   : boolean;
  load_value   : count_t;
  sampled_next : count_t;
  snapshot     : array [record_t] of entry_t;
  select_path  : port_t;
  select_taken : boolean;
  select_age   : 0..2;

  -- RAMs
  context_ram  : context_t;
  next_ram     : array [stream_t] of count_t;
  grant_reg    : boolean;
  grant_stream : stream_t;
  grant_value  : count_t;
  code         : array [seq_t] of code_t;
  code_rec     : array [seq_t] of record_t;
  records      : array [record_t] of entry_t;
  wait_ram     : seq_t;

  -- summary flops of the main stream
  sum_pending  : boolean;
  sum_wait     : boolean;
  sum_shown    : boolean;
  sum_passed   : boolean;

  -- event register and close register
  event_valid  : boolean;
  event_seq    : seq_t;
  close_valid  : boolean;
  close_seq    : seq_t;
  queue_ready  : boolean;

  -- checks, answers, ports, stamps
  check_out    : boolean;
  bm_valid     : boolean;
  bm_seq       : seq_t;
  bm_port      : port_t;
  answer_valid : boolean;
  answer_seq   : seq_t;
  answer_port  : port_t;
  answer_stat  : status_t;
  hold         : array [port_t] of port_hold_t;
  stamp_q      : stamp_t;

  -- inputs of the coming cycle
  report_in    : report_in_t;
  grant_in     : array [stream_t] of boolean;
  path_a       : port_t;
  latest       : array [port_t] of time_t;

  -- checker
  true_ctx     : context_t;
  true_next    : array [stream_t] of count_t;
  reads        : array [seq_t] of 0..1;
  departed_at  : array [seq_t] of time_t;
  has_departed : array [seq_t] of boolean;
  events       : array [seq_t] of 0..1;
  grants_left  : array [stream_t] of count_t;
  commits_left : 0..1;
  others_left  : 0..1;
  reports_left : 0..2;
  ended        : boolean;
  frames_left  : 0..1;

-- ==========================================================================
-- Helpers
-- ==========================================================================

function in_window(s : seq_t; base : count_t; next : count_t) : boolean;
begin
  return s >= base & s < next;
end;

function lowest_free(var c : context_t) : 0..RECORDS;
begin
  for r : record_t do
    if !c.busy[r] then return r; endif;
  endfor;
  return RECORDS;
end;

function any_free(var c : context_t) : boolean;
begin
  return exists r : record_t do !c.busy[r] endexists;
end;

function oldest_pending() : 0..SEQS;
begin
  for s : seq_t do
    if in_window(s, reg.base, reg_next[MAIN]) & code[s] = code_pending then return s; endif;
  endfor;
  return SEQS;
end;

function report_waits(s : stream_t) : boolean;
begin
  return (report_in.valid & report_in.stream = s)
       | (stage != st_choice & op = op_report & op_stream = s);
end;

function engine_busy() : boolean;
begin
  return stage != st_choice;
end;

-- requests of the choice, in the order of the section
function want_close() : boolean;
begin
  return close_valid;
end;

function want_answer() : boolean;
begin
  return answer_valid;
end;

function want_report() : boolean;
begin
  return report_in.valid & !stamp_q.valid;
end;

function ask_select() : boolean;
begin
  return sum_pending & !sum_wait & !check_out & !hold[path_a].valid
       & exists r : record_t do !true_ctx.busy[r] endexists;
end;

-- the round-robin pick and the budget compare take a cycle each
function want_select() : boolean;
begin
  return ask_select() & select_age = 2;
end;

-- A port whose check holds the record no longer stamps it
procedure free_record(r : record_t);
begin
  reg.busy[r] := false;
  for p : port_t do
    if hold[p].valid then
      if hold[p].rec = r then hold[p].live := false; endif;
    endif;
  endfor;
end;

-- ==========================================================================
-- Base move, shared by reports and closes
-- ==========================================================================

-- Every number the base passes returns to idle, its record is freed and a
-- waiting packet stops waiting. The walk then passes closed packets.
procedure pass_to(target : count_t; walk : boolean; var freed : array [record_t] of boolean);
var s    : count_t;
    more : boolean;
begin
  s := reg.base;
  more := s < target;
  if !more & walk & s < sampled_next then
    more := code[s] = code_closed;
  endif;
  while more do
    if code[s] = code_retx then
      freed[code_rec[s]] := true;
      free_record(code_rec[s]);
    endif;
    if reg.waiting & reg.wait_seq = s then
      reg.waiting := false;
      undefine reg.wait_seq;
      if sum_shown then
        sum_passed := true;
        event_valid := false;
        undefine event_seq;
      endif;
      sum_wait  := false;
      sum_shown := false;
    endif;
    code[s] := code_idle;
    undefine code_rec[s];
    s := s + 1;
    more := s < target;
    if !more & walk & s < sampled_next then
      more := code[s] = code_closed;
    endif;
  endwhile;
  reg.base := s;
end;

procedure update_pending();
begin
  sum_pending := exists s : seq_t do
    in_window(s, reg.base, reg_next[MAIN]) & code[s] = code_pending
  endexists;
end;

-- ==========================================================================
-- Execute steps
-- ==========================================================================

procedure exec_report0();
begin
  for r : record_t do
    snapshot[r] := records[r];
  endfor;
  sampled_next := reg_next[MAIN];
  if report_in.ack > reg.ack & report_in.ack <= reg_next[MAIN] then
    reg.ack := report_in.ack;
  endif;
  reg_changed := true;
end;

procedure exec_report1(var freed : array [record_t] of boolean);
var r : record_t;
begin
  pass_to(reg.ack, reg.ack > reg.base, freed);
  for s : seq_t do
    if in_window(s, reg.base, sampled_next) then
      if code[s] = code_idle & report_in.map[s] then
        code[s] := code_pending;
      elsif code[s] = code_retx then
        r := code_rec[s];
        if snapshot[r].departed & snapshot[r].path = report_in.path
           & report_in.echo > snapshot[r].stamp then
          assert has_departed[s] & report_in.echo > departed_at[s]
            "re-arm of a retransmission that has not departed before the echo";
          freed[r] := true;
          free_record(r);
          undefine code_rec[s];
          if report_in.map[s] then code[s] := code_pending; else code[s] := code_closed; endif;
        endif;
      endif;
    endif;
  endfor;
  update_pending();
  undefine snapshot;
  undefine sampled_next;
  undefine report_in;
  report_in.valid := false;
end;

procedure exec_answer(var freed : array [record_t] of boolean);
var r : record_t;
begin
  r := hold[answer_port].rec;
  check_out := false;
  if answer_stat = ans_ok then
    assert reads[answer_seq] = 0 "second read of a packet whose retransmission has not departed";
    reads[answer_seq] := 1;
    has_departed[answer_seq] := false;
    undefine departed_at[answer_seq];
    hold[answer_port].answered := true;
  else
    undefine hold[answer_port];
    hold[answer_port].valid := false;
  endif;
  if in_window(answer_seq, reg.base, reg_next[MAIN]) & reg.busy[r]
     & code[answer_seq] = code_pending then
    if answer_stat = ans_ok then
      code[answer_seq]     := code_retx;
      code_rec[answer_seq] := r;
    else
      freed[r] := true;
      free_record(r);
      reg.waiting  := true;
      reg.wait_seq := answer_seq;
      sum_wait     := true;
      sum_passed   := false;
      wait_ram     := answer_seq;
    endif;
  else
    if reg.busy[r] then
      freed[r] := true;
      free_record(r);
    endif;
  endif;
  reg_changed := true;
  update_pending();
  undefine answer_seq;
  undefine answer_port;
  undefine answer_stat;
  answer_valid := false;
end;

procedure exec_close(var freed : array [record_t] of boolean);
begin
  if reg.waiting & reg.wait_seq = close_seq then
    code[close_seq] := code_closed;
    reg.waiting := false;
    undefine reg.wait_seq;
    sum_wait  := false;
    sum_shown := false;
    if close_seq = reg.base then
      sampled_next := reg_next[MAIN];
      pass_to(reg.base, true, freed);
      undefine sampled_next;
    endif;
  endif;
  reg_changed := true;
  update_pending();
  close_valid := false;
  undefine close_seq;
end;

-- Selection reads the window, allocates the lowest free record and writes
-- the check request on the port of the registered path.
procedure exec_select(var alloc : boolean);
var s : 0..SEQS;
    r : 0..RECORDS;
begin
  s := oldest_pending();
  r := lowest_free(reg);
  if s < SEQS & r < RECORDS & !reg.waiting & !hold[select_path].valid then
    reg.busy[r] := true;
    records[r].index    := s;
    records[r].path     := select_path;
    records[r].departed := false;
    undefine records[r].stamp;
    alloc := true;
    hold[select_path].valid    := true;
    hold[select_path].seq      := s;
    hold[select_path].rec      := r;
    hold[select_path].answered := false;
    hold[select_path].live     := true;
    bm_valid  := true;
    bm_seq    := s;
    bm_port   := select_path;
    check_out := true;
  endif;
  if s = SEQS then
    sum_pending := false;
  endif;
  reg_changed  := true;
  select_taken := false;
  undefine select_path;
end;

-- ==========================================================================
-- Choice
-- ==========================================================================

procedure choose(var missed : boolean);
var s : stream_t;
begin
  op := op_none;
  if want_close() then
    op := op_close;
    s  := MAIN;
  elsif want_answer() then
    op := op_answer;
    s  := MAIN;
  elsif want_report() then
    op := op_report;
    s  := report_in.stream;
  elsif want_select() then
    op := op_select;
    s  := MAIN;
    if !select_taken then
      select_taken := true;
      select_path  := path_a;
    endif;
  endif;
  if op != op_select & select_taken then
    select_taken := false;
    undefine select_path;
  endif;
  if op != op_none then
    op_stream := s;
    if s = reg_stream then
      stage := st_exec0;
    else
      stage := st_load1;
      missed := true;
    endif;
  endif;
end;

-- ==========================================================================
-- Time stamps
-- ==========================================================================

-- Departure times are kept in order only, renumbered from 0 after every
-- step, so that the clock never runs out.
function time_used(t : time_t) : boolean;
begin
  if latest[0] = t | latest[1] = t then return true; endif;
  if report_in.valid & report_in.stream = MAIN & report_in.echo = t then return true; endif;
  if stamp_q.valid & stamp_q.stamp = t then return true; endif;
  for r : record_t do
    if records[r].departed & records[r].stamp = t then return true; endif;
    if !isundefined(snapshot[r].departed) then
      if snapshot[r].departed & snapshot[r].stamp = t then return true; endif;
    endif;
  endfor;
  for s : seq_t do
    if has_departed[s] & departed_at[s] = t then return true; endif;
  endfor;
  return false;
end;

procedure renumber();
var map  : array [time_t] of time_t;
    next : time_t;
begin
  next := 0;
  for t : time_t do
    if time_used(t) then
      map[t] := next;
      if next < TIMES - 1 then next := next + 1; endif;
    endif;
  endfor;
  latest[0] := map[latest[0]];
  latest[1] := map[latest[1]];
  if report_in.valid & report_in.stream = MAIN then report_in.echo := map[report_in.echo]; endif;
  if stamp_q.valid then stamp_q.stamp := map[stamp_q.stamp]; endif;
  for r : record_t do
    if records[r].departed then records[r].stamp := map[records[r].stamp]; endif;
    if !isundefined(snapshot[r].departed) then
      if snapshot[r].departed then snapshot[r].stamp := map[snapshot[r].stamp]; endif;
    endif;
  endfor;
  for s : seq_t do
    if has_departed[s] then departed_at[s] := map[departed_at[s]]; endif;
  endfor;
end;

function newest() : time_t;
var m : time_t;
begin
  m := 0;
  for t : time_t do
    if time_used(t) & t > m then m := t; endif;
  endfor;
  return m;
end;

-- ==========================================================================
-- Start
-- ==========================================================================

startstate
begin
  stage := st_choice;
  op := op_none;
  undefine op_stream;
  reg_stream := OTHER;
  reg_changed := false;
  undefine reg;
  reg_next[MAIN]  := 0;
  reg_next[OTHER] := 0;
  undefine load_ctx;
  undefine load_next;
  load_grant := false;
  undefine load_value;
  undefine sampled_next;
  undefine snapshot;
  undefine select_path;
  select_taken := false;
  select_age   := 0;

  context_ram.ack := 0;
  context_ram.base := 0;
  for r : record_t do context_ram.busy[r] := false; endfor;
  context_ram.waiting := false;
  undefine context_ram.wait_seq;
  true_ctx := context_ram;
  next_ram[MAIN]  := 0;
  next_ram[OTHER] := 0;
  grant_reg := false;
  undefine grant_stream;
  undefine grant_value;
  for s : seq_t do
    code[s] := code_idle;
    undefine code_rec[s];
    reads[s] := 0;
    undefine departed_at[s];
    has_departed[s] := false;
    events[s] := 0;
  endfor;
  undefine records;
  for r : record_t do records[r].departed := false; endfor;
  undefine wait_ram;

  sum_pending := false;
  sum_wait := false;
  sum_shown := false;
  sum_passed := false;
  event_valid := false;
  undefine event_seq;
  close_valid := false;
  undefine close_seq;
  queue_ready := false;

  check_out := false;
  bm_valid := false;
  undefine bm_seq;
  undefine bm_port;
  answer_valid := false;
  undefine answer_seq;
  undefine answer_port;
  undefine answer_stat;
  for p : port_t do
    undefine hold[p];
    hold[p].valid := false;
  endfor;
  undefine stamp_q;
  stamp_q.valid := false;

  undefine report_in;
  report_in.valid := false;
  grant_in[MAIN]  := false;
  grant_in[OTHER] := false;
  path_a := 0;
  latest[0] := 0;
  latest[1] := 0;

  true_next[MAIN]  := 0;
  true_next[OTHER] := 0;
  grants_left[MAIN]  := SEQS;
  grants_left[OTHER] := 1;
  commits_left := 1;
  others_left  := 1;
  reports_left := 2;
  ended        := false;
  frames_left  := 1;
end;

-- ==========================================================================
-- Clock
-- ==========================================================================

rule "clock"
  stage != st_choice | want_close() | want_answer() | want_report() | want_select()
  | grant_in[MAIN] | grant_in[OTHER] | grant_reg | stamp_q.valid
  | (event_valid & queue_ready & !report_waits(MAIN))
  | (!event_valid & sum_wait & !sum_shown & !close_valid)
==>
var freed    : array [record_t] of boolean;
    alloc    : boolean;
    load_now : boolean;
    missed   : boolean;
    event_ok : boolean;
begin
  for r : record_t do freed[r] := false; endfor;
  alloc    := false;
  load_now := false;
  missed   := false;

  -- choice, with a hit going on to execute in the same cycle
  if stage = st_choice then
    choose(missed);
  endif;

  -- engine step of this cycle, a miss loads from the next cycle
  if !missed then
    switch stage
    case st_load1:
      if reg_changed & reg_stream = MAIN then
        context_ram := reg;
      endif;
      reg_changed := false;
      if op_stream = MAIN then
        load_ctx := context_ram;
      endif;
      if grant_reg & grant_stream = op_stream then
        load_next := grant_value;
      else
        load_next := next_ram[op_stream];
      endif;
      load_grant := false;
      stage := st_load2;
    case st_load2:
      load_now := true;
    case st_exec0:
      switch op
      case op_report:
        if op_stream = MAIN then
          exec_report0();
          stage := st_exec1;
        else
          undefine report_in;
          report_in.valid := false;
          stage := st_choice;
        endif;
      case op_answer:
        exec_answer(freed);
        stage := st_choice;
      case op_close:
        exec_close(freed);
        stage := st_choice;
      case op_select:
        exec_select(alloc);
        stage := st_choice;
      endswitch;
    case st_exec1:
      exec_report1(freed);
      stage := st_choice;
    endswitch;
  endif;

  -- register data checks, N before a grant of this cycle
  if stage = st_exec1 | (stage = st_choice & op != op_none) then
    assert reg_next[reg_stream] = true_next[reg_stream] "register N differs from the stream's N";
  endif;

  -- stamp into the record RAM, behind an allocation of the same cycle
  if stamp_q.valid & !alloc then
    if freed[stamp_q.rec] & reg_stream = MAIN then
      -- record freed in this cycle, stamp dropped
    else
      assert records[stamp_q.rec].index = stamp_q.seq "stamp of a record that another packet holds";
      records[stamp_q.rec].departed := true;
      records[stamp_q.rec].stamp    := stamp_q.stamp;
    endif;
    undefine stamp_q;
    stamp_q.valid := false;
  endif;

  -- event register load
  if !event_valid & sum_wait & !sum_shown & !close_valid then
    event_valid := true;
    event_seq   := wait_ram;
    sum_shown   := true;
  endif;

  -- event offered and taken
  event_ok := event_valid & queue_ready & !report_waits(MAIN) & !sum_passed;
  if event_ok then
    assert true_ctx.waiting & event_seq = true_ctx.wait_seq "event for a packet that does not wait";
    assert events[event_seq] = 0 "second event for one packet";
    events[event_seq] := 1;
    close_valid := true;
    close_seq   := event_seq;
    event_valid := false;
    undefine event_seq;
  endif;

  -- grant register to the N RAM, grants of this cycle to the register
  if grant_reg then
    next_ram[grant_stream] := grant_value;
    grant_reg := false;
    undefine grant_stream;
    undefine grant_value;
  endif;
  for s : stream_t do
    if grant_in[s] then
      true_next[s] := true_next[s] + 1;
      grant_reg    := true;
      grant_stream := s;
      grant_value  := true_next[s];
      if s = reg_stream & !load_now then
        reg_next[s] := true_next[s];
      endif;
      if (stage = st_load2 | load_now) & s = op_stream then
        load_grant := true;
        load_value := true_next[s];
      endif;
      grant_in[s] := false;
    endif;
  endfor;

  -- load ends, grants of the load cycles taken
  if load_now then
    if op_stream = MAIN then
      assert load_ctx.ack = true_ctx.ack & load_ctx.base = true_ctx.base
             & load_ctx.waiting = true_ctx.waiting
             & forall r : record_t do load_ctx.busy[r] = true_ctx.busy[r] endforall
        "load returns a context older than the stream's last write";
      reg := load_ctx;
    else
      undefine reg;
    endif;
    reg_stream := op_stream;
    if load_grant then
      reg_next[op_stream] := load_value;
    else
      reg_next[op_stream] := load_next;
    endif;
    undefine reg_next[1 - op_stream];
    undefine load_ctx;
    undefine load_next;
    load_grant := false;
    undefine load_value;
    stage := st_choice;
  endif;

  -- architectural context follows the register
  if reg_stream = MAIN & stage != st_load2 & !load_now then
    true_ctx := reg;
  endif;

  if stage = st_choice then
    op := op_none;
    undefine op_stream;
  endif;

  -- pick and compare of the selection
  if ask_select() & select_age < 2 then
    select_age := select_age + 1;
  elsif !ask_select() then
    select_age := 0;
  endif;

  -- queue level matters only while an event is owed
  if !(sum_wait | event_valid) then
    queue_ready := false;
  endif;

  renumber();
end;

-- ==========================================================================
-- Environment
-- ==========================================================================

-- one grant a cycle, as the buffer manager gives them
ruleset s : stream_t do
  rule "data grant"
    !grant_in[MAIN] & !grant_in[OTHER] & grants_left[s] > 0
  ==>
  begin
    grant_in[s]    := true;
    grants_left[s] := grants_left[s] - 1;
  end;
endruleset;

-- Report of the main stream. The echo is the newest departure on the
-- path or one older than every departure.
ruleset ack : count_t; path : port_t; newest_echo : boolean; m0 : boolean; m1 : boolean do
  rule "report"
    !report_in.valid & ack <= true_next[MAIN] & reports_left > 0
  ==>
  begin
    reports_left := reports_left - 1;
    report_in.valid  := true;
    report_in.stream := MAIN;
    report_in.ack    := ack;
    report_in.map[0] := m0;
    report_in.map[1] := m1;
    report_in.path   := path;
    if newest_echo then report_in.echo := latest[path]; else report_in.echo := 0; endif;
  end;
endruleset;

rule "report of the other stream"
  !report_in.valid & others_left > 0
==>
begin
  others_left := others_left - 1;
  undefine report_in;
  report_in.valid  := true;
  report_in.stream := OTHER;
end;

ruleset status : status_t do
  rule "check answer"
    bm_valid & !answer_valid
  ==>
  begin
    answer_valid := true;
    answer_seq   := bm_seq;
    answer_port  := bm_port;
    answer_stat  := status;
    bm_valid     := false;
    undefine bm_seq;
    undefine bm_port;
  end;
endruleset;

ruleset p : port_t do
  rule "retransmission departs"
    hold[p].valid & hold[p].answered & !stamp_q.valid
  ==>
  var t : time_t;
  begin
    t := newest() + 1;
    if hold[p].live then
      stamp_q.valid := true;
      stamp_q.rec   := hold[p].rec;
      stamp_q.seq   := hold[p].seq;
      stamp_q.stamp := t;
    endif;
    has_departed[hold[p].seq] := true;
    departed_at[hold[p].seq]  := t;
    reads[hold[p].seq] := 0;
    latest[p] := t;
    undefine hold[p];
    hold[p].valid := false;
    renumber();
  end;

  rule "data frame departs"
    frames_left > 0
  ==>
  begin
    frames_left := frames_left - 1;
    latest[p] := newest() + 1;
    renumber();
  end;
endruleset;

rule "mode commit"
  commits_left > 0
==>
begin
  commits_left := commits_left - 1;
  path_a := 1 - path_a;
end;

rule "event queue changes"
  sum_wait | event_valid
==>
begin
  queue_ready := !queue_ready;
end;

-- The verifier takes a state with no step to another state as a deadlock,
-- so the end of the traffic toggles a flag of its own.
rule "traffic ended"
  stage = st_choice & !report_in.valid & !answer_valid & !bm_valid & !close_valid
  & !event_valid & !stamp_q.valid & !grant_reg & !sum_wait
  & !grant_in[MAIN] & !grant_in[OTHER]
==>
begin
  ended := !ended;
end;

-- ==========================================================================
-- Invariants
-- ==========================================================================

invariant "one record per retransmitted packet"
  forall s : seq_t do
    forall t : seq_t do
      s = t | code[s] != code_retx | code[t] != code_retx | code_rec[s] != code_rec[t]
    endforall
  endforall;

invariant "a retransmitted packet holds a busy record"
  forall s : seq_t do code[s] != code_retx | true_ctx.busy[code_rec[s]] endforall;

invariant "no check for a waiting stream"
  !(bm_valid & true_ctx.waiting);

-- ==========================================================================
-- Cases reached
-- ==========================================================================

cover "load forwards N from the grant register"
  stage = st_load1 & grant_reg & grant_stream = op_stream;

cover "grant of the loaded stream during the load"
  stage = st_load2 & grant_in[op_stream];

cover "write-back of the main stream"
  stage = st_load1 & reg_changed & reg_stream = MAIN;

cover "report and answer waiting together"
  stage = st_choice & report_in.valid & report_in.stream = MAIN & answer_valid;

cover "retransmission waits at its port with its record freed"
  exists p : port_t do hold[p].valid & hold[p].answered & !hold[p].live endexists;

cover "record of a waiting retransmission allocated again"
  exists p : port_t do
    hold[p].valid & !hold[p].live & hold[1 - p].valid & hold[1 - p].rec = hold[p].rec
  endexists;

cover "base passes a packet with its check in flight"
  bm_valid & bm_seq < true_ctx.base;

cover "base passes a waiting packet with its event shown"
  sum_passed;

cover "record allocated while the other port holds a check"
  exists p : port_t do hold[p].valid & hold[1 - p].valid endexists;

-- ==========================================================================
-- Progress
-- ==========================================================================

liveness "quiescent state reachable"
  stage = st_choice & !report_in.valid & !answer_valid & !bm_valid & !close_valid
  & !event_valid & !stamp_q.valid & !grant_reg
  & forall p : port_t do !hold[p].valid endforall;
