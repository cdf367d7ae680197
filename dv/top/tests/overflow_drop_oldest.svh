// ==========================================================================
// overflow_drop_oldest.svh : full rings under the drop-oldest policy
// ==========================================================================

task automatic test_overflow_drop_oldest();
  start_test("overflow_drop_oldest");
  u_mem.aw_ready_percent = 70;
  u_mem.w_ready_percent  = 80;
  u_mem.write_latency    = 16;
  u_src.gap_percent      = 20;

  // four slots, twenty packets: sixteen drops
  setup_stream(0, 2, 64'h00_0700_0080, 2, 3, 0, 'h60);
  for (int t = 0; t < 20; t++) send(0, 60 + 3 * t);
  wait_written();
  if (model.counts[CountDropOldest] != 16)
    tb_fail($sformatf(
            "model predicts %0d drops, the stimulus makes 16", model.counts[CountDropOldest]));
  check_counters();
  check_stream_pointers(0);

  // one slot, sixty packets: the event queue overflows
  setup_stream(1, 2, 64'h00_0800_0000, 0, 3, 0, 'h61);
  for (int t = 0; t < 60; t++) send(1, 1 + t);
  wait_written();
  if (model.counts[CountEventsLost] != 11) tb_fail("model does not predict 11 lost events");
  check_counters();
  check_stream_pointers(1);
  check_events();

  // overflow flag stays until cleared
  reg_check(RegEventStatus, "EVENT_STATUS after reading");
  reg_write(RegEventStatus, EventOverflowBit);
  reg_check(RegEventStatus, "EVENT_STATUS after clearing");

  check_dram_image();
  check_no_frames();
  pass_test();
endtask
