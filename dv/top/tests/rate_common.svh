// ==========================================================================
// rate_common.svh : rate law and two-path helpers of the top-level tests
// ==========================================================================

// ==========================================================================
// State
// ==========================================================================

localparam int          RateTakeCycles  = 250;
localparam int unsigned RateTakeSlackNs = 2000;
localparam int          RateSettleCycles = 200;

jsn_tlm_rate_pkg::rate_path_t rate_paths[int];
int unsigned                  rate_decreases;
int unsigned                  rate_latency_ns;
bit                           rate_latency_known;
int                           rate_traffic_stream;
int                           rate_traffic_packets;
int                           rate_traffic_shortest;
int                           rate_traffic_longest;
int                           rate_traffic_backlog;
bit                           rate_traffic_done;

function automatic int unsigned tod_low();
  return tod_ns[31:0];
endfunction

// ==========================================================================
// Registers
// ==========================================================================

// The model package does not map path offsets from 0x10, so those go to the
// bus directly.
task automatic rate_path_write(input int path, input int unsigned offset, input int unsigned data);
  jsn_tlm_rate_pkg::rate_path_t entry;
  if (offset <= PathRetxFraction) reg_write(path_reg(path, offset), data);
  else u_apb.write(path_reg(path, offset), data);
  entry = rate_paths[path];
  jsn_tlm_rate_pkg::rate_write(entry, offset, data);
  rate_paths[path] = entry;
endtask

task automatic rate_law(input int path, input int unsigned floor_rate, input int unsigned ceiling,
                        input int unsigned loss_limit, input int unsigned rtt_limit,
                        input int unsigned step, input int unsigned shift);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathFloor,   floor_rate);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathCeiling, ceiling);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathLoss,    loss_limit);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathRtt,     rtt_limit);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathStep,    step);
  rate_path_write(path, jsn_tlm_rate_pkg::RatePathShift,   shift);
endtask

// Path rates written by the stream set-up tasks
function automatic void rate_sync_paths();
  for (int p = 0; p < NumPaths; p++) begin
    jsn_tlm_rate_pkg::rate_path_t entry;
    jsn_tlm_rate_pkg::rate_reset(entry);
    entry.rate_now = model.path_regs[p][1];
    rate_paths[p]  = entry;
  end
endfunction

task automatic rate_check_now(input int path, input string what);
  int unsigned data;
  u_apb.read(path_reg(path, jsn_tlm_rate_pkg::RatePathRateNow), data);
  if (data != rate_paths[path].rate_now)
    tb_fail($sformatf("%s: path %0d RATE_NOW 0x%08h, expected 0x%08h", what, path, data,
                      rate_paths[path].rate_now));
endtask

task automatic rate_check_decreases(input string what);
  int unsigned data;
  u_apb.read(RegCountBase + 4 * jsn_tlm_rate_pkg::RateCountDecrease, data);
  if (data != rate_decreases)
    tb_fail($sformatf("%s: RATE_DECREASE %0d, expected %0d", what, data, rate_decreases));
endtask

// ==========================================================================
// Reports
// ==========================================================================

// Runs the model for every take time from first to last and keeps the
// first outcome that hits the registers read back
function automatic bit rate_match(input int path, input int unsigned loss, input int unsigned echo,
                                  input int unsigned first, input int unsigned last,
                                  input int unsigned rate_seen, input int unsigned srtt_seen,
                                  output jsn_tlm_rate_pkg::rate_path_t chosen,
                                  output bit decreased, output int unsigned take,
                                  output int unsigned hits);
  jsn_tlm_rate_pkg::rate_path_t trial;
  bit trial_decreased;
  bit found;
  found   = 1'b0;
  hits = 0;
  chosen  = rate_paths[path];
  decreased = 1'b0;
  take    = first;
  for (int unsigned t = first; t != last + 1; t++) begin
    trial = rate_paths[path];
    void'(jsn_tlm_rate_pkg::rate_report(trial, loss, echo, t, trial_decreased));
    if (trial.rate_now != rate_seen || trial.srtt != srtt_seen) continue;
    hits++;
    if (found) continue;
    found     = 1'b1;
    chosen    = trial;
    decreased = trial_decreased;
    take      = t;
  end
  return found;
