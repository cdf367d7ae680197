// ==========================================================================
// twopath_retx_path_a.svh : retransmissions and probes of a two-path stream
// ==========================================================================

task automatic test_twopath_retx_path_a();
  int          streams[$] = '{0};
  int          paths  [$] = '{};
  int unsigned retransmissions;
  int unsigned probes;
  int unsigned on_b;

  start_test("twopath_retx_path_a");
  u_mem.read_latency = 26;

  // Stream 0 at 8 bytes per cycle over paths 0 (port 0) and 1 (port 1) at
  // 6 each. Both ports lose 3% of frames, and the last data frame is lost
  // so that only a probe can show it.
  setup_two_path_stream(0, 0, 0, 1, 1, 36, 64'h00_4600_0000, 8, 32'h0800_0000, 32'h0600_0000,
                        32'h0600_0000, 32768);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 30;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 30;
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[1].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = '{159};
  g_sink[1].u_sink.drop_data_seqs = '{159};
  rate_sync_paths();
  rate_start(16);
  reports_automatic = 1'b1;

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 160;
  rate_traffic_shortest = 512;
  rate_traffic_longest  = 512;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none
  while (!rate_traffic_done) @(posedge clk);
  rate_settle(streams, paths);

  retransmissions = 0;
  probes          = 0;
  on_b            = 0;
  foreach (u_path_mon.departures[i]) begin
    jsn_tlm_rate_pkg::path_departure_t entry;
    entry = u_path_mon.departures[i];
    if (entry.stream != 0 || entry.frame_type != TypeData) continue;
    if ((entry.flags & FlagRetx) != 0) retransmissions++;
    if ((entry.flags & FlagProbe) != 0) probes++;
    if ((entry.flags & FlagRetx) == 0 && (entry.flags & FlagProbe) == 0) begin
      if (entry.path == 1) on_b++;
      continue;
    end
    if (entry.path != 0 || entry.port != 0)
      tb_fail($sformatf("%s of seq %0d left on path %0d, port %0d at cycle %0d",
                        (entry.flags & FlagProbe) != 0 ? "probe" : "retransmission", entry.seq,
                        entry.path, entry.port, entry.cycle));
  end
  $display("NOTE %s: %0d retransmissions and %0d probes on path 0, %0d data frames on path 1",
           current_test, retransmissions, probes, on_b);
  if (retransmissions == 0 || probes == 0 || on_b == 0)
    tb_fail("stimulus: no retransmission, probe or path B frame");

  rate_close(streams, paths);
endtask
