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
// as the commit moves later.
//
// The offsets are swept in two forms. In the first the report also moves
// the ACK point to the lost packet. The buffer manager takes the ACK update
// a few cycles before the check appears and holds the stream for the next
// three cycles, so no commit can land there, and the commits must fall on
// every cycle from the report to that ACK update. In the second form an
// earlier report without loss bits has moved the ACK point already, the
// marking report sends no ACK update, and the commits must fall on every
// cycle from the report to the check. The commit reaches the scheduler with
// a jitter that the write alone does not set, so after the sweeps each
// distance still missing is aimed at again in its form from the offset that
// came nearest, with the report queued at a random phase of up to 15
// cycles.
task automatic test_retx_commit_each_cycle();
  int              streams[$] = '{0};
  int unsigned     mode_old;
  int unsigned     mode_new;
  int unsigned     session;
  int              last_offset;
  int              distance[$];
  int              tried[$];
  bit              held[$];
  bit              left[$];
  int              plan[$];
  int              phase[$];
  bit              plan_held[$];
  int              aimed;
  string           spread;
  string           outcome[2];
  int              latency[2];
  int              acked;
  int              reach[2];
  int              lowest;
  int              highest;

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

  // reach[0] is the first ACK update of the first form, reach[1] the first
  // check of the second, each counted from the report
  latency = '{-1, -1};
  acked   = -1;
  outcome = '{"", ""};
  aimed   = 0;
  for (int form = 0; form < 2; form++)
    for (int offset = 0; offset <= last_offset; offset++) begin
      plan.push_back(offset);
      phase.push_back(0);
      plan_held.push_back(form == 1);
    end
  for (int round = 0; round < plan.size(); round++) begin
    int              offset;
    int              form;
    report_t         reports[$];
    int unsigned     lost;
    int              index;
    int              sent;
    longint unsigned ended;
    longint unsigned start;
    longint unsigned taken;
    longint unsigned committed;
    longint unsigned checked;
    longint unsigned updated;
    bit              early;
    offset     = plan[round];
    form       = int'(plan_held[round]);
    offset_now = offset;

    // five packets, the third lost
    lost = model.streams[0].next_seq + 2;
    g_sink[0].u_sink.drop_data_seqs.push_back(lost);
    sent = stream_frames[0];
    for (int i = 0; i < 5; i++) send(0, 256);
    for (int c = 0; c < 20_000 && stream_frames[0] < sent + 5; c++) @(negedge clk);
    if (stream_frames[0] < sent + 5) tb_fail($sformatf("offset %0d: packets not sent", offset));
    reg_write(stream_reg(0, StreamMode), mode_new);

    // ACK point up to the lost packet by a report made before the packets
    // above it arrived
    if (form == 1) begin
      report_t leading;
      receiver.now = cycle;
      receiver.make_reports(0, reports);
      leading     = reports[0];
      leading.map = '0;
      reports.delete();
      index = queue_report(0, leading, 0, cycle);
      wait_report_end(index, ended, 2000);
      if (ended == 0) tb_fail($sformatf("offset %0d: leading report not sent", offset));
      repeat (100) @(posedge clk);
    end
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
    outcome[form] = {outcome[form], early ? "L" : "W"};

    // where the commit met the ACK update and the selection
    taken     = first_report(0, start);
    committed = first_commit(0, start);
    checked   = first_check(0, lost, start);
    updated   = 0;
    foreach (port_acks[i])
      if (updated == 0 && port_acks[i].stream == 0 && port_acks[i].cycle >= taken)
        updated = port_acks[i].cycle;
    if (taken == 0 || committed == 0)
      tb_fail($sformatf("offset %0d: report or commit not seen at the scheduler", offset));
    if (early && checked == 0)
      tb_fail($sformatf("offset %0d: resent on path 0 with no check seen", offset));
    if (form == 0 && updated == 0)
      tb_fail($sformatf("offset %0d: no ACK update after a report that moved the ACK point", offset));
    if (early && (latency[form] < 0 || int'(checked - taken) < latency[form]))
      latency[form] = int'(checked - taken);
    if (form == 0 && (acked < 0 || int'(updated - taken) < acked)) acked = int'(updated - taken);
    distance.push_back(int'(longint'(committed) - longint'(taken)));
    tried.push_back(offset);
    held.push_back(form == 1);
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

    // a distance that the sweeps missed, aimed at from the nearest one
    // reached in its form, for at most four tries per distance
    reach = '{acked, latency[1]};
    if (round == plan.size() - 1 && aimed < 4 * (reach[0] + reach[1] + 2)) begin
      bit found;
      found = 1'b0;
      for (int f = 1; f >= 0 && !found; f--)
        for (int d = 0; d <= reach[f] && !found; d++) begin
          bit hit;
          int nearest;
          hit     = 1'b0;
          nearest = -1;
          foreach (distance[i]) begin
            if (int'(held[i]) != f) continue;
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
            plan_held.push_back(f == 1);
            aimed++;
            found = 1'b1;
          end
        end
    end
  end

  // one change of outcome per form as the commit moves later
  $display("NOTE %s: offsets 0 to %0d in two forms and %0d aimed at missed distances: %s, ACK point held %s",
           current_test, last_offset, aimed, outcome[0], outcome[1]);
  spread = "";
  foreach (distance[i])
    spread = {spread, $sformatf(" %0d:%0d%s", tried[i], distance[i], held[i] ? "h" : "")};
  $display("NOTE %s: offset:distance, h with the ACK point held,%s", current_test, spread);
  foreach (distance[i])
    foreach (distance[j])
      if (held[i] == held[j] && distance[i] < distance[j] && left[i] && !left[j])
        tb_fail($sformatf(
                "commit %0d cycles after the report let the check leave on the old path, one %0d cycles after it did not%s",
                distance[i], distance[j], held[i] ? ", ACK point held" : ""));

  // every cycle from the report to the ACK update, and to the check with
  // the ACK point held
  if (latency[1] < 0) tb_fail("no check left before its commit with the ACK point held");
  if (latency[0] < 0) tb_fail("no check left before its commit with the ACK point moved");
  lowest  = distance[0];
  highest = distance[0];
  foreach (distance[i]) begin
    if (distance[i] < lowest) lowest = distance[i];
    if (distance[i] > highest) highest = distance[i];
  end
  $display(
      "NOTE %s: commits %0d to %0d cycles after the report, ACK update %0d and check %0d cycles after it, check %0d with the ACK point held",
      current_test, lowest, highest, acked, latency[0], latency[1]);
  reach = '{acked, latency[1]};
  for (int f = 0; f < 2; f++)
    for (int d = 0; d <= reach[f]; d++) begin
      bit hit;
      hit = 1'b0;
      foreach (distance[i]) if (int'(held[i]) == f && distance[i] == d) hit = 1'b1;
      if (!hit)
        tb_fail($sformatf("no commit %0d cycles after the report%s", d,
                          f == 1 ? " with the ACK point held" : " that moved the ACK point"));
    end

  reports_automatic = 1'b1;
  end_retx_test(streams);
endtask
