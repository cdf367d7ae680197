// ==========================================================================
// path_parity_short.svh : path bound after parity groups of short frames
// ==========================================================================

// A stream with SEGMENT 11, IPv4 with an 802.1Q tag (782-byte maximum data
// frame, 798-byte maximum parity frame) and k = 2, r = 3 asks for 9.36 bytes
// per cycle from a path of 1.3122 bytes per cycle and a DEPTH of 972 bytes,
// so the path paces it. Two other streams run on paths of their own, one on
// each port. Both sinks lose 5% of the frames and the receiver reports after
// every four without waiting for parity. The packets come in bursts of 20
// with a pause after each, and the last data frame of every burst is lost
// with its group's parity frames, so a probe finds it and a retransmission
// resends it. Retransmissions and probes thus share the slow path with data
// and parity. Payloads of 64 to 704 bytes make most parity frames shorter
// than their maximum. Without short_payloads every payload is 704 bytes and
// every parity frame is exactly its maximum. The path monitor fails any
// window whose bytes exceed DEPTH + RATE x W.
task automatic test_path_parity(input string name, input int stream, input int path,
                                input bit short_payloads);
  localparam int          Segment   = 11;
  localparam int          Payload   = 64 * Segment;
  localparam int          ParityMax = 78 + 16 + Payload;
  localparam int          Packets   = 120;
  localparam int          Burst     = 20;
  localparam int unsigned AskedRate = 32'h095C_28F6;
  localparam int unsigned SlowRate  = 32'h014F_EB01;
  localparam int unsigned SlowDepth = 972;
  int streams     [$];
  int others      [2];
  int other_paths [2];
  int kinds       [4];
  int parity_short;

  start_test(name);
  counters_checked                = NumCounters;
  u_mem.read_latency              = 26;
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 50;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 50;

  // tail of every burst lost beyond parity repair
  g_sink[0].u_sink.drop_stream = stream;
  for (int n = Burst - 1; n < Packets; n += Burst) begin
    g_sink[0].u_sink.drop_data_seqs.push_back(n);
    for (int index = 2; index < 5; index++)
      g_sink[0].u_sink.drop_parity.push_back(parity_drop_key(stream, n / 2 + 1, index));
  end

  // streams and paths
  others      = '{(stream + 1) % NumStreams, (stream + 2) % NumStreams};
  other_paths = '{(path + 1) % NumPaths, (path + 2) % NumPaths};
  streams     = '{stream, others[0], others[1]};
  reg_write(RegGroupTimeout, 32);
  reg_write(stream_reg(stream, StreamModeParity), make_parity(2, 3, 0));
  setup_retx_stream(stream, path, 0, 1'b0, 1'b1, stream, 64'h00_4000_0000, Segment, AskedRate, 5,
                    1'b0);
  reg_write(path_reg(path, PathRate), SlowRate);
  reg_write(path_reg(path, PathDepth), SlowDepth);
  foreach (others[i])
    setup_retx_stream(others[i], other_paths[i], i, 1'b0, 1'b0, others[i],
                      64'h00_4000_0000 + 64'(i + 1) * 64'h0100_0000, Segment, 32'h0200_0000, 5,
                      1'b0);
  start_retx(16);
  receiver.report_every = 4;
  receiver.parity_hold  = 0;

  // traffic
  for (int n = 0; n < Packets; n++) begin
    while (int'(model.allocated_packets(stream)) - stream_frames[stream] >= 16) @(posedge clk);
    send(stream, short_payloads ? 64 + int'($urandom % (Payload - 63)) : Payload);
    if (n % 2 == 0) foreach (others[i]) send(others[i], 64 + int'($urandom % (Payload - 63)));
    if (n % Burst == Burst - 1) begin
      while (int'(model.allocated_packets(stream)) != stream_frames[stream]) @(posedge clk);
      repeat (4000) @(posedge clk);
    end
  end
  end_parity_retx(streams, 300_000);

  // kinds of frame on the slow path
  kinds        = '{0, 0, 0, 0};
  parity_short = 0;
  foreach (u_path_mon.departures[i]) begin
    jsn_tlm_rate_pkg::path_departure_t entry;
    entry = u_path_mon.departures[i];
    if (entry.path != path) continue;
    if (entry.stream != stream) tb_fail($sformatf("stream %0d left on path %0d", entry.stream, path));
    if (entry.frame_type == 2) begin
      kinds[1]++;
      if (entry.length < ParityMax) parity_short++;
    end else if ((entry.flags & FlagProbe) != 0) begin
      kinds[3]++;
    end else if ((entry.flags & FlagRetx) != 0) begin
      kinds[2]++;
    end else begin
      kinds[0]++;
    end
  end
  $display("NOTE %s: path %0d sent %0d data, %0d parity (%0d below %0d bytes), %0d retransmitted and %0d probe frames, %0d windows over the bound",
           current_test, path, kinds[0], kinds[1], parity_short, ParityMax, kinds[2], kinds[3],
           u_path_mon.violations);
  if (kinds[0] == 0 || kinds[1] == 0 || kinds[2] == 0 || kinds[3] == 0)
    tb_fail($sformatf("stimulus: a kind of frame never left on path %0d", path));
  if (short_payloads && parity_short == 0) tb_fail("stimulus: no parity frame below its maximum");
  if (!short_payloads && parity_short != 0)
    tb_fail($sformatf("stimulus: %0d parity frames below their maximum", parity_short));
  pass_test();
endtask
