// ==========================================================================
// retx_report_during_walk.svh : report while the base walks closed packets
// ==========================================================================

// Each round loses q and the closed run above it, q + 1 to q + run, which
// spans several window words. The retransmissions of the run arrive and the
// receiver's reports close them, while every retransmission of q is lost,
// so the ACK point stays at q. Once q is delivered, a report of ACK point q
// whose map starts at q + 1 closes every retransmission of the run, a
// report with ACK point q + 1 makes the base walk over the run, and a stale
// report that marks q and the whole run follows it at a cycle offset. The
// stale report's echo is older than every retransmission of the run, and
// each of its bits lies below the ACK point or the base, so nothing is sent
// again.
//
// The two reports leave on their own ports without the 16-cycle spacing of
// the report thread, which holds over both ports together. Behind it the
// stale report would reach the scheduler only after the walk, which over
// this run ends within 16 cycles of the walk report.
task automatic test_retx_report_during_walk();
  int              streams[$] = '{0};
  int              run;
  int              rounds;
  int              met;
  string           timing;

  start_test("retx_report_during_walk");
  u_mem.read_latency = 26;
  if (!$value$plusargs("RUN=%d", run)) run = 190;
  if (!$value$plusargs("OFFSETS=%d", rounds)) rounds = 8;

  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 34, 64'h00_7C00_0000, 1, 32'h2000_0000, 10, 1'b1);
  start_retx();
  receiver.report_timer = 300;
  clear_port_events();

  met    = 0;
  timing = "";
  for (int offset = 0; offset < rounds; offset++) begin
    report_t         reports[$];
    report_t         walk;
    report_t         stale;
    report_t         closing;
    int unsigned     old_echo;
    int unsigned     q;
    int unsigned     end_seq;
    int              index;
    int              resent[$];
    longint unsigned ended;
    longint unsigned taken;
    longint unsigned passed;
    longint unsigned shown;

    // q two slots below a word boundary
    q = model.streams[0].next_seq;
    q = q + ((62 - (q % 64)) + 64) % 64;
    old_echo = receiver.paths[0].echo;
    end_seq = q + 32'(run) + 1;
    for (int unsigned s = q; s != end_seq; s++) g_sink[0].u_sink.drop_data_seqs.push_back(s);
    repeat (1000) g_sink[0].u_sink.drop_retx_seqs.push_back(q);
    reports_automatic = 1'b1;
    send_packets(streams, int'(end_seq - model.streams[0].next_seq) + 3, 64, 64);

    // the run delivered, and a report after the last of it taken
    for (int c = 0; c < 200_000; c++) begin
      bit all;
      @(negedge clk);
      all = 1'b1;
      for (int unsigned s = q + 1; s != end_seq; s++) if (!delivered[0].exists(s)) all = 1'b0;
      if (all) break;
    end
    for (int unsigned s = q + 1; s != end_seq; s++)
      if (!delivered[0].exists(s)) tb_fail($sformatf("round %0d: seq %0d never delivered", offset, s));
    passed = cycle;
    for (int c = 0; c < 20_000 && count_reports(0, passed) < 2; c++) @(posedge clk);
    reports_automatic = 1'b0;
    while (report_waiting.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);

    // q delivered by one more retransmission
    g_sink[0].u_sink.drop_retx_seqs.delete();
    for (int c = 0; c < 20_000 && !delivered[0].exists(q); c += 400) begin
      reports.delete();
      receiver.now = cycle;
      receiver.make_reports(0, reports);
      index = queue_report(0, reports[0], 0, cycle);
      repeat (400) @(posedge clk);
    end
    if (!delivered[0].exists(q)) tb_fail($sformatf("round %0d: seq %0d never delivered", offset, q));
    repeat (200) @(posedge clk);
    resent.delete();
    for (int unsigned s = q; s != end_seq; s++) resent.push_back(resent_count(0, s));

    // every retransmission of the run closed, with the echo of q's last one
    reports.delete();
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    closing      = reports[0];
    closing.ack  = q;
    closing.base = q + 1;
    closing.map  = '0;
    index = queue_report(0, closing, 0, cycle);
    wait_report_end(index, ended);
    repeat (100) @(posedge clk);

    // ACK point q + 1, and the stale report offset cycles behind it
    walk       = closing;
    walk.ack   = q + 1;
    walk.base  = q + 1;
    stale      = closing;
    stale.base = q;
    stale.echo = old_echo;
    for (int i = 0; i <= run; i++) stale.map[i] = 1'b1;
    shown = cycle;
    report_spacing = 0;
    void'(queue_report(0, walk, 0, cycle));
    index = queue_report(1, stale, 1, cycle + 64'(offset));
    wait_report_end(index, ended);
    report_spacing = 16;
    if (ended == 0) tb_fail($sformatf("round %0d: stale report not sent", offset));
    repeat (600) @(posedge clk);

    // nothing of the run sent again
    for (int unsigned s = q; s != end_seq; s++)
      if (resent_count(0, s) != resent[s - q])
        tb_fail($sformatf("round %0d: seq %0d sent again after the base passed it", offset, s));

    // the stale report reached the scheduler before the walk's result left
    taken  = first_report(0, shown);
    passed = 0;
    foreach (port_acks[i])
      if (passed == 0 && port_acks[i].stream == 0 && port_acks[i].cycle > taken &&
          serial_diff(port_acks[i].base, end_seq) >= 0)
        passed = port_acks[i].cycle;
    ended = 0;
    foreach (port_presented[i])
      if (ended == 0 && port_presented[i].stream == 0 && port_presented[i].cycle > taken &&
          port_presented[i].ack == q)
        ended = port_presented[i].cycle;
    timing = {timing, $sformatf(" %0d/%0d", longint'(ended) - longint'(taken),
                                longint'(passed) - longint'(taken))};
    if (taken != 0 && ended != 0 && passed != 0 && ended < passed) met++;

    // everything acknowledged before the next round
    reports.delete();
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle);
    wait_report_end(index, ended);
    repeat (200) @(posedge clk);
  end

  $display("NOTE %s: stale report at the scheduler / walk result out, cycles after the walk report:%s",
           current_test, timing);
  if (met == 0) tb_fail("the stale report never reached the scheduler before the walk's result");
  reports_automatic = 1'b1;
  end_retx_test(streams);
endtask
