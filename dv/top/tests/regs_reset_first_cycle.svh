// ==========================================================================
// regs_reset_first_cycle.svh : APB, ingest and report in the first cycle
// ==========================================================================

report_src_frame_t regs_report_entry;
bit                regs_report_first;

// The receiver model reports on its own. Events are left in the queue,
// because an event read cut by the reset would read garbage.
task automatic regs_start_reports();
  model.release_loose = 1'b1;
  receiver            = new(NumStreams, NumPaths);
  reports_automatic   = 1'b1;
  report_delay        = 100;
  report_spacing      = 16;
  report_layout       = -1;
  report_port         = -1;
  last_report_sent    = 0;
  reports_built       = 0;
  shadow_path         = -1;
  shadow_delay        = 0;
  threads_running     = 1'b1;
  receiver.report_every = 2;
  reg_write(RegProbeInterval, 16);
  foreach (last_release_retx[s]) last_release_retx[s] = model.streams[s].first_seq;
  fork
    frame_checker();
    report_scheduler();
  join_none
endtask

// Stream 0 on port 0 (IPv4) and stream 1 on port 1 (IPv6), 512-byte
// segments, each with its own session
task automatic regs_reset_streams(input int round, input bit reports);
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 70, 64'h00_5000_0000, 8, 32'h1000_0000, 7, 1'b1,
                         1'b1, 'h10 + 4 * round, 1'b0);
  setup_departing_stream(1, 1, 1, 1'b1, 1'b0, 71, 64'h00_5400_0000, 8, 32'h1000_0000, 7, 1'b1,
                         1'b1, 'h11 + 4 * round, 1'b0);
  if (reports) begin
    reg_write(path_reg(0, PathRetxFraction), 32'h0000_8000);
    reg_write(path_reg(1, PathRetxFraction), 32'h0000_8000);
  end
  set_enable(0, 1'b1);
  set_enable(1, 1'b1);
endtask

// One reset in mid-traffic: rst_n alone, or por_n with the neighbours
task automatic regs_reset_round(input int round, input bit power_on);
  string           name;
  bit              found;
  bit              report_open [NumPorts];
  bit              accepted;
  bit              error;
  int unsigned     unused;
  int unsigned     first_waits;
  int unsigned     old_session;
  int unsigned     expected;
  longint unsigned first_cycle;
  longint unsigned accept_cycle;
  int unsigned     frames_before [NumPorts];
  byte_queue_t     beat;
  byte_queue_t     frame;
  report_t         report;

  name = power_on ? "por_n" : "rst_n";

  // a quiet reset ends the previous round, so the rings start empty
  if (round != 0) begin
    reset_dut();
    foreach (stream_frames[s]) stream_frames[s] = 0;
  end
  regs_reset_streams(2 * round, 1'b1);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 30;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 30;
  g_report[0].u_report.gap_percent = 30;
  g_report[1].u_report.gap_percent = 30;
  regs_start_reports();

  // ------------------------------------------------------------------------
  // Traffic with reports
  // ------------------------------------------------------------------------

  regs_traffic_stop = 1'b0;
  fork
    begin
      for (int i = 0; i < 400 && !regs_traffic_stop; i++) begin
        for (int s = 0; s < 2 && !regs_traffic_stop; s++) begin
          while (!regs_traffic_stop &&
                 int'(model.allocated_packets(s)) - stream_frames[s] >= 12)
            @(posedge clk);
          if (!regs_traffic_stop) send(s, 700);
        end
      end
    end
  join_none

  frames_before[0] = frames_on(0);
  frames_before[1] = frames_on(1);
  for (int c = 0; c < 200_000; c++) begin
    @(posedge clk);
    if (reports_built >= 8 && frames_on(0) >= frames_before[0] + 20 &&
        frames_on(1) >= frames_before[1] + 20)
      break;
  end
  if (reports_built < 8) tb_fail($sformatf("%s round: %0d reports built", name, reports_built));

  // A moment with ingest, a frame and reads in flight. For rst_n a report
  // is half taken as well. For por_n the report ports must be idle,
  // because the report source cannot abandon a frame at a power-on reset.
  found = 1'b0;
  foreach (report_open[p]) report_open[p] = 1'b0;
  for (int c = 0; c < 200_000 && !found; c++) begin
    bit reports_idle;
    bit report_cut;
    @(posedge clk);
    for (int p = 0; p < NumPorts; p++)
      if (s_report_tvalid[p] && s_report_tready[p]) report_open[p] = !s_report_tlast[p];
    #3;
    reports_idle = g_report[0].u_report.idle() && g_report[1].u_report.idle() &&
        !s_report_tvalid[0] && !s_report_tvalid[1];
    report_cut = (report_open[0] || report_open[1]) &&
        g_report[0].u_report.pending.size() == 0 && g_report[1].u_report.pending.size() == 0;
    found = u_src.in_transfer && !u_src.cut && u_mem.r_queue.size() != 0 &&
        (g_sink[0].u_sink.in_frame || g_sink[1].u_sink.in_frame) &&
        (power_on ? reports_idle : report_cut);
  end
  if (!found) tb_fail($sformatf("%s round: no moment with ingest, frames, reads and reports busy", name));

  // ------------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------------

  regs_traffic_stop = 1'b1;
  reports_automatic = 1'b0;
  report_waiting.delete();
  threads_running = 1'b0;
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  old_session = model.streams[0].session;
  if (power_on) por_n = 1'b0;
  else rst_n = 1'b0;
  repeat (8) @(posedge clk);

  // An access while the engine is in reset is refused at once and changes nothing
  if (!power_on) begin
    u_apb.access(1'b1, RegPacerLead, 32'd99, 4'hF, unused, error);
    if (!error || u_apb.last_wait_cycles != 0)
      regs_mismatch($sformatf("write in engine reset completed with PSLVERR %0b after %0d wait states",
                              error, u_apb.last_wait_cycles));
  end

  // the guard ends the cut ingest and report transfers
  for (int c = 0; c < 2000; c++) begin
    if (!u_src.cut && g_report[0].u_report.idle() && g_report[1].u_report.idle()) break;
    @(posedge clk);
  end
  wait fork;
  receiver = null;
  model.release_loose = 1'b0;
  foreach (stream_frames[s]) stream_frames[s] = 0;
  foreach (retx_frames[s]) retx_frames[s].delete();
  foreach (delivered[s]) delivered[s].delete();
  g_sink[0].u_sink.drop_mode = DropNone;
  g_sink[1].u_sink.drop_mode = DropNone;
  g_report[0].u_report.gap_percent = 0;
  g_report[1].u_report.gap_percent = 0;
  release_reset();

  // ------------------------------------------------------------------------
  // First cycle: APB write, ingest beat and report beat
  // ------------------------------------------------------------------------

  // The report names stream 0 with its old session. Every stream is
  // disabled after the reset, so it goes to software queue 0.
  first_cycle    = cycle;
  beat           = random_payload(40);
  report         = '{default: 0};
  report.session = old_session;
  report.stream  = 0;
  report.path    = 0;
  report_frame(1'b0, 1'b0, model.report_port, report, frame);
  regs_report_entry.bytes      = frame;
  regs_report_entry.error      = 1'b0;
  regs_report_entry.report     = 1'b0;
  regs_report_entry.tag        = 0;
  regs_report_entry.last_cycle = 0;
  regs_report_first            = 1'b0;
  fork
    u_apb.access(1'b1, RegGroupTimeout, 32'h55, 4'hF, apb_data, apb_error);
    g_report[0].u_report.send_now(regs_report_entry);
    begin
      // just before the edge that ends the first cycle
      #13.0;
      regs_report_first = s_report_tvalid[0] && s_report_tready[0];
    end
  join_none
  u_src.offer(0, beat, 64, accepted);
  accept_cycle = u_src.last_accept_cycle;
  u_src.idle();
  wait fork;
  first_waits = u_apb.last_wait_cycles;
  if (apb_error) regs_mismatch($sformatf("%s round: first APB write got PSLVERR", name));
  if (regs_report_entry.last_cycle == 0)
    regs_mismatch($sformatf("%s round: report of the first cycle not sent", name));
  if (!accepted) regs_mismatch($sformatf("%s round: ingest beat not taken in 64 cycles", name));
  else if (accept_cycle != first_cycle)
    regs_mismatch($sformatf("%s round: ingest beat taken %0d cycles after the first", name,
                            accept_cycle - first_cycle));
  if (!regs_report_first)
    regs_mismatch($sformatf("%s round: first report beat not taken in the first cycle", name));
  model.group_timeout = 32'h55;
  model.swq_offer(0, frame, 1'b0);

  // ------------------------------------------------------------------------
  // What the first cycle left
  // ------------------------------------------------------------------------

  repeat (40) @(posedge clk);
  reg_check(RegGroupTimeout, "after the write in the first cycle");
  reg_write(RegGroupTimeout, 32'h55);
  if (first_waits > u_apb.last_wait_cycles)
    regs_mismatch($sformatf("%s round: first APB write took %0d wait cycles, a later one %0d",
                            name, first_waits, u_apb.last_wait_cycles));
  reg_check(RegPacerLead, "after a write in reset");
  reg_check(RegSwqStatus0, "with the report of a disabled stream");
  reg_check(RegSwqStatus1, "after the reset");
  for (int unsigned w = 0; w < (frame.size() + 3) / 4; w++)
    reg_check(SwqDataBase + 4 * w, "report of a disabled stream");
  regs_expect(RegCountBase + 4 * 26, 1, '1, $sformatf("%s round: REPORTS_REJECTED_0", name));
  regs_expect(RegCountBase + 4 * 27, 0, '1, $sformatf("%s round: REPORTS_REJECTED_1", name));
  regs_expect(RegEventStatus, 0, '1, $sformatf("%s round: EVENT_STATUS", name));
  regs_int_expected = RegsIntSwq0;
  regs_check_int(RegsIntSwq0, $sformatf("in the %s round with a frame in software queue 0", name));
  regs_check_counters($sformatf("after the %s reset", name));
  for (int s = 0; s < NumStreams; s++)
    for (int c = 0; c < RegsStreamStats; c++)
      regs_expect_stat(regs_stream_stat(s, c), 0,
                       $sformatf("%s round: stream %0d counter %0d after the reset", name, s, c));
  for (int p = 0; p < NumPaths; p++)
    for (int c = 0; c < RegsPathStats; c++)
      regs_expect_stat(regs_path_stat(p, c), 0,
                       $sformatf("%s round: path %0d counter %0d after the reset", name, p, c));
  for (int n = 0; n < NumPorts; n++)
    for (int c = 0; c < RegsPortStats; c++)
      regs_expect_stat(regs_port_stat(n, c), 1,
                       $sformatf("%s round: port %0d counter %0d after the reset abort beat", name,
                                 n, c));
  swq_read_pop(0);

  // ------------------------------------------------------------------------
  // Streams set up again
  // ------------------------------------------------------------------------

  reg_write(RegProbeInterval, 0);
  regs_reset_streams(2 * round + 1, 1'b0);
  for (int t = 0; t < 6; t++) begin
    send(0, 700);
    send(1, 1100);
  end
  wait_written();
  wait_sent('{0, 1});
  repeat (300) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  expected = model.expected_frames(0) + model.expected_frames(1);
  if (stream_frames[0] + stream_frames[1] != int'(expected))
    regs_mismatch($sformatf("%s round: %0d frames after the reset, expected %0d", name,
                            stream_frames[0] + stream_frames[1], expected));
  if (aborted_frames.size() != 0)
    regs_mismatch($sformatf("%s round: %0d frames aborted", name, aborted_frames.size()));
  regs_check_counters($sformatf("after the restart from %s", name));
  check_stream_pointers(0);
  check_stream_pointers(1);
  repeat (40) @(posedge clk);
  regs_expect_stat(regs_stream_stat(0, RegsStatSent), 64'(model.expected_frames(0)),
                   $sformatf("%s round: PACKETS_SENT of stream 0", name));
  regs_expect_stat(regs_stream_stat(1, RegsStatIngested), 64'(model.expected_frames(1)),
                   $sformatf("%s round: PACKETS_INGESTED of stream 1", name));
endtask

task automatic test_regs_reset_first_cycle();
  start_test("regs_reset_first_cycle");
  regs_begin();
  u_mem.read_latency = 26;
  regs_reset_round(0, 1'b0);
  regs_reset_round(1, 1'b1);
  check_pcap(0);
  check_pcap(1);
  regs_verdict();
  pass_test();
endtask
