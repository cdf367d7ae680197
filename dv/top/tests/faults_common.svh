// ==========================================================================
// faults_common.svh : commit wait, retention and event checks
// ==========================================================================

  // ------------------------------------------------------------------------
  // Commit-to-departure bound
  // ------------------------------------------------------------------------

  // A frame starts within 260 cycles of its ideal time. The ideal time is
  // the previous one plus the previous frame's gap, or, for a schedule
  // restarted by a late commit, at most one gap after the commit. The
  // previous ideal time is at most 260 cycles after the previous start, so
  // every packet departs by
  //   max(commit + gap, previous start + 260 + previous gap) + 260.
  localparam int      PacingBound   = 260;
  localparam int      StallCycles   = 30_000;
  localparam int      Ipv4AppHeader = 74;

  localparam longint unsigned FaultRingBase    = 64'h00_6000_0000;
  localparam longint unsigned FaultRingSpacing = 64'h00_0010_0000;

  int                 bound_streams   [$];
  int unsigned        bound_checked   [NumStreams];
  int unsigned        bound_stalled   [NumStreams];
  int unsigned        bound_violations;
  int unsigned        bound_packets;
  real                bound_worst;
  real                bound_worst_wait;
  string              bound_first;

  function automatic real frame_gap(input int unsigned bytes, input int unsigned rate);
    return real'(bytes) * 16777216.0 / real'(rate);
  endfunction

  function automatic void bound_reset(input int streams[$]);
    bound_streams    = streams;
    bound_violations = 0;
    bound_packets    = 0;
    bound_worst      = -1.0e9;
    bound_worst_wait = 0.0;
    bound_first      = "";
    foreach (bound_checked[s]) begin
      bound_checked[s] = 0;
      bound_stalled[s] = 0;
    end
  endfunction

  function automatic void bound_violation(input string text);
    bound_violations++;
    if (bound_violations <= 5) $display("NOTE %s: %s", current_test, text);
    if (bound_first == "") bound_first = text;
  endfunction

  function automatic real departure_limit(input int stream, input int index,
                                          input longint unsigned commit, input int unsigned bytes);
    real         limit;
    real         previous;
    int unsigned rate;
    rate  = model.streams[stream].rate;
    limit = real'(commit) + frame_gap(bytes, rate);
    if (index > 0) begin
      previous = real'(departures[stream][index-1].start) + real'(PacingBound) +
          frame_gap(departures[stream][index-1].length, rate);
      if (previous > limit) limit = previous;
    end
    return limit + real'(PacingBound);
  endfunction

  // Checks the departures seen since the last call, and the oldest
  // committed packet that has not departed
  function automatic void bound_scan();
    foreach (bound_streams[i]) begin
      int        s;
      tlm_stream st;
      s = bound_streams[i];
      for (int k = int'(bound_checked[s]); k < departures[s].size(); k++) begin
        departure_t d;
        real        limit;
        d = departures[s][k];
        bound_packets++;
        if (!d.committed) begin
          bound_violation($sformatf("stream %0d departure %0d at cycle %0d has no commit", s, k,
                                    d.start));
          continue;
        end
        limit = departure_limit(s, k, d.commit, d.length);
        if (real'(d.start) - limit > bound_worst) bound_worst = real'(d.start) - limit;
        if (real'(d.start - d.commit) > bound_worst_wait)
          bound_worst_wait = real'(d.start - d.commit);
        if (real'(d.start) > limit)
          bound_violation($sformatf(
                          "stream %0d departure %0d committed at cycle %0d started at %0d, bound %0.0f",
                          s, k, d.commit, d.start, limit));
      end
      bound_checked[s] = departures[s].size();

      st = model.streams[s];
      if (st.sendable.size() != 0 && st.sendable[0].committed) begin
        tlm_packet packet;
        real       limit;
        packet = st.sendable[0];
        limit  = departure_limit(s, departures[s].size(), packet.commit_cycle,
                                 packet.length() + Ipv4AppHeader);

        // the frame is seen once its last beat has left
        if (real'(cycle) > limit + 64.0 && bound_stalled[s] != packet.number + 1) begin
          bound_stalled[s] = packet.number + 1;
          bound_violation($sformatf(
                          "stream %0d packet %0d committed at cycle %0d has not departed at %0d, bound %0.0f",
                          s, packet.number, packet.commit_cycle, cycle, limit));
        end
        if (real'(cycle) > limit + real'(StallCycles))
          tb_fail($sformatf("stream %0d packet %0d committed at cycle %0d still waits %0d cycles later, %0d bound violations, first: %s",
                            s, packet.number, packet.commit_cycle, cycle - packet.commit_cycle,
                            bound_violations, bound_first));
      end
    end
  endfunction

  task automatic bound_monitor();
    while (threads_running) begin
      repeat (16) @(negedge clk);
      bound_scan();
    end
  endtask

  // ------------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------------

  // Software thread that compares every drop event with the model's queue
  // as it reads it, so the model's queue level follows the block's. The
  // count of a write error whose later packets the model has not yet
  // placed is compared at the end.
  typedef struct {
    int          rewind;
    int unsigned count;
  } count_seen_t;

  int unsigned event_mismatches;
  string       event_first_mismatch;
  count_seen_t counts_open[$];

  function automatic void event_mismatch(input string text);
    event_mismatches++;
    if (event_first_mismatch == "") event_first_mismatch = text;
  endfunction

  task automatic fault_event_reader();
    int unsigned level;
    int unsigned number;
    int unsigned high;
    while (threads_running) begin
      repeat (event_gap) @(posedge clk);
      if (!threads_running) break;
      u_apb.read(RegEventStatus, level);
      level = level & 32'hFFFF;
      if (level > event_batch) level = event_batch;
      for (int unsigned i = 0; i < level; i++) begin
        event_seen_t seen;
        event_t      expected;
        u_apb.read(RegEventLo, number);
        u_apb.read(RegEventHi, high);
        if ((high & EventValidBit) == 0) tb_fail("EVENT_HI not valid below the queue level");
        seen = '{kind: int'((high >> 16) & 7), stream: int'(high & 32'h7F), number: number,
                 count: (high >> 19) & 32'hFFF};
        if (seen.kind == EventUnrecoverable) begin
          note_unrecoverable(seen.stream, number);
          continue;
        end
        other_events.push_back(seen);
        if (model.events.size() == 0) begin
          event_mismatch($sformatf("event kind %0d stream %0d number %0d count %0d read, model expects none",
                                   seen.kind, seen.stream, seen.number, seen.count));
          continue;
        end
        expected = model.events.pop_front();
        if (expected.kind != seen.kind || expected.stream != seen.stream ||
            expected.number != seen.number)
          event_mismatch($sformatf(
                         "event kind %0d stream %0d number %0d read, model expects kind %0d stream %0d number %0d",
                         seen.kind, seen.stream, seen.number, expected.kind, expected.stream,
                         expected.number));
        else if (!model.event_final(expected))
          counts_open.push_back('{rewind: expected.rewind, count: seen.count});
        else if (model.event_count(expected) != seen.count)
          event_mismatch($sformatf("stream %0d event of packet %0d with count %0d, model expects %0d",
                                   seen.stream, seen.number, seen.count,
                                   model.event_count(expected)));
      end
      retention_scan();
    end
  endtask

  // ------------------------------------------------------------------------
  // Tail reads
  // ------------------------------------------------------------------------

  // The retention time is far beyond the test, so a retained packet may be
  // released only once the ACK point has passed it, and the block's ACK
  // point is never ahead of the receiver's. Each TAIL_SLOT read covers every
  // release since the one before, through the newest released packet.
  int          retention_streams[$];
  int unsigned retention_checks;
  int unsigned retention_violations;
  string       retention_first;

  function automatic void retention_violation(input string text);
    retention_violations++;
    if (retention_first == "") retention_first = text;
  endfunction

  task automatic retention_scan();
    foreach (retention_streams[i]) begin
      int              s;
      int unsigned     tail;
      longint unsigned slot;
      tlm_stream       st;
      tlm_packet       packet;
      s  = retention_streams[i];
      st = model.streams[s];
      u_apb.read(stream_reg(s, StreamTailSlot), tail);
      if (tail == 0) continue;
      retention_checks++;
      slot = longint'(tail) - 1;
      if (!st.slots.exists(slot)) begin
        retention_violation($sformatf("stream %0d TAIL_SLOT %0d beyond every placed packet", s,
                                      tail));
        continue;
      end
      packet = st.slots[slot];
      if (!packet.granted)
        retention_violation($sformatf("stream %0d TAIL_SLOT %0d passed packet %0d, never sent", s,
                                      tail, packet.number));
      else if (serial_diff(packet.seq, receiver.streams[s].ack) >= 0)
        retention_violation($sformatf(
                            "stream %0d TAIL_SLOT %0d at cycle %0d passed seq %0d, receiver ACK point %0d",
                            s, tail, cycle, packet.seq, receiver.streams[s].ack));
    end
  endtask

  // Reads DROPS of every stream before any mismatch fails the test
  task automatic check_drops(input int streams[$], output string report);
    report = "";
    foreach (streams[i]) begin
      int unsigned data;
      int unsigned expected;
      int unsigned mask;
      void'(model.reg_read(stream_stat_reg(streams[i], StreamStatDrops), expected, mask));
      reg_read(stream_stat_reg(streams[i], StreamStatDrops), data);
      if (((data ^ expected) & mask) != 0)
        report = {report, $sformatf(" stream %0d DROPS %0d (expected %0d)", streams[i], data, expected)};
    end
  endtask

  // Write error drop events name exactly the failed packets, once each,
  // with the kind and count of the model. Every dropped packet is counted
  // in one of them, and no other drop event is read.
  task automatic check_write_drop_events();
    int unsigned expected[longint unsigned];
    int unsigned dropped;
    int unsigned counted;
    int unsigned discarded_errors;
    dropped          = 0;
    counted          = 0;
    discarded_errors = 0;
    foreach (model.rewinds[i]) begin
      tlm_rewind rewind;
      rewind = model.rewinds[i];
      expected[(longint'(rewind.stream) << 32) | longint'(rewind.number)] = i;
      counted += rewind.count;
      discarded_errors += rewind.discarded_errors;
    end
    foreach (model.streams[s])
      foreach (model.streams[s].packets[i])
        if (model.streams[s].packets[i].write_error) dropped++;
    if (counted != dropped)
      tb_fail($sformatf("model: %0d packets dropped by write errors, %0d counted in its events",
                        dropped, counted));
    foreach (counts_open[i]) begin
      event_t entry;
      entry = '{kind: 0, stream: 0, number: 0, count: 0, rewind: counts_open[i].rewind};
      if (model.event_count(entry) != counts_open[i].count)
        event_mismatch($sformatf("stream %0d event of packet %0d with count %0d, model expects %0d",
                                 model.rewinds[counts_open[i].rewind].stream,
                                 model.rewinds[counts_open[i].rewind].number, counts_open[i].count,
                                 model.event_count(entry)));
    end
    foreach (other_events[i]) begin
      longint unsigned key;
      tlm_rewind       rewind;
      key = (longint'(other_events[i].stream) << 32) | longint'(other_events[i].number);
      if (other_events[i].kind != EventDropWrite && other_events[i].kind != EventWriteStop)
        tb_fail($sformatf("drop event of kind %0d for stream %0d packet %0d",
                          other_events[i].kind, other_events[i].stream, other_events[i].number));
      if (!expected.exists(key))
        tb_fail($sformatf("write drop event for stream %0d packet %0d, %s",
                          other_events[i].stream, other_events[i].number,
                          expected.num() == 0 ? "no packet failed" : "which did not fail or was reported twice"));
      rewind = model.rewinds[expected[key]];
      if (other_events[i].kind != rewind.kind)
        tb_fail($sformatf("write drop event for stream %0d packet %0d of kind %0d, expected %0d",
                          other_events[i].stream, other_events[i].number, other_events[i].kind,
                          rewind.kind));
      expected.delete(key);
    end
    if (expected.num() != 0) begin
      longint unsigned key;
      int unsigned     lost;
      void'(expected.first(key));
      reg_read(count_reg(CountEventsLost), lost);
      tb_fail($sformatf("%0d failed packets without a drop event, first stream %0d packet %0d, EVENTS_LOST %0d (model %0d)",
                        expected.num(), key >> 32, 32'(key), lost,
                        model.counts[CountEventsLost]));
    end
    if (event_mismatches != 0)
      tb_fail($sformatf("%0d drop events differ from the model, first: %s", event_mismatches,
                        event_first_mismatch));
    $display("NOTE %s: %0d write errors of live packets, each with one drop event, %0d packets dropped, %0d errors of packets already discarded",
             current_test, model.rewinds.size(), dropped, discarded_errors);
  endtask

  // ------------------------------------------------------------------------
  // Retention
  // ------------------------------------------------------------------------

  // The retention time is far beyond the test, so a retained packet is
  // released only when the ACK point passes it. An unrecoverable event,
  // which answers a check as left the ring, or an early reclaim then shows
  // a packet released too soon. The model does not follow releases by the
  // ACK point, so its own full rings are not a reclaim.
  task automatic early_release_check(input int streams[$], output string problem);
    int unsigned reclaimed;
    int unsigned early;
    string       first;
    problem = "";
    early = 0;
    first = "";
    foreach (streams[i]) begin
      int          s;
      int unsigned seq;
      s = streams[i];
      if (unrecoverable[s].first(seq) != 0) begin
        do begin
          int number;
          number = model.streams[s].by_seq.exists(seq) ?
              int'(model.streams[s].by_seq[seq].number) : -1;
          early++;
          if (first == "")
            first = $sformatf(
                "stream %0d seq %0d (packet %0d) answered as left the ring with its slot never reused (head %0d, %0d slots) and retention not reached",
                s, seq, number, model.streams[s].head, model.streams[s].slot_count());
        end while (unrecoverable[s].next(seq) != 0);
      end
    end
    reg_read(count_reg(CountEarlyReclaim), reclaimed);
    if (early != 0)
      problem = $sformatf("%0d retained packets released early, first: %s, EARLY_RECLAIM %0d",
                          early, first, reclaimed);
    else if (reclaimed != 0)
      problem = $sformatf("EARLY_RECLAIM %0d with no ring full", reclaimed);
  endtask

  // Sends round robin, each stream at most backlog committed packets ahead
  // of its departures. Packets lost to write errors never depart, so the
  // queue of the model's sendable packets is the measure.
  task automatic send_sendable(input int streams[$], input int packets, input int bytes,
                               input int backlog);
    for (int i = 0; i < packets; i++) begin
      foreach (streams[j]) begin
        while (threads_running && model.streams[streams[j]].sendable.size() >= backlog)
          @(posedge clk);
        send(streams[j], bytes);
      end
    end
  endtask

  // Streams 0 to count - 1 with 256-byte packets, one frame per gap cycles,
  // on path s mod paths, paths alternating between the ports
  task automatic setup_fault_streams(input int count, input int gap, input int slots_log2,
                                     output int streams[$]);
    int unsigned rate;
    rate = int'(real'(256 + Ipv4AppHeader) * 16777216.0 / real'(gap));
    streams.delete();
    for (int s = 0; s < count; s++) begin
      int path;
      path = s % NumPaths;
      setup_retx_stream(s, path, path % 2, 1'b0, 1'b0, s, FaultRingBase + 64'(s) * FaultRingSpacing,
                        4, rate, slots_log2, 1'b1);
      streams.push_back(s);
    end
  endtask

  // ------------------------------------------------------------------------
  // Threads
  // ------------------------------------------------------------------------

  // As start_retx, with the checking event reader and the commit bound.
  // The path change test supplies its own frame checker. The reader's first
  // wait is taken at the fork, so a test that must not read the event queue
  // gives its gap here.
  task automatic start_fault_threads(input bit frame_check = 1'b1,
                                     input int unsigned first_event_gap = 200);
    model.release_loose  = 1'b1;
    receiver             = new(NumStreams, NumPaths);
    reports_automatic    = 1'b1;
    report_delay         = 200;
    report_spacing       = 16;
    report_layout        = -1;
    report_port          = -1;
    event_gap            = first_event_gap;
    event_batch          = 64;
    last_report_sent     = 0;
    reports_built        = 0;
    shadow_path          = -1;
    shadow_delay         = 0;
    event_mismatches     = 0;
    event_first_mismatch = "";
    counts_open.delete();
    retention_streams.delete();
    retention_checks     = 0;
    retention_violations = 0;
    retention_first      = "";
    threads_running      = 1'b1;
    reg_write(RegProbeInterval, 16);
    foreach (last_release_retx[s]) last_release_retx[s] = model.streams[s].first_seq;
    if (frame_check) begin
      fork
        frame_checker();
        bound_monitor();
      join_none
    end
    fork
      report_scheduler();
      fault_event_reader();
    join_none
  endtask
