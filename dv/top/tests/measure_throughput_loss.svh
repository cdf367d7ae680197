// ==========================================================================
// measure_throughput_loss.svh : 64 streams of 8 KB payloads with 2% loss
// ==========================================================================

// As measure_throughput_64, with both sinks losing 2% of frames at random
// and the receiver model reporting. Each path's rate is the new data of its
// four streams plus 5%, and its retransmit share is that 5%. Every stream
// sends 64 frames, so each port carries 2,048 data frames.

// Bytes of every frame started on a path in any window ending at one of its
// departures, against DEPTH + RATE x W with one maximum frame of slack for
// the charge at grant, and a replica of the retransmit share that must hold
// each retransmission (maximum frame) and probe (its length) as it leaves.
// The share filled at half the path rate during the setup, so the replica
// starts full (at DEPTH) when the 5% share is written.
task automatic loss_budget_check(input int path, input int unsigned frame_max,
                                 input longint unsigned share_start,
                                 output int unsigned data_bytes, output int unsigned retx_bytes,
                                 output int unsigned probe_bytes);
  egress_frame     frames [$];
  longint unsigned starts [$];
  int unsigned     lengths[$];
  real             rate;
  real             depth;
  real             share;
  real             level;
  longint unsigned level_cycle;
  int              port;
  port        = int'(model.path_regs[path][PathPort / 4] & 1);
  frames      = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
  rate        = real'(model.path_regs[path][PathRate / 4]) / 16777216.0;
  depth       = real'(model.path_regs[path][PathDepth / 4]);
  share       = rate * real'(model.path_regs[path][PathRetxFraction / 4]) / 65536.0;
  level       = depth;
  level_cycle = share_start;
  data_bytes  = 0;
  retx_bytes  = 0;
  probe_bytes = 0;
  foreach (frames[f]) begin
    int          app;
    app_header_t header;
    frame_kind_e kind;
    real         charge;
    if (frames[f].reset_abort || frames[f].aborted) continue;
    app    = app_offset(frames[f].bytes);
    header = parse_app_header(frames[f].bytes, app);
    if (int'(header.path) != path) continue;
    kind = header_kind(header);
    starts.push_back(frames[f].first_cycle);
    lengths.push_back(frames[f].bytes.size());
    if (kind != FrameRetx && kind != FrameProbe) begin
      data_bytes += frames[f].bytes.size();
      continue;
    end
    if (kind == FrameRetx) retx_bytes += frames[f].bytes.size();
    else probe_bytes += frames[f].bytes.size();
    level += share * real'(frames[f].first_cycle - level_cycle);
    if (level > depth) level = depth;
    level_cycle = frames[f].first_cycle;
    charge      = kind == FrameProbe ? real'(frames[f].bytes.size()) : real'(frame_max);
    if (level < charge)
      tb_fail($sformatf(
              "%s of stream %0d seq %0d left on path %0d at cycle %0d with %0.0f bytes in the retransmit share, below the %0.0f it needs",
              kind == FrameProbe ? "probe" : "retransmission", header.stream, header.seq, path,
              frames[f].first_cycle, level, charge));
    level -= charge;
  end
  for (int k = 0; k < starts.size(); k++) begin
    real bytes;
    bytes = 0.0;
    for (int j = k; j >= 0; j--) begin
      real allowed;
      bytes += real'(lengths[j]);
      allowed = depth + real'(frame_max) + rate * real'(starts[k] - starts[j]);
      if (bytes > allowed)
        tb_fail($sformatf("path %0d sent %0.0f bytes from cycle %0d to %0d, above %0.0f", path,
                          bytes, starts[j], starts[k], allowed));
    end
  end
endtask

task automatic test_measure_throughput_loss();
  localparam int Streams      = 64;
  localparam int PathsPerPort = 8;
  localparam int Warmup       = 2;
  int unsigned frames;
  int unsigned rate;
  int          streams_used [$];
  real         target_bytes;
  real         offered_gbps;
  real         gap;
  real         slope_bound;
  real         jitter       [NumStreams];
  int unsigned outside_total;
  int unsigned restarts;
  real         lowest;
  real         highest;
  real         latency_sum;
  int          latency_worst;
  int          latency_count;
  real         first_start  [NumPorts];
  real         last_start   [NumPorts];
  bit          missed;
  int unsigned drops;
  int unsigned reclaims;
  int unsigned path_rate;
  int unsigned fraction;
  int unsigned frame_max;
  int unsigned free_worst;
  int unsigned exact;
  longint unsigned share_start;
  int unsigned lost;
  real         port_data  [NumPorts];
  real         port_retx  [NumPorts];
  real         port_probe [NumPorts];

  start_test("measure_throughput_loss");
  if (NumStreams < 128) tb_fail("needs the full configuration (+define+JSN_TB_FULL)");
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 64;
  if (frames < Warmup + 8) tb_fail($sformatf("+FRAMES=%0d is too few", frames));
  u_mem.write_latency    = 20;
  u_mem.reorder          = 1'b1;
  u_mem.read_latency     = 26;
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 20;

  // 10 Gb/s of payload per port over 32 streams, rounded up to the next
  // rate step as in measure_throughput_64
  target_bytes = 10.0e9 / 8.0 / 64.0e6;
  rate         = int'($ceil(target_bytes / 32.0 * 8266.0 / 8192.0 * 16777216.0));
  offered_gbps = 32.0 * real'(rate) / 16777216.0 * 8192.0 / 8266.0 * 8.0 * 64.0e6 / 1.0e9;
  gap          = 8266.0 * 16777216.0 / real'(rate);

  // Each path carries the frames of its four streams plus 5% for
  // retransmissions and probes, and its share is that 5% (0.05 / 1.05 of
  // the path rate), both rounded up.
  frame_max = 8192 + header_bytes(1'b0, 1'b0) + AppHeaderBytes;
  path_rate = int'($ceil(4.0 * real'(rate) * 1.05));
  fraction  = int'($ceil(0.05 / 1.05 * 65536.0));

  // four streams on each of 16 paths, 16-slot drop-oldest rings, so that a
  // ring overflow shows as a drop
  for (int i = 0; i < Streams; i++) begin
    streams_used.push_back(wide_stream(i));
    setup_retx_stream(wide_stream(i), i % (NumPorts * PathsPerPort), i % 2, 1'b0, 1'b0,
                      wide_stream(i), 64'h02_0000_0000 + 64'h0010_0000 * wide_stream(i), 128,
                      rate, 4, 1'b0);
  end
  for (int p = 0; p < NumPorts * PathsPerPort; p++) begin
    reg_write(path_reg(p, PathRate), path_rate);
    reg_write(path_reg(p, PathRetxFraction), fraction);
  end
  share_start = cycle;
  start_retx();

  // The source keeps each stream at most four packets ahead of its
  // departures, so 12 slots of each ring are left for retained packets.
  // A loss can wait about 67,000 cycles for a share that is empty (8,266
  // bytes at 0.12 bytes per cycle), which is five frame gaps.
  send_packets(streams_used, int'(frames), 8192, 4);
  wait_written(64, 2_000_000);
  wait_settled(streams_used, 1_000_000);
  finish_retx(streams_used);
  missed = 1'b0;

  // ------------------------------------------------------------------------
  // Departure offsets
  // ------------------------------------------------------------------------

  outside_total = 0;
  restarts      = 0;
  lowest        = 0.0;
  highest       = 0.0;
  foreach (streams_used[i]) begin
    int          stream;
    real         mean_rate;
    real         earliest;
    real         latest;
    real         phase;
    int unsigned outside;
    longint unsigned commit [$];
    int unsigned     length [$];
    real             ideal  [$];
    stream = streams_used[i];
    if (stream_frames[stream] != int'(frames))
      tb_fail($sformatf("stream %0d sent %0d frames of %0d", stream, stream_frames[stream],
                        frames));
    pacing_figures(stream, rate, mean_rate, earliest, latest, outside, phase);
    foreach (departures[stream][k]) begin
      commit.push_back(departures[stream][k].commit);
      length.push_back(departures[stream][k].length);
    end
    ideal_times(commit, length, rate, ideal);
    jitter[stream] = 0.0;
    foreach (departures[stream][k]) begin
      real offset;
      offset = real'(departures[stream][k].start) - ideal[k] - phase;
      $display("OFFSET stream %0d frame %0d cycle %0d offset %.1f", stream, k,
               departures[stream][k].start, offset);
      if (offset > 260.0 || offset < -260.0)
        $display("MEASURE throughput_loss: MISS stream %0d frame %0d departs at cycle %0d, %.1f cycles from its ideal time",
                 stream, k, departures[stream][k].start, offset);
      if (k >= Warmup) begin
        if (offset > jitter[stream]) jitter[stream] = offset;
        if (-offset > jitter[stream]) jitter[stream] = -offset;
      end
      if (k > 0 && ideal[k] > ideal[k-1] + real'(length[k-1]) * 16777216.0 / real'(rate) + 0.5)
        restarts++;
    end
    $display("STREAM %0d port %0d mean rate %.5f bytes per cycle (set %.5f), offsets %.1f to %.1f cycles, phase %.1f",
             stream, i % 2, mean_rate, real'(rate) / 16777216.0, earliest, latest, phase);
    outside_total += outside;
    if (i == 0 || earliest < lowest) lowest = earliest;
    if (i == 0 || latest > highest) highest = latest;
  end
  $display("MEASURE throughput_loss: %0d data departures, offsets %.1f to %.1f cycles, %0d outside 260, %0d schedule restarts (target every departure within 260 cycles either side): %s",
           Streams * frames, lowest, highest, outside_total, restarts,
           target_text(outside_total != 0));
  if (outside_total != 0) missed = 1'b1;

  // ------------------------------------------------------------------------
  // New data and retransmission rates
  // ------------------------------------------------------------------------

  // Per-stream least-squares slopes after the warm-up, summed per port, as
  // in measure_throughput_64. The bound on the slope error of n frames
  // within J cycles of their schedule is J sum|k - mean| / sum(k - mean)^2
  // of the gap.
  begin
    real spread;
    real squares;
    int  measured;
    measured = int'(frames) - Warmup;
    spread   = 0.0;
    squares  = 0.0;
    for (int k = 0; k < measured; k++) begin
      real centred;
      centred = real'(k) - real'(measured - 1) / 2.0;
      spread += centred < 0.0 ? -centred : centred;
      squares += centred * centred;
    end
    slope_bound = spread / squares / gap;
  end
  // frame bytes of each kind per port, every path within its budget
  for (int p = 0; p < NumPorts; p++) begin
    port_data[p]  = 0.0;
    port_retx[p]  = 0.0;
    port_probe[p] = 0.0;
  end
  for (int path = 0; path < NumPorts * PathsPerPort; path++) begin
    int unsigned data_bytes;
    int unsigned retx_bytes;
    int unsigned probe_bytes;
    bit          port;
    port = model.path_regs[path][PathPort / 4][0];
    loss_budget_check(path, frame_max, share_start, data_bytes, retx_bytes, probe_bytes);
    port_data[port] += real'(data_bytes);
    port_retx[port] += real'(retx_bytes);
    port_probe[port] += real'(probe_bytes);
  end

  for (int p = 0; p < NumPorts; p++) begin
    real         rate_sum;
    real         carried_gbps;
    real         bound_gbps;
    real         port_jitter;
    real         retx_bytes;
    real         retx_gbps;
    int unsigned retx_count;
    int unsigned probe_count;
    egress_frame frames_seen[$];
    bit          port_missed;
    rate_sum       = 0.0;
    port_jitter    = 0.0;
    first_start[p] = 0.0;
    last_start[p]  = 0.0;
    for (int i = p; i < Streams; i += NumPorts) begin
      departure_t sent [$];
      real        start[$];
      real        bytes[$];
      real        total;
      sent  = departures[wide_stream(i)];
      total = 0.0;
      for (int k = Warmup; k < int'(frames); k++) begin
        start.push_back(real'(sent[k].start));
        bytes.push_back(total);
        total += real'(sent[k].length - header_bytes(1'b0, 1'b0) - AppHeaderBytes);
      end
      rate_sum += least_squares_slope(start, bytes);
      if (jitter[wide_stream(i)] > port_jitter) port_jitter = jitter[wide_stream(i)];
      if (first_start[p] == 0.0 || real'(sent[Warmup].start) < first_start[p])
        first_start[p] = real'(sent[Warmup].start);
      if (real'(sent[frames-1].start) > last_start[p]) last_start[p] = real'(sent[frames-1].start);
    end
    carried_gbps = rate_sum * 8.0 * 64.0e6 / 1.0e9;
    bound_gbps   = offered_gbps * port_jitter * slope_bound;

    // retransmitted payload between the first and last measured data frame
    frames_seen = p == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    retx_bytes  = 0.0;
    retx_count  = 0;
    probe_count = 0;
    foreach (frames_seen[f]) begin
      int          app;
      app_header_t header;
      if (frames_seen[f].reset_abort || frames_seen[f].aborted) continue;
      app    = app_offset(frames_seen[f].bytes);
      header = parse_app_header(frames_seen[f].bytes, app);
      if (header_kind(header) == FrameProbe) probe_count++;
      if (header_kind(header) != FrameRetx) continue;
      if (real'(frames_seen[f].first_cycle) < first_start[p] ||
          real'(frames_seen[f].first_cycle) > last_start[p])
        continue;
      retx_count++;
      retx_bytes += real'(header.length);
    end
    retx_gbps   = retx_bytes * 8.0 / (last_start[p] - first_start[p]) * 64.0e6 / 1.0e9;
    port_missed = offered_gbps < 10.0 || restarts != 0 || carried_gbps < offered_gbps - bound_gbps;
    $display("MEASURE throughput_loss: port %0d carries %.4f Gb/s of new payload, %.4f Gb/s offered, bound %.4f Gb/s for departures within %.1f cycles (target 10 Gb/s): %s",
             p, carried_gbps, offered_gbps, bound_gbps, port_jitter, target_text(port_missed));
    $display("MEASURE throughput_loss: port %0d retransmits %.4f Gb/s of payload (%.2f%% of new data) in %0d frames, %0d probes",
             p, retx_gbps, 100.0 * retx_gbps / carried_gbps, retx_count, probe_count);
    $display("MEASURE throughput_loss: port %0d retransmission and probe bytes %.2f%% of data frame bytes over the run (share 5%%, every departure within its path's share and bucket)",
             p, 100.0 * (port_retx[p] + port_probe[p]) / port_data[p]);
    if (port_missed) missed = 1'b1;
  end

  // ------------------------------------------------------------------------
  // Retransmission latency and accounting
  // ------------------------------------------------------------------------

  latency_sum   = 0.0;
  latency_worst = 0;
  latency_count = 0;
  free_worst    = 0;
  foreach (streams_used[i]) begin
    int latency[$];
    bit free[$];
    retx_latencies(streams_used[i], latency, free);
    foreach (latency[k]) begin
      latency_sum += real'(latency[k]);
      latency_count++;
      if (latency[k] > latency_worst) latency_worst = latency[k];
      if (free[k] && latency[k] > int'(free_worst)) free_worst = latency[k];
    end
  end
  $display("MEASURE throughput_loss: retransmission latency from the report's end, mean %.1f cycles, worst %0d cycles, over %0d first retransmissions (worst with the port free %0d cycles)",
           latency_count == 0 ? 0.0 : latency_sum / real'(latency_count), latency_worst,
           latency_count, free_worst);

  // every sequence number delivered or reported unrecoverable, the
  // exactly-once rule having been checked by finish_retx
  exact = 0;
  lost  = 0;
  foreach (streams_used[i]) begin
    int s;
    s = streams_used[i];
    for (int unsigned n = 0; n < model.streams[s].next_seq - model.streams[s].first_seq; n++) begin
      int unsigned seq;
      seq = model.streams[s].first_seq + n;
      if (delivered[s].exists(seq) != unrecoverable[s].exists(seq)) exact++;
      if (unrecoverable[s].exists(seq)) lost++;
    end
  end
  reg_read(count_reg(CountDropOldest), drops);
  reg_read(count_reg(CountEarlyReclaim), reclaims);
  $display("MEASURE throughput_loss: DROP_OLDEST %0d, EARLY_RECLAIM %0d, %0d unrecoverable, %0d of %0d sequence numbers delivered or reported exactly once",
           drops, reclaims, lost, exact, Streams * frames);
  if (exact != Streams * frames)
    tb_fail($sformatf("%0d of %0d sequence numbers accounted for", exact, Streams * frames));
  if (drops != 0) tb_fail($sformatf("%0d packets dropped at a full ring", drops));
  check_retx_counters();
  foreach (streams_used[i]) check_next_seq(streams_used[i]);
  check_pcap(0);
  check_pcap(1);
  if (missed) tb_fail("a throughput or pacing target was missed");
  pass_test();
endtask
