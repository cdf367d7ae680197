// ==========================================================================
// mode_template.svh : second template committed under traffic
// ==========================================================================

task automatic test_mode_template();
  byte unsigned entry[TemplateBytes];
  int unsigned  mode_first;
  int unsigned  mode_second;

  start_test("mode_template");
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // IPv4 with 802.1Q on template 120, 8 bytes per cycle on path 2, port 0
  setup_departing_stream(3, 2, 0, 1'b0, 1'b1, 120, 64'h00_7300_0000, 8, 32'h0800_0000);
  mode_first  = model.streams[3].mode_active;
  mode_second = make_mode(1'b0, 1'b1, 121, 2);

  modes_begin(3);
  modes_traffic(3, 90, 200, 512);

  // The second entry is written while the first one is in use
  modes_wait_frames(10);
  modes_other_template(1'b0, 1'b1, 3, entry);
  write_template(121, entry);
  modes_wait_frames(25);
  modes_commit(mode_second, 0);
  modes_wait_frames(55);
  modes_commit(mode_first, 0);
  modes_end_test();
  pass_test();
endtask
