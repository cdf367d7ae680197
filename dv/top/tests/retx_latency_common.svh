// ==========================================================================
// retx_latency_common.svh : one report at a time, retransmit latency
// ==========================================================================

int latency_worst;
int latency_count;

// Sets up one stream on path 0 with a free path and share, sends packets
// of segment units of 64 bytes, loses the first transmission of the first
// reports of them, and once the port is idle reports each loss alone: report
// i has ACK point and base i, marks i missing and echoes the newest
// departure. The next report follows 50 to 400 cycles after the
// retransmission has ended, so the port is free at every report's end.
// Each latency runs from the report's last beat to the first beat of its
// retransmission.
task automatic retx_latency_case(input int stream, input int segment, input int slots_log2,
                                 input longint unsigned base, input int packets,
                                 input int reports);
  int streams[$];
  int latency[$];
  bit free[$];
  int first;

  streams = '{stream};
  setup_retx_stream(stream, 0, 0, 1'b0, 1'b0, 70 + stream, base, segment, 32'h1000_0000,
                    slots_log2);
  reg_write(path_reg(0, PathRetxFraction), 32'h0000_FFFF);
  g_sink[0].u_sink.drop_stream = stream;
  g_sink[0].u_sink.drop_data_seqs.delete();
  for (int n = 0; n < reports; n++) g_sink[0].u_sink.drop_data_seqs.push_back(n);

  send_packets(streams, packets, 64 * segment);
  wait_written();
  for (int c = 0; c < 400_000 && stream_frames[stream] != packets; c++) @(negedge clk);
  if (stream_frames[stream] != packets)
    tb_fail($sformatf("stream %0d sent %0d of %0d packets", stream, stream_frames[stream], packets));
  wait_quiet(0, 200);

  first = retx_frames[stream].size();
  for (int i = 0; i < reports; i++) begin
    report_t report;
    int      c;
    report         = '{default: 0};
    report.session = receiver.streams[stream].session;
    report.stream  = stream;
    report.path    = 0;
    report.ack     = i;
    report.base    = i;
    report.echo    = receiver.paths[0].echo;
    report.map     = '0;
    report.map[0]  = 1'b1;
    void'(queue_report(0, report, 0, cycle));
    for (c = 0; c < 5000 && retx_frames[stream].size() != first + i + 1; c++) @(negedge clk);
    if (retx_frames[stream].size() != first + i + 1)
      tb_fail($sformatf("stream %0d seq %0d not retransmitted within 5,000 cycles of its report",
                        stream, i));
    repeat (50 + $urandom % 351) @(posedge clk);
  end
  wait_settled(streams, 100_000);

  // every retransmission of the stream, with the slot it was read from
  retx_latencies(stream, latency, free);
  if (latency.size() != reports)
    tb_fail($sformatf("stream %0d: %0d retransmissions measured, %0d reports", stream,
                      latency.size(), reports));
  foreach (latency[i]) begin
    longint unsigned address;
    address = model.streams[stream].by_seq[i].slot_addr;
    $display("MEASURE retx latency, segment %0d, seq %0d, slot 0x%0h (%0d bytes into its KB): %0d cycles",
             segment, i, address, address % 1024, latency[i]);
    if (!free[i])
      tb_fail($sformatf("stimulus: port 0 not free for the retransmission of stream %0d seq %0d",
                        stream, i));
    latency_count++;
    if (latency[i] > latency_worst) latency_worst = latency[i];
  end
endtask

// The bound holds from the end of the report with the path in budget and
// the port free. The memory model answers 26 cycles after AR.
task automatic retx_latency_verdict(input int streams[$]);
  int bound;
  bound = 64 + 26;
  $display("MEASURE retx latency, port free: worst %0d cycles over %0d retransmissions, bound %0d: %s",
           latency_worst, latency_count, bound, target_text(latency_worst > bound));
  finish_retx(streams);
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  if (latency_count == 0) tb_fail("no retransmission measured");
  if (latency_worst > bound)
    tb_fail($sformatf("retransmission left %0d cycles after its report, bound %0d (64 + 26)",
                      latency_worst, bound));
  pass_test();
endtask

task automatic retx_latency_start(input string name);
  start_test(name);
  u_mem.read_latency     = 26;
  u_mem.read_latency_max = 0;
  u_mem.reorder          = 1'b0;
  latency_worst          = 0;
  latency_count          = 0;
  start_retx(0);
  reports_automatic = 1'b0;
  report_delay      = 0;
endtask
