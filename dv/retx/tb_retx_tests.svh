// ==========================================================================
// tb_retx_tests.svh : directed and random cases of tb_retx
// ==========================================================================

// Sets a stream's mode, segment and first sequence number
task automatic setup_stream(int unsigned stream, int unsigned path, bit [31:0] first,
                            int unsigned segment);
  set_mode(stream, path, 0, 0);
  cfg_write_now(stream_reg(StreamW'(stream), StrSegment), segment);
  cfg_write_now(stream_reg(StreamW'(stream), StrNextSeq), first);
endtask

function automatic bit [LossMapBits-1:0] map_of(int bits[$]);
  bit [LossMapBits-1:0] map;
  map = '0;
  foreach (bits[index]) map[bits[index]] = 1'b1;
  return map;
endfunction

// Waits until a check of the stream and sequence number appears
task automatic expect_check(int unsigned stream, bit [31:0] seq, int unsigned limit, string what);
  int unsigned waited;
  waited = 0;
  while (!(req_valid && (req.stream == stream) && (req.seq == seq) && (req.kind == KindRetx))) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      fail($sformatf("%s: no check of stream %0d seq %0h in %0d cycles", what, stream, seq, limit));
      return;
    end
  end
endtask

// Fails when a check of the stream and sequence number appears
task automatic expect_no_check(int unsigned stream, bit [31:0] seq, int unsigned cycles_to_watch,
                               string what);
  repeat (cycles_to_watch) begin
    @(posedge clk);
    if (req_valid && (req.stream == stream) && (req.seq == seq) && (req.kind == KindRetx)) begin
      fail($sformatf("%s: unexpected check of stream %0d seq %0h", what, stream, seq));
      return;
    end
  end
endtask

// Marks one packet lost and returns once its retransmission departed
task automatic retransmit_once(int unsigned stream, bit [31:0] seq, int unsigned path);
  send_report(stream, model.streams[stream].ack, seq, map_of('{0}), path, tod_low());
  expect_check(stream, seq, 200, "retransmission");
  settle(40);
endtask

task automatic run_test(string name);
  case (name)
    "random":      test_random(0);
    "reset":       test_random(1);
    "wrap":        test_wrap();
    "words":       test_words();
    "notdeparted": test_not_departed();
    "echo":        test_echo();
    "twopath":     test_two_path();
    "leftring":    test_left_ring();
    "eventfull":   test_event_full();
    "ackorder":    test_ack_order();
    "ackbeyond":   test_ack_beyond();
    "probes":      test_probes();
    "probeorder":  test_probe_order();
    "latency":     test_latency();
    "pair":        test_pair();
    "meet":        test_meet();
    "edge":        test_edge();
    "rate":        test_rate();
    "present":     test_present();
    "lateanswer":  test_late_answer();
    "pathcommit":  test_path_commit();
    "seqfirst":    test_seq_first();
    "seqwaitheld": test_seq_wait_tokens_held();
    "passedevent": test_passed_event();
    "commitselect": test_commit_select();
    "stampreuse":  test_stamp_reuse();
    "waitread":    test_wait_read();
    "seqwait":     test_seq_wait();
    "segmentbound": test_segment_bound();
    default:       fail($sformatf("unknown test %s", name));
  endcase
endtask

// ==========================================================================
// Random traffic
// ==========================================================================

task automatic test_random(bit with_reset);
  for (int stream = 0; stream < Streams; stream++) begin
    set_mode(stream, $urandom % Paths, $urandom % 2, $urandom % 2);
    cfg_write_now(stream_reg(StreamW'(stream), StrSegment), urand(1, 128));
    if ((stream % 3) == 1)
      cfg_write_now(stream_reg(StreamW'(stream), StrNextSeq), 32'hFFFF_FE00 + urand(0, 400));
  end
  cfg_write_now(RegProbeInterval, 200);
  traffic = 1;
  hold_unrec = 0;
  hold_tokens = 0;
  grant_percent = 30;
  report_gap = urand(8, 24);
  loss_percent = urand(2, 10);
  left_percent = 15;
  event_stall_percent = 30;
  token_low_percent = 15;
  ring_size = urand(64, 900);
  depart_delay = urand(20, 120);
  if (with_reset) begin
    wait_cycles(cycles / 2);
    apply_reset(urand(1, 5));
    for (int stream = 0; stream < Streams; stream++) begin
      set_mode(stream, $urandom % Paths, $urandom % 2, $urandom % 2);
    end
    cfg_write_now(RegProbeInterval, 200);
    traffic = 1;
    wait_cycles(cycles / 2);
  end else begin
    wait_cycles(cycles);
  end
endtask

// ==========================================================================
// Sequence wrap
// ==========================================================================

task automatic test_wrap();
  bit [31:0] first;
  first = 32'hFFFF_FF00;
  setup_stream(1, 1, first, 16);
  grants(1, 400);
  // Base below the wrap, map across it
  send_report(1, 32'hFFFF_FF9C, 32'hFFFF_FFA0, map_of('{0, 50, 95, 96, 97, 200}), 1, tod_low());
  settle(60);
  expect_state(1, 32'h0000_0000, PktRetx, "wrap below");
  expect_state(1, 32'h0000_0068, PktRetx, "wrap below");
  // Base above the wrap
  send_report(1, 32'hFFFF_FFF0, 32'h0000_0010, map_of('{0, 1, 255}), 1, tod_low());
  settle(60);
  expect_state(1, 32'h0000_0010, PktRetx, "wrap above");
  send_report(1, 32'h0000_0020, 32'h0000_0020, map_of('{3}), 1, tod_low());
  settle(60);
  if (model.streams[1].base != 32'h0000_0020) fail("base after the wrap");
endtask

// ==========================================================================
// Maps over several words
// ==========================================================================

task automatic test_words();
  setup_stream(2, 2, 0, 8);
  grants(2, 700);
  send_report(2, 0, 32, map_of('{0, 100}), 2, tod_low());
  settle(60);
  expect_state(2, 32, PktRetx, "two words");
  expect_state(2, 132, PktRetx, "two words");
  send_report(2, 0, 330, map_of('{0, 60, 130, 200, 255}), 2, tod_low());
  settle(80);
  expect_state(2, 330, PktRetx, "five words");
  expect_state(2, 585, PktRetx, "five words");
endtask

// ==========================================================================
// Granted and not departed, then departed with echoes around it
// ==========================================================================

task automatic test_not_departed();
  setup_stream(3, 3, 100, 16);
  grants(3, 200);
  depart_delay = 600;
  send_report(3, 100, 150, map_of('{0}), 3, tod_low());
  expect_check(3, 150, 200, "first check");
  wait_cycles(30);
  expect_state(3, 150, PktRetx, "granted");
  send_report(3, 100, 150, map_of('{0}), 3, tod_low() + 32'd100000);
  expect_no_check(3, 150, 300, "not departed");
  expect_state(3, 150, PktRetx, "not departed");
  depart_delay = 40;
  settle(60);
endtask

task automatic test_echo();
  bit [31:0] departure;
  setup_stream(4, 0, 0, 16);
  grants(4, 100);
  depart_delay = 10;
  retransmit_once(4, 40, 0);
  departure = model.streams[4].packets[40].departure;
  if (!model.streams[4].packets[40].departed) fail("retransmission did not depart");
  send_report(4, 0, 40, map_of('{0}), 0, departure - 32'd16);
  expect_no_check(4, 40, 100, "echo earlier");
  send_report(4, 0, 40, map_of('{0}), 0, departure);
  expect_no_check(4, 40, 100, "echo equal");
  send_report(4, 0, 40, map_of('{0}), 0, departure + 32'd16);
  expect_check(4, 40, 100, "echo later");
  settle(60);
  // A zero bit with a later echo closes the packet without an event
  departure = model.streams[4].packets[40].departure;
  send_report(4, 0, 40, '0, 0, departure + 32'd16);
  settle(20);
  expect_state(4, 40, PktClosed, "delivered");
endtask

task automatic test_two_path();
  bit [31:0] departure;
  setup_stream(5, 2, 0, 16);
  grants(5, 100);
  depart_delay = 10;
  retransmit_once(5, 20, 2);
  departure = model.streams[5].packets[20].departure;
  send_report(5, 0, 20, map_of('{0}), 1, departure + 32'd64);
  expect_no_check(5, 20, 100, "other path");
  expect_state(5, 20, PktRetx, "other path");
  send_report(5, 0, 20, map_of('{0}), 2, departure + 32'd64);
  expect_check(5, 20, 100, "path A");
  settle(60);
endtask

// A retransmission shown present is closed, so an older report that still
// marks it is ignored. The base passes it at its next move.
task automatic test_present();
  bit [31:0] departure;
  longint events;
  longint granted;
  setup_stream(5, 1, 0, 16);
  grants(5, 100);
  depart_delay = 10;
  events = dut_unrecoverable;
  retransmit_once(5, 30, 1);
  retransmit_once(5, 31, 1);
  granted   = dut_granted;
  departure = model.streams[5].packets[31].departure;

  // Newer report first, then the older one still marking both
  send_report(5, 0, 30, '0, 1, departure + 32'd16);
  wait_cycles(20);
  expect_state(5, 30, PktClosed, "shown present");
  expect_state(5, 31, PktClosed, "shown present");
  send_report(5, 0, 28, map_of('{2, 3}), 1, departure - 32'd16);
  expect_no_check(5, 30, 100, "older report");
  send_report(5, 0, 30, map_of('{0, 1}), 1, departure + 32'd32);
  expect_no_check(5, 31, 100, "later report on a closed packet");
  expect_state(5, 30, PktClosed, "older report");
  expect_state(5, 31, PktClosed, "older report");
  if (dut_granted != granted) fail("shown present: retransmitted again");
  if (dut_unrecoverable != events) fail("shown present: event sent");
  if (model.streams[5].base != 0) fail("shown present: base moved without an ACK point");

  // ACK point to the first closed packet, the base walks past both
  send_report(5, 30, 40, '0, 1, tod_low());
  settle(40);
  if (model.streams[5].base != 32) fail("shown present: base did not pass closed packets");

  // Closed at the base, passed only by the next move
  retransmit_once(5, 32, 1);
  departure = model.streams[5].packets[32].departure;
  send_report(5, 32, 32, '0, 1, departure + 32'd16);
  wait_cycles(20);
  expect_state(5, 32, PktClosed, "shown present at the base");
  if (model.streams[5].base != 32) fail("shown present: base moved before the next move");
  send_report(5, 33, 33, '0, 1, tod_low());
  settle(40);
  if (model.streams[5].base != 33) fail("shown present: base after the next move");
endtask

// A check answer that arrives after a report moved the ACK point past its
// packet is dropped
task automatic test_late_answer();
  longint events;
  longint passed;
  setup_stream(6, 1, 0, 16);
  grants(6, 100);
  bm_force[6][40] = GrantLeftRing;
  events = dut_unrecoverable;
  passed = event_passed;
  answer_delay = 80;
  send_report(6, 30, 40, map_of('{0}), 1, tod_low());
  expect_check(6, 40, 200, "late answer");
  while (answers.size() == 0) @(posedge clk);
  send_report(6, 41, 41, '0, 1, tod_low());
  if (answers.size() == 0) fail("late answer: answer arrived before the report");
  wait_cycles(150);
  answer_delay = 0;
  settle(40);
  if (dut_unrecoverable != events) fail("late answer: event sent");
  if (event_passed != passed) fail("late answer: event shown for a passed packet");
  expect_state(6, 40, PktIdle, "late answer");
  if (model.streams[6].base != 41) fail("late answer: base");
endtask

// A mode commit moves path A between the grant and the reports. Only the
// path the retransmission was granted on re-arms or closes it.
task automatic test_path_commit();
  bit [31:0] departure;
  setup_stream(7, 1, 0, 16);
  grants(7, 100);
  depart_delay = 200;
  send_report(7, 0, 50, map_of('{0}), 1, tod_low());
  expect_check(7, 50, 200, "path commit");
  wait_cycles(20);
  expect_state(7, 50, PktRetx, "granted on path 1");
  set_mode(7, 2, 0, 0);
  settle(40);
  if (!model.streams[7].packets[50].departed) fail("path commit: retransmission did not depart");
  departure = model.streams[7].packets[50].departure;

  // New path A, later echo
  send_report(7, 0, 50, map_of('{0}), 2, departure + 32'd64);
  expect_no_check(7, 50, 100, "new path marks");
  send_report(7, 0, 50, '0, 2, departure + 32'd64);
  wait_cycles(20);
  expect_state(7, 50, PktRetx, "new path shows present");

  // Granted path, which is no longer path A
  send_report(7, 0, 50, map_of('{0}), 1, departure + 32'd64);
  expect_check(7, 50, 100, "granted path marks");
  if (req.path != 5'd2) fail("path commit: second retransmission not on the new path A");
  depart_delay = 10;
  settle(40);
  departure = model.streams[7].packets[50].departure;
  send_report(7, 0, 50, map_of('{0}), 1, departure + 32'd64);
  expect_no_check(7, 50, 100, "old path after the second grant");
  send_report(7, 0, 50, '0, 2, departure + 32'd64);
  wait_cycles(20);
  expect_state(7, 50, PktClosed, "new path shows present");
endtask

// ==========================================================================
// Left the ring and a full event queue
// ==========================================================================

task automatic test_left_ring();
  longint events;
  setup_stream(6, 1, 0, 16);
  grants(6, 100);
  bm_force[6][10] = GrantLeftRing;
  events = dut_unrecoverable;
  send_report(6, 5, 8, map_of('{2, 4}), 1, tod_low());
  settle(80);
  if (dut_unrecoverable != events + 1) fail("left ring: not exactly one event");
  expect_state(6, 10, PktClosed, "left ring");
  if (model.streams[6].base != 5) fail("left ring: base moved early");
  send_report(6, 10, 10, '0, 1, tod_low());
  settle(40);
  if (model.streams[6].base != 11) fail("left ring: base did not pass the closed packet");
endtask

task automatic test_event_full();
  longint events;
  longint checks;
  setup_stream(0, 0, 0, 16);
  setup_stream(7, 3, 0, 16);
  grants(0, 200);
  grants(7, 200);
  unrec_hold_value = 0;
  for (int seq = 10; seq < 14; seq++) bm_force[0][seq] = GrantLeftRing;
  events = dut_unrecoverable;
  send_report(0, 0, 10, map_of('{0, 1, 2, 3}), 0, tod_low());
  wait_cycles(50);
  checks = request_count;
  send_report(7, 0, 30, map_of('{0, 3, 6, 9}), 3, tod_low());
  wait_cycles(950);
  if (dut_unrecoverable != events) fail("event queue full: packet closed");
  if (request_count < checks + 4) fail("event queue full: other retransmissions stopped");
  expect_state(0, 10, PktPending, "event queue full");
  unrec_hold_value = 1;
  settle(200);
  if (dut_unrecoverable != events + 4)
    fail($sformatf("event queue full: %0d events, 4 expected", dut_unrecoverable - events));
  for (int seq = 10; seq < 14; seq++) expect_state(0, seq, PktClosed, "after the queue drained");
endtask

// The base passes a packet whose event waits on a full queue, with the queue
// freed at every cycle offset around the report that passes it. Another
// stream's event waits behind it and must be delivered once.
task automatic test_passed_event();
  longint events;
  bit [31:0] seq;
  setup_stream(6, 1, 0, 16);
  setup_stream(2, 2, 0, 16);
  grants(6, 200);
  grants(2, 200);
  send_report(6, 30, 30, '0, 1, tod_low());
  settle(20);
  for (int offset = -2; offset < 12; offset++) begin
    int unsigned waited;
    seq = 44 + 2 * offset;
    unrec_hold_value = 0;
    events = dut_unrecoverable;
    bm_force[6][seq] = GrantLeftRing;
    bm_force[2][seq] = GrantLeftRing;

    // Event of stream 6 first in line, stream 2 waiting behind it
    send_report(6, model.streams[6].ack, seq, map_of('{0}), 1, tod_low());
    waited = 0;
    while (!model.streams[6].waiting() && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("passed event: seq %0h does not wait", seq));
    wait_cycles(10);
    send_report(2, 0, seq, map_of('{0}), 2, tod_low());
    waited = 0;
    while (!model.streams[2].waiting() && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);

    // Queue freed offset cycles after the passing report is presented, the
    // event is taken first when it is freed earlier
    if (offset < 0) begin
      unrec_hold_value = 1;
      wait_cycles(-offset);
    end
    fork
      begin
        repeat ((offset < 0) ? 0 : offset) @(posedge clk);
        unrec_hold_value = 1;
      end
    join_none
    send_report(6, seq + 1, seq + 1, '0, 1, tod_low());
    wait_cycles(20);
    unrec_hold_value = 1;
    settle(40);
    wait_cycles(20);

    expect_state(2, seq, PktClosed, "passed event, other stream");
    expect_state(6, seq, PktIdle, "passed event");
    if (model.streams[6].base != seq + 1) fail("passed event: base");
    if (dut_unrecoverable != model.unrecoverable)
      fail($sformatf("passed event: %0d events, model %0d", dut_unrecoverable, model.unrecoverable));
    if ((dut_unrecoverable - events) > 2) fail("passed event: more than two events");
    $display("INFO passedevent offset %0d: %0d events", offset, dut_unrecoverable - events);
  end
endtask

// A mode commit moves path A to a path without budget at every cycle offset
// of two selections, the second of which reads two words. Every check must
// go out on a path whose budget was compared.
task automatic test_commit_select();
  setup_stream(3, 1, 0, 16);
  grants(3, 200);
  hold_tokens = 1;
  starve_path[2] = 1;
  answer_delay = 4;
  wait_cycles(4);
  send_report(3, 32, 32, '0, 1, tod_low());
  settle(20);
  bm_force[3][40]  = GrantBelowAck;
  bm_force[3][100] = GrantBelowAck;
  for (int offset = 0; offset < 48; offset++) begin
    longint checks;
    checks = request_count;
    fork
      begin
        repeat (offset) @(posedge clk);
        set_mode(3, 2, 0, 0);
      end
    join_none
    send_report(3, 32, 32, map_of('{8, 68}), 1, tod_low());
    wait_cycles(60);
    set_mode(3, 1, 0, 0);
    settle(40);
    expect_state(3, 40, PktIdle, "commit in selection");
    expect_state(3, 100, PktIdle, "commit in selection");
    if (request_count < checks + 2) fail("commit in selection: checks missing");
  end
  starve_path[2] = 0;
  answer_delay = 0;
endtask

// ==========================================================================
// ACK points
// ==========================================================================

task automatic test_ack_order();
  setup_stream(2, 1, 1000, 16);
  grants(2, 300);
  send_report(2, 1100, 1100, '0, 1, tod_low());
  send_report(2, 1050, 1050, map_of('{1}), 1, tod_low());
  send_report(2, 1200, 1200, '0, 1, tod_low());
  send_report(2, 1150, 1150, '0, 1, tod_low());
  settle(40);
  if (model.streams[2].ack != 1200) fail("out-of-order ACK points");
endtask

task automatic test_ack_beyond();
  longint rejected;
  setup_stream(3, 1, 0, 16);
  grants(3, 50);
  rejected = dut_rejected;
  send_report(3, 51, 0, map_of('{3}), 1, tod_low());
  send_report(3, 50, 0, '0, 1, tod_low());
  settle(40);
  if (dut_rejected != rejected + 1) fail("ACK beyond next not rejected once");
  if (model.streams[3].ack != 50) fail("ACK equal to next not taken");
endtask

// ==========================================================================
// Probes
// ==========================================================================

task automatic test_probes();
  longint probes;
  cfg_write_now(RegProbeInterval, 8);
  setup_stream(1, 1, 0, 16);
  grants(1, 20);
  wait_cycles(8 * TickDiv * 8);
  probes = probe_requests[1];
  if (probes < 3) fail($sformatf("probes: %0d probes in eight intervals", probes));
  if (probes > 8) fail($sformatf("probes: %0d probes in eight intervals", probes));
  send_report(1, 20, 20, '0, 1, tod_low());
  wait_cycles(3 * 8 * TickDiv);
  probes = probe_requests[1];
  wait_cycles(4 * 8 * TickDiv);
  if (probe_requests[1] != probes) fail("probes continue after the ACK point reached next");
  cfg_write_now(RegProbeInterval, 0);
  grants(1, 5);
  probes = probe_requests[1];
  wait_cycles(4 * 8 * TickDiv);
  if (probe_requests[1] != probes) fail("probes with an interval of 0");
endtask

// A probe waits for the data frames of its stream in flight, and a data
// grant withdraws a probe that became due while a retransmission held the
// port. Streams 1 and 3 share port 1.
task automatic test_probe_order();
  longint probes;
  longint held;
  cfg_write_now(RegProbeInterval, 8);
  setup_stream(1, 1, 0, 16);
  setup_stream(3, 3, 0, 16);

  // Data frame in flight for three intervals
  data_delay = 3 * 8 * TickDiv;
  grants(1, 1);
  data_delay = 0;
  probes = probe_requests[1];
  wait_cycles(3 * 8 * TickDiv - 4);
  if (probe_requests[1] != probes) fail("probe order: probe with a data frame in flight");
  wait_cycles(8 * TickDiv);
  if (probe_requests[1] == probes) fail("probe order: no probe after the data frame departed");

  // Retransmission of stream 3 held on port 1 for 300 cycles
  grants(3, 4);
  wait_cycles(2 * 8 * TickDiv);
  depart_fixed = 300;
  send_report(3, 0, 0, map_of('{1}), 3, tod_low());
  held = now;
  while (model.streams[3].retransmitted() == 0 && now - held < 200) @(posedge clk);
  depart_fixed = 0;
  if (model.streams[3].retransmitted() != 1) fail("probe order: no retransmission of stream 3");
  $display("INFO probe order: retransmission %0d cycles after the report", now - held);
  held = now;


  // Stream 1 is due by now. Its data grant shortly before the port frees
  // must withdraw the probe.
  wait_cycles(230);
  grants(1, 1);
  probes = probe_requests[1];
  wait_cycles(7 * TickDiv);
  if (probe_requests[1] != probes)
    fail($sformatf("probe order: probe within one interval of a data grant, port freed after %0d",
                   now - held));
  wait_cycles(3 * 8 * TickDiv);
  if (probe_requests[1] == probes) fail("probe order: no probe after the data grant");
endtask

// SEGMENT lowered from 128 to 21 units while the ring holds 8 KB packets.
// The retransmission of one of them must be claimed, and so charged, at
// least its own frame.
task automatic test_segment_bound();
  int unsigned longest;
  setup_stream(6, 3, 0, 128);
  grants(6, 20);
  cfg_write_now(stream_reg(StreamW'(6), StrSegment), 21);
  set_bound(6, 128);
  longest = MaxPayload + model.streams[6].header();
  claim_last = '0;
  retransmit_once(6, 5, 3);
  if (claim_last.path != PathW'(3) || int'(claim_last.bytes) < longest) begin
    fail($sformatf("retransmission of an 8 KB packet claimed %0d bytes on path %0d, below %0d",
                   claim_last.bytes, claim_last.path, longest));
  end
endtask

// A NEXT_SEQ write is the first request after a reset, which the unit has
// spent with its gate closed
task automatic test_seq_first();
  apply_reset(4);
  wait_cycles(20);
  cfg_write_now(stream_reg(StreamW'(2), StrNextSeq), 32'h0000_1000);
  set_mode(2, 2, 0, 0);
  cfg_write_now(stream_reg(StreamW'(2), StrSegment), 16);
  grants(2, 4);
  send_report(2, 32'h0000_1001, 32'h0000_1001, map_of('{1}), 2, tod_low());
  expect_check(2, 32'h0000_1002, 200, "check after a first NEXT_SEQ write");
  settle(40);
endtask

// A NEXT_SEQ write while a left-ring packet waits for a full event queue
// returns the packet to idle. The stream is served again at once, and the
// old packet's event is never sent.
task automatic test_seq_wait_tokens_held();
  longint events;
  hold_tokens = 1;
  setup_stream(4, 1, 0, 16);
  grants(4, 40);
  unrec_hold_value = 0;
  bm_force[4][10] = GrantLeftRing;
  events = dut_unrecoverable;
  send_report(4, 0, 10, map_of('{0}), 1, tod_low());
  wait_cycles(100);
  expect_state(4, 10, PktPending, "waiting before the write");
  if (request_count == 0) fail("NEXT_SEQ with a waiting packet: no check before the write");
  cfg_write_now(stream_reg(StreamW'(4), StrNextSeq), 32'h0000_2000);
  grants(4, 20);
  send_report(4, 32'h0000_2000, 32'h0000_2004, map_of('{0}), 1, tod_low());
  expect_check(4, 32'h0000_2004, 300, "check after NEXT_SEQ with a waiting packet");
  unrec_hold_value = 1;
  settle(100);
  if (dut_unrecoverable != events) fail("NEXT_SEQ with a waiting packet: event sent");
endtask

// ==========================================================================
// Latency and window edge
// ==========================================================================

task automatic test_latency();
  longint start;
  setup_stream(0, 0, 0, 16);
  grants(0, 600);
  for (int round = 0; round < 8; round++) begin
    int bits[$];
    bits = {};
    for (int index = 0; index < 5; index++) bits.push_back(index * 60 + round);
    send_report(0, 64 * round + 1, 64 * round + 3, map_of(bits), 0, tod_low());
    start = last_report_take;
    expect_check(0, 64 * round + 3 + round, 64, "latency");
    if ((now - start) > LatencyLimit)
      fail($sformatf("latency: check %0d cycles after the report", now - start));
    $display("INFO latency round %0d: %0d cycles", round, now - start);
    settle(40);
  end
endtask

// Two reports queued together for streams on the two ports, as from both
// report ports in one cycle. Both checks are timed from the first take.
task automatic test_pair();
  longint start;
  longint seen[2];
  setup_stream(0, 0, 0, 16);
  setup_stream(1, 1, 0, 16);
  grants(0, 600);
  grants(1, 600);
  for (int round = 0; round < 8; round++) begin
    for (int stream = 0; stream < 2; stream++) begin
      report_t value;
      value = '0;
      value.stream    = StreamW'(stream);
      value.path      = PathW'(stream);
      value.ack_point = 64 * round + 1;
      value.base      = 64 * round + 3;
      value.loss_map  = map_of('{round});
      value.echo_time = tod_low();
      reports.push_back(value);
    end
    while (reports.size() == 2) @(posedge clk);
    start = last_report_take;
    seen  = '{0, 0};
    while (((seen[0] == 0) || (seen[1] == 0)) && ((now - start) < 200)) begin
      for (int stream = 0; stream < 2; stream++) begin
        if ((seen[stream] == 0) && req_valid && (req.stream == StreamW'(stream)) &&
            (req.seq == 64 * round + 3 + round) && (req.kind == KindRetx))
          seen[stream] = now;
      end
      @(posedge clk);
    end
    if ((seen[0] == 0) || (seen[1] == 0)) fail($sformatf("pair: round %0d lacks a check", round));
    $display("INFO pair round %0d: %0d and %0d cycles", round, seen[0] - start, seen[1] - start);
    settle(40);
  end
endtask

// A report marks one packet, and a second report of the stream, marking it
// and the next, follows the first by 0 to 40 cycles. With answers five
// cycles after the check's handshake, as from the buffer manager, some
// offset must put the second report's take in the cycle of the first
// check's answer.
task automatic test_meet();
  int same_cycle;
  string distances;
  setup_stream(0, 0, 0, 16);
  grants(0, 1200);
  answer_delay = 5;
  req_always   = 1;
  depart_fixed = 90;
  same_cycle   = 0;
  distances    = "";
  for (int offset = 0; offset <= 40; offset++) begin
    bit [31:0] lost;
    longint    answered;
    longint    taken;
    lost = 24 * offset + 3;
    send_report(0, lost - 1, lost - 1, map_of('{1}), 0, tod_low());
    repeat (offset) @(posedge clk);
    send_report(0, lost - 1, lost - 1, map_of('{1, 2}), 0, tod_low());
    taken = last_report_take;
    settle(60);
    answered = answer_cycle[0].exists(lost) ? answer_cycle[0][lost] : 0;
    if (answered == 0) fail($sformatf("meet: offset %0d has no answer of seq %0d", offset, lost));
    distances = {distances, $sformatf(" %0d", taken - answered)};
    if (taken == answered) same_cycle++;
  end
  $display("INFO meet: second take minus first answer, by offset:%s", distances);
  if (same_cycle == 0) fail("meet: no offset put the second report and the answer in one cycle");
endtask

task automatic test_edge();
  setup_stream(4, 0, 0, 16);
  grants(4, 1400);
  send_report(4, 20, 20, '0, 0, tod_low());
  // Base 20: sequence numbers 1043 and 1044 straddle the window end
  send_report(4, 20, 1000, map_of('{43, 44, 45}), 0, tod_low());
  settle(60);
  expect_state(4, 1043, PktRetx, "last window entry");
  expect_state(4, 1044, PktIdle, "beyond the window");
  send_report(4, 30, 1040, map_of('{4, 13, 14}), 0, tod_low());
  settle(60);
  expect_state(4, 1044, PktRetx, "inside after the move");
  expect_state(4, 1053, PktRetx, "last window entry after the move");
  expect_state(4, 1054, PktIdle, "beyond the window after the move");
endtask

// ==========================================================================
// Report rate
// ==========================================================================

// Back-to-back reports whose maps touch five words and move the base,
// with the checks and answers they cause
task automatic test_rate();
  longint first;
  int unsigned taken;
  for (int stream = 0; stream < Streams; stream++) begin
    setup_stream(stream, stream % Paths, 0, 16);
    repeat (1200) grant_queue.push_back(stream);
  end
  while (grant_queue.size() != 0) @(posedge clk);
  first = -1;
  taken = 0;
  for (int round = 0; round < 400; round++) begin
    report_t value;
    int unsigned stream;
    stream = round % Streams;
    value = '0;
    value.stream = StreamW'(stream);
    value.path = PathW'(stream % Paths);
    value.ack_point = model.streams[stream].ack + 2;
    value.base = value.ack_point + 3;
    value.echo_time = tod_low();
    for (int bit_index = 0; bit_index < LossMapBits; bit_index++)
    value.loss_map[bit_index] = ($urandom % 100) < 4;
    value.loss_map[0]   = 1'b1;
    value.loss_map[255] = 1'b1;
    reports.push_back(value);
    while (reports.size() != 0) @(posedge clk);
    if (first < 0) first = last_report_take;
    taken++;
  end
  $display("INFO rate: %0d reports in %0d cycles, %0.2f cycles each", taken,
           last_report_take - first, real'(last_report_take - first) / real'(taken - 1));
  if ((last_report_take - first) > 16 * (taken - 1))
    fail($sformatf(
         "rate: %0.2f cycles per report", real'(last_report_take - first) / real'(taken - 1)));
endtask

// ==========================================================================
// Record reuse, wait RAM and NEXT_SEQ
// ==========================================================================

// A base move frees the record of a retransmission that still waits at its
// port. After a mode commit to a path on the other port the next check
// takes that record, and the old retransmission then departs. A report of
// the new path with an echo between the two departures must not re-arm
// the packet whose retransmission has not left.
task automatic test_stamp_reuse();
  bit     [31:0] old_time;
  longint        checked;
  longint        passed;
  setup_stream(1, 1, 0, 16);
  grants(1, 20);
  depart_delay = 10;

  // check of 4 on path 1, port 1, held there
  send_report(1, 0, 4, map_of('{0, 1}), 1, tod_low());
  expect_check(1, 4, 200, "first check");
  while (model.streams[1].state_of(4) != PktRetx) @(posedge clk);
  while (departures[1].size() == 0) @(posedge clk);
  departures[1][0].due = now + 400;

  // path A to port 0, base past 4, check of 5 on the new path
  set_mode(1, 2, 0, 0);
  send_report(1, 5, 5, map_of('{0}), 1, tod_low());
  passed = now;
  expect_check(1, 5, 200, "check on the new path");
  checked = now;
  if (req.path != 5'd2) fail($sformatf("stamp reuse: check of 5 on path %0d", req.path));
  while (model.streams[1].state_of(5) != PktRetx) @(posedge clk);
  while (departures[0].size() == 0) @(posedge clk);
  departures[0][0].due = now + 600;

  // 4 departs, then a report of path 2 with a later echo marks 5
  while (!(depart_valid[1] && (depart[1].kind == KindRetx) && (depart[1].seq == 4)))
    @(posedge clk);
  old_time = depart[1].time_low;
  if (model.streams[1].base <= 4) fail("stamp reuse: base did not pass 4 before its departure");
  if (model.streams[1].packets[5].departed) fail("stamp reuse: 5 departed before 4");
  $display("INFO stampreuse: base passed 4 at %0d, check of 5 at %0d, 4 departed at %0d",
           passed, checked, now);
  wait_cycles(4);
  send_report(1, 5, 5, map_of('{0}), 2, old_time + 32'd64);
  expect_no_check(1, 5, 150, "report between the departures");
  expect_state(1, 5, PktRetx, "report between the departures");
  if (model.streams[1].packets[5].departed) fail("stamp reuse: 5 departed during the report");
  depart_delay = 40;
  settle(60);
endtask

// Left-ring answers of one stream in turn, with the event queue ready, so
// that each event is loaded right after its answer. Every event must name
// its own packet, never the one before.
task automatic test_wait_read();
  longint events;
  setup_stream(3, 1, 0, 16);
  setup_stream(5, 2, 0, 16);
  grants(3, 100);
  grants(5, 100);
  for (int round = 0; round < 6; round++) begin
    bit [31:0] seq;
    seq = 10 + 8 * round;
    bm_force[3][seq] = GrantLeftRing;
    events = dut_unrecoverable;
    send_report(3, model.streams[3].ack, seq, map_of('{0}), 1, tod_low());
    // a report of another stream between the check and its answer
    if (round % 2 == 1) send_report(5, 0, 0, '0, 2, tod_low());
    settle(60);
    if (dut_unrecoverable != events + 1)
      fail($sformatf("wait read: round %0d, %0d events", round, dut_unrecoverable - events));
    expect_state(3, seq, PktClosed, "wait read");
    send_report(3, seq + 1, seq + 1, '0, 1, tod_low());
    settle(20);
  end
endtask

// A packet waits for a full event queue when NEXT_SEQ is written. Every
// packet state returns to idle, so no event may follow for it, and the
// stream must be served again while the queue stays full.
task automatic test_seq_wait();
  longint events;
  setup_stream(4, 0, 0, 16);
  grants(4, 40);
  unrec_hold_value = 0;
  bm_force[4][10] = GrantLeftRing;
  events = dut_unrecoverable;
  send_report(4, 0, 10, map_of('{0}), 0, tod_low());
  while (!model.streams[4].waiting()) @(posedge clk);
  wait_cycles(40);
  cfg_write_now(stream_reg(StreamW'(4), StrNextSeq), 32'h0000_2000);
  bm_force[4].delete();
  grants(4, 20);
  send_report(4, 32'h0000_2000, 32'h0000_2004, map_of('{0}), 0, tod_low());
  expect_check(4, 32'h0000_2004, 300, "check after NEXT_SEQ with the queue full");
  settle(60);
  unrec_hold_value = 1;
  wait_cycles(300);
  if (dut_unrecoverable != events)
    fail($sformatf("seq wait: %0d events after NEXT_SEQ", dut_unrecoverable - events));
endtask
