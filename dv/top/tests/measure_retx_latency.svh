// ==========================================================================
// measure_retx_latency.svh : report to retransmission latency
// ==========================================================================

task automatic test_measure_retx_latency();
  int streams[$] = '{0};
  int loaded[$]  = '{0, 2, 3, 4, 5};
  int bulk[$]    = '{2, 3, 4, 5};
  int first_part;
  int latency[$];
  bit free[$];
  int idle_worst;
  int idle_count;
  int busy_worst;
  real busy_mean;
  int busy_count;
  real target;

  start_test("measure_retx_latency");
  u_mem.read_latency = 26;
  target             = 64.0 + 25.6;

  // Unloaded: 256-byte packets on port 0 with a free port and a full path
  // bucket, every tenth packet lost and reported 2 cycles after it is missed
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 40, 64'h00_4100_0000, 4, 32'h0100_0000);
  for (int unsigned n = 5; n < 200; n += 10) g_sink[0].u_sink.drop_data_seqs.push_back(n);
  start_retx();
  receiver.report_every = 1;
  report_delay          = 2;
  send_packets(streams, 200, 256);
  wait_written();
  wait_settled(streams, 200_000);
  threads_running = 1'b0;
  repeat (50) @(posedge clk);
  retx_latencies(0, latency, free);
  first_part = latency.size();
  idle_worst = 0;
  idle_count = 0;
  foreach (latency[i]) begin
    if (!free[i]) continue;
    idle_count++;
    if (latency[i] > idle_worst) idle_worst = latency[i];
  end
  $display("MEASURE retx latency, port free: worst %0d cycles over %0d retransmissions, target %0.1f (64 + 25.6 cycles of 400 ns read latency, model at 26 cycles): %s",
           idle_worst, idle_count, target, target_text(idle_count == 0 || real'(idle_worst) > target));

  // Loaded: two 8 KB streams per port, each at 9.77 bytes of payload per
  // cycle (9.86 with headers), so 10 Gb/s of payload per port, beside the
  // lossy stream
  setup_retx_stream(2, 1, 0, 1'b0, 1'b0, 41, 64'h00_4200_0000, 128, 32'h09DB_0000, 4);
  setup_retx_stream(3, 1, 0, 1'b0, 1'b0, 42, 64'h00_4300_0000, 128, 32'h09DB_0000, 4);
  setup_retx_stream(4, 2, 1, 1'b0, 1'b0, 43, 64'h00_4400_0000, 128, 32'h09DB_0000, 4);
  setup_retx_stream(5, 3, 1, 1'b0, 1'b0, 44, 64'h00_4500_0000, 128, 32'h09DB_0000, 4);
  for (int unsigned n = 205; n < 400; n += 10) g_sink[0].u_sink.drop_data_seqs.push_back(n);
  threads_running = 1'b1;
  fork
    frame_checker();
    report_scheduler();
    event_reader();
  join_none
  for (int i = 0; i < 200; i++) begin
    send(0, 256);
    if (i % 5 == 0) send_packets(bulk, 1, 8192);
  end
  wait_written();
  wait_settled(loaded, 400_000);
  finish_retx(loaded);
  retx_latencies(0, latency, free);
  busy_worst = 0;
  busy_mean  = 0.0;
  busy_count = 0;
  for (int i = first_part; i < latency.size(); i++) begin
    busy_count++;
    busy_mean += real'(latency[i]);
    if (latency[i] > busy_worst) busy_worst = latency[i];
  end
  if (busy_count != 0) busy_mean = busy_mean / real'(busy_count);

  $display("MEASURE retx latency, both ports at 10 Gb/s: worst %0d, mean %0.1f cycles over %0d retransmissions, added wait up to %0d cycles",
           busy_worst, busy_mean, busy_count, busy_worst - idle_worst);
  if (idle_count == 0) tb_fail("no retransmission measured with the port free");
  if (real'(idle_worst) > target)
    tb_fail($sformatf("retransmission latency %0d cycles, target %0.1f", idle_worst, target));
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
