// ==========================================================================
// write_error_bursts.svh : write error bursts and random write errors
// ==========================================================================

// The failing streams first lose the descriptor bursts of slots 6, 10, 14,
// 18 and 22, once each, while they are paced, so each error falls on a
// live packet, sets the head back and the next packet takes the slot.
// Every stream loses the first transmission of sequence number 2, and
// reports come late enough that it is asked for after these errors, while
// every packet from it up is still retained. Once the ACK point has passed
// them, each failing stream gets 16 packets back to back whose first
// descriptor writes to slots 33, 35, 37, 39 and 41 fail, so later errors
// may fall on packets already being discarded. The other streams keep
// their pace and carry the commit bound.
int fault_clean  [$];
int fault_failing[$];

task automatic write_error_bursts(input int failing);
  int          streams[$];
  int          active;
  int          gap;
  int unsigned failed_slots[$] = '{6, 10, 14, 18, 22, 33, 35, 37, 39, 41};
  string       drops;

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
    foreach (failed_slots[i])
      u_mem.write_error_once.push_back(model.streams[s].slot_address(64'(failed_slots[i])));
  end
  g_sink[0].u_sink.drop_data_seqs = '{2};
  g_sink[1].u_sink.drop_data_seqs = '{2};

  start_fault_threads();
  report_delay = 26 * gap + 1000;
  bound_reset(fault_clean);
  retention_streams = streams;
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
  write_error_end(streams, 400_000, drops);

  // Every failing stream had its five paced errors and at least one in the
  // burst, and none stopped
  foreach (fault_failing[i]) begin
    int live;
    live = 0;
    foreach (model.rewinds[j]) begin
      if (model.rewinds[j].stream != fault_failing[i]) continue;
      live++;
      if (model.rewinds[j].kind != EventDropWrite)
        tb_fail($sformatf("stimulus: stream %0d stopped at packet %0d", fault_failing[i],
                          model.rewinds[j].number));
    end
    if (live < 6)
      tb_fail($sformatf("stimulus: stream %0d had %0d write errors of live packets, expected at least 6",
                        fault_failing[i], live));
  end
  if (drops != "") tb_fail({"statistics:", drops});
  pass_test();
endtask

// One percent of the write bursts of streams 0 to 3 fail at random, and
// both sinks lose 2% of frames. Streams 4 to 7 have no write errors and
// their commit waits are bounded. A second failure of a rewound slot would
// stop its stream, so a stream gets no random error from its failure until
// a packet commits in the failed slot.
task automatic test_write_error_random();
  int    streams[$];
  int    total;
  int    gap;
  string drops;

  start_test("write_error_random");
  if (!$value$plusargs("PACKETS=%d", total)) total = 20_000;
  gap = 200;
  u_mem.read_latency            = 26;
  u_mem.write_error_per_mille   = 10;
  u_mem.write_error_low         = FaultRingBase;
  u_mem.write_error_high        = FaultRingBase + 4 * FaultRingSpacing;
  u_mem.write_error_ring_bytes  = FaultRingSpacing;
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 20;

  setup_fault_streams(8, gap, 8, streams);
  start_fault_threads();
  report_delay = 3000;
  bound_reset('{4, 5, 6, 7});
  retention_streams = streams;
  fork
    random_error_guard();
  join_none

  send_sendable(streams, (total + 7) / 8, 256, 2);
  write_error_end(streams, 400_000, drops);
  foreach (model.rewinds[i])
    if (model.rewinds[i].kind != EventDropWrite)
      tb_fail($sformatf("stimulus: stream %0d stopped at packet %0d", model.rewinds[i].stream,
                        model.rewinds[i].number));
  if (model.rewinds.size() < 40)
    tb_fail($sformatf("stimulus: %0d write errors of live packets, expected at least 40",
                      model.rewinds.size()));
  if (drops != "") tb_fail({"statistics:", drops});
  pass_test();
endtask

task automatic random_error_guard();
  while (threads_running) begin
    @(negedge clk);
    for (int s = 0; s < 4; s++) begin
      if (model.streams[s].watching) u_mem.write_error_quiet[64'(s)] = 1'b1;
      else if (u_mem.write_error_quiet.exists(64'(s))) u_mem.write_error_quiet.delete(64'(s));
    end
  end
endtask

// Common end: every sequence number delivered or reported once, then the
// commit bound, the retention rule and the drop events
task automatic write_error_end(input int streams[$], input int limit, output string drops);
  string problem;
  string text;
  wait_written();
  wait_settled(streams, limit);
  finish_retx(streams, 1'b1);
  bound_scan();
  $display("NOTE %s: %0d departures of streams without write errors, worst commit wait %0.0f cycles, worst %0.0f cycles against the bound",
           current_test, bound_packets, bound_worst_wait, bound_worst);
  $display("NOTE %s: %0d tail reads checked against the receiver's ACK point",
           current_test, retention_checks);
  early_release_check(streams, problem);
  text = "";
  if (bound_violations != 0)
    text = $sformatf("%0d commit waits beyond the bound, first: %s", bound_violations, bound_first);
  if (retention_violations != 0) begin
    string released;
    released = $sformatf("%0d releases before the ACK point, first: %s", retention_violations,
                         retention_first);
    text = text == "" ? released : {text, "; ", released};
  end
  if (problem != "") text = text == "" ? problem : {text, "; ", problem};
  if (text != "") tb_fail(text);
  check_write_drop_events();
  check_retx_counters();
  check_drops(streams, drops);
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
endtask
