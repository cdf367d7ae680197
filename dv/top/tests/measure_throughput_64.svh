// ==========================================================================
// measure_throughput_64.svh : 64 streams of 8 KB payloads, full size
// ==========================================================================

// Least-squares slope of y against x
function automatic real least_squares_slope(input real x[$], input real y[$]);
  real mean_x;
  real mean_y;
  real covariance;
  real variance;
  mean_x = 0.0;
  mean_y = 0.0;
  foreach (x[i]) begin
    mean_x += x[i];
    mean_y += y[i];
  end
  mean_x     = mean_x / real'(x.size());
  mean_y     = mean_y / real'(x.size());
  covariance = 0.0;
  variance   = 0.0;
  foreach (x[i]) begin
    covariance += (x[i] - mean_x) * (y[i] - mean_y);
    variance += (x[i] - mean_x) * (x[i] - mean_x);
  end
  return covariance / variance;
endfunction

// Streams 0, 3, 4, 7, ... 124, 127 reach both ends of the stream range.
// Even indices go to port 0 and odd ones to port 1.
function automatic int wide_stream(input int index);
  return 2 * index + index % 2;
endfunction

task automatic test_measure_throughput_64();
  localparam int Streams = 64;
  localparam int PathsPerPort = 8;
  localparam int Warmup = 2;
  localparam int Measured = 8;
  int unsigned frames;
  int unsigned rate;
  int          streams_used  [         $];
  real         target_bytes;
  real         offered_gbps;
  real         gap;
  real         slope_bound;
  real         jitter        [NumStreams];
  int unsigned restarts;
  int unsigned outside_total;
  real         worst;
  real         lowest;
  real         highest;
  real         phase_low;
  real         phase_high;
  bit          missed;
  bit          parity;
  string       error;

  start_test("measure_throughput_64");
  if (NumStreams < 128) tb_fail("needs the full configuration (+define+JSN_TB_FULL)");
  if (!$value$plusargs("FRAMES=%d", frames)) frames = Warmup + Measured;
  if (frames < Warmup + Measured)
    tb_fail($sformatf(
            "+FRAMES=%0d leaves fewer than %0d frames per stream after warm-up", frames, Measured));
  u_mem.write_latency    = 20;
  u_mem.reorder          = 1'b1;
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  u_mem.ar_ready_percent = 100;
  u_mem.r_valid_percent  = 100;

  // The engine issues a burst only as the read channel returns the one
  // before, so at one fixed latency no two bursts are ever due together and
  // none can be reordered. Each burst therefore takes 26 to 42 cycles (400
  // to 656 ns), which lets later bursts overtake earlier ones.
  u_mem.read_latency     = 26;
  u_mem.read_latency_max = 42;

  // 10 Gb/s of payload per port is 19.53 bytes per cycle at 64 MHz, shared
  // by 32 streams. The stream rate counts whole 8,266-byte frames and is
  // rounded up, so the offered load is never below the target.
  target_bytes           = 10.0e9 / 8.0 / 64.0e6;
  rate                   = int'($ceil(target_bytes / 32.0 * 8266.0 / 8192.0 * 16777216.0));
  offered_gbps           = 32.0 * real'(rate) / 16777216.0 * 8192.0 / 8266.0 * 8.0 * 64.0e6 / 1.0e9;
  gap                    = 8266.0 * 16777216.0 / real'(rate);

  // +PARITY gives every stream k = 32, r = 4 in its own context of its
  // port (32 streams per port use all 32). The timeout exceeds the frame
  // gap, so each stream's frames form one group that closes short after
  // its last frame, and the parity frames leave after every measured one.
  parity = $test$plusargs("PARITY");
  if (parity) begin
    counters_checked = NumCounters;
    reg_write(RegGroupTimeout, 32'd256);
  end

  // four streams on each of 16 paths
  for (int i = 0; i < Streams; i++) begin
    streams_used.push_back(wide_stream(i));
    if (parity) reg_write(stream_reg(wide_stream(i), StreamModeParity), 32'd32 | (32'd4 << 8) |
                          (32'(i / 2) << 16));
    setup_departing_stream(wide_stream(i), i % (NumPorts * PathsPerPort), i % 2, 1'b0, 1'b0,
                           wide_stream(i), 64'h02_0000_0000 + 64'h0010_0000 * wide_stream(i), 128,
                           rate, 3, 1'b1);
  end

  // new data round robin over the streams, waiting on a full ring
  fork
    for (int t = 0; t < int'(frames); t++)
    for (int i = 0; i < Streams; i++) send(wide_stream(i), 8192);
  join_none
  wait_frames(0, Streams / 2 * frames, 15_000 * (frames + 2));
  wait_frames(1, Streams / 2 * frames, 15_000 * (frames + 2));
  wait fork;
  wait_sent(streams_used);
  check_new_frames(0);
  check_new_frames(1);
  if (parity) begin
    wait_parity_done(streams_used, 400_000);
    foreach (streams_used[i])
      if (parity_frames[streams_used[i]] != 4)
        tb_fail($sformatf("stream %0d sent %0d parity frames, expected 4", streams_used[i],
                          parity_frames[streams_used[i]]));
    $display("NOTE %s: %0d parity frames checked, %0d groups", current_test,
             model.counts[CountParityFrames], model.all_groups.size());
  end

  // every packet sent once, in order
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d aborted frames", aborted_frames.size()));
  foreach (streams_used[i]) begin
    error = model.resolve_releases(streams_used[i]);
    if (error != "") tb_fail(error);
    error = model.check_accounted(streams_used[i]);
    if (error != "") tb_fail(error);
    if (stream_frames[streams_used[i]] != int'(frames))
      tb_fail($sformatf(
              "stream %0d sent %0d frames of %0d",
              streams_used[i],
              stream_frames[streams_used[i]],
              frames
              ));
  end
  missed        = 1'b0;

  // ------------------------------------------------------------------------
  // Departure offsets
  // ------------------------------------------------------------------------

  // Every departure's offset goes to the log and every one beyond 260
  // cycles is printed as a miss. A schedule that restarts after the first
  // frame has lost time, which the throughput verdict counts.
  outside_total = 0;
  restarts      = 0;
  lowest        = 0.0;
  highest       = 0.0;
  phase_low     = 0.0;
  phase_high    = 0.0;
  foreach (streams_used[i]) begin
    int              stream;
    real             mean_rate;
    real             earliest;
    real             latest;
    real             phase;
    int unsigned     outside;
    longint unsigned commit    [$];
    int unsigned     length    [$];
    real             ideal     [$];
    stream = streams_used[i];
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
        $display(
            "MEASURE throughput_64: MISS stream %0d frame %0d departs at cycle %0d, %.1f cycles from its ideal time",
            stream,
            k,
            departures[stream][k].start,
            offset
        );
      if (k >= Warmup && k < Warmup + Measured) begin
        if (offset > jitter[stream]) jitter[stream] = offset;
        if (-offset > jitter[stream]) jitter[stream] = -offset;
      end
      if (k > 0 && ideal[k] > ideal[k-1] + real'(length[k-1]) * 16777216.0 / real'(rate) + 0.5) begin
        $display("MEASURE throughput_64: MISS stream %0d restarts its schedule at frame %0d",
                 stream, k);
        restarts++;
      end
    end
    $display(
        "STREAM %0d port %0d mean rate %.5f bytes per cycle (set %.5f), offsets %.1f to %.1f cycles, phase %.1f",
        stream, i % 2, mean_rate, real'(rate) / 16777216.0, earliest, latest, phase);
    outside_total += outside;
    if (i == 0 || earliest < lowest) lowest = earliest;
    if (i == 0 || latest > highest) highest = latest;
    if (i == 0 || phase < phase_low) phase_low = phase;
    if (i == 0 || phase > phase_high) phase_high = phase;
  end
  worst = -lowest > highest ? -lowest : highest;
  $display(
      "MEASURE throughput_64: %0d departures, offsets %.1f to %.1f cycles, schedule phases %.1f to %.1f cycles",
      Streams * frames, lowest, highest, phase_low, phase_high);
  $display(
      "MEASURE throughput_64: largest departure offset %.1f cycles, %0d outside 260 (target every departure within 260 cycles either side): %s",
      worst, outside_total, target_text(outside_total != 0));
  if (outside_total != 0) missed = 1'b1;

  // ------------------------------------------------------------------------
  // Payload rate of each port
  // ------------------------------------------------------------------------

  // Each stream's payload rate is the least-squares slope of payload bytes
  // sent before a frame against the frame's first cycle, over its frames
  // after the warm-up, and a port carries the sum of its streams. One slope
  // over all frames of a port is not taken, because the streams of a port
  // depart in a cluster within each round and that bends the fit upwards.
  //
  // Departures within J cycles of a schedule at the offered rate move each
  // slope by at most J * sum|k - mean| / sum (k - mean)^2 / gap of it, so
  // the offered load is carried when the measured rate is within that bound
  // of it. The port meets the target when the load carried is at least
  // 10 Gb/s and no schedule restarted.
  slope_bound = 0.0;
  begin
    real spread;
    real squares;
    spread  = 0.0;
    squares = 0.0;
    for (int k = 0; k < Measured; k++) begin
      real centred;
      centred = real'(k) - real'(Measured - 1) / 2.0;
      spread += centred < 0.0 ? -centred : centred;
      squares += centred * centred;
    end
    slope_bound = spread / squares / gap;
  end
  for (int p = 0; p < NumPorts; p++) begin
    real rate_sum;
    real carried_gbps;
    real bound_gbps;
    real port_jitter;
    int  count;
    bit  port_missed;
    rate_sum    = 0.0;
    port_jitter = 0.0;
    count       = 0;
    for (int i = p; i < Streams; i += NumPorts) begin
      departure_t sent  [$];
      real        start [$];
      real        bytes [$];
      real        total;
      sent  = departures[wide_stream(i)];
      total = 0.0;
      for (int k = Warmup; k < Warmup + Measured; k++) begin
        start.push_back(real'(sent[k].start));
        bytes.push_back(total);
        total += real'(sent[k].length - header_bytes(1'b0, 1'b0) - AppHeaderBytes);
      end
      rate_sum += least_squares_slope(start, bytes);
      if (jitter[wide_stream(i)] > port_jitter) port_jitter = jitter[wide_stream(i)];
      count += Measured;
    end
    carried_gbps = rate_sum * 8.0 * 64.0e6 / 1.0e9;
    bound_gbps   = offered_gbps * port_jitter * slope_bound;
    port_missed  = offered_gbps < 10.0 || restarts != 0 || carried_gbps < offered_gbps - bound_gbps;
    $display(
        "MEASURE throughput_64: port %0d carries %.4f Gb/s of payload over %0d frames of 32 streams, %.4f Gb/s offered, bound %.4f Gb/s for departures within %.1f cycles (target 10 Gb/s): %s",
        p, carried_gbps, count, offered_gbps, bound_gbps, port_jitter, target_text(port_missed));
    if (port_missed) missed = 1'b1;
  end

  $display("NOTE %s: %0d read bursts, at most %0d outstanding, %0d returned out of order",
           current_test, u_mem.read_bursts, u_mem.max_reads, u_mem.reordered);
  if (u_mem.reordered == 0) tb_fail("the memory model returned no read out of order");
  check_counters();
  foreach (streams_used[i]) check_stream_pointers(streams_used[i]);
  check_pcap(0);
  check_pcap(1);
  if (missed) tb_fail("a throughput or pacing target was missed");
  pass_test();
endtask
