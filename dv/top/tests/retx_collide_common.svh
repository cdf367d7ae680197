// ==========================================================================
// retx_collide_common.svh : retransmit scheduler port monitor
// ==========================================================================

// Handshakes at the ports of jsn_retx, as named in its datasheet, with the
// cycle in which each completes. The collision tests use them only to show
// that their case happened, never as expected values.
typedef struct {
  longint unsigned cycle;
  int unsigned     stream;
  int unsigned     seq;
  int unsigned     ack;
  int unsigned     base;
  int unsigned     path;
  int              status;
  bit              probe;
} retx_port_event_t;

retx_port_event_t port_reports   [$];
retx_port_event_t port_presented [$];
retx_port_event_t port_checks    [$];
retx_port_event_t port_answers   [$];
retx_port_event_t port_commits   [$];
retx_port_event_t port_acks      [$];
retx_port_event_t port_events    [$];
bit               port_check_shown;

// The netlist has no struct ports inside, so the gate-level build leaves
// the monitor out and the collision tests do not run there.
`ifndef JSN_GLS
initial begin
  retx_port_event_t entry;
  port_check_shown = 1'b0;
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      port_check_shown = 1'b0;
      continue;
    end
    entry = '{default: 0};
    entry.cycle = cycle;

    // report
    if (u_dut.u_retx.report_valid_i) begin
      entry.stream = int'(u_dut.u_retx.report_i.stream);
      entry.ack    = u_dut.u_retx.report_i.ack_point;
      entry.base   = u_dut.u_retx.report_i.base;
      entry.path   = int'(u_dut.u_retx.report_i.path);
      port_presented.push_back(entry);
      if (u_dut.u_retx.report_ready_o) port_reports.push_back(entry);
    end

    // check request, noted when it appears
    if (u_dut.u_retx.retx_req_valid_o && !port_check_shown) begin
      entry        = '{default: 0};
      entry.cycle  = cycle;
      entry.stream = int'(u_dut.u_retx.retx_req_o.stream);
      entry.seq    = u_dut.u_retx.retx_req_o.seq;
      entry.path   = int'(u_dut.u_retx.retx_req_o.path);
      entry.probe  = u_dut.u_retx.retx_req_o.kind == jsn_pkg::KindProbe;
      port_checks.push_back(entry);
    end
    port_check_shown = u_dut.u_retx.retx_req_valid_o && !u_dut.u_retx.retx_req_ready_i;

    // check answer
    if (u_dut.u_retx.retx_rsp_valid_i) begin
      entry        = '{default: 0};
      entry.cycle  = cycle;
      entry.stream = int'(u_dut.u_retx.retx_rsp_i.frame.stream);
      entry.seq    = u_dut.u_retx.retx_rsp_i.frame.seq;
      entry.status = int'(u_dut.u_retx.retx_rsp_i.status);
      entry.probe  = u_dut.u_retx.retx_rsp_i.frame.kind == jsn_pkg::KindProbe;
      port_answers.push_back(entry);
    end

    // mode commit
    if (u_dut.u_retx.mode_commit_valid_i && u_dut.u_retx.mode_commit_ready_i) begin
      entry        = '{default: 0};
      entry.cycle  = cycle;
      entry.stream = int'(u_dut.u_retx.mode_commit_i.stream);
      entry.path   = int'(u_dut.u_retx.mode_commit_i.mode.path_a);
      port_commits.push_back(entry);
    end

    // ACK output
    if (u_dut.u_retx.ack_valid_o && u_dut.u_retx.ack_ready_i) begin
      entry        = '{default: 0};
      entry.cycle  = cycle;
      entry.stream = int'(u_dut.u_retx.ack_o.stream);
      entry.ack    = u_dut.u_retx.ack_o.ack_point;
      entry.base   = u_dut.u_retx.ack_o.base;
      port_acks.push_back(entry);
    end

    // unrecoverable event
    if (u_dut.u_retx.unrec_valid_o && u_dut.u_retx.unrec_ready_i) begin
      entry        = '{default: 0};
      entry.cycle  = cycle;
      entry.stream = int'(u_dut.u_retx.unrec_o.stream);
      entry.seq    = u_dut.u_retx.unrec_o.number;
      port_events.push_back(entry);
    end
  end
end
`endif

function automatic void clear_port_events();
  port_reports.delete();
  port_presented.delete();
  port_checks.delete();
  port_answers.delete();
  port_commits.delete();
  port_acks.delete();
  port_events.delete();
endfunction

// Cycle of the first entry of a stream and sequence number at or after a
// cycle, 0 when there is none
function automatic longint unsigned first_check(input int unsigned stream, input int unsigned seq,
                                                input longint unsigned after);
  foreach (port_checks[i])
    if (port_checks[i].stream == stream && port_checks[i].seq == seq && !port_checks[i].probe &&
        port_checks[i].cycle >= after)
      return port_checks[i].cycle;
  return 0;
endfunction

function automatic longint unsigned first_answer(input int unsigned stream, input int unsigned seq,
                                                 input longint unsigned after);
  foreach (port_answers[i])
    if (port_answers[i].stream == stream && port_answers[i].seq == seq && !port_answers[i].probe &&
        port_answers[i].cycle >= after)
      return port_answers[i].cycle;
  return 0;
endfunction

function automatic longint unsigned first_report(input int unsigned stream,
                                                 input longint unsigned after);
  foreach (port_reports[i])
    if (port_reports[i].stream == stream && port_reports[i].cycle >= after)
      return port_reports[i].cycle;
  return 0;
endfunction

function automatic int count_reports(input int unsigned stream, input longint unsigned after);
  int count;
  count = 0;
  foreach (port_reports[i]) if (port_reports[i].stream == stream && port_reports[i].cycle >= after) count++;
  return count;
endfunction

function automatic longint unsigned first_commit(input int unsigned stream,
                                                 input longint unsigned after);
  foreach (port_commits[i])
    if (port_commits[i].stream == stream && port_commits[i].cycle >= after)
      return port_commits[i].cycle;
  return 0;
endfunction

// Retransmissions of one sequence number that left a port
function automatic int resent_count(input int stream, input int unsigned seq);
  int count;
  count = 0;
  if (stream < 0 || stream >= NumStreams) return 0;
  foreach (retx_frames[stream][i]) if (retx_frames[stream][i].seq == seq) count++;
  return count;
endfunction

// Waits until a queued report has left its port, 0 when it did not
task automatic wait_report_end(input int index, output longint unsigned ended,
                               input int limit = 4000);
  ended = 0;
  for (int c = 0; c < limit && ended == 0; c++) begin
    @(posedge clk);
    ended = report_end(index);
  end
endtask
