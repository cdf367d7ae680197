// ==========================================================================
// mode_vlan.svh : 802.1Q tag on and off under traffic
// ==========================================================================

// The tagged headers sit in their own template entry, so the commit moves
// the template index with the tag bit.
task automatic test_mode_vlan();
  byte unsigned entry[TemplateBytes];
  int unsigned  mode_plain;
  int unsigned  mode_tagged;

  start_test("mode_vlan");
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 5;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // IPv6 packets of 200 to 512 bytes at 8 bytes per cycle on path 1, port 1
  setup_departing_stream(2, 1, 1, 1'b1, 1'b0, 110, 64'h00_7200_0000, 8, 32'h0800_0000);
  make_template(1'b1, 1'b1, 2, entry);
  write_template(111, entry);
  mode_plain  = model.streams[2].mode_active;
  mode_tagged = make_mode(1'b1, 1'b1, 111, 1);

  modes_begin(2);
  modes_traffic(2, 90, 200, 512);
  modes_wait_frames(25);
  modes_commit(mode_tagged, 0);
  modes_wait_frames(55);
  modes_commit(mode_plain, 0);
  modes_end_test();
  pass_test();
endtask
