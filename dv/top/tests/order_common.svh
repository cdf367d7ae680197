// ==========================================================================
// order_common.svh : probe order and probe wait at the egress ports
// ==========================================================================

typedef struct {
  int              stream;
  int unsigned     seq;
  int              port;
  longint unsigned first_cycle;
  real             deadline;
} order_frame_t;

order_frame_t    order_data      [NumStreams] [$];
order_frame_t    order_probes    [NumStreams] [$];
order_frame_t    order_port_data [  NumPorts] [$];
int              order_taken     [  NumPorts];
real             order_ideal     [NumStreams];
real             order_gap       [NumStreams];
int unsigned     order_rate      [NumStreams];
bit              order_running;
int unsigned     order_probe_count;

bit              order_wait_check;
int unsigned     order_wait_late_allowed;
longint unsigned order_wait_slack;
int unsigned     order_wait_probes;
longint unsigned order_wait_worst;

function automatic int order_frame_count(input int port);
  return port == 0 ? g_sink[0].u_sink.frames.size() : g_sink[1].u_sink.frames.size();
endfunction

function automatic egress_frame order_frame_at(input int port, input int index);
  return port == 0 ? g_sink[0].u_sink.frames[index] : g_sink[1].u_sink.frames[index];
endfunction

// Deadline of a data frame from the pacing rule: the ideal time advances by
// the frame length over the rate and restarts at a commit after it. Where a
// restarted schedule begins is open up to one gap after the commit, so the
// deadline is taken one gap late, which can only excuse a frame.
function automatic real order_deadline(input int stream, input int unsigned seq,
                                       input int unsigned length);
  tlm_stream       st;
  longint unsigned commit;
  real             ideal;
  st     = model.streams[stream];
  commit = 0;
  if (seq - st.first_seq < st.packets.size()) commit = st.packets[seq-st.first_seq].commit_cycle;
  ideal = order_ideal[stream];
  if (real'(commit) > ideal) ideal = real'(commit);
  order_gap[stream] = real'(length) * 16777216.0 / real'(order_rate[stream]);
  order_ideal[stream] = ideal + order_gap[stream];
  return ideal + order_gap[stream] + 260.0;
endfunction

// The wait bound is checked only where wait_check is set
task automatic order_start(input bit wait_check = 1'b0, input longint unsigned wait_slack = 0,
                           input int unsigned late_allowed = 0);
  order_wait_check        = wait_check;
  order_wait_slack        = wait_slack;
  order_wait_late_allowed = late_allowed;
  foreach (order_data[s]) begin
    order_data[s].delete();
    order_probes[s].delete();
    order_ideal[s] = 0.0;
    order_gap[s]   = 0.0;
    if (order_rate[s] == 0) order_rate[s] = 32'h0100_0000;
  end
  foreach (order_taken[p]) begin
    order_taken[p] = 0;
    order_port_data[p].delete();
  end
  order_probe_count = 0;
  order_wait_probes = 0;
  order_wait_worst  = 0;
  order_running     = 1'b1;
  fork
    order_checker();
  join_none
endtask

// Runs after the sinks have taken an edge and before the frame checker of
// the next falling edge, so an order fault is named before a later check
// fails on its consequences
task automatic order_checker();
  while (order_running) begin
    @(posedge clk);
    #2;
    for (int p = 0; p < NumPorts; p++) begin
      while (order_taken[p] < order_frame_count(p)) begin
        order_take(p, order_frame_at(p, order_taken[p]));
        order_taken[p]++;
      end
    end
  end
endtask

// A probe carries the next sequence number, which has not been sent, so
// every data frame of its stream before it has a lower number and every
// data frame after it has its number or a higher one
function automatic void order_take(input int port, input egress_frame frame);
  int           app;
  app_header_t  header;
  frame_kind_e  kind;
  order_frame_t entry;
  int           stream;
  if (frame.aborted || frame.reset_abort) return;
  app = app_offset(frame.bytes);
  if (app < 0 || frame.bytes.size() < app + AppHeaderBytes) return;
  header = parse_app_header(frame.bytes, app);
  kind   = header_kind(header);
  stream = int'(header.stream);
  if (stream >= NumStreams || (kind != FrameData && kind != FrameProbe)) return;
  entry.stream      = stream;
  entry.seq         = header.seq;
  entry.port        = port;
  entry.first_cycle = frame.first_cycle;
  entry.deadline    = 0.0;

  if (kind == FrameData) begin
    foreach (order_probes[stream][i]) order_pair(order_probes[stream][i], entry);
    entry.deadline = order_deadline(stream, header.seq, frame.bytes.size());
    order_data[stream].push_back(entry);
    order_port_data[port].push_back(entry);
    return;
  end

  order_probe_count++;
  if (order_wait_check) order_wait(entry);
  foreach (order_data[stream][i]) order_pair(entry, order_data[stream][i]);
  order_probes[stream].push_back(entry);
endfunction

function automatic void order_pair(input order_frame_t probe, input order_frame_t data);
  if (data.first_cycle < probe.first_cycle && serial_diff(data.seq, probe.seq) >= 0)
    tb_fail($sformatf(
            "probe of stream %0d seq %0d left on port %0d at cycle %0d, after data frame %0d left on port %0d at cycle %0d, so its number was already sent",
            probe.stream, probe.seq, probe.port, probe.first_cycle, data.seq, data.port,
            data.first_cycle));
  if (data.first_cycle > probe.first_cycle && serial_diff(data.seq, probe.seq) < 0)
    tb_fail($sformatf(
            "data frame of stream %0d seq %0d left on port %0d at cycle %0d, after the probe with seq %0d that left on port %0d at cycle %0d",
            data.stream, data.seq, data.port, data.first_cycle, probe.seq, probe.port,
            probe.first_cycle));
endfunction

// Wait bound of a probe. The stream's last data grant or probe before the
// probe was issued lies no later than the last data frame or probe of the
// stream that left before it, because every data frame granted before the
// probe leaves ahead of it. The probe is issued at most two intervals and
// one tick after that, and is ready to leave within order_wait_slack
// cycles of its issue. From then on, at each frame end the probe goes
// unless a fetched data frame would still meet its deadline, so only data
// frames that start no later than their deadline may go ahead of it. Up to
// order_wait_late_allowed late frames are let through for the frame whose
// start was decided as the probe became ready, and one more for each probe
// of another stream that left the port in the meantime, because that probe
// may have held the port's retransmit area and kept this one from its check.
function automatic void order_wait(input order_frame_t probe);
  longint unsigned last;
  longint unsigned ready;
  int unsigned     late;
  int unsigned     others;
  order_frame_t    first_late;
  last = 0;
  foreach (order_data[probe.stream][i])
    if (order_data[probe.stream][i].first_cycle < probe.first_cycle &&
        order_data[probe.stream][i].first_cycle > last)
      last = order_data[probe.stream][i].first_cycle;
  foreach (order_probes[probe.stream][i])
    if (order_probes[probe.stream][i].first_cycle > last)
      last = order_probes[probe.stream][i].first_cycle;
  if (last == 0) return;
  ready = last + 64'(2 * model.probe_interval + 1) * 64'(model.tick_div) + order_wait_slack;
  if (probe.first_cycle <= ready) return;

  order_wait_probes++;
  if (probe.first_cycle - ready > order_wait_worst) order_wait_worst = probe.first_cycle - ready;
  others = 0;
  foreach (order_probes[s])
    foreach (order_probes[s][i])
      if (order_probes[s][i].port == probe.port && order_probes[s][i].first_cycle > last &&
          s != probe.stream)
        others++;
  late = 0;
  foreach (order_port_data[probe.port][i]) begin
    order_frame_t data;
    data = order_port_data[probe.port][i];
    if (data.first_cycle <= ready || data.first_cycle >= probe.first_cycle) continue;
    if (real'(data.first_cycle) <= data.deadline) continue;
    if (late == 0) first_late = data;
    late++;
  end
  if (late > order_wait_late_allowed + others)
    tb_fail($sformatf(
            "probe of stream %0d seq %0d left on port %0d at cycle %0d, %0d cycles after it was due to be ready at cycle %0d (last frame of its stream at cycle %0d), behind %0d data frames already past their deadline (%0d allowed), the first stream %0d seq %0d at cycle %0d, %0.0f cycles late",
            probe.stream, probe.seq, probe.port, probe.first_cycle, probe.first_cycle - ready,
            ready, last, late, order_wait_late_allowed + others, first_late.stream, first_late.seq,
            first_late.first_cycle, real'(first_late.first_cycle) - first_late.deadline));
endfunction

task automatic order_stop();
  repeat (4) @(posedge clk);
  order_running = 1'b0;
  @(posedge clk);
  $display("NOTE %s: %0d probes checked for order, %0d past their ready point, worst %0d cycles past it",
           current_test, order_probe_count, order_wait_probes, order_wait_worst);
endtask
