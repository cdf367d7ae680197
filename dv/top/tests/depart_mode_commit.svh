// ==========================================================================
// depart_mode_commit.svh : IP version and template changed in mid-traffic
// ==========================================================================

task automatic test_depart_mode_commit();
  byte unsigned    entry            [TemplateBytes];
  int unsigned     old_mode;
  int unsigned     new_mode;
  longint unsigned commit_start;
  longint unsigned commit_end;
  int              started_before;
  int              first_read_after;

  start_test("depart_mode_commit");
  u_mem.aw_ready_percent         = 85;
  u_mem.w_ready_percent          = 90;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 12;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 85;

  // IPv4 on template 80, then IPv6 with 802.1Q on template 81, same path.
  // The new template is prepared in an unused entry before the commit.
  setup_departing_stream(1, 2, 0, 1'b0, 1'b0, 80, 64'h00_6100_0000, 8, 32'h0400_0000);
  old_mode = model.streams[1].mode_active;
  new_mode = make_mode(1'b1, 1'b1, 81, 2);
  make_template(1'b1, 1'b1, 1, entry);
  write_template(81, entry);
  mode_queue[1] = '{old_mode, new_mode};

  source_done   = 1'b0;
  fork
    begin
      for (int t = 0; t < 30; t++) send(1, 512);
      source_done = 1'b1;
    end
  join_none

  // commit after about ten departures
  wait_frames(0, 10);
  reg_write(stream_reg(1, StreamMode), new_mode);
  commit_start = cycle;
  reg_write(stream_reg(1, StreamCtrl), (32'h00A1 << 8) | CtrlEnable | CtrlCommit);
  commit_end = cycle;
  wait (source_done);
  wait_written();
  wait_sent('{1});
  repeat (200) @(posedge clk);
  reg_check(stream_reg(1, StreamModeActive), "after the commit");

  check_new_frames(0);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (!mode_switch.exists(1)) tb_fail("every frame left in the old mode");
  if (mode_switch[1] == 0) tb_fail("every frame left in the new mode");

  // Frames already on the wire when the commit began used the old mode.
  // Frames whose descriptor read began after it completed use the new one.
  started_before   = 0;
  first_read_after = departures[1].size();
  foreach (departures[1][i]) begin
    if (departures[1][i].start < commit_start) started_before++;
    foreach (u_mem.read_log[r]) begin
      if (longint'(u_mem.read_log[r].addr) == departures[1][i].slot_addr) begin
        if (u_mem.read_log[r].cycle > commit_end && i < first_read_after) first_read_after = i;
        break;
      end
    end
  end
  if (mode_switch[1] < started_before || mode_switch[1] > first_read_after)
    tb_fail($sformatf(
            "mode changed at frame %0d, %0d frames had started before the commit and frame %0d was read after it",
            mode_switch[1],
            started_before,
            first_read_after
            ));
  $display("NOTE %s: mode changed at frame %0d of %0d (%0d started before the commit)",
           current_test, mode_switch[1], stream_frames[1], started_before);
  check_counters();
  check_stream_pointers(1);
  check_pcap(0);
  pass_test();
endtask
