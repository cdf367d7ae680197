// ==========================================================================
// counters_errors.svh : drop, error and loss counters with a full event queue
// ==========================================================================

task automatic test_counters_errors();
  int streams[$] = '{2};
  byte_queue_t frame;
  report_t report;
  tlm_stream first;
  longint unsigned last_allocation;
  longint unsigned error_cycle;
  int unsigned decreases;
  int unsigned losses[4] = '{32'h0000_8000, 32'h0000_8000, 32'h0000_0000, 32'h0000_9000};

  start_test("counters_errors");
  counters_checked       = NumCounters;
  u_mem.aw_ready_percent = 80;
  u_mem.w_ready_percent  = 85;
  u_mem.write_latency    = 16;
  u_mem.read_latency     = 26;
  u_src.gap_percent      = 5;

  // ------------------------------------------------------------------------
  // Full event queue
  // ------------------------------------------------------------------------

  // Stream 6 has one slot and rate 0, so 70 packets make 69 drop-oldest
  // events. 64 fill the queue and 5 are lost. Nothing reads the queue
  // until the receiver starts.
  setup_stream(6, 2, 64'h00_7600_0000, 0, 3, 0, 'h66);
  for (int t = 0; t < 70; t++) send(6, 1 + t);
  wait_written();
  if (model.counts[CountDropOldest] != 69 || model.counts[CountEventsLost] != 5)
    tb_fail($sformatf(
            "stimulus: model predicts %0d drops and %0d lost events, expected 69 and 5",
            model.counts[CountDropOldest],
            model.counts[CountEventsLost]
            ));

  // ------------------------------------------------------------------------
  // Write errors, a read error, reclaims and ingest errors
  // ------------------------------------------------------------------------

  // Stream 0 on path 0 (port 0) loses packets 3 and 6 to write errors,
  // whose drop events find the queue full, and aborts packet 9 on a read
  // error. Stream 1 on path 3 (port 1) has four slots under backpressure,
  // so each packet from the fifth on reclaims a sent one.
  reg_write(RegProbeInterval, 0);
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 50, 64'h00_7000_0000, 16, 32'h0800_0000);
  setup_departing_stream(1, 3, 1, 1'b1, 1'b0, 51, 64'h00_7100_0000, 4, 32'h1000_0000, 2, 1'b1);
  first = model.streams[0];
  u_mem.write_error_once.push_back(first.slot_address(3) + 64 + 700);
  u_mem.write_error_packets[6] = 1'b1;
  u_mem.read_error_once.push_back(first.slot_address(9) + 128);
  start_checker();

  for (int t = 0; t < 12; t++) begin
    send(0, 1000);
    send(1, 200);
  end

  // two protocol errors, a transfer to disabled stream 7, then more packets
  send(0, 640, FaultKeepPartial, 5);
  send(1, 300, FaultDestChange, 2);
  send(7, 200);
  for (int t = 0; t < 8; t++) send(1, 100 + 20 * t);
  send(0, 900);
  wait_written();
  for (int c = 0; c < 200_000; c++) begin
    @(negedge clk);
    if (stream_frames[0] == int'(model.expected_frames(
            0
        )) && stream_frames[1] == int'(model.expected_frames(
            1
        )))
      break;
  end
  repeat (200) @(posedge clk);
  threads_running = 1'b0;
  @(negedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  for (int s = 0; s < 2; s++) begin
    string error;
    error = model.resolve_releases(s);
    if (error != "") tb_fail(error);
    error = model.check_accounted(s);
    if (error != "") tb_fail(error);
    if (stream_frames[s] != int'(model.expected_frames(s)))
      tb_fail(
          $sformatf(
          "stream %0d sent %0d frames, expected %0d", s, stream_frames[s], model.expected_frames(s)
          ));
  end
  if (aborted_frames.size() != 1 || aborted_frames[0].stream != 0)
    tb_fail($sformatf("aborted frames %p, expected one of stream 0", aborted_frames));
  model.counts[CountReadError] = aborted_frames.size();
  if (model.rewinds.size() != 2 || model.counts[CountEventsLost] != 7 ||
      model.stream_stats[1][StreamStatReclaims] != 17)
    tb_fail($sformatf(
            "stimulus: %0d write errors, %0d lost events, %0d reclaims on stream 1",
            model.counts[CountWriteError],
            model.counts[CountEventsLost],
            model.stream_stats[1][StreamStatReclaims]
            ));

  // Reports that carry REPORT_PORT but are rejected: a wrong session and
  // a wrong type on port 0, a bad UDP checksum and a disabled stream on
  // port 1. A frame to another UDP port goes to software uncounted.
  report         = '{default: 0};
  report.session = model.streams[0].session;
  report.stream  = 0;
  report.path    = 0;
  reject_field(report, 1, 8'(model.streams[0].session ^ 1));
  reject_field(report, 0, 8'h31);
  model.counts[CountReportsRejected0] += 2;
  report_frame(1'b1, 1'b0, model.report_port, report, frame);
  frame[frame.size()-1] = frame[frame.size()-1] ^ 8'h01;
  swq_send(1, frame, 1'b0);
  report.stream  = 7;
  report.session = 0;
  report_frame(1'b0, 1'b1, model.report_port, report, frame);
  swq_send(1, frame, 1'b0);
  model.counts[CountReportsRejected1] += 2;
  report_frame(1'b0, 1'b0, model.report_port + 1, report, frame);
  swq_send(0, frame, 1'b0);

  stat_check("after drops, errors and reclaims");

  // A count 32 cycles before a read's setup phase is in the value read.
  // The protocol error is on the first beat of a transfer to stream 6.
  send(6, 100, FaultKeepHole, 0);
  error_cycle = u_src.last_accept_cycle;
  while (cycle < error_cycle + 33) @(posedge clk);
  reg_check(stream_stat_reg(6, StreamStatProtocol), "33 cycles after a protocol error");

  // ------------------------------------------------------------------------
  // Unrecoverable packets and rate decreases
  // ------------------------------------------------------------------------

  // Stream 2 on path 2 (port 0) with four slots loses sequence numbers 20
  // to 59, which have left the ring when reported. Software reads four
  // events every 1,500 cycles, starting with the 64 drop events, so the
  // unrecoverable events wait for room.
  setup_retx_stream(2, 2, 0, 1'b0, 1'b0, 52, 64'h00_7200_0000, 4, 32'h1000_0000, 2, 1'b1);
  for (int unsigned n = 20; n < 60; n++) g_sink[0].u_sink.drop_data_seqs.push_back(n);
  g_sink[0].u_sink.drop_stream = 2;
  start_retx(0);
  receiver.report_every = 64;
  report_delay          = 3000;
  event_gap             = 1500;
  event_batch           = 4;

  // The rate law of path 3, which carries no traffic now, decreases three
  // times on reports of stream 1 and steps up once
  rate_sync_paths();
  rate_law(3, 32'h0100_0000, 32'h2000_0000, 32'h0000_1000, 0, 32'h0010_0000, 4);
  decreases = rate_decreases;
  foreach (losses[i]) begin
    if (i != 0) rate_wait_since(3, 3000);
    rate_report(1, 3, losses[i], 2000, $sformatf("report %0d of path 3", i));
  end
  model.path_stats[3][PathStatDecreases] += 64'(rate_decreases - decreases);
  model.counts[CountRateDecrease] = rate_decreases;
  if (rate_decreases - decreases != 3)
    tb_fail($sformatf("stimulus: %0d rate decreases, expected 3", rate_decreases - decreases));

  send_packets(streams, 100, 256);
  wait_written();
  last_allocation = cycle;

  // Probes are off, so one more packet carries the window base past the
  // closed packets to the receiver
  for (int c = 0; c < 300_000 && unrecoverable[2].size() < 40; c++) @(posedge clk);
  repeat (2000) @(posedge clk);
  send_packets(streams, 1, 256);
  wait_written();
  wait_settled(streams, 300_000);
  finish_retx(streams, 1'b1);

  // Until the last allocation no report of stream 2 acknowledged past
  // sequence number 20, so no packet in its ring was released by an ACK
  // point and each allocation from the fifth on reclaimed a slot
  foreach (report_log[i]) begin
    longint unsigned ended;
    if (report_log[i].report.stream != 2 || !report_log[i].sent) continue;
    ended = report_end(i);
    if (ended != 0 && ended < last_allocation && report_log[i].report.ack > 20)
      tb_fail($sformatf(
              "stimulus: report of stream 2 with ACK point %0d at cycle %0d, before the last allocation at %0d",
              report_log[i].report.ack,
              ended,
              last_allocation
              ));
  end
  if (unrecoverable[2].size() != 40)
    tb_fail($sformatf("%0d unrecoverable events, expected 40", unrecoverable[2].size()));

  // The drop events read are those the model queued, in order
  if (other_events.size() != model.events.size())
    tb_fail($sformatf("%0d drop events read, %0d expected", other_events.size(), model.events.size()
            ));
  foreach (other_events[i])
    if (other_events[i].kind != model.events[i].kind ||
        other_events[i].stream != model.events[i].stream ||
        other_events[i].number != model.events[i].number)
      tb_fail($sformatf(
              "drop event %0d: kind %0d stream %0d number %0d, expected %0d %0d %0d",
              i,
              other_events[i].kind,
              other_events[i].stream,
              other_events[i].number,
              model.events[i].kind,
              model.events[i].stream,
              model.events[i].number
              ));
  model.events.delete();
  begin
    string error;
    error = model.resolve_releases(2);
    if (error != "") tb_fail(error);
  end

  stat_check("at the end");
  check_next_seq(2);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
