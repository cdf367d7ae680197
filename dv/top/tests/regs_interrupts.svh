// ==========================================================================
// regs_interrupts.svh : every interrupt cause from real traffic
// ==========================================================================

task automatic test_regs_interrupts();
  byte_queue_t     bytes;
  int unsigned     ingested_bytes;
  int unsigned     data;
  longint unsigned slot;

  start_test("regs_interrupts");
  regs_begin();
  u_mem.write_latency = 8;
  u_mem.read_latency  = 20;
  reg_write(RegProbeInterval, 0);
  regs_check_int(0, "after reset");

  // ------------------------------------------------------------------------
  // Ingest protocol error (sticky)
  // ------------------------------------------------------------------------

  setup_stream(0, 2, 64'h00_2000_0000, 4, 3, 0, 'h30);
  send(0, 300, FaultKeepPartial, 1);
  wait_written();
  regs_int_expected |= RegsIntIngest;
  regs_check_int(RegsIntIngest, "after an ingest protocol error");
  regs_write_int(RegsIntIngest, RegsIntIngest, "ingest error");

  // ------------------------------------------------------------------------
  // Stray write response, then stray read beats (sticky)
  // ------------------------------------------------------------------------

  // injected with nothing outstanding, so neither can match a request
  u_mem.inject_stray(1, 0);
  wait (u_mem.stray_b_sent == 1);
  repeat (4) @(posedge clk);
  regs_int_expected |= RegsIntStray;
  regs_check_int(RegsIntStray, "after a stray write response");
  regs_write_int(RegsIntStray, RegsIntStray, "stray write response");
  u_mem.inject_stray(0, 2);
  wait (u_mem.stray_r_sent == 2);
  repeat (4) @(posedge clk);
  regs_int_expected |= RegsIntStray;
  regs_check_int(RegsIntStray, "after two stray read beats");
  regs_write_int(RegsIntStray, RegsIntStray, "stray read beats");
  model.counts[CountStrayWriteResp] = 1;
  model.counts[CountStrayReadResp]  = 2;

  // ------------------------------------------------------------------------
  // Refused mode commit (sticky)
  // ------------------------------------------------------------------------

  reg_write(stream_reg(5, StreamMode), 32'h0101_0004);
  reg_write_error(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);
  regs_int_expected |= RegsIntCommit;
  regs_check_int(RegsIntCommit, "after a refused commit");
  regs_write_int(RegsIntCommit, RegsIntCommit, "commit refused");

  // ------------------------------------------------------------------------
  // Software queue frames on both ports (level)
  // ------------------------------------------------------------------------

  bytes = random_payload(60);
  swq_send(0, bytes, 1'b0);
  regs_int_expected |= RegsIntSwq0;
  regs_check_int(RegsIntSwq0, "with a frame in software queue 0");
  regs_write_int(RegsIntSwq0, 0, "software queue 0");
  bytes = random_payload(150);
  swq_send(1, bytes, 1'b1);
  regs_int_expected |= RegsIntSwq1;
  regs_check_int(RegsIntSwq1, "with a frame in each software queue");
  regs_write_int(RegsIntSwq1, 0, "software queue 1");
  swq_read_pop(0);
  regs_int_expected &= ~RegsIntSwq0;
  regs_check_int(RegsIntSwq0, "after software queue 0 was emptied");
  swq_read_pop(1);
  regs_int_expected &= ~RegsIntSwq1;
  regs_check_int(RegsIntSwq1, "after software queue 1 was emptied");

  // ------------------------------------------------------------------------
  // Event queue level against EVENT_THRESHOLD (level), drops (sticky)
  // ------------------------------------------------------------------------

  // One slot under drop-oldest: each packet drops the one before
  setup_stream(1, 1, 64'h00_2100_0000, 0, 2, 0, 'h31);
  regs_write(RegsEventThreshold, 3, "EVENT_THRESHOLD");
  ingested_bytes = 0;
  for (int i = 0; i < 2; i++) begin
    send(1, 10);
    ingested_bytes += 10;
  end
  wait_written();
  regs_int_expected |= RegsIntLoss;
  regs_check_int(RegsIntLoss, "after one drop, threshold 3");
  regs_write_int(RegsIntLoss, RegsIntLoss, "loss counted");
  for (int i = 0; i < 2; i++) begin
    send(1, 10);
    ingested_bytes += 10;
  end
  wait_written();
  regs_int_expected |= RegsIntLoss | RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "with three events, threshold 3");
  regs_write_int(RegsIntEventLevel | RegsIntLoss, RegsIntLoss, "event level and loss counted");
  regs_expect_event(EventDropOldest, 1, 0, "first drop");
  regs_int_expected &= ~RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "with two events, threshold 3");
  regs_write(RegsEventThreshold, 2, "EVENT_THRESHOLD");
  regs_int_expected |= RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "with two events, threshold 2");
  regs_write(RegsEventThreshold, 64, "EVENT_THRESHOLD");
  regs_int_expected &= ~RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "with two events, threshold 64");

  // ------------------------------------------------------------------------
  // Event lost to a full queue (sticky)
  // ------------------------------------------------------------------------

  // Drops 1 and 2 are queued. Packets 4 to 66 drop 3 to 65, of which 3 to
  // 64 fill the queue and 65 is lost.
  for (int i = 0; i < 63; i++) begin
    send(1, 1 + i % 60);
    ingested_bytes += 32'(1 + i % 60);
  end
  wait_written();
  regs_int_expected |= RegsIntEventLevel | RegsIntEventLost | RegsIntLoss;
  regs_check_int(RegsIntEventLost, "after an event was lost");
  regs_expect(RegEventStatus, EventOverflowBit | 32'd64, '1, "EVENT_STATUS with the queue full");
  regs_write_int(RegsIntEventLost | RegsIntLoss, RegsIntEventLost | RegsIntLoss, "event lost");
  for (int unsigned n = 1; n <= 64; n++)
    regs_expect_event(EventDropOldest, 1, n, $sformatf("drop event %0d of the full queue", n));
  regs_int_expected &= ~RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "after the queue was read empty");
  regs_expect(RegEventStatus, EventOverflowBit, '1, "EVENT_STATUS after reading the queue empty");
  regs_write(RegEventStatus, EventOverflowBit, "EVENT_STATUS");
  regs_expect(RegEventStatus, 0, '1, "EVENT_STATUS after clearing the overflow");
  regs_write(RegsEventThreshold, 1, "EVENT_THRESHOLD");
  model.events.delete();
  model.event_overflow          = 1'b0;
  model.counts[CountEventsLost] = 1;

  // ------------------------------------------------------------------------
  // DRAM write error (sticky), with its drop event
  // ------------------------------------------------------------------------

  setup_stream(2, 2, 64'h00_2200_0000, 3, 3, 0, 'h32);
  slot = model.streams[2].slot_address(1);
  u_mem.write_error_once.push_back(slot);
  for (int i = 0; i < 3; i++) send(2, 100);
  wait_written();
  u_mem.write_error_once.delete();
  regs_int_expected |= RegsIntDramError | RegsIntLoss | RegsIntEventLevel;
  regs_check_int(RegsIntDramError, "after a DRAM write error");
  regs_write_int(RegsIntDramError | RegsIntLoss, RegsIntDramError | RegsIntLoss,
                 "DRAM write error");
  regs_expect_event(EventDropWrite, 2, 1, "write error drop");
  regs_int_expected &= ~RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "after the write error event was read");
  model.events.delete();

  // ------------------------------------------------------------------------
  // DRAM read error (sticky)
  // ------------------------------------------------------------------------

  setup_departing_stream(3, 0, 0, 1'b0, 1'b0, 40, 64'h00_2300_0000, 2, 32'h0800_0000);
  reg_write(RegProbeInterval, 0);
  u_mem.read_error_addr.push_back(model.streams[3].slot_address(1));
  for (int i = 0; i < 3; i++) send(3, 100);
  wait_written();
  wait_sent('{3});
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  u_mem.read_error_addr.delete();
  if (aborted_frames.size() != 1 || aborted_frames[0].stream != 3 || aborted_frames[0].seq != 1)
    regs_mismatch($sformatf("aborted frames %p, expected stream 3 seq 1", aborted_frames));
  model.counts[CountReadError] = 1;
  regs_int_expected |= RegsIntDramError;
  regs_check_int(RegsIntDramError, "after a DRAM read error");
  regs_write_int(RegsIntDramError, RegsIntDramError, "DRAM read error");

  // ------------------------------------------------------------------------
  // Unrecoverable packets (sticky loss cause)
  // ------------------------------------------------------------------------

  // Packets 0 to 3 have left the two-slot ring when the report marks 0 and 1
  setup_retx_stream(4, 1, 1, 1'b0, 1'b0, 41, 64'h00_2400_0000, 2, 32'h0800_0000, 1, 1'b1);
  for (int i = 0; i < 6; i++) send(4, 100);
  wait_written();
  wait_sent('{4});
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  model.release_loose = 1'b1;
  regs_send_report(0, 4, 1, model.streams[4].session, 0, 0, 256'h3);
  regs_wait_events(2);
  regs_int_expected |= RegsIntLoss | RegsIntEventLevel;
  regs_check_int(RegsIntLoss, "after two unrecoverable events");
  regs_write_int(RegsIntLoss, RegsIntLoss, "unrecoverable");
  regs_expect_event(EventUnrecoverable, 4, 0, "first unrecoverable event");
  regs_expect_event(EventUnrecoverable, 4, 1, "second unrecoverable event");
  regs_int_expected &= ~RegsIntEventLevel;
  regs_check_int(RegsIntEventLevel, "after the unrecoverable events were read");
  model.counts[CountUnrecoverable] = 2;

  // Frames are checked after the fact, so the model cannot see that each
  // of packets 2 to 5 of stream 4 found a sent packet to reclaim
  model.counts[CountEarlyReclaim] = 4;

  // ------------------------------------------------------------------------
  // Counters behind the causes
  // ------------------------------------------------------------------------

  repeat (40) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  regs_expect_stat(regs_stream_stat(0, RegsStatProtocol), 1, "PROTOCOL_ERRORS of stream 0");
  regs_expect_stat(regs_stream_stat(0, RegsStatIngested), 1, "PACKETS_INGESTED of stream 0");
  regs_expect_stat(regs_stream_stat(1, RegsStatDrops), 66, "DROPS of stream 1, lost event included");
  regs_expect_stat(regs_stream_stat(1, RegsStatIngested), 67, "PACKETS_INGESTED of stream 1");
  regs_expect_stat(regs_stream_stat(1, RegsStatBytes), 64'(ingested_bytes), "BYTES_INGESTED of stream 1");
  regs_expect_stat(regs_stream_stat(2, RegsStatDrops), model.stream_stat(2, StreamStatDrops),
                   "DROPS of stream 2");
  regs_expect_stat(regs_stream_stat(2, RegsStatIngested), model.stream_stat(2, StreamStatIngested),
                   "PACKETS_INGESTED of stream 2");
  regs_expect_stat(regs_stream_stat(3, RegsStatSent), 3, "PACKETS_SENT of stream 3, abort included");
  regs_expect_stat(regs_stream_stat(4, RegsStatUnrecovered), 2, "UNRECOVERABLE of stream 4");
  regs_expect_stat(regs_stream_stat(4, RegsStatSent), 6, "PACKETS_SENT of stream 4");
  regs_read(RegIntStatus, data, "INT_STATUS");
  if (data != 0) regs_mismatch($sformatf("INT_STATUS 0x%03h at the end, expected 0", data));
  regs_check_counters("at the end");
  regs_check(count_reg(CountCommitRefused), "COMMIT_REFUSED");
  regs_verdict();
  pass_test();
endtask
