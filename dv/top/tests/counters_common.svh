// ==========================================================================
// counters_common.svh : statistics counter helpers of the counter tests
// ==========================================================================

// Frames of each egress port already entered in the model
int unsigned stat_counted[NumPorts];

// Frame index of each abort beat that a port sends first after a reset,
// as its MAC sink classifies it. Frames ended by the port guard in reset
// are marked reset_abort too, but are not counted.
int unsigned stat_reset_beats[NumPorts][$];

initial begin
  int unsigned seen[NumPorts];
  seen = '{0, 0};
  forever begin
    @(negedge clk);
    if (g_sink[0].u_sink.reset_aborts != seen[0]) begin
      stat_reset_beats[0].push_back(g_sink[0].u_sink.frames.size() - 1);
      seen[0] = g_sink[0].u_sink.reset_aborts;
    end
    if (g_sink[1].u_sink.reset_aborts != seen[1]) begin
      stat_reset_beats[1].push_back(g_sink[1].u_sink.frames.size() - 1);
      seen[1] = g_sink[1].u_sink.reset_aborts;
    end
  end
end

function automatic bit stat_reset_beat(input int unsigned beats[$], input int index);
  foreach (beats[i]) if (beats[i] == index) return 1'b1;
  return 1'b0;
endfunction

// Reads a 64-bit statistics counter, low word first
task automatic stat_read(input int unsigned addr, output longint unsigned value);
  int unsigned low;
  int unsigned high;
  reg_read(addr, low);
  reg_read(addr + 4, high);
  value = {high, low};
endtask

// Interleaves packets of random length over the streams, each at most
// backlog packets ahead of its departures
task automatic stat_send(input int streams[$], input int packets, input int shortest[$],
                         input int longest[$], input int backlog = 16);
  for (int i = 0; i < packets; i++) begin
    foreach (streams[j]) begin
      while (int'(model.allocated_packets(
          streams[j]
      )) - stream_frames[streams[j]] >= backlog)
      @(posedge clk);
      send(streams[j], shortest[j] + int'($urandom % 32'(longest[j] - shortest[j] + 1)));
    end
  end
endtask

// Counting restarts with the frames captured from now on. Call it right
// after release_reset, before the abort beat after the reset can leave, or
// that beat is not counted.
function automatic void stat_restart();
  stat_counted[0] = g_sink[0].u_sink.frames.size();
  stat_counted[1] = g_sink[1].u_sink.frames.size();
endfunction

