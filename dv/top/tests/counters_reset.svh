// ==========================================================================
// counters_reset.svh : counters cleared by an engine reset in mid-traffic
// ==========================================================================

task automatic test_counters_reset();
  int streams[$] = '{0, 1};

  start_test("counters_reset");
  counters_checked               = NumCounters;
  u_mem.read_latency             = 26;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 80;

  // Stream 0 on path 0 (port 0) with k = 4, r = 1, stream 1 IPv6 on path
  // 2 (port 1), both with 2 KB segments. No report comes, so probes are
  // turned off.
  reg_write(RegProbeInterval, 0);
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 1, 0));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 60, 64'h00_7800_0000, 32, 32'h0800_0000);
  setup_departing_stream(1, 2, 1, 1'b1, 1'b0, 61, 64'h00_7900_0000, 32, 32'h0800_0000);

  // A protocol error and a transfer to a disabled stream count too
  send(0, 700, FaultKeepHole, 3);
  send(5, 100);
  fork
    begin
      for (int t = 0; t < 16; t++) begin
        send(0, 1500 + 30 * t);
        if (u_src.aborted || !rst_n) break;
        send(1, 2048);
        if (u_src.aborted || !rst_n) break;
      end
    end
  join_none

  // Reset with frames on the wire of both ports, once some of each have
  // left. The frames up to then are checked first.
  // The source is in a transfer or idle, and the sending thread stops at
  // rst_n, so no first beat waits in the reset for a release that waits
  // for the thread.
  for (int c = 0; c < 200_000; c++) begin
    @(posedge clk);
    #3;
    if (frames_on(
            0
        ) >= 6 && frames_on(
            1
        ) >= 4 && g_sink[0].u_sink.open_frame != null && g_sink[1].u_sink.open_frame != null &&
            !(u_src.sending && !u_src.in_transfer))
      break;
  end
  if (g_sink[0].u_sink.open_frame == null || g_sink[1].u_sink.open_frame == null)
    tb_fail("stimulus: no moment with a frame on the wire of both ports");
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  stat_take_frames();
  if (model.port_stats[0][PortStatFrames] == 0 || model.port_stats[1][PortStatFrames] == 0)
    tb_fail("stimulus: no frame counted before the reset");
  $display("NOTE %s: %0d and %0d frames before the reset", current_test,
           model.port_stats[0][PortStatFrames], model.port_stats[1][PortStatFrames]);
  rst_n = 1'b0;
  wait fork;
  repeat (6) @(posedge clk);

  // The engine runs for two cycles after rst_n falls, and a frame can end
  // whole in them. It is checked against the model before the reset.
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  foreach (stream_frames[s]) begin
    stream_frames[s] = 0;
    parity_frames[s] = 0;
  end
  release_reset();
  stat_restart();

  // Every counter reads zero, the high words too, and a high word read
  // before any low word reads zero
  reg_check(port_stat_reg(0, PortStatBytes) + 4, "high word first after the reset");
  repeat (40) @(posedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  stat_check("after the reset");
  check_guard_counters("after the reset");

  // Only the abort beat of each port counts, with its one byte
  for (int p = 0; p < NumPorts; p++)
    if (model.port_stats[p][PortStatFrames] != 1 || model.port_stats[p][PortStatBytes] != 1 ||
        model.port_stats[p][PortStatAborts] != 1)
      tb_fail($sformatf(
              "port %0d: %0d frames, %0d bytes and %0d aborts entered after the reset, expected 1, 1 and 1",
              p,
              model.port_stats[p][PortStatFrames],
              model.port_stats[p][PortStatBytes],
              model.port_stats[p][PortStatAborts]
              ));

  // Restart with new sessions. The templates kept their contents.
  reg_write(RegProbeInterval, 0);
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 1, 0));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 60, 64'h00_7800_0000, 16, 32'h0800_0000, 7, 1'b0,
                         1'b0, 'hC0);
  setup_departing_stream(1, 2, 1, 1'b1, 1'b0, 61, 64'h00_7900_0000, 16, 32'h0800_0000, 7, 1'b0,
                         1'b0, 'hC1);
  start_checker();
  send(1, 500, FaultDestChange, 3);
  stat_send(streams, 10, '{100, 1}, '{1024, 1024});
  end_parity_test(streams);
  stat_check("after the restart");
  check_guard_counters("after the restart");
  pass_test();
endtask
