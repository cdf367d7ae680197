// ==========================================================================
// retx_path_change_offsets.svh : mode commit swept across a retransmit check
// ==========================================================================

// Replica of each path's retransmit share, filled at RATE x RETX_FRACTION up
// to DEPTH from empty at reset and charged at each retransmission's or
// probe's first beat. The block charges at the grant, before the frame
// leaves, so the replica is lenient by the refill between the two.
real             share_level[NumPaths];
longint unsigned share_cycle[NumPaths];
int              offset_now;

function automatic real share_rate(input int path);
  return real'(model.path_regs[path][PathRate / 4]) / 16777216.0 *
      real'(model.path_regs[path][PathRetxFraction / 4]) / 65536.0;
endfunction

function automatic void share_charge(input egress_frame frame, input int port);
  int          app;
  int          path;
  int          stream;
  real         depth;
  real         charge;
  app_header_t header;
  frame_kind_e kind;
  if (frame.reset_abort || frame.aborted) return;
  app    = app_offset(frame.bytes);
  header = parse_app_header(frame.bytes, app);
  kind   = header_kind(header);
  if (kind != FrameRetx && kind != FrameProbe) return;
  path   = int'(header.path);
  stream = int'(header.stream);
  depth  = real'(model.path_regs[path][PathDepth / 4]);
  share_level[path] += share_rate(path) * real'(frame.first_cycle - share_cycle[path]);
  if (share_level[path] > depth) share_level[path] = depth;
  share_cycle[path] = frame.first_cycle;
  charge = kind == FrameProbe ? real'(frame.bytes.size()) :
      real'(model.streams[stream].segment_units * 64 + Ipv4AppHeader);
  if (share_level[path] < charge)
    tb_fail($sformatf(
            "offset %0d: %s of stream %0d seq %0d left on path %0d (port %0d) at cycle %0d with %0.0f bytes in the path's retransmit share, below the %0.0f it needs",
            offset_now, kind == FrameProbe ? "probe" : "retransmission", stream, header.seq, path,
            port, frame.first_cycle, share_level[path], charge));
  share_level[path] -= charge;
endfunction

// Frame checker of this test. Each port carries one path, so the frames of
// a port are checked in the mode that names its path, and a retransmission
// checked before a commit may leave on the old path after it.
int unsigned port_mode[NumPorts];

task automatic path_change_checker();
  while (threads_running) begin
    @(negedge clk);
    drain_monitors();
    for (int port = 0; port < NumPorts; port++) begin
      egress_frame frames[$];
      frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
      for (int i = checked_frames[port]; i < frames.size(); i++) share_charge(frames[i], port);
      mode_queue[0] = '{port_mode[port]};
      check_new_frames(port);
      mode_queue.delete(0);
    end
  end
endtask

// Stream 0 sends on path 0 (port 0, share of half the rate). Path 1 on
// port 1 has a RETX_FRACTION of 0, so its share never holds a frame. For
// every offset, a report marks one lost packet and the stream is moved to
// path 1 that many cycles after the report's last beat. The lost packet
// must leave on path 0, when checked before the commit, or wait. The
// stream then returns to path 0 and the packet must be delivered.
task automatic test_retx_path_change_offsets();
  int              streams[$] = '{0};
  int unsigned     mode_old;
  int unsigned     mode_new;
  int unsigned     session;
  int              last_offset;
  int              resent_before;
  int              waited;
  string           outcome;

  start_test("retx_path_change_offsets");
  u_mem.read_latency = 26;
  if (!$value$plusargs("OFFSETS=%d", last_offset)) last_offset = 56;

  // share of path 1 empty from reset, so it is set before the rate
  reg_write(path_reg(1, PathPort), 1);
  reg_write(path_reg(1, PathRetxFraction), 0);
  reg_write(path_reg(1, PathRate), 32'h2000_0000);
  reg_write(path_reg(1, PathDepth), 65536);
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 30, 64'h00_7400_0000, 4, 32'h1000_0000, 7, 1'b1);
  mode_old = model.streams[0].mode_active;
  mode_new = make_mode(1'b0, 1'b0, 30, 1, 1'b1);
  session  = model.streams[0].session;
  port_mode[0] = mode_old;
  port_mode[1] = mode_new;
  foreach (share_level[p]) begin
    share_level[p] = 0.0;
    share_cycle[p] = cycle;
  end

  start_fault_threads(1'b0);
  reports_automatic = 1'b0;
  fork
    path_change_checker();
  join_none

  resent_before = 0;
  waited        = 0;
  outcome       = "";
  for (int offset = 0; offset <= last_offset; offset++) begin
    report_t         reports[$];
    int unsigned     lost;
    int              index;
    int              sent;
    longint unsigned ended;
    bit              early;
    offset_now = offset;

    // five packets, the third lost
    lost = model.streams[0].next_seq + 2;
    g_sink[0].u_sink.drop_data_seqs.push_back(lost);
    sent = stream_frames[0];
    for (int i = 0; i < 5; i++) send(0, 256);
    for (int c = 0; c < 20_000 && stream_frames[0] < sent + 5; c++) @(negedge clk);
    if (stream_frames[0] < sent + 5) tb_fail($sformatf("offset %0d: packets not sent", offset));
    reg_write(stream_reg(0, StreamMode), mode_new);
    repeat (40) @(posedge clk);

    // the report, then the commit offset cycles after its last beat
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle);
    ended = 0;
    for (int c = 0; c < 2000 && ended == 0; c++) begin
      @(posedge clk);
      ended = report_end(index);
    end
    if (ended == 0) tb_fail($sformatf("offset %0d: report not sent", offset));
    while (cycle < ended + 64'(offset)) @(posedge clk);
    reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlCommit | CtrlEnable);
    repeat (600) @(posedge clk);
    early = was_resent(0, lost);
    if (early) resent_before++;
    else waited++;
    outcome = {outcome, early ? "L" : "W"};

    // back to path 0, where the packet must leave
    reg_write(stream_reg(0, StreamMode), mode_old);
    reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlCommit | CtrlEnable);
    for (int c = 0; c < 5000 && !delivered[0].exists(lost); c++) @(negedge clk);
    if (!delivered[0].exists(lost))
      tb_fail($sformatf("offset %0d: seq %0d not delivered after the stream returned to path 0",
                        offset, lost));

    // acknowledge everything, so no probe is owed
    reports.delete();
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle);
    for (int c = 0; c < 2000 && report_end(index) == 0; c++) @(posedge clk);
    repeat (100) @(posedge clk);
  end

  // L: left on path 0 before the commit, W: waited for path 0
  $display("NOTE %s: offsets 0 to %0d: %s", current_test, last_offset, outcome);
  if (resent_before == 0 || waited == 0)
    tb_fail($sformatf("the offsets did not straddle the check (%0d left first, %0d waited)",
                      resent_before, waited));
  reports_automatic = 1'b1;
  end_retx_test(streams);
endtask
