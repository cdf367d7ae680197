// ==========================================================================
// ingest_multi.svh : eight streams interleaved by transfer
// ==========================================================================

task automatic test_ingest_multi();
  int segments[NumStreams] = '{1, 2, 8, 16, 128, 3, 5, 64};
  int extra[NumStreams]    = '{0, 3, 1, 0, 2, 0, 7, 1};

  start_test("ingest_multi");
  u_mem.aw_ready_percent = 60;
  u_mem.w_ready_percent  = 70;
  u_mem.write_latency    = 20 + $urandom % 60;
  u_src.gap_percent      = 30;

  // Rings 16 MB apart at assorted offsets, one above 4 GB
  for (int s = 0; s < NumStreams; s++) begin
    longint unsigned base;
    base = 64'h0100_0000 * 64'(s + 1) + 64'h40 * (7 * s + 3);
    if (s == 5) base = base | 64'h3A_0000_0000;
    setup_stream(s, segments[s], base, 10, 1 + segments[s] + extra[s], 0, 'h30 + s);
  end

  for (int t = 0; t < 48; t++) begin
    int stream;
    int length;
    stream = int'($urandom % NumStreams);
    case ($urandom % 8)
      0:       length = 1 + int'($urandom % 64);
      1:       length = 9000 + int'($urandom % 500);
      default: length = 1 + int'($urandom % 4000);
    endcase
    send(stream, length);
  end
  wait_written();

  check_counters();
  for (int s = 0; s < NumStreams; s++) check_stream_pointers(s);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
