// ==========================================================================
// write_error_bursts.svh : write error bursts and random write errors
// ==========================================================================

// The failing streams first lose the descriptor bursts of packets 6, 10,
// 14, 18 and 22, each passed by a departure before the next fails. Every
// stream loses the first transmission of sequence number 2, and reports
// come late enough that it is asked for after the last of these errors,
// while every packet from it up is still retained and not acknowledged.
// Once the ACK point has passed them, each failing stream gets 16 packets
// back to back, of which 42, 44, 46, 48 and 50 fail, so five dropped runs
// are unsent at once behind waiting packets. The other streams keep their
// pace and carry the commit bound.
int fault_clean  [$];
int fault_failing[$];

task automatic write_error_bursts(input int failing);
  int          streams[$];
  int          active;
  int          gap;
  int unsigned failed_packets[$] = '{6, 10, 14, 18, 22, 42, 44, 46, 48, 50};

  active = NumStreams == 8 ? 8 : 2 * failing;
  if (active > NumStreams) active = NumStreams;
  gap = active * 14 > 200 ? active * 14 : 200;
  start_test($sformatf("write_error_bursts_%0d", failing));
  if (failing >= active) tb_fail("no stream without write errors to check");
  u_mem.read_latency = 26;

  setup_fault_streams(active, gap, 7, streams);
  fault_clean.delete();
  fault_failing.delete();
  for (int s = 0; s < active; s++) begin
    if (s >= failing) begin
      fault_clean.push_back(s);
      continue;
    end
    fault_failing.push_back(s);
    foreach (failed_packets[i])
      u_mem.write_error_packets[(longint'(s) << 32) | longint'(failed_packets[i])] = 1'b1;
  end
  g_sink[0].u_sink.drop_data_seqs = '{2};
  g_sink[1].u_sink.drop_data_seqs = '{2};

  start_fault_threads();
  report_delay = 26 * gap + 1000;
  bound_reset(fault_clean);
  $display("NOTE %s: %0d streams, %0d with write errors, a frame every %0d cycles, reports %0d cycles late",
           current_test, active, failing, gap, report_delay);

  // paced, with the single errors
  send_sendable(streams, 36, 256, 2);
  for (int c = 0; c < 200_000; c++) begin
    bit acked;
    @(negedge clk);
    acked = 1'b1;
    foreach (fault_failing[i])
      if (serial_diff(receiver.streams[fault_failing[i]].ack, 30) < 0) acked = 1'b0;
    if (acked) break;
  end
  repeat (report_delay + 1000) @(posedge clk);

  // bursts on the failing streams, then paced traffic that must commit
  for (int i = 0; i < 16; i++) foreach (fault_failing[j]) send(fault_failing[j], 256);
  send_sendable(fault_clean, 16, 256, 2);
  write_error_end(streams, 400_000);
endtask

// One percent of the write bursts of streams 0 to 3 fail at random, and
// both sinks lose 2% of frames. Streams 4 to 7 have no write errors and
// their commit waits are bounded.
task automatic test_write_error_random();
  int    streams[$];
  int    total;
  int    gap;

  start_test("write_error_random");
  if (!$value$plusargs("PACKETS=%d", total)) total = 20_000;
  gap = 200;
  u_mem.read_latency            = 26;
  u_mem.write_error_per_mille   = 10;
  u_mem.write_error_low         = FaultRingBase;
  u_mem.write_error_high        = FaultRingBase + 4 * FaultRingSpacing;
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 20;

  setup_fault_streams(8, gap, 8, streams);
  start_fault_threads();
  report_delay = 3000;
  bound_reset('{4, 5, 6, 7});

  send_sendable(streams, (total + 7) / 8, 256, 2);
  write_error_end(streams, 400_000);
endtask

// Common end: every sequence number delivered or reported once, then the
// commit bound, the retention rule and the drop events
task automatic write_error_end(input int streams[$], input int limit);
  string problem;
  string text;
  wait_written();
  wait_settled(streams, limit);
  finish_retx(streams, 1'b1);
  bound_scan();
  $display("NOTE %s: %0d departures of streams without write errors, worst commit wait %0.0f cycles, worst %0.0f cycles against the bound",
           current_test, bound_packets, bound_worst_wait, bound_worst);
  early_release_check(streams, problem);
  text = "";
  if (bound_violations != 0)
    text = $sformatf("%0d commit waits beyond the bound, first: %s", bound_violations, bound_first);
  if (problem != "") text = text == "" ? problem : {text, "; ", problem};
  if (text != "") tb_fail(text);
  check_write_drop_events();
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
