// ==========================================================================
// retx_commit_each_cycle.svh : mode commit at every cycle of a selection
// ==========================================================================

// Set up as retx_path_change_offsets: stream 0 on path 0, path 1 without a
// retransmit share. Each round a report that marks one lost packet is
// queued and the stream moves to path 1 a growing number of cycles after
// that, from before the report's end to after the check. The commit and
// the report are timed where they meet jsn_retx. A commit that comes before
// the selection starts leaves the packet waiting for path 0, and a commit
// after it lets the check leave on path 0, so the outcome must change once
// as the commit moves later. The commits must fall on every cycle from the
// report to the check. The commit reaches the scheduler with a jitter that
// the write alone does not set, so after the first sweep each distance
// still missing is aimed at again from the offset that came nearest, with
// the report queued at a random phase of up to 15 cycles.
task automatic test_retx_commit_each_cycle();
  int              streams[$] = '{0};
  int unsigned     mode_old;
  int unsigned     mode_new;
  int unsigned     session;
  int              last_offset;
  int              distance[$];
  int              tried[$];
  int              plan[$];
  int              phase[$];
  int              aimed;
  string           spread;
  bit              left[$];
  int              latency;
  int              lowest;
  int              highest;
  string           outcome;

  start_test("retx_commit_each_cycle");
  u_mem.read_latency = 26;
  if (!$value$plusargs("OFFSETS=%d", last_offset)) last_offset = 64;

  reg_write(path_reg(1, PathPort), 1);
  reg_write(path_reg(1, PathRetxFraction), 0);
  reg_write(path_reg(1, PathRate), 32'h2000_0000);
  reg_write(path_reg(1, PathDepth), 65536);
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 32, 64'h00_7800_0000, 4, 32'h1000_0000, 7, 1'b1);
  mode_old = model.streams[0].mode_active;
  mode_new = make_mode(1'b0, 1'b0, 32, 1, 1'b1);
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
  clear_port_events();

  latency = -1;
  outcome = "";
  aimed   = 0;
  for (int offset = 0; offset <= last_offset; offset++) begin
    plan.push_back(offset);
    phase.push_back(0);
  end
  for (int round = 0; round < plan.size(); round++) begin
    int              offset;
    report_t         reports[$];
    int unsigned     lost;
    int              index;
    int              sent;
    longint unsigned ended;
    longint unsigned start;
    longint unsigned taken;
    longint unsigned committed;
    longint unsigned checked;
    bit              early;
    offset  = plan[round];
    offset_now = offset;

    // five packets, the third lost
    lost = model.streams[0].next_seq + 2;
    g_sink[0].u_sink.drop_data_seqs.push_back(lost);
    sent = stream_frames[0];
    for (int i = 0; i < 5; i++) send(0, 256);
    for (int c = 0; c < 20_000 && stream_frames[0] < sent + 5; c++) @(negedge clk);
    if (stream_frames[0] < sent + 5) tb_fail($sformatf("offset %0d: packets not sent", offset));
    reg_write(stream_reg(0, StreamMode), mode_new);
    repeat (40 + phase[round]) @(posedge clk);

    // report due in 16 cycles, the commit offset cycles after the queueing
    start = cycle;
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle + 16);
    while (cycle < start + 64'(offset)) @(posedge clk);
    reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlCommit | CtrlEnable);
    wait_report_end(index, ended, 2000);
    if (ended == 0) tb_fail($sformatf("offset %0d: report not sent", offset));
    repeat (600) @(posedge clk);
    early = was_resent(0, lost);
    outcome = {outcome, early ? "L" : "W"};

    // where the commit met the selection
    taken     = first_report(0, start);
    committed = first_commit(0, start);
    checked   = first_check(0, lost, start);
    if (taken == 0 || committed == 0)
      tb_fail($sformatf("offset %0d: report or commit not seen at the scheduler", offset));
    if (early && checked == 0)
      tb_fail($sformatf("offset %0d: resent on path 0 with no check seen", offset));
    if (early && (latency < 0 || int'(checked - taken) < latency)) latency = int'(checked - taken);
    distance.push_back(int'(longint'(committed) - longint'(taken)));
    tried.push_back(offset);
    left.push_back(early);

    // back to path 0, where the packet must leave
    reg_write(stream_reg(0, StreamMode), mode_old);
    reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlCommit | CtrlEnable);
    for (int c = 0; c < 5000 && !delivered[0].exists(lost); c++) @(negedge clk);
    if (!delivered[0].exists(lost))
      tb_fail($sformatf("offset %0d: seq %0d not delivered after the stream returned to path 0",
                        offset, lost));
    if (resent_count(0, lost) != 1)
      tb_fail($sformatf("offset %0d: seq %0d resent %0d times", offset, lost,
                        resent_count(0, lost)));

    reports.delete();
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle);
    wait_report_end(index, ended, 2000);
    repeat (100) @(posedge clk);

    // a distance up to the check that the sweep missed, aimed at from the
    // nearest one reached, for at most four tries per distance
    if (round == plan.size() - 1 && latency >= 0 && aimed < 4 * (latency + 1)) begin
      for (int d = 0; d <= latency; d++) begin
        bit hit;
        int nearest;
        hit     = 1'b0;
        nearest = -1;
        foreach (distance[i]) begin
          if (distance[i] == d) hit = 1'b1;
          if (nearest < 0 || (distance[i] - d) * (distance[i] - d) <
              (distance[nearest] - d) * (distance[nearest] - d))
            nearest = i;
        end
        if (!hit && nearest >= 0) begin
          int next;
          next = tried[nearest] + d - distance[nearest];
          if (next < 0) next = 0;
          plan.push_back(next);
          phase.push_back(int'($urandom_range(0, 15)));
          aimed++;
          break;
        end
      end
    end
  end

  // one change of outcome as the commit moves later
  $display("NOTE %s: offsets 0 to %0d and %0d aimed at missed distances: %s", current_test,
           last_offset, aimed, outcome);
  spread = "";
  foreach (distance[i]) spread = {spread, $sformatf(" %0d:%0d", tried[i], distance[i])};
  $display("NOTE %s: offset:distance%s", current_test, spread);
  foreach (distance[i])
    foreach (distance[j])
      if (distance[i] < distance[j] && left[i] && !left[j])
        tb_fail($sformatf(
                "commit %0d cycles after the report let the check leave on the old path, one %0d cycles after it did not",
                distance[i], distance[j]));

  // every cycle from the report to the check
  if (latency < 0) tb_fail("no check left before its commit");
  lowest  = distance[0];
  highest = distance[0];
  foreach (distance[i]) begin
    if (distance[i] < lowest) lowest = distance[i];
    if (distance[i] > highest) highest = distance[i];
  end
  $display("NOTE %s: commits %0d to %0d cycles after the report, check %0d cycles after it",
           current_test, lowest, highest, latency);
  for (int d = 0; d <= latency; d++) begin
    bit hit;
    hit = 1'b0;
    foreach (distance[i]) if (distance[i] == d) hit = 1'b1;
    if (!hit) tb_fail($sformatf("no commit %0d cycles after the report", d));
  end

  reports_automatic = 1'b1;
  end_retx_test(streams);
endtask
