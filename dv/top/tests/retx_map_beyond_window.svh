// ==========================================================================
// retx_map_beyond_window.svh : loss bits at and beyond the window's end
// ==========================================================================

// Stream 0 sends 1,200 packets into a 2,048-slot ring with no report, so
// its ACK point and window base stay at 0 while every packet is retained.
// One report based at 1,000, above the ACK point, marks 1,020 and 1,023
// inside the window and 1,024, 1,025, 1,100 and 1,155 at and beyond its
// end. A second report based at 1,024 marks all 256 bits. Only 1,020 and
// 1,023 may be resent before the receiver's own reports start.
task automatic test_retx_map_beyond_window();
  int          streams[$] = '{0};
  int unsigned in_window[$] = '{1020, 1023};
  int unsigned past_window[$] = '{1024, 1025, 1100, 1155};
  int unsigned seen[$];
  report_t     report;
  int          index[2];

  start_test("retx_map_beyond_window");
  u_mem.read_latency = 26;

  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 40, 64'h00_5000_0000, 4, 32'h1000_0000, 11, 1'b1);
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = {in_window, past_window};
  start_retx(0);
  reports_automatic = 1'b0;
  send_packets(streams, 1200, 256, 64);
  wait_written();
  for (int c = 0; c < 200_000 && stream_frames[0] < 1200; c++) @(posedge clk);
  if (stream_frames[0] != 1200) tb_fail($sformatf("%0d of 1,200 frames sent", stream_frames[0]));
  repeat (200) @(posedge clk);

  report         = '{default: 0};
  report.session = model.streams[0].session;
  report.stream  = 0;
  report.path    = 0;
  report.ack     = 0;
  report.base    = 1000;
  report.echo    = receiver.paths[0].echo;
  foreach (in_window[i]) report.map[in_window[i]-1000] = 1'b1;
  foreach (past_window[i]) report.map[past_window[i]-1000] = 1'b1;
  index[0]    = queue_report(0, report, 0, cycle);
  report.base = 1024;
  report.map  = '1;
  index[1]    = queue_report(1, report, 3, cycle + 100);
  for (int c = 0; c < 2000 && (report_end(index[0]) == 0 || report_end(index[1]) == 0); c++)
    @(posedge clk);
  if (report_end(index[0]) == 0 || report_end(index[1]) == 0) tb_fail("reports not sent");
  repeat (3000) @(posedge clk);

  foreach (retx_frames[0][i]) seen.push_back(retx_frames[0][i].seq);
  $display("NOTE %s: window base 0, retransmissions %p after the reports", current_test, seen);
  if (seen.size() != in_window.size()) tb_fail($sformatf("%0d retransmissions, expected %0d",
                                                       seen.size(), in_window.size()));
  foreach (seen[i])
    if (seen[i] != in_window[0] && seen[i] != in_window[1])
      tb_fail($sformatf("seq %0d resent for a loss bit at or beyond the window's end", seen[i]));

  // the receiver's own reports recover the rest
  reports_automatic = 1'b1;
  reg_write(RegProbeInterval, 16);
  end_retx_test(streams);
endtask