endfunction

// Sends one report of a stream naming a path, waits until it is taken and
// checks RATE_NOW and SRTT against the model. The echo puts the RTT sample
// at rtt plus the time from now to the take.
task automatic rate_report(input int stream, input int path, input int unsigned loss,
                           input int unsigned rtt, input string what);
  report_t                      report;
  jsn_tlm_rate_pkg::rate_path_t trial;
  jsn_tlm_rate_pkg::rate_path_t chosen;
  int                           index;
  int unsigned                  echo;
  int unsigned                  now_tod;
  int unsigned                  end_tod;
  int unsigned                  highest;
  int unsigned                  rate_seen;
  int unsigned                  srtt_seen;
  int unsigned                  take;
  int unsigned                  hits;
  bit                           decreased;
  bit                           found;
  bit                           learn;

  now_tod = tod_low();
  echo    = now_tod - rtt;
  if (echo == 0) echo = 1;
  report               = '{default: 0};
  report.session       = model.streams[stream].session;
  report.stream        = stream;
  report.path          = path;
  report.ack           = receiver.streams[stream].active ? receiver.streams[stream].ack :
                                                            model.streams[stream].first_seq;
  report.base          = report.ack;
  report.loss_fraction = loss;
  report.echo          = echo;

  // highest rate any take time can give, for the path monitor
  highest = rate_paths[path].rate_now;
  for (int unsigned t = 0; t <= 32'(RateTakeCycles) * 16; t += 4) begin
    bit unused;
    trial = rate_paths[path];
    void'(jsn_tlm_rate_pkg::rate_report(trial, loss, echo, now_tod + t, unused));
    if (trial.rate_now > highest) highest = trial.rate_now;
  end
  u_path_mon.expect_rate(path, cycle, cycle + 64'(RateTakeCycles), highest);

  index = queue_report(0, report, 0, cycle);
  for (int c = 0; c < 2000 && report_end(index) == 0; c++) @(posedge clk);
  if (report_end(index) == 0) tb_fail($sformatf("%s: report not sent", what));
  end_tod = tod_low();
  repeat (RateSettleCycles) @(posedge clk);
  u_apb.read(path_reg(path, jsn_tlm_rate_pkg::RatePathRateNow), rate_seen);
  u_apb.read(path_reg(path, jsn_tlm_rate_pkg::RatePathSrtt), srtt_seen);

  // Take time from the learned latency first, then anywhere in the window.
  // The latency is learned from a report whose SRTT gives it exactly.
  learn = !rate_paths[path].have_srtt || rate_paths[path].gain_g == 0;
  found = 1'b0;
  if (rate_latency_known)
    found = rate_match(path, loss, echo, end_tod + rate_latency_ns - 40,
                       end_tod + rate_latency_ns + 40, rate_seen, srtt_seen, chosen, decreased,
                       take, hits);
  if (!found) begin
    found = rate_match(path, loss, echo, end_tod - 64, end_tod + RateTakeSlackNs, rate_seen,
                       srtt_seen, chosen, decreased, take, hits);
    if (found && rate_latency_known)
      $display("NOTE %s: %s: report taken %0d ns after its end, learned %0d ns", current_test,
               what, take - end_tod, rate_latency_ns);
  end
  if (!found) begin
    trial = rate_paths[path];
    void'(jsn_tlm_rate_pkg::rate_report(trial, loss, echo, end_tod + 500, decreased));
    tb_fail($sformatf(
            "%s: path %0d RATE_NOW 0x%08h SRTT %0d, model 0x%08h SRTT %0d for a take 500 ns after the report (no take time from -64 to %0d ns hits)",
            what, path, rate_seen, srtt_seen, trial.rate_now, trial.srtt, RateTakeSlackNs));
  end
  if (learn && !rate_latency_known) begin
    rate_latency_ns    = take - end_tod;
    rate_latency_known = 1'b1;
  end
  rate_paths[path] = chosen;
  if (decreased) rate_decreases++;
  u_path_mon.expect_rate(path, cycle, cycle, chosen.rate_now);
  $display("NOTE %s: %s: path %0d loss 0x%04h echo %0d, RATE_NOW 0x%08h SRTT %0d, %s, taken %0d ns after the report's end (%0d take times match)",
           current_test, what, path, loss, echo, rate_seen, srtt_seen,
           decreased ? "decrease" : "no decrease", take - end_tod, hits);
endtask

// Waits until the path's last change is since ns old
task automatic rate_wait_since(input int path, input int unsigned since);
  for (int c = 0; c < 1_000_000; c++) begin
    if (tod_low() - rate_paths[path].last_change >= since) return;
    @(posedge clk);
  end
  tb_fail("rate_wait_since did not end");
endtask

// ==========================================================================
// Traffic and frame checking
// ==========================================================================

// Random payload lengths, at most rate_traffic_backlog packets ahead of the
// stream's departures
task automatic rate_send_random();
  rate_traffic_done = 1'b0;
  for (int i = 0; i < rate_traffic_packets; i++) begin
    while (int'(model.allocated_packets(rate_traffic_stream)) - stream_frames[rate_traffic_stream] >=
           rate_traffic_backlog)
      @(posedge clk);
    send(rate_traffic_stream, rate_traffic_shortest +
         int'($urandom % 32'(rate_traffic_longest - rate_traffic_shortest + 1)));
  end
  rate_traffic_done = 1'b1;
endtask

function automatic int unsigned two_path_b(input int unsigned mode);
  return (mode >> 24) & 32'h1F;
endfunction

// The data frames of a two-path stream are checked in sequence order, one
// port waiting for the other, because the model grants in that order. A
// frame on path B is checked against the mode with path B in place of A.
task automatic rate_check_frames();
  bit progress;
  do begin
    progress = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      egress_frame frames[$];
      frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
      while (checked_frames[port] < frames.size()) begin
        egress_frame frame;
        app_header_t header;
        int          app;
        int unsigned mode;
        bit          named;
        frame = frames[checked_frames[port]];
        app   = app_offset(frame.bytes);
        named = !frame.reset_abort && !frame.aborted && app >= 0 &&
            frame.bytes.size() >= app + AppHeaderBytes;
        if (named) begin
          header = parse_app_header(frame.bytes, app);
          named  = header.stream < NumStreams;
        end
        if (named) begin
          mode = model.streams[header.stream].mode_active;
          if ((mode & 32'h4) != 0 && header_kind(header) == FrameData) begin
            if (header.seq != model.streams[header.stream].next_seq) break;
            if (header.path == two_path_b(mode) && header.path != mode_path_a(mode))
              mode_queue[int'(header.stream)] = '{(mode & ~32'h001F_0000) | (header.path << 16)};
          end
        end
        if (!frame.reset_abort) check_frame(port, checked_frames[port], frame, 1'b0);
        if (named) mode_queue.delete(int'(header.stream));
        checked_frames[port]++;
        progress = 1'b1;
      end
    end
  end while (progress);
endtask

task automatic rate_frame_checker();
  while (threads_running) begin
    @(negedge clk);
    drain_monitors();
    rate_check_frames();
  end
endtask

// start_retx with the two-path frame checker
task automatic rate_start(input int unsigned probe_ticks = 16);
  model.release_loose = 1'b1;
  receiver            = new(NumStreams, NumPaths);
  reports_automatic   = 1'b0;
  report_delay        = 200;
  report_spacing      = 16;
  report_layout       = -1;
  report_port         = -1;
  event_gap           = 200;
  event_batch         = 64;
  last_report_sent    = 0;
  reports_built       = 0;
  shadow_path         = -1;
  shadow_delay        = 0;
  rate_decreases      = 0;
  rate_latency_known  = 1'b0;
  threads_running     = 1'b1;
  reg_write(RegProbeInterval, probe_ticks);
  foreach (last_release_retx[s]) last_release_retx[s] = model.streams[s].first_seq;
  fork
    rate_frame_checker();
    report_scheduler();
    event_reader();
  join_none
endtask

// Turns the rate law off and lets the receiver's reports settle the streams
task automatic rate_settle(input int streams[$], input int paths[$]);
  foreach (paths[i])
    rate_path_write(paths[i], jsn_tlm_rate_pkg::RatePathShift, rate_paths[paths[i]].gain_g << 8);
  reports_automatic = 1'b1;
  wait_written();
  wait_settled(streams);
  rate_check_frames();
  finish_retx(streams);
endtask

// Checks what is left: RATE_NOW of the law's paths, counters, pcap files
task automatic rate_close(input int streams[$], input int paths[$]);
  foreach (paths[i]) rate_check_now(paths[i], "after the law was turned off");
  rate_check_decreases("at the end");
  if (jsn_tlm_rate_pkg::RateCountDecrease < NumCounters)
    model.counts[jsn_tlm_rate_pkg::RateCountDecrease] = rate_decreases;
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask

task automatic rate_finish(input int streams[$], input int paths[$]);
  rate_settle(streams, paths);
  rate_close(streams, paths);
endtask

// Waits until the given number of frames has left a port and the next one
// is on the wire, then a few cycles more
task automatic rate_wait_on_wire(input int port, input int unsigned count);
  wait_frames(port, count);
  for (int c = 0; c < 100_000; c++) begin
    @(posedge clk);
    if (port == 0 ? g_sink[0].u_sink.in_frame : g_sink[1].u_sink.in_frame) break;
  end
  repeat (20) @(posedge clk);
  if (!(port == 0 ? g_sink[0].u_sink.in_frame : g_sink[1].u_sink.in_frame))
    tb_fail($sformatf("stimulus: no frame on the wire of port %0d after frame %0d", port, count));
endtask

// ==========================================================================
// Two-path streams
// ==========================================================================

// Stream on path A and path B with its own template, both paths at the
// given rates and depths
task automatic setup_two_path_stream(input int stream, input int path_a, input int port_a,
                                     input int path_b, input int port_b, input int template_index,
                                     input longint unsigned base, input int segment_units,
                                     input int unsigned rate, input int unsigned rate_a,
                                     input int unsigned rate_b, input int unsigned depth);
  int unsigned mode;
  setup_departing_stream(stream, path_a, port_a, 1'b0, 1'b0, template_index, base, segment_units,
                         rate, 7, 1'b1, 1'b1, -1, 1'b0);
  setup_path(path_b, port_b, rate_b, depth);
  reg_write(path_reg(path_a, PathRate), rate_a);
  reg_write(path_reg(path_a, PathDepth), depth);
  reg_write(path_reg(path_a, PathRetxFraction), 32'h0000_8000);
  reg_write(path_reg(path_b, PathRetxFraction), 32'h0000_8000);
  mode = make_mode(1'b0, 1'b0, template_index, path_a, 1'b1) | 32'h4 | (32'(path_b) << 24);
  reg_write(stream_reg(stream, StreamMode), mode);
  reg_write(stream_reg(stream, StreamCtrl),
            (model.streams[stream].session << 8) | CtrlCommit | CtrlEnable);
endtask

// First-departure data frames of a stream in sequence order, from the
// path monitor's log
function automatic void data_departures(input int stream,
                                        output jsn_tlm_rate_pkg::path_departure_t ordered[$]);
  ordered.delete();
  foreach (u_path_mon.departures[i]) begin
    if (u_path_mon.departures[i].stream != stream ||
        u_path_mon.departures[i].frame_type != TypeData ||
        (u_path_mon.departures[i].flags & (FlagRetx | FlagProbe)) != 0)
      continue;
    ordered.push_back(u_path_mon.departures[i]);
  end
  ordered.sort() with (item.seq);
endfunction
