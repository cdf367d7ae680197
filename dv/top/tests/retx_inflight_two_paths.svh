// ==========================================================================
// retx_inflight_two_paths.svh : reports on a second path, stale ACK points
// ==========================================================================

task automatic test_retx_inflight_two_paths();
  int streams[$] = '{1, 6};
  int crossing;

  start_test("retx_inflight_two_paths");
  u_mem.read_latency = 26;

  // Stream 1 on path 0. Stream 6 keeps path 2 busy on the other port, so
  // the echo of path 2 is always later than any retransmission of stream 1.
  // Every report of stream 1 is copied onto path 2 twice, with path 2's
  // echo when it leaves. The copy 3,000 cycles later carries a stale ACK
  // point and stale loss bits for packets already recovered. The copy 400
  // cycles later arrives after the retransmission that the report asked
  // for has left (report delay 100, latency about 90 cycles) and before
  // the next report of path 0, which stream 1's eight frames take about
  // 590 cycles to prompt. Only path 0 may re-arm the retransmission.
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 14, 64'h00_2400_0000, 8, 32'h0800_0000);
  setup_retx_stream(6, 2, 1, 1'b0, 1'b0, 15, 64'h00_2500_0000, 8, 32'h0800_0000);
  g_sink[0].u_sink.drop_stream    = 1;
  g_sink[0].u_sink.drop_data_seqs = '{5, 6, 30, 31, 32, 90, 140, 141, 200};
  start_retx();
  receiver.report_every = 8;
  receiver.report_timer = 6000;
  report_delay          = 100;
  shadow_path           = 2;
  shadow_delay          = 400;
  shadow_extra          = '{3000};

  send_packets(streams, 240, 512);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);

  // A copy on path 2 must mark a packet whose retransmission departed
  // before the copy arrived, with an echo later than that departure, while
  // no report of path 0 came in between
  crossing = 0;
  foreach (g_sink[0].u_sink.drop_data_seqs[i]) begin
    int unsigned     seq;
    longint unsigned ends[$];
    int              index[$];
    longint unsigned departed;
    longint unsigned arrived;
    int unsigned     departure;
    seq = g_sink[0].u_sink.drop_data_seqs[i];
    marking_reports(1, seq, 2, ends, index);
    first_retx(1, 0, seq, departed, arrived, departure);
    if (departed == 0 || arrived == 0) continue;
    foreach (ends[r]) begin
      int unsigned echo;
      bit          between;
      echo = report_log[index[r]].report.echo;
      if (ends[r] <= departed || echo - departure == 0 || echo - departure >= 32'h8000_0000)
        continue;
      between = 1'b0;
      foreach (report_log[q]) begin
        longint unsigned ended;
        if (report_log[q].report.stream != 1 || report_log[q].report.path != 0) continue;
        ended = report_end(q);
        if (ended > departed && ended < ends[r]) between = 1'b1;
      end
      if (!between) crossing++;
    end
  end
  $display("NOTE %s: %0d loss bits on path 2 for a departed retransmission with a later echo",
           current_test, crossing);
  if (crossing == 0)
    tb_fail("no copy on path 2 marked a departed retransmission with a later echo before path 0 reported");
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
