// ==========================================================================
// ingest_basic.svh : one stream, transfers of assorted lengths
// ==========================================================================

task automatic test_ingest_basic();
  int lengths[$] = '{1, 64, 65, 1024, 1088, 5000, 63, 2048, 8292, 1025, 960};

  start_test("ingest_basic");
  u_mem.aw_ready_percent = 70;
  u_mem.w_ready_percent  = 80;
  u_mem.write_latency    = 12;
  u_src.gap_percent      = 20;

  // 1 KB segments in 17-beat slots, ring base off the 1 KB grid
  setup_stream(0, 16, 64'h00_2000_0140, 6, 17, 0, 'h21);

  foreach (lengths[i]) send(0, lengths[i]);
  wait_written();

  check_counters();
  check_stream_pointers(0);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
