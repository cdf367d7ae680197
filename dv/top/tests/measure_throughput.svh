// ==========================================================================
// measure_throughput.svh : payload rate of both ports with 8 KB payloads
// ==========================================================================

task automatic test_measure_throughput();
  int          warmup = 8;
  int unsigned rate;
  int unsigned frames;
  real         target_bytes;
  real         payload_gbps  [NumPorts];
  int unsigned outside_total;
  real         worst;
  bit          missed;

  start_test("measure_throughput");
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 30;
  u_mem.write_latency    = 20;
  u_mem.read_latency     = 26;
  u_mem.reorder          = 1'b1;
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  u_mem.ar_ready_percent = 100;

  // 10 Gb/s of payload per port is 19.53 bytes per cycle at 64 MHz, shared
  // by four streams. Each stream rate counts its whole 8,266-byte frames.
  target_bytes           = 10.0e9 / 8.0 / 64.0e6;
  rate                   = int'(target_bytes / 4.0 * 8266.0 / 8192.0 * 16777216.0);
  for (int s = 0; s < NumStreams; s++)
    setup_departing_stream(s, s / 4, s / 4, 1'b0, 1'b0, 100 + s,
                           64'h01_0000_0000 + 64'h0100_0000 * s, 128, rate, 4, 1'b1);

  // new data round robin over the streams, as fast as the port takes it
  fork
    for (int t = 0; t < frames + 4; t++) for (int s = 0; s < NumStreams; s++) send(s, 8192);
  join_none
  wait_frames(0, 4 * frames, 400_000);
  wait_frames(1, 4 * frames, 400_000);
  check_new_frames(0);
  check_new_frames(1);
  wait fork;
  wait_sent('{0, 1, 2, 3, 4, 5, 6, 7});
  check_new_frames(0);
  check_new_frames(1);

  // Payload rate of each port after the warm-up, as the least-squares
  // slope of payload bytes sent against departure cycle
  missed = 1'b0;
  for (int p = 0; p < NumPorts; p++) begin
    egress_frame sent       [$];
    real         bytes;
    real         mean_bytes;
    real         mean_cycle;
    real         covariance;
    real         variance;
    int          count;
    sent = p == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    while (sent.size() != 0 && sent[0].reset_abort) void'(sent.pop_front());
    repeat (warmup) void'(sent.pop_front());
    while (sent.size() > 4 * frames - warmup) void'(sent.pop_back());
    count      = sent.size();
    bytes      = 0.0;
    mean_bytes = 0.0;
    mean_cycle = 0.0;
    foreach (sent[i]) begin
      mean_bytes += bytes;
      mean_cycle += real'(sent[i].first_cycle);
      bytes += real'(sent[i].bytes.size() - header_bytes(1'b0, 1'b0) - AppHeaderBytes);
    end
    mean_bytes = mean_bytes / real'(count);
    mean_cycle = mean_cycle / real'(count);
    bytes      = 0.0;
    covariance = 0.0;
    variance   = 0.0;
    foreach (sent[i]) begin
      covariance += (bytes - mean_bytes) * (real'(sent[i].first_cycle) - mean_cycle);
      variance += (bytes - mean_bytes) * (bytes - mean_bytes);
      bytes += real'(sent[i].bytes.size() - header_bytes(1'b0, 1'b0) - AppHeaderBytes);
    end
    payload_gbps[p] = variance / covariance * 8.0 * 64.0e6 / 1.0e9;
    $display(
        "MEASURE throughput: port %0d carries %.3f Gb/s of payload over %0d frames (target 10 Gb/s): %s",
        p, payload_gbps[p], count, target_text(payload_gbps[p] < 10.0));
    if (payload_gbps[p] < 10.0) missed = 1'b1;
  end

  // the pacing bound on every departure
  outside_total = 0;
  worst         = 0.0;
  for (int s = 0; s < NumStreams; s++) begin
    real         mean_rate;
    real         earliest;
    real         latest;
    real         phase;
    int unsigned outside;
    pacing_figures(s, rate, mean_rate, earliest, latest, outside, phase);
    outside_total += outside;
    if (-earliest > worst) worst = -earliest;
    if (latest > worst) worst = latest;
    $display(
        "MEASURE throughput: stream %0d mean rate %.4f bytes per cycle (set %.4f), offsets %.1f to %.1f cycles, phase %.1f",
        s, mean_rate, real'(rate) / 16777216.0, earliest, latest, phase);
  end
  $display(
      "MEASURE throughput: largest departure offset %.1f cycles, %0d outside 260 (target every departure within 260 cycles either side): %s",
      worst, outside_total, target_text(outside_total != 0));
  if (outside_total != 0) missed = 1'b1;
  if (missed) tb_fail("a throughput or pacing target was missed");
  pass_test();
endtask
