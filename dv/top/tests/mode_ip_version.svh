// ==========================================================================
// mode_ip_version.svh : IPv4 to IPv6 and back under traffic
// ==========================================================================

// A template holds the headers of one layout, so each IP version has its
// own entry and the commit moves the template index with the version bit.
task automatic test_mode_ip_version();
  byte unsigned entry[TemplateBytes];
  int unsigned  mode_v4;
  int unsigned  mode_v6;

  start_test("mode_ip_version");
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // 200 to 512-byte packets at 8 bytes per cycle on path 0, port 0
  setup_departing_stream(1, 0, 0, 1'b0, 1'b0, 100, 64'h00_7100_0000, 8, 32'h0800_0000);
  make_template(1'b1, 1'b0, 1, entry);
  write_template(101, entry);
  mode_v4 = model.streams[1].mode_active;
  mode_v6 = make_mode(1'b1, 1'b0, 101, 0);

  modes_begin(1);
  modes_traffic(1, 90, 200, 512);
  modes_wait_frames(25);
  modes_commit(mode_v6, 0);
  modes_wait_frames(55);
  modes_commit(mode_v4, 0);
  modes_end_test();
  pass_test();
endtask
