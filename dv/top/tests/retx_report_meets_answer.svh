// ==========================================================================
// retx_report_meets_answer.svh : report and check answer of one stream
// ==========================================================================

// Stream 0 loses two packets of a word. The first report marks only the
// first, and the second report, which marks both, is sent at a cycle offset
// behind it, so that it reaches the scheduler around the check answer of
// the first. Each packet must be resent exactly once, whatever the order.
task automatic test_retx_report_meets_answer();
  int              streams[$] = '{0};
  int              last_offset;
  int              same_cycle;
  int              near;
  string           distances;

  start_test("retx_report_meets_answer");
  u_mem.read_latency = 26;
  if (!$value$plusargs("OFFSETS=%d", last_offset)) last_offset = 40;

  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 31, 64'h00_7600_0000, 4, 32'h1000_0000, 7, 1'b1);
  start_retx();
  reports_automatic = 1'b0;
  clear_port_events();

  same_cycle = 0;
  near       = 0;
  distances  = "";
  for (int offset = 0; offset <= last_offset; offset++) begin
    report_t         reports[$];
    report_t         partial;
    int unsigned     lost;
    int              first;
    int              second;
    int              sent;
    longint unsigned ended;
    longint unsigned start;
    longint unsigned answered;
    longint unsigned taken;

    // five packets, the second and third lost
    lost = model.streams[0].next_seq + 1;
    g_sink[0].u_sink.drop_data_seqs.push_back(lost);
    g_sink[0].u_sink.drop_data_seqs.push_back(lost + 1);
    sent = stream_frames[0];
    for (int i = 0; i < 5; i++) send(0, 256);
    for (int c = 0; c < 20_000 && stream_frames[0] < sent + 5; c++) @(negedge clk);
    if (stream_frames[0] < sent + 5) tb_fail($sformatf("offset %0d: packets not sent", offset));
    repeat (40) @(posedge clk);

    // first report marks lost only, the second marks both
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    partial = reports[0];
    partial.map[serial_diff(lost + 1, partial.base)] = 1'b0;
    start = cycle;
    first = queue_report(0, partial, 0, cycle);
    wait_report_end(first, ended);
    if (ended == 0) tb_fail($sformatf("offset %0d: first report not sent", offset));
    second = queue_report(1, reports[0], 1, cycle + 64'(offset));
    wait_report_end(second, ended);
    if (ended == 0) tb_fail($sformatf("offset %0d: second report not sent", offset));
    repeat (800) @(posedge clk);

    if (resent_count(0, lost) != 1 || resent_count(0, lost + 1) != 1)
      tb_fail($sformatf(
              "offset %0d: seq %0d resent %0d times and seq %0d %0d times, expected once each",
              offset, lost, resent_count(0, lost), lost + 1, resent_count(0, lost + 1)));

    // where the second report met the answer of the first check
    answered = first_answer(0, lost, start);
    taken    = first_report(0, first_report(0, start) + 1);
    if (answered == 0 || taken == 0)
      tb_fail($sformatf("offset %0d: answer or second report not seen at the scheduler", offset));
    distances = {distances, $sformatf(" %0d", longint'(taken) - longint'(answered))};
    if (taken == answered) same_cycle++;
    if (taken + 2 >= answered && taken <= answered + 2) near++;

    // everything acknowledged before the next round
    reports.delete();
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    first = queue_report(0, reports[0], 0, cycle);
    wait_report_end(first, ended);
    repeat (100) @(posedge clk);
  end

  $display("NOTE %s: second report taken minus first answer, by offset:%s", current_test,
           distances);
  if (same_cycle == 0)
    tb_fail($sformatf("no offset put the second report and the answer in one cycle (%0d within two)",
                      near));
  reports_automatic = 1'b1;
  end_retx_test(streams);
endtask
