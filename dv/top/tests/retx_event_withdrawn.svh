// ==========================================================================
// retx_event_withdrawn.svh : ACK point passing a waiting unrecoverable event
// ==========================================================================

// Stream 1 never sends and drops its oldest packet on every new one, which
// fills the event queue with 64 drop events that software leaves unread.
// Stream 0 loses sequence numbers 30 and 60 from a four-slot ring, reported
// 4,000 cycles late, so both have left the ring and the first waits for the
// full queue. A late copy of 30 then reaches the receiver, whose next
// report acknowledges it before software frees the queue.
task automatic test_retx_event_withdrawn();
  int              streams[$] = '{0};
  int unsigned     acked = 30;
  int unsigned     lost = 60;
  int              marking;
  int              passing;
  int unsigned     level;
  int unsigned     number;
  int unsigned     high;
  int              drops;
  egress_frame     frames[$];
  bit              injected;

  start_test("retx_event_withdrawn");
  u_mem.read_latency = 26;

  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 20, 64'h00_7000_0000, 4, 32'h1000_0000, 2, 1'b1);
  setup_stream(1, 1, 64'h00_7100_0000, 0, 2, make_mode(1'b0, 1'b0, 21, 1), 'hB1);
  g_sink[0].u_sink.drop_data_seqs = '{acked, lost};
  start_fault_threads(1'b1, 1_000_000);
  receiver.report_every = 32;
  report_delay          = 4000;

  // 65 packets into one slot give 64 drop events
  for (int i = 0; i < 65; i++) send(1, 64);
  wait_written();
  u_apb.read(RegEventStatus, level);
  if ((level & 32'hFFFF) != EventDepth)
    tb_fail($sformatf("event queue level %0d after the drops, expected %0d", level & 32'hFFFF,
                      EventDepth));

  fork
    send_packets(streams, 120, 256);
  join_none

  // the first report that marks 30, and the check that follows it
  marking = -1;
  for (int c = 0; c < 200_000 && marking < 0; c++) begin
    @(negedge clk);
    foreach (report_log[r]) begin
      int offset;
      if (report_log[r].report.stream != 0 || report_end(r) == 0) continue;
      offset = serial_diff(acked, report_log[r].report.base);
      if (offset >= 0 && offset < LossMapBits && report_log[r].report.map[offset]) begin
        marking = r;
        break;
      end
    end
  end
  if (marking < 0) tb_fail($sformatf("no report marked seq %0d", acked));
  repeat (400) @(posedge clk);
  if (was_resent(0, acked)) tb_fail($sformatf("seq %0d was resent after leaving the ring", acked));

  // late copy of 30 from another path
  check_new_frames(0);
  frames   = g_sink[0].u_sink.frames;
  injected = 1'b0;
  foreach (frames[i]) begin
    int          app;
    app_header_t header;
    rx_frame_t   kept;
    if (frames[i].reset_abort || frames[i].aborted || !frames[i].dropped) continue;
    app    = app_offset(frames[i].bytes);
    header = parse_app_header(frames[i].bytes, app);
    if (header.stream != 0 || header.seq != acked || header_kind(header) != FrameData) continue;
    kept.port   = 0;
    kept.kind   = FrameData;
    kept.header = header;
    kept.cycle  = cycle;
    for (int j = app + AppHeaderBytes; j < frames[i].bytes.size(); j++)
      kept.payload.push_back(frames[i].bytes[j]);
    receiver.now = cycle;
    if (receiver.receive(kept)) note_delivery(0, acked, "late copy");
    injected = 1'b1;
    break;
  end
  if (!injected) tb_fail($sformatf("dropped frame of seq %0d not found", acked));
  $display("NOTE %s: report %0d marked seq %0d, late copy given to the receiver at cycle %0d",
           current_test, marking, acked, cycle);

  // a report whose ACK point passes 30, with software still away
  passing = -1;
  for (int c = 0; c < 200_000 && passing < 0; c++) begin
    @(negedge clk);
    foreach (report_log[r]) begin
      if (report_log[r].report.stream != 0 || report_end(r) == 0) continue;
      if (serial_diff(report_log[r].report.ack, acked) > 0) begin
        passing = r;
        break;
      end
    end
  end
  if (passing < 0) tb_fail($sformatf("no report acknowledged seq %0d", acked));
  repeat (400) @(posedge clk);
  u_apb.read(RegEventStatus, level);
  $display("NOTE %s: report %0d with ACK point %0d ended at cycle %0d, event queue level %0d",
           current_test, passing, report_log[passing].report.ack, report_end(passing),
           level & 32'hFFFF);

  // software drains the queue: the 64 drops first, no event for 30
  drops = 0;
  for (int c = 0; c < 2000; c++) begin
    u_apb.read(RegEventStatus, level);
    if ((level & 32'hFFFF) == 0) begin
      repeat (8) @(posedge clk);
      continue;
    end
    u_apb.read(RegEventLo, number);
    u_apb.read(RegEventHi, high);
    if (((high >> 16) & 7) == EventUnrecoverable) begin
      if ((high & 32'h7F) == 0 && number == acked)
        tb_fail($sformatf(
                "seq %0d reported unrecoverable although a report's ACK point passed it while its event waited for the full queue",
                acked));
      note_unrecoverable(int'(high & 32'h7F), number);
    end else begin
      if (((high >> 16) & 7) != EventDropOldest || (high & 32'h7F) != 1 || number != drops)
        tb_fail($sformatf("event %0d: kind %0d stream %0d number %0d, expected drop of packet %0d of stream 1",
                          drops, (high >> 16) & 7, high & 32'h7F, number, drops));
      drops++;
    end
  end
  if (drops != EventDepth) tb_fail($sformatf("%0d drop events read, expected %0d", drops, EventDepth));

  event_gap = 200;
  fork
    event_reader();
  join_none
  wait_written();
  wait_settled(streams, 300_000);
  finish_retx(streams);
  if (unrecoverable[0].size() != 1 || !unrecoverable[0].exists(lost))
    tb_fail($sformatf("%0d unrecoverable events, expected one for seq %0d", unrecoverable[0].size(),
                      lost));
  if (model.resolve_releases(1) != "") tb_fail("stream 1 releases do not resolve");
  check_retx_counters();
  check_next_seq(0);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
