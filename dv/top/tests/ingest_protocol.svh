// ==========================================================================
// ingest_protocol.svh : each ingest protocol error kind
// ==========================================================================

task automatic test_ingest_protocol();
  start_test("ingest_protocol");
  u_mem.aw_ready_percent = 75;
  u_mem.w_ready_percent  = 75;
  u_mem.write_latency    = 10;
  u_src.gap_percent      = 15;

  // 256-byte segments, stream 1 enabled as the target of a TDEST change
  setup_stream(0, 4, 64'h00_0400_0040, 7, 5, 0, 'h40);
  setup_stream(1, 4, 64'h00_0500_0000, 7, 5, 0, 'h41);

  send(0, 300);
  send(0, 640, FaultKeepPartial, 5);
  send(0, 300, FaultKeepHole, 4);
  send(0, 200, FaultKeepHole, 1);
  send(1, 90);
  send(0, 500, FaultDestChange, 2);
  send(0, 100, FaultKeepPartial, 0);
  send(0, 600, FaultKeepPartial, 4);
  send(0, 130, FaultKeepEmpty, 0);
  send(0, 700, FaultKeepHole, 2, 1'b1);
  send(1, 192, FaultDestChange, 2);
  send(0, 1000);
  wait_written();

  if (model.counts[CountIngestProtocol] != 9)
    tb_fail(
        $sformatf(
        "model counts %0d protocol errors, the stimulus has 9", model.counts[CountIngestProtocol]));
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(1);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
