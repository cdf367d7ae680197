// ==========================================================================
// regs_event_overflow.svh : full event queue, lost drops, kept unrecoverables
// ==========================================================================

task automatic test_regs_event_overflow();
  int          kinds   [$];
  int          sources [$];
  int unsigned numbers [$];
  int unsigned drops   [$];
  int unsigned recovered[$];
  int          kind;
  int          stream;
  int unsigned number;
  int unsigned lost;
  int unsigned total_drops;
  int unsigned empty_reads;
  bit          valid;

  start_test("regs_event_overflow");
  regs_begin();
  u_mem.read_latency = 20;
  reg_write(RegProbeInterval, 0);

  // Stream 1 departs. Its packets 0 to 7 leave the two-slot ring.
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 50, 64'h00_3000_0000, 2, 32'h0800_0000, 1, 1'b1);
  for (int i = 0; i < 10; i++) send(1, 100);
  wait_written();
  wait_sent('{1});
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  model.release_loose = 1'b1;

  // ------------------------------------------------------------------------
  // Queue filled with drops, ten more lost
  // ------------------------------------------------------------------------

  // Stream 0 has one slot under drop-oldest and is never sent, so each
  // packet drops the one before. Drops 0 to 63 fill the queue.
  setup_stream(0, 1, 64'h00_3100_0000, 0, 2, 0, 'h40);
  for (int i = 0; i < 75; i++) send(0, 1 + i % 64);
  wait_written();
  total_drops = 74;
  repeat (40) @(posedge clk);
  regs_expect(RegEventStatus, EventOverflowBit | 32'd64, '1, "EVENT_STATUS with the queue full");
  regs_expect(count_reg(CountEventsLost), 10, '1, "EVENTS_LOST after ten drops found the queue full");
  regs_expect_stat(regs_stream_stat(0, RegsStatDrops), 74, "DROPS of stream 0 with the queue full");
  regs_int_expected = RegsIntEventLevel | RegsIntEventLost | RegsIntLoss;
  regs_check_int(RegsIntEventLost, "with the queue full");

  // ------------------------------------------------------------------------
  // Unrecoverable events wait for room
  // ------------------------------------------------------------------------

  regs_send_report(0, 1, 0, model.streams[1].session, 0, 0, 256'hFF);
  repeat (2000) @(posedge clk);
  regs_expect(RegEventStatus, EventOverflowBit | 32'd64, '1,
              "EVENT_STATUS with unrecoverable events waiting");
  regs_expect(count_reg(CountUnrecoverable), 0, '1, "UNRECOVERABLE while the queue is full");
  regs_expect_stat(regs_stream_stat(1, RegsStatUnrecovered), 0,
                   "UNRECOVERABLE of stream 1 while the queue is full");

  // Drops go on while software frees twelve entries one at a time. An
  // entry freed goes to a waiting unrecoverable event or to a drop that
  // comes first, and a drop never takes the place of a queued one.
  fork
    begin
      for (int i = 0; i < 40; i++) send(0, 1 + i % 64);
    end
  join_none
  for (int i = 0; i < 12; i++) begin
    repeat (30) @(posedge clk);
    regs_pop_event(kind, stream, number, valid);
    if (!valid) regs_mismatch($sformatf("event %0d of a full queue not valid", i));
    kinds.push_back(kind);
    sources.push_back(stream);
    numbers.push_back(number);
  end
  wait fork;
  wait_written();
  total_drops += 40;
  repeat (2000) @(posedge clk);

  // ------------------------------------------------------------------------
  // Whole queue read out
  // ------------------------------------------------------------------------

  // An unrecoverable event still waiting enters as the queue empties
  empty_reads = 0;
  while (empty_reads < 2) begin
    regs_pop_event(kind, stream, number, valid);
    if (!valid) begin
      empty_reads++;
      repeat (500) @(posedge clk);
      continue;
    end
    empty_reads = 0;
    kinds.push_back(kind);
    sources.push_back(stream);
    numbers.push_back(number);
    if (kinds.size() > 200) break;
  end

  foreach (kinds[i]) begin
    if (kinds[i] == EventDropOldest && sources[i] == 0) drops.push_back(numbers[i]);
    else if (kinds[i] == EventUnrecoverable && sources[i] == 1) recovered.push_back(numbers[i]);
    else
      regs_mismatch($sformatf("event %0d: kind %0d stream %0d number %0d", i, kinds[i], sources[i],
                              numbers[i]));
  end

  // Drops 0 to 63 come first and in order, 64 to 73 never appear, later
  // ones rise
  for (int i = 0; i < 12; i++)
    if (kinds[i] != EventDropOldest || numbers[i] != 32'(i))
      regs_mismatch($sformatf("event %0d of the full queue: kind %0d number %0d, expected drop %0d",
                              i, kinds[i], numbers[i], i));
  foreach (drops[i]) begin
    if (i < 64 && drops[i] != 32'(i))
      regs_mismatch($sformatf("drop event %0d has number %0d", i, drops[i]));
    if (i >= 64 && drops[i] < 74)
      regs_mismatch($sformatf("drop %0d read, which found the queue full", drops[i]));
    if (i > 0 && drops[i] <= drops[i-1])
      regs_mismatch($sformatf("drop %0d read after drop %0d", drops[i], drops[i-1]));
    if (drops[i] >= total_drops)
      regs_mismatch($sformatf("drop %0d read, only %0d drops made", drops[i], total_drops));
  end
  if (drops.size() < 64)
    regs_mismatch($sformatf("%0d drop events read, the queue held 64 of them", drops.size()));

  // every unrecoverable event once, in sequence order, behind drop 63
  if (recovered.size() != 8)
    regs_mismatch($sformatf("%0d unrecoverable events read, expected 8", recovered.size()));
  foreach (recovered[i])
    if (recovered[i] != 32'(i))
      regs_mismatch($sformatf("unrecoverable event %0d has sequence number %0d", i, recovered[i]));
  foreach (kinds[i])
    if (kinds[i] == EventUnrecoverable && i < 64)
      regs_mismatch($sformatf("unrecoverable event at position %0d, ahead of drop 63", i));
  $display("NOTE %s: %0d drops, %0d drop events and %0d unrecoverable events read", current_test,
           total_drops, drops.size(), recovered.size());

  // ------------------------------------------------------------------------
  // Counts
  // ------------------------------------------------------------------------

  lost = total_drops - drops.size();
  repeat (40) @(posedge clk);
  regs_expect(count_reg(CountEventsLost), lost, '1, "EVENTS_LOST");
  regs_expect(count_reg(CountUnrecoverable), 8, '1, "UNRECOVERABLE");
  regs_expect(count_reg(CountDropOldest), total_drops, '1, "DROP_OLDEST");
  regs_expect_stat(regs_stream_stat(0, RegsStatDrops), 64'(total_drops),
                   "DROPS of stream 0, lost events included");
  regs_expect_stat(regs_stream_stat(1, RegsStatDrops), 0, "DROPS of stream 1");
  regs_expect_stat(regs_stream_stat(1, RegsStatUnrecovered), 8, "UNRECOVERABLE of stream 1");
  regs_expect_stat(regs_stream_stat(0, RegsStatUnrecovered), 0, "UNRECOVERABLE of stream 0");

  // ------------------------------------------------------------------------
  // Overflow bit
  // ------------------------------------------------------------------------

  regs_expect(RegEventStatus, EventOverflowBit, '1, "EVENT_STATUS after the queue was read out");
  regs_write(RegEventStatus, 32'h7FFF_FFFF, "EVENT_STATUS");
  regs_expect(RegEventStatus, EventOverflowBit, '1, "EVENT_STATUS after writing 0 to bit 31");
  regs_write(RegEventStatus, EventOverflowBit, "EVENT_STATUS");
  regs_expect(RegEventStatus, 0, '1, "EVENT_STATUS after clearing the overflow");
  repeat (500) @(posedge clk);
  regs_expect(RegEventStatus, 0, '1, "EVENT_STATUS some time after clearing the overflow");

  // one more drop finds room and leaves the bit clear
  send(0, 20);
  wait_written();
  total_drops++;
  regs_expect(RegEventStatus, 32'd1, '1, "EVENT_STATUS after a drop into an empty queue");
  regs_expect_event(EventDropOldest, 0, total_drops - 1, "drop into an empty queue");
  regs_expect(RegEventStatus, 0, '1, "EVENT_STATUS at the end");
  regs_int_expected = RegsIntEventLost | RegsIntLoss;
  regs_check_int(RegsIntEventLost, "after the queue was read out");
  regs_write_int(RegsIntEventLost | RegsIntLoss, RegsIntEventLost | RegsIntLoss, "event lost");

  model.events.delete();
  model.event_overflow             = 1'b0;
  model.counts[CountEventsLost]    = lost;
  model.counts[CountUnrecoverable] = 8;

  // Stream 1's frames were checked after they left, so the model saw
  // neither its eight early reclaims nor the drops of stream 0
  model.counts[CountEarlyReclaim]  = 8;
  model.counts[CountDropOldest]    = total_drops;
  check_new_frames(0);
  check_new_frames(1);
  regs_check_counters("at the end");
  regs_verdict();
  pass_test();
endtask
