// ==========================================================================
// depart_write_error.svh : DRAM write errors with departures running
// ==========================================================================

task automatic test_depart_write_error();
  tlm_stream first;
  tlm_stream second;

  start_test("depart_write_error");
  u_mem.aw_ready_percent         = 75;
  u_mem.w_ready_percent          = 85;
  u_mem.ar_ready_percent         = 85;
  u_mem.write_latency            = 20;
  u_mem.read_latency             = 12;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 80;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 80;

  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 70, 64'h00_5100_0200, 16, 32'h0600_0000);
  setup_departing_stream(5, 3, 1, 1'b1, 1'b0, 71, 64'h00_5200_0000, 8, 32'h0600_0000);
  first  = model.streams[0];
  second = model.streams[5];

  // payload burst of packet 3 and descriptor of packet 6 on stream 0, first
  // payload burst of packet 0 and descriptor of packet 5 on stream 5
  u_mem.write_error_once.push_back(first.slot_address(3) + 64 + 700);
  u_mem.write_error_packets[6] = 1'b1;
  u_mem.write_error_once.push_back(second.slot_address(0) + 64);
  u_mem.write_error_packets[(longint'(5) << 32) | 5] = 1'b1;

  for (int t = 0; t < 5; t++) begin
    send(0, 2000);
    send(5, 1500);
  end
  wait_written();
  wait_sent('{0, 5});
  repeat (400) @(posedge clk);

  // The dropped packets never depart and the sequence numbers run on
  check_new_frames(0);
  check_new_frames(1);
  if (model.rewinds.size() != 4)
    tb_fail($sformatf("stimulus: %0d write errors of live packets, expected 4",
                      model.rewinds.size()));
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (stream_frames[0] != int'(model.expected_frames(0)) ||
      stream_frames[5] != int'(model.expected_frames(5)))
    tb_fail($sformatf(
            "streams 0 and 5 sent %0d and %0d frames, expected %0d and %0d",
            stream_frames[0],
            stream_frames[5],
            model.expected_frames(0),
            model.expected_frames(5)
            ));
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(5);
  check_events();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
