// ==========================================================================
// write_error_rewind.svh : head rewind on DRAM write errors
// ==========================================================================

  // ------------------------------------------------------------------------
  // Common steps
  // ------------------------------------------------------------------------

  task automatic wait_rewinds(input int count, input int limit = 20_000);
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      if (model.rewinds.size() >= count) return;
    end
    tb_fail($sformatf("stimulus: %0d write errors of live packets after %0d cycles, expected %0d",
                      model.rewinds.size(), limit, count));
  endtask

  // Waits until the newest packet of a stream has committed or been dropped
  task automatic wait_settled_packet(input int stream, input int limit = 20_000);
    tlm_packet packet;
    packet = model.streams[stream].packets[$];
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      if (packet.committed || packet.write_error) return;
    end
    tb_fail($sformatf("packet %0d of stream %0d neither committed nor dropped after %0d cycles",
                      packet.number, stream, limit));
  endtask

  // Every frame checked, then counters, pointers, events and the DRAM image.
  // A DROPS mismatch is reported after the other checks.
  task automatic rewind_end(input int streams[$], output string drops);
    wait_written();
    wait_sent(streams);
    repeat (400) @(posedge clk);
    check_new_frames(0);
    check_new_frames(1);
    if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
    foreach (streams[i])
      if (stream_frames[streams[i]] != int'(model.expected_frames(streams[i])))
        tb_fail($sformatf("stream %0d sent %0d frames, expected %0d", streams[i],
                          stream_frames[streams[i]], model.expected_frames(streams[i])));
    check_counters();
    check_drops(streams, drops);
    foreach (streams[i]) begin
      check_stream_pointers(streams[i]);
      reg_check(stream_reg(streams[i], StreamStatus), "STATUS");
    end
    check_events();
    check_dram_image();
    check_pcap(0);
    check_pcap(1);
  endtask

  // ------------------------------------------------------------------------
  // Consecutive write errors
  // ------------------------------------------------------------------------

  // Packets 10 on fail, 60 cycles apart, with one more packet behind them,
  // and responses take 300 cycles. All are allocated before the first
  // response. The packets sent after it take the failed slot and the next
  // ones while the errors of the discarded packets are still to come, so
  // those must not set the head back again.
  task automatic write_error_consecutive(input int errors);
    tlm_stream st;
    tlm_rewind rewind;
    tlm_packet reused;
    string     drops;

    start_test($sformatf("write_error_consecutive_%0d", errors));
    u_mem.write_latency = 300;
    setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 72, 64'h00_5300_0000, 4, 32'h0400_0000);
    st = model.streams[0];

    for (int i = 0; i < 10; i++) send(0, 256);
    wait_written();

    for (int i = 0; i < errors; i++) u_mem.write_error_packets[64'(10 + i)] = 1'b1;
    for (int i = 0; i <= errors; i++) begin
      send(0, 256);
      repeat (60) @(posedge clk);
    end
    wait_rewinds(1);
    repeat (8) @(posedge clk);
    for (int i = 0; i <= errors; i++) send(0, 256);
    for (int i = 0; i < 6; i++) send(0, 256);
    rewind_end('{0}, drops);

    // the case itself
    rewind = model.rewinds[0];
    if (model.rewinds.size() != 1 || rewind.number != 10 || rewind.count != errors + 1 ||
        rewind.discarded_errors != errors - 1 || !rewind.reused)
      tb_fail($sformatf(
              "stimulus: %0d rewinds, first of packet %0d with %0d dropped, %0d errors of discarded packets, expected one of packet 10 with %0d and %0d",
              model.rewinds.size(), rewind.number, rewind.count, rewind.discarded_errors,
              errors + 1, errors - 1));
    reused = st.slots[rewind.slot];
    if (reused.number != 11 + errors || reused.write_cycle >= rewind.last_error_cycle)
      tb_fail($sformatf(
              "stimulus: packet %0d took the failed slot at cycle %0d, expected packet %0d before the last error at cycle %0d",
              reused.number, reused.write_cycle, 11 + errors, rewind.last_error_cycle));
    $display("NOTE %s: packet 10 failed, %0d discarded, packet %0d written into its slot at cycle %0d, last discarded error at cycle %0d",
             current_test, errors, reused.number, reused.write_cycle, rewind.last_error_cycle);
    if (drops != "") tb_fail({"statistics:", drops});
    pass_test();
  endtask

  // ------------------------------------------------------------------------
  // Write error while drop-oldest waits
  // ------------------------------------------------------------------------

  // Without departures, stream 0 has two slots and stream 1 one. Packet 0
  // of each fails after 200 cycles. Stream 0's packet 1 is in the ring
  // behind it and its packet 2 waits for packet 0, stream 1's packet 1
  // waits for packet 0. The waiting packets take the failed slots and
  // nothing is dropped by the policy. Later packets then meet drop-oldest
  // as usual.
  task automatic test_write_error_drop_oldest_wait();
    string drops;
    start_test("write_error_drop_oldest_wait");
    u_mem.write_latency = 200;
    setup_stream(0, 1, 64'h00_5400_0000, 1, 2, 0, 'h70);
    setup_stream(1, 1, 64'h00_5500_0000, 0, 2, 0, 'h71);
    u_mem.write_error_packets[64'h0] = 1'b1;
    u_mem.write_error_packets[64'h1_0000_0000] = 1'b1;

    for (int i = 0; i < 3; i++) send(0, 40 + i);
    for (int i = 0; i < 2; i++) send(1, 50 + i);
    wait_written();
    if (model.rewinds.size() != 2 || !model.rewinds[0].took_waiting ||
        !model.rewinds[1].took_waiting || model.rewinds[0].count != 2 ||
        model.rewinds[1].count != 1 || model.counts[CountDropOldest] != 0)
      tb_fail($sformatf(
              "stimulus: %0d rewinds, counts %0d and %0d, taken by a waiting packet %0b and %0b, %0d drop-oldest, expected 2, 2 and 1, 1 and 1, 0",
              model.rewinds.size(), model.rewinds[0].count,
              model.rewinds.size() > 1 ? model.rewinds[1].count : 0,
              model.rewinds[0].took_waiting,
              model.rewinds.size() > 1 ? model.rewinds[1].took_waiting : 1'b0,
              model.counts[CountDropOldest]));
    check_counters();
    check_stream_pointers(0);
    check_stream_pointers(1);

    for (int i = 0; i < 3; i++) send(0, 60 + i);
    for (int i = 0; i < 2; i++) send(1, 70 + i);
    wait_written();
    if (model.counts[CountDropOldest] == 0) tb_fail("stimulus: no drop-oldest after the errors");
    check_counters();
    check_stream_pointers(0);
    check_stream_pointers(1);
    check_drops('{0, 1}, drops);
    check_events();
    check_dram_image();
    check_no_frames();
    if (drops != "") tb_fail({"statistics:", drops});
    pass_test();
  endtask

  // ------------------------------------------------------------------------
  // Drop event numbers and counts
  // ------------------------------------------------------------------------

  // Four streams send bursts of four packets with responses 120 cycles
  // late, so a failed packet takes up to three later ones with it. The
  // errors fall on single packets, on neighbours and on packets written
  // into a failed slot's successors. Every event's number and count, the
  // packet numbers in every descriptor, WRITE_ERROR and DROPS are checked
  // against the model.
  task automatic test_write_error_event_counts();
    int unsigned max_count;
    int unsigned single;
    int unsigned discarded_errors;
    int unsigned renumbered;
    string       drops;
    int          streams[$] = '{0, 1, 2, 3};

    start_test("write_error_event_counts");
    u_mem.write_latency = 120;
    for (int s = 0; s < 4; s++)
      setup_departing_stream(s, s, s % 2, 1'b0, 1'b0, 80 + s, 64'h00_5800_0000 + 64'(s) * 64'h10_0000,
                             4, 32'h0400_0000);
    foreach (streams[i]) begin
      int unsigned failing[$];
      case (streams[i])
        0:       failing = '{4, 11, 12, 25};
        1:       failing = '{0, 1, 7, 19};
        2:       failing = '{3, 4, 5, 21};
        default: failing = '{9, 14, 15, 16};
      endcase
      foreach (failing[j])
        u_mem.write_error_packets[(longint'(streams[i]) << 32) | longint'(failing[j])] = 1'b1;
    end
    u_mem.write_error_once.push_back(model.streams[3].slot_address(2) + 64);

    for (int round = 0; round < 8; round++) begin
      for (int k = 0; k < 4; k++) foreach (streams[i]) send(streams[i], 200 + 8 * k);
      repeat (300) @(posedge clk);
    end
    rewind_end(streams, drops);

    // the cases the test is for
    max_count        = 0;
    single           = 0;
    discarded_errors = 0;
    foreach (model.rewinds[i]) begin
      if (model.rewinds[i].count > max_count) max_count = model.rewinds[i].count;
      if (model.rewinds[i].count == 1) single++;
      discarded_errors += model.rewinds[i].discarded_errors;
    end
    renumbered = 0;
    foreach (streams[i])
      foreach (model.streams[streams[i]].packets[j])
        if (model.streams[streams[i]].packets[j].placed &&
            model.streams[streams[i]].packets[j].slot !=
            64'(model.streams[streams[i]].packets[j].number))
          renumbered++;
    $display("NOTE %s: %0d drop events, largest count %0d, %0d of count 1, %0d errors of discarded packets, %0d packets numbered apart from their slot",
             current_test, model.rewinds.size(), max_count, single, discarded_errors, renumbered);
    if (model.rewinds.size() < 8 || max_count < 3 || single == 0 || discarded_errors == 0 ||
        renumbered == 0)
      tb_fail("stimulus: the events do not cover counts of 1 and 3 or more, errors of discarded packets and renumbered slots");
    if (drops != "") tb_fail({"statistics:", drops});
    pass_test();
  endtask

  // ------------------------------------------------------------------------
  // Slot whose writes always fail
  // ------------------------------------------------------------------------

  // Every write to the payload of slot 2 of stream 0 fails. Stream 0 gets
  // one packet at a time, so packet 2 fails there, packet 3 is written into
  // the same slot and fails too, and the stream stops. Streams 1 to 3 keep
  // sending, and stream 1 loses packets 2 and 30 to single write errors
  // before and after the stop. Transfers to the stopped stream are
  // discarded, no event is lost, and clearing the enable ends the stop.
  task automatic test_write_error_stuck_slot();
    tlm_stream       st;
    tlm_rewind       stop;
    longint unsigned stop_cycle;
    int unsigned     status;
    int unsigned     stops;
    int unsigned     after;
    string           drops;
    int              streams[$] = '{0, 1, 2, 3};

    start_test("write_error_stuck_slot");
    u_mem.write_latency = 40;
    for (int s = 0; s < 4; s++)
      setup_departing_stream(s, s, s % 2, 1'b0, 1'b0, 90 + s, 64'h00_5C00_0000 + 64'(s) * 64'h10_0000,
                             4, 32'h0400_0000);
    st = model.streams[0];
    u_mem.write_error_addr.push_back(st.slot_address(2) + 64);
    u_mem.write_error_packets[64'h1_0000_0002] = 1'b1;
    u_mem.write_error_packets[64'h1_0000_001E] = 1'b1;

    for (int t = 0; t < 12 && !st.stopped; t++) begin
      send(0, 256);
      for (int s = 1; s < 4; s++) send(s, 256);
      wait_settled_packet(0);
    end
    if (!st.stopped) tb_fail("stimulus: stream 0 did not stop");
    stop = null;
    foreach (model.rewinds[i]) if (model.rewinds[i].kind == EventWriteStop) stop = model.rewinds[i];
    if (stop == null) tb_fail("stimulus: no stop event in the model");
    stop_cycle = stop.cycle;
    repeat (50) @(posedge clk);
    reg_check(stream_reg(0, StreamStatus), "STATUS of the stopped stream");

    for (int t = 0; t < 20; t++) begin
      send(0, 256);
      for (int s = 1; s < 4; s++) send(s, 256);
    end
    for (int t = 0; t < 10; t++) for (int s = 1; s < 4; s++) send(s, 256);
    rewind_end(streams, drops);

    // the stop, its one event and the streams that kept running
    stops = 0;
    foreach (model.rewinds[i])
      if (model.rewinds[i].kind == EventWriteStop) begin
        stops++;
        if (model.rewinds[i].stream != 0 || model.rewinds[i].number != 3)
          tb_fail($sformatf("stimulus: stop of stream %0d at packet %0d, expected stream 0 at packet 3",
                            model.rewinds[i].stream, model.rewinds[i].number));
      end
    if (stops != 1 || model.counts[CountEventsLost] != 0 ||
        model.counts[CountIngestDisabled] != 20)
      tb_fail($sformatf("stimulus: %0d stops, %0d events lost, %0d transfers discarded, expected 1, 0 and 20",
                        stops, model.counts[CountEventsLost], model.counts[CountIngestDisabled]));
    after = 0;
    for (int s = 1; s < 4; s++)
      foreach (departures[s][k]) if (departures[s][k].start > stop_cycle) after++;
    if (after < 60)
      tb_fail($sformatf("%0d frames of streams 1 to 3 after the stop, expected at least 60", after));

    reg_read(RegIntStatus, status);
    if ((status & 32'h4) == 0)
      tb_fail($sformatf("INT_STATUS 0x%08h without the DRAM error cause after the stop", status));
    set_enable(0, 1'b0);
    reg_check(stream_reg(0, StreamStatus), "STATUS after the enable was cleared");
    $display("NOTE %s: stream 0 stopped at cycle %0d, %0d frames of streams 1 to 3 after it",
             current_test, stop_cycle, after);
    if (drops != "") tb_fail({"statistics:", drops});
    pass_test();
  endtask
