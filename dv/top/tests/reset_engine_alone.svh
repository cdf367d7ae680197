// ==========================================================================
// reset_engine_alone.svh : engine reset while the neighbours run on
// ==========================================================================

task automatic test_reset_engine_alone();
  byte_queue_t     beat;
  int unsigned     data;
  bit              error;
  bit              accepted;
  bit              found;
  int              waits;
  int              report_waits [NumPorts];
  longint unsigned first_cycle;
  longint unsigned accept_cycle;
  int unsigned     expected;
  int unsigned     reads_open;

  start_test("reset_engine_alone");
  u_mem.aw_ready_percent         = 80;
  u_mem.w_ready_percent          = 40;
  u_mem.ar_ready_percent         = 85;
  u_mem.write_latency            = 60;
  u_mem.read_latency             = 80;
  u_mem.reorder                  = 1'b1;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 70;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 70;

  // 2 KB segments on one stream per port
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 92, 64'h00_7800_0000, 32, 32'h1000_0000);
  setup_departing_stream(1, 1, 1, 1'b1, 1'b0, 93, 64'h00_7C00_0000, 32, 32'h1000_0000);

  fork
    begin
      for (int t = 0; t < 200; t++) begin
        send(0, 3000);
        if (u_src.aborted || !rst_n) break;
        send(1, 3000);
        if (u_src.aborted || !rst_n) break;
      end
    end
  join_none

  // Wait for a write burst half sent, reads outstanding, a frame open on
  // each port and an ingest transfer in progress. Then WREADY and both
  // TREADY are held low until a W beat and a beat of each frame have
  // waited over an edge, and the reset comes while they wait.
  found = 1'b0;
  for (int c = 0; c < 200_000 && !found; c++) begin
    @(posedge clk);
    #3;
    found = u_src.in_transfer && !u_src.cut && u_mem.aw_queue.size() != 0 &&
        u_mem.w_queue.size() != 0 && u_mem.w_queue.size() <= int'(u_mem.aw_queue[0].len) &&
        u_mem.r_queue.size() != 0 && g_sink[0].u_sink.in_frame && g_sink[1].u_sink.in_frame;
    if (found) begin
      u_mem.w_ready_percent = 0;
      for (int p = 0; p < NumPorts; p++) hold_egress(p, 1'b1);
      waits = 0;
      for (int w = 0; w < 16 && waits < 2; w++) begin
        @(posedge clk);
        #3;
        if (m_axi_wvalid && !m_axi_wready && m_egress_tvalid == 2'b11 && m_egress_tready == 2'b00)
          waits++;
        else waits = 0;
      end
      found = waits == 2 && u_src.in_transfer && !u_src.cut && u_mem.r_queue.size() != 0;
      if (!found) begin
        u_mem.w_ready_percent = 40;
        for (int p = 0; p < NumPorts; p++) hold_egress(p, 1'b0);
      end
    end
  end
  if (!found)
    tb_fail("no moment with a W beat and a beat of each frame waiting, reads out and ingest busy");
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  reads_open = u_mem.r_queue.size();
  stall_reset(8);
  u_mem.w_ready_percent = 40;
  for (int p = 0; p < NumPorts; p++) hold_egress(p, 1'b0);
  wait_stalled_taken();
  wait fork;
  foreach (stream_frames[s]) stream_frames[s] = 0;
  release_reset();

  // An APB read, an ingest beat and a report beat on each port in the
  // first cycle after the engine leaves reset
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
  u_src.idle();
  if (!accepted || accept_cycle != first_cycle)
    tb_defer("ingest beat not accepted in the first cycle after the engine reset");
  if (report_waits[0] != 0 || report_waits[1] != 0)
    tb_defer($sformatf(
             "report beats offered in the first cycle after reset waited %0d and %0d cycles (-1: not taken in 64)",
             report_waits[0],
             report_waits[1]
             ));
  if (error || data != IdValue)
    tb_defer($sformatf("first APB read after reset: 0x%08h, error %0b", data, error));

  // What the guard owed
  if (u_mem.guard_errors != 0)
    tb_defer($sformatf("%0d AXI errors in engine reset, first: %s", u_mem.guard_errors,
                       u_mem.guard_first_error));
  if (u_mem.guard_w_beats == 0) tb_defer("no write beat completed in reset");
  if (u_mem.guard_w_held_beats != 1 || g_sink[0].u_sink.held_beats != 1 ||
      g_sink[1].u_sink.held_beats != 1)
    tb_defer($sformatf(
             "%0d W beats and %0d and %0d egress beats taken as held in reset, expected 1 each",
             u_mem.guard_w_held_beats, g_sink[0].u_sink.held_beats, g_sink[1].u_sink.held_beats));
  if (u_mem.guard_r_drained == 0) tb_defer("no read beat drained in reset");
  if (u_src.cut_transfers != 1)
    tb_defer($sformatf("%0d ingest transfers cut, expected 1", u_src.cut_transfers));
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned aborts;
    int unsigned bad;
    int unsigned ends;
    aborts = p == 0 ? g_sink[0].u_sink.reset_aborts : g_sink[1].u_sink.reset_aborts;
    bad    = p == 0 ? g_sink[0].u_sink.first_beat_errors : g_sink[1].u_sink.first_beat_errors;
    ends   = p == 0 ? g_sink[0].u_sink.guard_ends : g_sink[1].u_sink.guard_ends;
    if (aborts != 2 || bad != 0 || ends != 1)
      tb_defer($sformatf(
               "egress port %0d: %0d reset abort beats, %0d other first beats, %0d frames ended in reset",
               p, aborts, bad, ends));
  end
  $display("NOTE %s: %0d write bursts and %0d beats finished in reset, %0d read bursts open drained as %0d beats, %0d write responses drained",
           current_test, u_mem.guard_bursts, u_mem.guard_w_beats, reads_open,
           u_mem.guard_r_drained, u_mem.guard_b_drained);
  check_guard_counters("after the reset");

  // Restart with new sessions. Every frame must be exact, so data shifted
  // by a stray beat or stale read data would show.
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 92, 64'h00_7800_0000, 32, 32'h1000_0000, 7, 1'b0,
                         1'b0, 'hC0);
  setup_departing_stream(1, 1, 1, 1'b1, 1'b0, 93, 64'h00_7C00_0000, 32, 32'h1000_0000, 7, 1'b0,
                         1'b0, 'hC1);
  for (int t = 0; t < 4; t++) begin
    send(0, 2500);
    send(1, 1800);
  end
  wait_written();
  expected = model.expected_frames(0) + model.expected_frames(1);
  for (int c = 0; c < 3000 && stream_frames[0] + stream_frames[1] < expected; c++) begin
    repeat (100) @(posedge clk);
    #3;
    drain_monitors();
    check_new_frames(0);
    check_new_frames(1);
  end
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (stream_frames[0] != model.expected_frames(0) || stream_frames[1] != model.expected_frames(1))
    tb_fail($sformatf(
            "streams 0 and 1 sent %0d and %0d frames after the reset, expected %0d and %0d",
            stream_frames[0],
            stream_frames[1],
            model.expected_frames(0),
            model.expected_frames(1)
            ));
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(1);
  check_pcap(0);
  check_pcap(1);
  check_guard_counters("after the restart");
  pass_test();
endtask
