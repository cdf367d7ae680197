// ==========================================================================
// event_meet_drop.svh : a drop and a waiting unrecoverable event, one entry
// ==========================================================================

bit              meet_watch;
longint unsigned meet_beats[$];

initial begin
  meet_watch = 1'b0;
  forever begin
    @(posedge clk);
    if (meet_watch && s_ingest_tvalid && s_ingest_tready && s_ingest_tdest == 7'd1)
      meet_beats.push_back(cycle);
  end
end

task automatic meet_flood();
  for (int i = 0; i < 1200; i++) send(1, 64);
endtask

// Stream 1 drops its oldest packet on every new one, first filling the
// event queue with 64 drop events and then, in a flood of a packet every
// two cycles or so, losing every further drop. Stream 0 loses sequence
// numbers 8 to 15 from a four-slot ring, and one report marks them after
// they have left the ring, so their unrecoverable events wait in turn. Each
// of eight reads frees one entry while drops keep coming. The waiting
// unrecoverable event must take it every time and the drop meeting it is
// lost.
task automatic test_event_meet_drop();
  int              streams[$] = '{0};
  int unsigned     lost[$] = '{8, 9, 10, 11, 12, 13, 14, 15};
  report_t         report;
  int              index;
  int unsigned     level;
  int unsigned     number;
  int unsigned     high;
  int              near;
  longint unsigned pops[$];

  start_test("event_meet_drop");
  counters_checked   = NumCounters;
  u_mem.read_latency = 26;
  u_src.gap_percent  = 0;

  setup_stream(1, 1, 64'h00_7100_0000, 2, 2, make_mode(1'b0, 1'b0, 21, 1), 'hB1);
  for (int i = 0; i < 68; i++) send(1, 64);
  wait_written();
  u_apb.read(RegEventStatus, level);
  if ((level & 32'hFFFF) != EventDepth)
    tb_fail($sformatf("event queue level %0d after the drops, expected %0d", level & 32'hFFFF,
                      EventDepth));

  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 20, 64'h00_7000_0000, 4, 32'h1000_0000, 2, 1'b1);
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  start_retx(0, 10_000_000);
  reports_automatic = 1'b0;
  send_packets(streams, 40, 256);
  wait_written();
  for (int c = 0; c < 50_000 && stream_frames[0] < 40; c++) @(posedge clk);
  repeat (200) @(posedge clk);

  report         = '{default: 0};
  report.session = model.streams[0].session;
  report.stream  = 0;
  report.path    = 0;
  report.ack     = 0;
  report.base    = 0;
  report.echo    = receiver.paths[0].echo;
  foreach (lost[i]) report.map[lost[i]] = 1'b1;
  index = queue_report(0, report, 0, cycle);
  for (int c = 0; c < 2000 && report_end(index) == 0; c++) @(posedge clk);
  if (report_end(index) == 0) tb_fail("report not sent");
  repeat (500) @(posedge clk);
  foreach (lost[i]) if (was_resent(0, lost[i])) tb_fail($sformatf("seq %0d resent", lost[i]));

  // flood of drops, and one entry freed at a time
  meet_watch = 1'b1;
  fork
    meet_flood();
  join_none
  repeat (100) @(posedge clk);
  for (int k = 0; k < 8; k++) begin
    repeat (37 + k) @(posedge clk);
    u_apb.read(RegEventLo, number);
    u_apb.read(RegEventHi, high);
    pops.push_back(cycle);
    if (((high >> 16) & 7) != EventDropOldest || (high & 32'h7F) != 1 || number != 32'(k))
      tb_fail($sformatf("event %0d: kind %0d stream %0d number %0d, expected drop of packet %0d",
                        k, (high >> 16) & 7, high & 32'h7F, number, k));
    void'(model.events.pop_front());
    model.push_event(EventUnrecoverable, 0, lost[k]);
    repeat (200) @(posedge clk);
    u_apb.read(RegEventStatus, level);
    if ((level & 32'hFFFF) != EventDepth)
      tb_fail($sformatf("event queue level %0d after read %0d, expected %0d", level & 32'hFFFF, k,
                        EventDepth));
  end
  wait_written();
  meet_watch = 1'b0;

  // The model resolves the drops while its queue is still full, as the
  // block's was
  begin
    string error;
    error = model.resolve_releases(1);
    if (error != "") tb_fail(error);
  end

  // Every read met a flood beat within two cycles
  near = 0;
  foreach (pops[k]) begin
    bit found;
    found = 1'b0;
    foreach (meet_beats[b]) if (meet_beats[b] + 2 >= pops[k] && meet_beats[b] <= pops[k] + 2) found = 1'b1;
    if (found) near++;
  end
  $display("NOTE %s: %0d of %0d reads with a drop beat within two cycles, %0d drops, %0d lost",
           current_test, near, pops.size(), model.counts[CountDropOldest],
           model.counts[CountEventsLost]);
  if (near == 0) tb_fail("no read met the drop flood");

  // The queue holds drops 8 to 63, then the eight unrecoverable events
  for (int e = 0; e < EventDepth; e++) begin
    u_apb.read(RegEventLo, number);
    u_apb.read(RegEventHi, high);
    void'(model.events.pop_front());
    if (e < EventDepth - 8) begin
      if (((high >> 16) & 7) != EventDropOldest || (high & 32'h7F) != 1 || number != 32'(e + 8))
        tb_fail($sformatf("entry %0d: kind %0d stream %0d number %0d, expected drop of packet %0d",
                          e, (high >> 16) & 7, high & 32'h7F, number, e + 8));
    end else begin
      if (((high >> 16) & 7) != EventUnrecoverable || (high & 32'h7F) != 0 ||
          number != lost[e-(EventDepth-8)])
        tb_fail($sformatf("entry %0d: kind %0d stream %0d number %0d, expected unrecoverable seq %0d",
                          e, (high >> 16) & 7, high & 32'h7F, number, lost[e-(EventDepth-8)]));
      note_unrecoverable(0, number);
    end
  end
  u_apb.read(RegEventStatus, level);
  if ((level & 32'hFFFF) != 0 || (level & 32'h8000_0000) == 0)
    tb_fail($sformatf("EVENT_STATUS 0x%08h after the reads, expected empty with overflow", level));
  model.events.delete();

  // probes carry the window base past the closed packets
  reports_automatic = 1'b1;
  event_gap         = 200;
  reg_write(RegProbeInterval, 16);
  fork
    event_reader();
  join_none
  wait_settled(streams, 300_000);
  finish_retx(streams);
  for (int s = 0; s < 2; s++) begin
    string error;
    error = model.resolve_releases(s);
    if (error != "") tb_fail(error);
  end
  stat_check("after the drops met the unrecoverable events");
  check_next_seq(0);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
