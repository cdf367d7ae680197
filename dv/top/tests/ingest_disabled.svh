// ==========================================================================
// ingest_disabled.svh : transfers to disabled streams
// ==========================================================================

task automatic test_ingest_disabled();
  longint unsigned beats_before;

  start_test("ingest_disabled");
  u_mem.aw_ready_percent = 80;
  u_mem.write_latency    = 8;
  u_src.gap_percent      = 10;

  setup_stream(0, 4, 64'h00_0100_0000, 6, 5, 0, 'h10);
  setup_stream(1, 4, 64'h00_0200_0000, 6, 5, 0, 'h11);
  setup_stream(2, 2, 64'h00_0300_0000, 6, 3, 0, 'h12);
  set_enable(1, 1'b0);

  // disabled, never configured and enabled streams mixed
  send(0, 300);
  send(1, 200);
  send(2, 400);
  send(1, 1);
  send(3, 130);
  send(0, 64);
  send(7, 5000);
  wait_written();

  // stream 2 disabled between transfers, then enabled again
  set_enable(2, 1'b0);
  send(2, 700);
  send(0, 129);
  wait_written();
  set_enable(2, 1'b1);
  send(2, 260);
  wait_written();

  // Disabling after the first beat keeps the rest of the transfer
  beats_before = u_src.accepted_count;
  fork
    send(0, 3000);
  join_none
  while (u_src.accepted_count < beats_before + 2) @(posedge clk);
  set_enable(0, 1'b0);
  wait fork;
  send(0, 100);
  wait_written();

  check_counters();
  for (int s = 0; s < 4; s++) check_stream_pointers(s);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
