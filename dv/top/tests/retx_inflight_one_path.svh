// ==========================================================================
// retx_inflight_one_path.svh : repeated loss bits while a resend is in flight
// ==========================================================================

task automatic test_retx_inflight_one_path();
  int streams[$] = '{1};
  int waiting;
  int crossing;

  start_test("retx_inflight_one_path");
  u_mem.read_latency               = 26;
  g_sink[0].u_sink.ready_mode      = ReadyStalls;
  g_sink[0].u_sink.ready_percent   = 95;
  g_sink[0].u_sink.stall_per_mille = 20;
  g_sink[0].u_sink.stall_max       = 300;

  // A report after every frame, 20 cycles after it, so the same loss bit
  // arrives again while its retransmission waits behind a stalled port and
  // before it could have reached the receiver.
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 13, 64'h00_2300_0000, 8, 32'h0800_0000);
  g_sink[0].u_sink.drop_data_seqs = '{3, 10, 11, 12, 40, 41, 77, 150, 151, 152, 153};
  start_retx();
  receiver.report_every = 1;
  receiver.report_timer = 100;
  report_delay          = 20;

  send_packets(streams, 200, 512);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);

  // A loss bit must come back while a retransmission waits to depart, and
  // a report built before the retransmission reached the receiver must
  // arrive after it departed
  waiting  = 0;
  crossing = 0;
  foreach (g_sink[0].u_sink.drop_data_seqs[i]) begin
    int unsigned     seq;
    longint unsigned ends[$];
    int              index[$];
    longint unsigned departed;
    longint unsigned arrived;
    longint unsigned earliest;
    int unsigned     departure;
    seq = g_sink[0].u_sink.drop_data_seqs[i];
    marking_reports(1, seq, -1, ends, index);
    first_retx(1, 0, seq, departed, arrived, departure);
    if (ends.size() == 0 || departed == 0 || departure == 0) continue;
    earliest = ends[0];
    foreach (ends[r]) if (ends[r] < earliest) earliest = ends[r];
    foreach (ends[r]) begin
      longint unsigned built;
      built = report_log[index[r]].due - 64'(report_delay);
      if (ends[r] > earliest + 16 && ends[r] < departed) waiting++;
      if (built < arrived && ends[r] > departed) crossing++;
    end
  end
  $display("NOTE %s: %0d loss bits before a granted retransmission departed, %0d reports crossing one",
           current_test, waiting, crossing);
  if (waiting == 0) tb_fail("no loss bit arrived again before its retransmission departed");
  if (crossing == 0) tb_fail("no report built before a retransmission arrived reached the block after it departed");
  check_retx_counters();
  check_next_seq(1);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
