// ==========================================================================
// depart_basic.svh : paced streams, frames checked byte for byte
// ==========================================================================

task automatic test_depart_basic();
  int lengths[$] = '{1, 64, 65, 1024, 1500, 3000, 8292, 777};

  start_test("depart_basic");
  u_mem.aw_ready_percent         = 80;
  u_mem.w_ready_percent          = 80;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 10;
  u_mem.read_latency             = 8;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 70;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 90;

  // 8 bytes per cycle on path 0 (port 0) and 6 on path 3 (port 1), IPv4
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 3, 64'h00_0D00_0040, 16, 32'h0800_0000);
  setup_departing_stream(5, 3, 1, 1'b0, 1'b0, 200, 64'h00_0D80_0000, 8, 32'h0600_0000);

  foreach (lengths[i]) begin
    send(0, lengths[i]);
    send(5, lengths[lengths.size()-1-i]);
  end
  wait_written();
  wait_sent('{0, 5});
  repeat (200) @(posedge clk);

  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (stream_frames[0] != model.expected_frames(0) || stream_frames[5] != model.expected_frames(5))
    tb_fail($sformatf(
            "frames sent %0d and %0d, expected %0d and %0d",
            stream_frames[0],
            stream_frames[5],
            model.expected_frames(
                0
            ),
            model.expected_frames(
                5
            )
            ));
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(5);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