// Enters the frames captured since the last call in the model. The abort
// beat after each reset counts on its port alone. The stream and path of
// any other frame are those of the application header. An aborted frame
// whose header is cut or names another stream than its destination
// address (where the test templates put the stream) is taken as a first
// departure on the stream's path A.
function automatic void stat_take_frames();
  for (int port = 0; port < NumPorts; port++) begin
    egress_frame frames[$];
    frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    for (int i = int'(stat_counted[port]); i < frames.size(); i++) begin
      egress_frame frame;
      app_header_t header;
      frame_kind_e kind;
      int          app;
      int          stream;
      int          path;
      frame = frames[i];
      if (stat_reset_beat(stat_reset_beats[port], i)) begin
        model.count_reset_abort(port, frame.bytes.size());
        continue;
      end
      if (frame.reset_abort) continue;
      app    = app_offset(frame.bytes);
      kind   = FrameOther;
      header = '{default: 0};
      if (app >= 0 && frame.bytes.size() >= app + AppHeaderBytes) begin
        header = parse_app_header(frame.bytes, app);
        kind   = header_kind(header);
      end
      if (kind != FrameOther && int'(header.stream) < NumStreams &&
          (!frame.aborted || header.stream == 32'(frame.bytes[5]))) begin
        stream = int'(header.stream);
        path   = int'(header.path);
      end else if (frame.aborted && frame.bytes.size() >= 6 && int'(frame.bytes[5]) < NumStreams) begin
        stream = int'(frame.bytes[5]);
        kind   = FrameData;
        path   = mode_path_a(model.streams[stream].mode_active);
      end else begin
        tb_fail(
            $sformatf(
            "port %0d frame %0d (cycle %0d): no stream to count it on", port, i, frame.first_cycle
            ));
      end
      model.count_frame(port, stream, path, kind, frame.bytes.size(), frame.aborted);
    end
    stat_counted[port] = frames.size();
  end
endfunction

// Reads every global and statistics counter and compares it with the
// model. The frame checker must have seen every frame, the event queue must
// have been read empty, and the block must have counted nothing for more
// than 32 cycles. The check runs in one thread, so that Verilator inlines
// one copy of it.
string stat_what;
bit stat_wanted;

task automatic stat_check(input string what);
  stat_what   = what;
  stat_wanted = 1'b1;
  wait (!stat_wanted);
endtask

initial begin
  stat_wanted = 1'b0;
  forever begin
    wait (stat_wanted);
    stat_compare(stat_what);
    stat_wanted = 1'b0;
  end
end

// All counters are read before the test fails
task automatic stat_compare(input string what);
  string       report;
  int unsigned words  [$];
  string       names  [$];
  report = "";
  stat_take_frames();
  for (int s = 0; s < NumStreams; s++)
    model.stream_stats[s][StreamStatUnrecoverable] = 64'(unrecoverable[s].size());

  // grants and parity frames agree with the frame checker
  for (int s = 0; s < NumStreams; s++) begin
    if (model.stream_stats[s][StreamStatSent] != 64'(stream_frames[s]) ||
        model.stream_stats[s][StreamStatParity] != 64'(parity_frames[s]))
      tb_fail($sformatf(
              "%s: stream %0d has %0d grants and %0d parity frames in the counts, %0d and %0d checked",
              what,
              s,
              model.stream_stats[s][StreamStatSent],
              model.stream_stats[s][StreamStatParity],
              stream_frames[s],
              parity_frames[s]
              ));
  end

  // global counters
  for (int i = 0; i < NumGlobalCounters; i++) begin
    int unsigned expected;
    int unsigned mask;
    int unsigned data;
    void'(model.reg_read(count_reg(count_e'(i)), expected, mask));
    reg_read(count_reg(count_e'(i)), data);
    if (((data ^ expected) & mask) != 0)
      report = {report, $sformatf(" COUNT[%0d] %0d (expected %0d)", i, data, expected)};
  end

  // statistics counters
  for (int s = 0; s < NumStreams; s++)
    for (int c = 0; c < NumStreamStats; c++) begin
      words.push_back(stream_stat_reg(s, c));
      names.push_back($sformatf("stream %0d %s", s, stream_stat_name(c)));
    end
  for (int p = 0; p < NumPaths; p++)
    for (int c = 0; c < NumPathStats; c++) begin
      words.push_back(path_stat_reg(p, c));
      names.push_back($sformatf(
                      "path %0d %s", p, c == 0 ? "FRAMES" : (c == 1 ? "BYTES" : "RATE_DECREASES")));
    end
  for (int n = 0; n < NumPorts; n++)
    for (int c = 0; c < NumPortStats; c++) begin
      words.push_back(port_stat_reg(n, c));
      names.push_back($sformatf("port %0d %s", n, c == 0 ? "FRAMES" : (c == 1 ? "BYTES" : "ABORTS")
                      ));
    end
  foreach (words[i]) begin
    longint unsigned expected;
    longint unsigned data;
    expected = model.stat_expected(words[i]);
    stat_read(words[i], data);
    if (data != expected)
      report = {report, $sformatf(" %s %0d (expected %0d)", names[i], data, expected)};
  end
  if (report != "") tb_fail({what, ":", report});
  else
    $display(
        "NOTE %s: %s: %0d statistics counters and %0d global counters match",
        current_test,
        what,
        NumStreams * NumStreamStats + NumPaths * NumPathStats + NumPorts * NumPortStats,
        NumGlobalCounters
    );
endtask

function automatic string stream_stat_name(input int counter);
  case (counter)
    StreamStatIngested:      return "PACKETS_INGESTED";
    StreamStatBytes:         return "BYTES_INGESTED";
    StreamStatSent:          return "PACKETS_SENT";
    StreamStatRetransmitted: return "RETRANSMITTED";
    StreamStatParity:        return "PARITY_FRAMES";
    StreamStatProbes:        return "PROBES";
    StreamStatDrops:         return "DROPS";
    StreamStatUnrecoverable: return "UNRECOVERABLE";
    StreamStatReclaims:      return "EARLY_RECLAIMS";
    default:                 return "PROTOCOL_ERRORS";
  endcase
endfunction

// Totals of one stream counter over every stream
function automatic longint unsigned stat_total(input stream_stat_e counter);
  longint unsigned total;
  total = 0;
  for (int s = 0; s < NumStreams; s++) total += model.stream_stat(s, counter);
  return total;
endfunction

// The high word returns what the last low-word read latched, whichever
// counter it was. Two counters are read interleaved and checked word by
// word against the model's latch.
task automatic stat_check_latch(input int unsigned first, input int unsigned second);
  reg_check(first, "low word read first");
  reg_check(second, "low word read second");
  reg_check(first + 4, "high word after the other counter's low word");
  reg_check(second + 4, "high word read last");
  reg_check(first + 4, "high word read again");
endtask

// Statistics words refuse writes
task automatic stat_check_read_only();
  int unsigned words[$] = '{
      stream_stat_reg(0, StreamStatIngested),
      stream_stat_reg(NumStreams - 1, StreamStatProtocol) + 4,
      path_stat_reg(0, PathStatBytes),
      port_stat_reg(1, PortStatAborts) + 4
  };
  int unsigned unmapped[$] = '{
      stream_stat_reg(0, NumStreamStats),
      stream_stat_reg(NumStreams, StreamStatIngested),
      path_stat_reg(0, NumPathStats),
      path_stat_reg(NumPaths, PathStatFrames),
      port_stat_reg(0, NumPortStats),
      port_stat_reg(NumPorts, PortStatFrames)
  };
  foreach (words[i]) reg_write_error(words[i], 32'h0000_0001);
  foreach (unmapped[i]) begin
    reg_write_error(unmapped[i], 32'h0000_0001);
    u_apb.read_expect_error(unmapped[i]);
  end
endtask
