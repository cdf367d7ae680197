// ==========================================================================
// depart_reorder.svh : 400 ns read latency with reordering, both ports
// ==========================================================================

task automatic test_depart_reorder();
  start_test("depart_reorder");

  // 400 ns is 25.6 cycles at 64 MHz. Even IDs answer 24 cycles later, so
  // a burst on an odd ID overtakes one issued just before it.
  u_mem.read_latency             = 26;
  u_mem.reorder                  = 1'b1;
  for (int id = 0; id < 16; id += 2) u_mem.read_latency_id[id] = 24;
  u_mem.ar_ready_percent         = 70;
  u_mem.r_valid_percent          = 90;
  u_mem.aw_ready_percent         = 80;
  u_mem.write_latency            = 20;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 80;
  g_sink[1].u_sink.ready_mode    = ReadyPeriodic;
  g_sink[1].u_sink.ready_period  = 50;
  g_sink[1].u_sink.ready_low     = 10;

  // IPv4 on port 0, IPv6 with a tag on port 1
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 1, 64'h00_1100_0000, 32, 32'h0C00_0000);
  setup_departing_stream(1, 2, 1, 1'b1, 1'b1, 2, 64'h00_1200_0040, 128, 32'h0C00_0000);

  for (int t = 0; t < 12; t++) begin
    send(0, 1 + int'($urandom % 6000));
    send(1, 1 + int'($urandom % 12000));
  end
  wait_written();
  wait_sent('{0, 1});
  repeat (200) @(posedge clk);

  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail("aborted frame");
  $display("NOTE %s: %0d read bursts, %0d returned ahead of an older one", current_test,
           u_mem.read_bursts, u_mem.reordered);
  if (u_mem.reordered == 0) tb_fail("the memory model returned no read out of order");
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(1);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
