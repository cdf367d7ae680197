// ==========================================================================
// depart_reset.svh : reset with frames on the wire, then restart
// ==========================================================================

task automatic test_depart_reset();
  byte_queue_t     beat;
  int unsigned     data;
  bit              error;
  bit              accepted;
  int              report_waits [NumPorts];
  longint unsigned first_cycle;
  longint unsigned accept_cycle;
  int unsigned     first_waits;
  int              frames_before[NumPorts];

  start_test("depart_reset");
  u_mem.aw_ready_percent         = 85;
  u_mem.w_ready_percent          = 90;
  u_mem.ar_ready_percent         = 85;
  u_mem.write_latency            = 40;
  u_mem.read_latency             = 26;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 70;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 70;

  // 8 KB segments, so a frame takes about 300 cycles on each port
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 90, 64'h00_7100_0000, 128, 32'h1000_0000);
  setup_departing_stream(1, 1, 1, 1'b1, 1'b1, 91, 64'h00_7400_0000, 128, 32'h1000_0000);

  fork
    begin
      for (int t = 0; t < 4; t++) begin
        send(0, 20000);
        if (u_src.aborted || !rst_n) break;
        send(1, 20000);
        if (u_src.aborted || !rst_n) break;
      end
    end
  join_none

  // Reset once both ports are inside a frame and at least one frame of
  // each has left. The frames complete so far are checked first.
  // The source is in a transfer or idle, and the sending thread stops at
  // rst_n, so no first beat waits in the reset for a release that waits
  // for the thread.
  for (int c = 0; c < 100_000; c++) begin
    @(posedge clk);
    #3;
    if (frames_on(
            0
        ) >= 1 && frames_on(
            1
        ) >= 1 && g_sink[0].u_sink.open_frame != null && g_sink[1].u_sink.open_frame != null &&
        !(u_src.sending && !u_src.in_transfer))
      break;
  end
  if (g_sink[0].u_sink.open_frame == null || g_sink[1].u_sink.open_frame == null)
    tb_fail("no moment with a frame on the wire of both ports");
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  frames_before[0] = frames_on(0);
  frames_before[1] = frames_on(1);
  rst_n            = 1'b0;
  wait fork;
  repeat (6) @(posedge clk);

  // The engine runs for two cycles after rst_n falls, and a frame can end
  // whole in them. It is checked against the model before the reset.
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  foreach (stream_frames[s]) stream_frames[s] = 0;
  release_reset();

  // An APB read, an ingest beat and a report beat on each port offered in
  // the first cycle after reset
  first_cycle = cycle;
  beat        = random_payload(40);
  fork
    u_apb.access(1'b0, RegId, 0, 4'h0, apb_data, apb_error);
    offer_report_beat(0, 64, report_waits[0]);
    offer_report_beat(1, 64, report_waits[1]);
  join_none
  u_src.offer(3, beat, 1, accepted);
  accept_cycle = u_src.last_accept_cycle;
  wait fork;
  data  = apb_data;
  error = apb_error;
  // Kept to the end, so that the restart is still checked
  if (!accepted || accept_cycle != first_cycle)
    tb_defer("ingest beat not accepted in the first cycle after reset");
  if (report_waits[0] != 0 || report_waits[1] != 0)
    tb_defer($sformatf(
             "report beats offered in the first cycle after reset waited %0d and %0d cycles (-1: not taken in 64)",
             report_waits[0],
             report_waits[1]
             ));
  if (error || data != IdValue)
    tb_defer($sformatf("first APB read after reset: 0x%08h, error %0b", data, error));
  first_waits = u_apb.last_wait_cycles;
  u_src.idle();
  repeat (20) @(posedge clk);
  reg_read(RegId, data);
  if (first_waits != u_apb.last_wait_cycles)
    tb_fail($sformatf(
            "first APB read after reset took %0d wait cycles, a later one %0d",
            first_waits,
            u_apb.last_wait_cycles
            ));

  // The guard ends each open frame with an abort beat, and each port's
  // first beat after reset is the reset abort beat
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned aborts;
    int unsigned bad;
    int unsigned ends;
    aborts = p == 0 ? g_sink[0].u_sink.reset_aborts : g_sink[1].u_sink.reset_aborts;
    bad    = p == 0 ? g_sink[0].u_sink.first_beat_errors : g_sink[1].u_sink.first_beat_errors;
    ends   = p == 0 ? g_sink[0].u_sink.guard_ends : g_sink[1].u_sink.guard_ends;
    if (aborts != 2 || bad != 0 || ends != 1)
      tb_fail($sformatf(
              "egress port %0d: %0d reset abort beats, %0d other first beats, %0d frames ended in reset",
              p, aborts, bad, ends));
  end

  // Restart with new sessions. The templates kept their contents. The
  // responses drained in reset are not stray.
  check_counters();
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 90, 64'h00_7100_0000, 16, 32'h1000_0000, 7, 1'b0,
                         1'b0, 'hB0);
  setup_departing_stream(1, 1, 1, 1'b1, 1'b1, 91, 64'h00_7400_0000, 16, 32'h1000_0000, 7, 1'b0,
                         1'b0, 'hB1);
  for (int t = 0; t < 3; t++) begin
    send(0, 2500);
    send(1, 1800);
  end
  wait_written();
  wait_sent('{0, 1});
  repeat (200) @(posedge clk);

  // frames after the reset start again at sequence 0 and path sequence 0
  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (stream_frames[0] != model.expected_frames(0) || stream_frames[1] != model.expected_frames(1))
    tb_fail("frames missing after the reset");
  $display("NOTE %s: %0d and %0d frames before the reset", current_test, frames_before[0],
           frames_before[1]);
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(1);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
