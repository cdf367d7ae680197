// ==========================================================================
// mode_common.svh : mode commit helpers of the mode suite
// ==========================================================================

// ==========================================================================
// State
// ==========================================================================

typedef struct {
  int unsigned     seq;
  int              port;
  int              path;
  longint unsigned start;
  int unsigned     length;
  int unsigned     mask;
  int              phase;
} modes_frame_t;

// Mode and parity mode of each phase, phase 0 being the one set up before
// the traffic. Commit i starts phase i.
int              modes_stream;
bit              modes_skip;
int              modes_current;
int unsigned     modes_list      [$];
int unsigned     modes_parity    [$];
longint unsigned modes_start     [$];
longint unsigned modes_end       [$];
longint unsigned modes_start_tod [$];
longint unsigned modes_end_tod   [$];
int unsigned     modes_seq_read  [$];
modes_frame_t    modes_frames    [$];
longint unsigned modes_blocked   [NumPorts];

// Traffic of the forked source, kept here for Verilator's fork rule
int              modes_traffic_stream;
int              modes_traffic_packets;
int              modes_traffic_shortest;
int              modes_traffic_longest;
int              modes_traffic_backlog;

// ==========================================================================
// Set-up and commits
// ==========================================================================

// Takes the stream's active mode as phase 0 and starts the frame checker
task automatic modes_begin(input int stream, input bit allow_skip = 1'b0);
  modes_stream  = stream;
  modes_skip    = allow_skip;
  modes_current = 0;
  modes_list    = '{model.streams[stream].mode_active};
  modes_parity  = '{model.streams[stream].parity_active};
  modes_start   = '{0};
  modes_end     = '{0};
  modes_start_tod = '{0};
  modes_end_tod = '{0};
  modes_seq_read = '{model.streams[stream].first_seq};
  modes_frames.delete();
  foreach (modes_blocked[p]) modes_blocked[p] = 0;
  threads_running = 1'b1;
  fork
    modes_checker();
  join_none
endtask

// Writes the shadow registers, commits them and reads NEXT_SEQ, MODE_ACTIVE
// and PARITY_ACTIVE at once after the commit's write has completed
task automatic modes_commit(input int unsigned mode, input int unsigned parity);
  int unsigned seq;
  int          stream;
  stream = modes_stream;
  reg_write(stream_reg(stream, StreamMode), mode);
  reg_write(stream_reg(stream, StreamModeParity), parity);
  modes_list.push_back(mode & ModeMask);
  modes_parity.push_back(parity & ModeParityMask);
  modes_start.push_back(cycle);
  modes_start_tod.push_back(tod_ns);
  reg_write(stream_reg(stream, StreamCtrl),
            (model.streams[stream].session << 8) | CtrlEnable | CtrlCommit);
  modes_end.push_back(cycle);
  modes_end_tod.push_back(tod_ns);
  reg_read(stream_reg(stream, StreamNextSeq), seq);
  modes_seq_read.push_back(seq);
  reg_check(stream_reg(stream, StreamModeActive), "MODE_ACTIVE after the commit");
  reg_check(stream_reg(stream, StreamParityActive), "PARITY_ACTIVE after the commit");
endtask

// A commit the specification refuses: PSLVERR, and neither active mode moves
task automatic modes_commit_refused(input int unsigned mode, input int unsigned parity);
  int stream;
  stream = modes_stream;
  reg_write(stream_reg(stream, StreamMode), mode);
  reg_write(stream_reg(stream, StreamModeParity), parity);
  reg_write_error(stream_reg(stream, StreamCtrl),
                  (model.streams[stream].session << 8) | CtrlEnable | CtrlCommit);
  reg_check(stream_reg(stream, StreamModeActive), "MODE_ACTIVE after a refused commit");
  reg_check(stream_reg(stream, StreamParityActive), "PARITY_ACTIVE after a refused commit");
  reg_check(stream_reg(stream, StreamCtrl), "CTRL after a refused commit");
endtask

// Random payloads kept at most backlog packets ahead of the departures
task automatic modes_traffic(input int stream, input int packets, input int shortest,
                             input int longest, input int backlog = 16);
  modes_traffic_stream   = stream;
  modes_traffic_packets  = packets;
  modes_traffic_shortest = shortest;
  modes_traffic_longest  = longest;
  modes_traffic_backlog  = backlog;
  source_done            = 1'b0;
  fork
    modes_source();
  join_none
endtask

task automatic modes_source();
  send_random(modes_traffic_stream, modes_traffic_packets, modes_traffic_shortest,
              modes_traffic_longest, modes_traffic_backlog);
  source_done = 1'b1;
endtask

task automatic modes_wait_frames(input int count, input int limit = 200_000);
  for (int c = 0; c < limit; c++) begin
    if (stream_frames[modes_stream] >= count) return;
    @(posedge clk);
  end
  tb_fail($sformatf("stimulus: stream %0d sent %0d data frames of %0d", modes_stream,
                    stream_frames[modes_stream], count));
endtask

// ==========================================================================
// Frame checking
// ==========================================================================

// A frame on path B of a two-path mode is built as on a mode with path B
// in place of path A
function automatic int unsigned modes_effective(input int unsigned mode, input int path);
  if ((mode & ModeTwoPath) != 0 && path == mode_path_b(mode) && path != mode_path_a(mode))
    return (mode & ~32'h001F_0000) | (32'(path) << 16);
  return mode;
endfunction

// Records which phases' modes a data frame of the stream matches wholly
// and returns the mode the frame checker is to compare it with. The group
// fields are taken from the header here, because the frame checker
// compares them with the model. ahead is the number of frames of the same
// check on the frame's path before it, whose path sequence numbers the
// model has not yet counted.
function automatic int unsigned modes_classify(input int port, input egress_frame frame,
                                               input int app, input app_header_t header,
                                               input int ahead);
  tlm_stream    st;
  tlm_packet    packet;
  byte_queue_t  expected;
  modes_frame_t entry;
  int           pick;
  int           path;
  int unsigned  granted_seq;

  st     = model.streams[modes_stream];
  path   = int'(header.path);
  packet = null;
  foreach (st.sendable[i]) begin
    if (st.sendable[i].sample_time == header.sample_time) begin
      packet = st.sendable[i];
      break;
    end
  end

  entry = '{seq: header.seq, port: port, path: path, start: frame.first_cycle,
            length: frame.bytes.size(), mask: 0, phase: -1};
  pick  = -1;
  if (packet != null && path < NumPaths) begin
    // The packet's sequence number is assigned when the frame checker
    // grants it, which gives the one in the header, as the frames are
    // handed over in sequence order. It is set here for the trial frames.
    granted_seq = packet.seq;
    packet.seq  = header.seq;
    foreach (modes_list[j]) begin
      int unsigned mode;
      int unsigned parity;
      bit          fields;
      mode   = modes_effective(modes_list[j], path);
      parity = modes_parity[j];
      if (mode_path_a(mode) != path || model.path_port(path) != port) continue;
      if (parity_on(parity))
        fields = header.group != 0 && int'(header.k) == parity_k(parity) &&
            int'(header.r) == parity_r(parity);
      else fields = header.group == 0 && header.k == 0 && header.r == 0;
      if (!fields) continue;
      model.data_frame(packet, mode, model.path_seq[path] + 32'(ahead), frame.departure_tod,
                       expected, FrameData, header.release_point, -1, 0, header.group,
                       header.index, header.k, header.r, header.flags & FlagLastOfGroup, path);
      if (frame_diff(frame.bytes, expected, app) != "") continue;
      entry.mask = entry.mask | (32'd1 << j);
      if (pick < 0 && j >= modes_current) pick = j;
    end
    packet.seq = granted_seq;
  end
  modes_frames.push_back(entry);

  // With no match the current mode is compared, which reports the difference
  if (pick >= 0) modes_current = pick;
  return modes_effective(modes_list[modes_current], path);
endfunction

// Hands the captured frames of both ports to the frame checker. The model
// grants in sequence order, so a port is handed over only when its new
// data frames of the stream follow on from the model's next sequence
// number, and otherwise waits for the other port. A port that waits for
// long is handed over anyway, so a frame sent out of order fails in the
// frame checker.
task automatic modes_check_frames();
  bit progress;
  do begin
    progress = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      egress_frame frames[$];
      int unsigned modes[$];
      int          ahead[int];
      int unsigned next;
      bit          ready;
      frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
      modes.delete();
      ahead.delete();
      if (checked_frames[port] >= frames.size()) continue;

      // order against the other port
      ready = 1'b1;
      next  = model.streams[modes_stream].next_seq;
      for (int i = checked_frames[port]; i < frames.size(); i++) begin
        app_header_t header;
        int          app;
        if (frames[i].reset_abort || frames[i].aborted) continue;
        app = app_offset(frames[i].bytes);
        if (app < 0 || frames[i].bytes.size() < app + AppHeaderBytes) continue;
        header = parse_app_header(frames[i].bytes, app);
        if (int'(header.stream) != modes_stream || header_kind(header) != FrameData) continue;
        if (header.seq != next) begin
          ready = 1'b0;
          break;
        end
        next++;
      end
      if (!ready) begin
        if (modes_blocked[port] == 0) modes_blocked[port] = cycle;
        if (cycle - modes_blocked[port] < 64'd20_000) continue;
      end
      modes_blocked[port] = 0;

      // modes of the stream's data frames
      for (int i = checked_frames[port]; i < frames.size(); i++) begin
        app_header_t header;
        int          app;
        int          path;
        int unsigned mode;
        if (frames[i].reset_abort || frames[i].aborted) continue;
        app = app_offset(frames[i].bytes);
        if (app < 0 || frames[i].bytes.size() < app + AppHeaderBytes) continue;
        header = parse_app_header(frames[i].bytes, app);
        path   = int'(header.path);
        if (!ahead.exists(path)) ahead[path] = 0;
        if (int'(header.stream) == modes_stream && header_kind(header) == FrameData) begin
          mode = modes_classify(port, frames[i], app, header, ahead[path]);
          if (modes.size() == 0 || modes[$] != mode) modes.push_back(mode);
        end
        ahead[path]++;
      end
      if (modes.size() != 0) mode_queue[modes_stream] = modes;
      check_new_frames(port, modes_skip);
      progress = 1'b1;
    end
  end while (progress);
endtask

task automatic modes_checker();
  while (threads_running) begin
    @(negedge clk);
    drain_monitors();
    modes_check_frames();
  end
endtask

// Stops the checker and checks what is left
task automatic modes_stop();
  repeat (200) @(posedge clk);
  threads_running = 1'b0;
  repeat (2) @(negedge clk);
  drain_monitors();
  modes_check_frames();
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
endtask

// ==========================================================================
// Switch rules
// ==========================================================================

// Gives every data frame, in sequence order, a phase whose mode it matches.
// Phases never go back. A frame at or after the NEXT_SEQ read of commit i
// is in phase i or later, and a frame whose first beat left before commit
// i began was granted before it, so it is in an earlier phase. The lowest
// phase that fits is taken, which leaves the most room to later frames.
function automatic string modes_verify();
  int phase;
  modes_frames.sort() with (item.seq);
  phase = 0;
  foreach (modes_frames[f]) begin
    int low;
    int high;
    int j;
    low  = 0;
    high = modes_list.size() - 1;
    for (int i = 1; i < modes_list.size(); i++) begin
      if (serial_diff(modes_frames[f].seq, modes_seq_read[i]) >= 0) low = i;
      if (modes_frames[f].start < modes_start[i] && high >= i) high = i - 1;
    end
    j = phase > low ? phase : low;
    while (j <= high && ((modes_frames[f].mask >> j) & 1) == 0) j++;
    if (j > high)
      return $sformatf(
          "stream %0d seq %0d (port %0d, path %0d, first beat at cycle %0d) matches the modes of phases %s, it must be in phase %0d to %0d after phase %0d",
          modes_stream, modes_frames[f].seq, modes_frames[f].port, modes_frames[f].path,
          modes_frames[f].start, modes_phase_text(modes_frames[f].mask), low, high, phase);
    phase = j;
    modes_frames[f].phase = j;
  end
  if (phase != modes_list.size() - 1)
    return $sformatf("stimulus: no data frame of stream %0d in the mode of commit %0d",
                     modes_stream, modes_list.size() - 1);
  return "";
endfunction

function automatic string modes_phase_text(input int unsigned mask);
  string text;
  text = "";
  for (int j = 0; j < 32; j++)
    if (((mask >> j) & 1) != 0) text = {text, text == "" ? "" : ",", $sformatf("%0d", j)};
  return text == "" ? "none" : text;
endfunction

// Where each commit took effect, and how many frames of the old mode left
// after the commit began
task automatic modes_note();
  for (int i = 1; i < modes_list.size(); i++) begin
    int          switch_index;
    int          in_flight;
    switch_index = -1;
    in_flight    = 0;
    foreach (modes_frames[f]) begin
      if (modes_frames[f].phase >= i && switch_index < 0) switch_index = f;
      if (modes_frames[f].phase < i && modes_frames[f].start >= modes_start[i]) in_flight++;
    end
    $display(
        "NOTE %s: commit %0d took %0d cycles, NEXT_SEQ read %0d, new mode from seq %0d at the latest, %0d old-mode frames left after the commit began",
        current_test, i, modes_end[i] - modes_start[i], modes_seq_read[i],
        switch_index < 0 ? -1 : int'(modes_frames[switch_index].seq), in_flight);
  end
endtask

// Common end of a test whose stream sends every packet it ingests. With
// parity the group timeout is turned on once the source is done, so that
// the last group closes, and stays off while the commits are checked.
task automatic modes_end_test(input bit parity = 1'b0);
  string error;
  wait (source_done);
  wait_written();
  if (parity) reg_write(RegGroupTimeout, 32);
  wait_parity_done('{modes_stream});
  modes_stop();
  if (stream_frames[modes_stream] != int'(model.expected_frames(modes_stream)))
    tb_fail($sformatf("stream %0d sent %0d frames, expected %0d", modes_stream,
                      stream_frames[modes_stream], model.expected_frames(modes_stream)));
  error = modes_verify();
  if (error != "") tb_fail(error);
  modes_note();
  if (parity) note_groups(modes_stream);
  check_counters();
  check_stream_pointers(modes_stream);
  check_pcap(0);
  check_pcap(1);
endtask

// Second template of a stream: same layout, other source address, TTL or
// hop limit and UDP source port
function automatic void modes_other_template(input bit ipv6, input bit vlan, input int stream,
                                             output byte unsigned entry[TemplateBytes]);
  int ip;
  int udp;
  make_template(ipv6, vlan, stream, entry);
  ip          = vlan ? 18 : 14;
  udp         = ip + (ipv6 ? 40 : 20);
  entry[10]   = 8'h7E;
  entry[11]   = 8'h21;
  entry[ip+(ipv6 ? 7 : 8)] = 8'd31;
  entry[udp+1] = 8'h9C;
endfunction
