// ==========================================================================
// segment_lowered.svh : packets committed before SEGMENT is lowered
// ==========================================================================

// A stream with SEGMENT 128 and IPv6 headers without a tag (8,286-byte
// maximum frame) commits eight 8,192-byte packets to 16 slots at a stride of
// 129 units. Once packet 0 has left, the stream is disabled, SEGMENT is
// lowered and the stream is enabled again, so packets 1 to 7 are longer
// than the stream's maximum frame when they are picked. The sink loses
// packet 0 and its first retransmission. Once the eight data frames have
// left, a report marks sequence number 0 missing, and after the
// retransmission a second report, echoing a time after it, marks it again.
// Reads are answered OKAY 26 cycles after AR, and probes are off.
//
// The read test lowers SEGMENT to 1 to 14 units, so the first burst of a
// data frame ends before the payload. Its path has 32 bytes per cycle and
// a 64 KB bucket, and the stream's RATE of 3 bytes per cycle spaces its
// frames about 2,760 cycles apart, so the path never binds. Every frame
// must leave whole and READ_ERROR must stay 0.
//
// The path test lowers SEGMENT to 16 to 64 units. The stream asks for 20
// bytes per cycle from a path of 1 to 4 bytes per cycle with a DEPTH of
// 8,306 to 10,306 bytes, so the path paces every frame after packet 0. The
// path monitor fails any window whose bytes exceed DEPTH + RATE x W, and
// the test names the worst window of its own count.
//
// +SEGMENT=<units> replaces the drawn SEGMENT, and 128 runs either case
// with no change.
task automatic test_segment_lowered(input string name, input int stream, input int path,
                                    input bit path_bound);
  localparam int              Packets     = 8;
  localparam int              Payload     = 8192;
  localparam int              FrameLength = 94 + Payload;
  localparam int              Stride      = 129;
  localparam int unsigned     Unit        = 32'h0100_0000;
  localparam longint unsigned Base        = 64'h00_4000_0000;
  int              streams        [$];
  int              segment;
  int              chosen;
  int unsigned     stream_rate;
  int unsigned     path_rate;
  int unsigned     path_depth;
  longint unsigned lowered;
  int              late_reads;
  int              whole;
  int unsigned     read_errors;
  int unsigned     aborted_seqs   [$];
  longint unsigned aborted_cycles [$];
  int              aborted_bytes  [$];
  int              retx_on_path;
  int              long_on_path;
  longint unsigned on_path_cycle  [$];
  int unsigned     on_path_length [$];
  real             worst;
  longint unsigned worst_from;
  longint unsigned worst_to;
  longint unsigned worst_bytes;
  egress_frame     frames         [$];

  start_test(name);
  counters_checked    = NumCounters;
  u_mem.read_latency  = 26;
  u_read_trace.enable = 1'b1;
  streams             = '{stream};

  // figures of this seed
  if (path_bound) begin
    segment     = 16 + int'($urandom % 49);
    stream_rate = 20 * Unit;
    path_rate   = Unit + $urandom % (3 * Unit + 1);
    path_depth  = 8306 + $urandom % 2001;
  end else begin
    segment     = 1 + int'($urandom % 14);
    stream_rate = 3 * Unit;
    path_rate   = 32 * Unit;
    path_depth  = 65536;
  end
  if ($value$plusargs("SEGMENT=%d", chosen)) segment = chosen;
  $display("NOTE %s: stream %0d on path %0d, SEGMENT 128 lowered to %0d, path RATE 0x%08h (%.4f bytes per cycle), DEPTH %0d",
           current_test, stream, path, segment, path_rate, real'(path_rate) / real'(Unit),
           path_depth);

  // stream, path and receiver
  setup_retx_stream(stream, path, 0, 1'b1, 1'b0, stream, Base, 128, stream_rate, 4);
  reg_write(path_reg(path, PathRate), path_rate);
  reg_write(path_reg(path, PathDepth), path_depth);
  g_sink[0].u_sink.drop_stream    = stream;
  g_sink[0].u_sink.drop_data_seqs = '{0};
  g_sink[0].u_sink.drop_retx_seqs = '{0};
  start_retx(0);
  reports_automatic = 1'b0;
  report_delay      = 0;

  // eight packets committed, packet 0 out
  for (int n = 0; n < Packets; n++) send(stream, Payload);
  wait_written();
  for (int c = 0; c < 50_000 && stream_frames[stream] == 0; c++) @(negedge clk);
  if (stream_frames[stream] == 0) tb_fail("packet 0 did not leave within 50,000 cycles");
  if (model.allocated_packets(stream) != Packets)
    tb_fail($sformatf("stimulus: %0d packets committed, expected %0d",
                      model.allocated_packets(stream), Packets));

  // SEGMENT lowered on the disabled stream
  set_enable(stream, 1'b0);
  reg_write(stream_reg(stream, StreamSegment), segment);
  lowered = cycle;
  set_enable(stream, 1'b1);
  $display("NOTE %s: SEGMENT written with %0d at cycle %0d, %0d data frames out", current_test,
           segment, lowered, stream_frames[stream]);

  for (int c = 0; c < 300_000 && stream_frames[stream] < Packets; c++) @(negedge clk);
  if (stream_frames[stream] < Packets)
    tb_fail($sformatf("%0d of %0d data frames left within 300,000 cycles", stream_frames[stream],
                      Packets));
  wait_quiet(0, 200);

  // every later packet first read after the change
  late_reads = 0;
  for (int n = 1; n < Packets; n++) begin
    longint unsigned slot;
    slot = Base + 64'(n * Stride * 64);
    foreach (u_read_trace.bursts[i]) begin
      if (u_read_trace.bursts[i].addr != slot) continue;
      if (u_read_trace.bursts[i].cycle > lowered) late_reads++;
      break;
    end
  end
  if (late_reads != Packets - 1)
    tb_fail($sformatf("stimulus: %0d of packets 1 to %0d first read after SEGMENT was lowered",
                      late_reads, Packets - 1));

  // data frames as they left
  foreach (aborted_frames[i])
    if (aborted_frames[i].stream == stream) aborted_seqs.push_back(aborted_frames[i].seq);
  frames = g_sink[0].u_sink.frames;
  foreach (frames[i]) begin
    if (!frames[i].aborted || frames[i].reset_abort) continue;
    aborted_cycles.push_back(frames[i].first_cycle);
    aborted_bytes.push_back(frames[i].bytes.size());
  end
  whole = 0;
  foreach (departures[stream][i]) if (departures[stream][i].length == FrameLength) whole++;
  reg_read(count_reg(CountReadError), read_errors);
  $display("NOTE %s: %0d of %0d data frames whole at %0d bytes, %0d aborted, READ_ERROR %0d",
           current_test, whole, Packets, FrameLength, aborted_seqs.size(), read_errors);
  if (aborted_seqs.size() != 0) begin
    string seqs_text;
    string cycles_text;
    seqs_text   = "";
    cycles_text = "";
    foreach (aborted_seqs[i]) seqs_text = {seqs_text, $sformatf(" %0d", aborted_seqs[i])};
    foreach (aborted_cycles[i])
      cycles_text = {cycles_text, $sformatf(" %0d (%0d bytes)", aborted_cycles[i], aborted_bytes[i])};
    $display("NOTE %s: aborted data frames, sequence numbers%s, first beats at cycles%s",
             current_test, seqs_text, cycles_text);
  end
  if (whole != Packets || aborted_cycles.size() != 0 || read_errors != 0)
    tb_fail($sformatf(
            "%0d of %0d data frames whole, %0d frames aborted with tuser, READ_ERROR %0d (expected %0d, 0, 0)",
            whole, Packets, aborted_cycles.size(), read_errors, Packets));

  // two reports marking sequence number 0
  for (int k = 0; k < 2; k++) begin
    report_t report;
    int      c;
    report         = '{default: 0};
    report.session = model.streams[stream].session;
    report.stream  = stream;
    report.path    = path;
    report.echo    = k == 0 ? receiver.paths[path].echo : 32'(tod_ns);
    report.map[0]  = 1'b1;
    void'(queue_report(0, report, 0, cycle));
    for (c = 0; c < 100_000 && retx_frames[stream].size() == k; c++) @(negedge clk);
    if (retx_frames[stream].size() == k)
      tb_fail($sformatf("report %0d: no retransmission of seq 0 left whole within 100,000 cycles (%0d frames aborted on port 0)",
                        k + 1, g_sink[0].u_sink.aborted_count));
  end
  wait_settled(streams, 100_000);
  finish_retx(streams);

  // frames on the path and the worst window of DEPTH + RATE x W
  retx_on_path = 0;
  long_on_path = 0;
  foreach (u_path_mon.departures[i]) begin
    jsn_tlm_rate_pkg::path_departure_t entry;
    entry = u_path_mon.departures[i];
    if (entry.path != path) continue;
    if ((entry.flags & FlagRetx) != 0 && entry.seq == 0) retx_on_path++;
    if (entry.length == FrameLength) long_on_path++;
    on_path_cycle.push_back(entry.cycle);
    on_path_length.push_back(entry.length);
  end
  worst       = -1.0e18;
  worst_from  = 0;
  worst_to    = 0;
  worst_bytes = 0;
  foreach (on_path_cycle[i]) begin
    longint unsigned bytes;
    bytes = 0;
    for (int j = i; j < on_path_cycle.size(); j++) begin
      real excess;
      bytes += 64'(on_path_length[j]);
      excess = real'(bytes) - real'(path_depth) -
          real'(path_rate) / real'(Unit) * real'(on_path_cycle[j] - on_path_cycle[i] + 1);
      if (excess > worst) begin
        worst       = excess;
        worst_from  = on_path_cycle[i];
        worst_to    = on_path_cycle[j];
        worst_bytes = bytes;
      end
    end
  end
  $display("NOTE %s: path %0d sent %0d frames (%0d retransmissions of seq 0, %0d of %0d bytes), worst window cycles %0d to %0d with %0d bytes, %.1f bytes over DEPTH + RATE x W",
           current_test, path, on_path_cycle.size(), retx_on_path, long_on_path, FrameLength,
           worst_from, worst_to, worst_bytes, worst);
  if (on_path_cycle.size() != Packets + 2 || retx_on_path != 2 || long_on_path != Packets + 2)
    tb_fail($sformatf("stimulus: %0d frames on path %0d, %0d retransmissions of seq 0, %0d of %0d bytes (expected %0d, 2, %0d)",
                      on_path_cycle.size(), path, retx_on_path, long_on_path, FrameLength,
                      Packets + 2, Packets + 2));
  if (u_path_mon.violations != 0)
    tb_fail($sformatf("path %0d sends %0d bytes in cycles %0d to %0d, %.1f over DEPTH %0d + RATE x W (%0d frames over the bound in the path monitor)",
                      path, worst_bytes, worst_from, worst_to, worst, path_depth,
                      u_path_mon.violations));

  check_retx_counters();
  check_next_seq(stream);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
