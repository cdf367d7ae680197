// ==========================================================================
// mode_path.svh : path A moved to the other port and back under traffic
// ==========================================================================

task automatic test_mode_path();
  int unsigned mode_port0;
  int unsigned mode_port1;

  start_test("mode_path");
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // Path 0 on port 0, path 3 on port 1, both far above the stream's
  // 8 bytes per cycle
  setup_departing_stream(4, 0, 0, 1'b0, 1'b0, 130, 64'h00_7400_0000, 8, 32'h0800_0000);
  setup_path(3, 1, 32'h2000_0000, 32'd65536);
  mode_port0 = model.streams[4].mode_active;
  mode_port1 = make_mode(1'b0, 1'b0, 130, 3);

  modes_begin(4);
  modes_traffic(4, 90, 200, 512);
  modes_wait_frames(25);
  modes_commit(mode_port1, 0);
  modes_wait_frames(55);
  modes_commit(mode_port0, 0);
  modes_end_test();
  pass_test();
endtask
