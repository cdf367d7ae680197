// ==========================================================================
// retx_reset_mid_retx.svh : engine reset during a retransmission
// ==========================================================================

// Each round sends five packets of stream 0 under a new session, loses the
// third and resets the engine a growing number of cycles after the report
// that marks it. The reset falls before the check, with the check at the
// buffer manager, between answer and departure and with the
// retransmission on the wire. After the reset the stream starts again at
// sequence 0, and no frame of the old session may appear. A last phase
// with random loss must settle.
task automatic test_retx_reset_mid_retx();
  int          streams[$] = '{0};
  int          last_delay;
  int unsigned session;
  int          before_check;
  int          at_bufmgr;
  int          before_departure;
  int          on_wire;
  string       stages;

  start_test("retx_reset_mid_retx");
  u_mem.read_latency = 26;
  if (!$value$plusargs("OFFSETS=%d", last_delay)) last_delay = 80;

  session          = 'h40;
  before_check     = 0;
  at_bufmgr        = 0;
  before_departure = 0;
  on_wire          = 0;
  stages           = "";
  for (int delay = 0; delay <= last_delay; delay += 2) begin
    report_t         reports[$];
    int unsigned     lost;
    int              index;
    longint unsigned ended;
    longint unsigned start;
    longint unsigned checked;
    longint unsigned answered;
    bit              open;

    // new session, five packets, the third lost
    setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 33, 64'h00_7A00_0000, 8, 32'h1000_0000, 7, 1'b1);
    reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlEnable);
    start_retx(0);
    reports_automatic = 1'b0;
    clear_port_events();
    lost = model.streams[0].next_seq + 2;
    g_sink[0].u_sink.drop_data_seqs = '{lost};
    for (int i = 0; i < 5; i++) send(0, 512);
    wait_written();
    for (int c = 0; c < 20_000 && stream_frames[0] < 5; c++) @(negedge clk);
    if (stream_frames[0] < 5) tb_fail($sformatf("delay %0d: packets not sent", delay));
    repeat (40) @(posedge clk);

    // report, then the reset delay cycles after its last beat
    start = cycle;
    receiver.now = cycle;
    receiver.make_reports(0, reports);
    index = queue_report(0, reports[0], 0, cycle);
    wait_report_end(index, ended, 2000);
    if (ended == 0) tb_fail($sformatf("delay %0d: report not sent", delay));
    while (cycle < ended + 64'(delay)) @(posedge clk);

    // stage of the retransmission at the reset
    @(negedge clk);
    drain_monitors();
    checked  = first_check(0, lost, start);
    answered = first_answer(0, lost, start);
    open     = g_sink[0].u_sink.open_frame != null;
    if (checked == 0) begin
      before_check++;
      stages = {stages, "R"};
    end else if (answered == 0) begin
      at_bufmgr++;
      stages = {stages, "C"};
    end else if (!was_resent(0, lost) && !open) begin
      before_departure++;
      stages = {stages, "A"};
    end else if (open) begin
      on_wire++;
      stages = {stages, "W"};
    end else begin
      stages = {stages, "D"};
    end

    // The threads run on through the reset and stop after it, and the next
    // round waits for the event reader's sleep to end, so that no two
    // readers share the APB master.
    check_new_frames(0);
    check_new_frames(1);
    report_waiting.delete();
    reset_dut();
    threads_running = 1'b0;
    repeat (event_gap + 50) @(posedge clk);
    foreach (stream_frames[s]) stream_frames[s] = 0;
    foreach (delivered[s]) delivered[s].delete();
    foreach (unrecoverable[s]) unrecoverable[s].delete();
    foreach (retx_frames[s]) retx_frames[s].delete();
    foreach (last_release_retx[s]) last_release_retx[s] = 0;
    g_sink[0].u_sink.drop_data_seqs.delete();
    session = session + 1;
  end
  $display("NOTE %s: stage at each reset (R report, C check, A answer, W on the wire, D done): %s",
           current_test, stages);
  if (at_bufmgr == 0 || before_departure == 0 || on_wire == 0)
    tb_fail($sformatf(
            "resets with the check at the buffer manager %0d, before departure %0d, on the wire %0d, each must be reached",
            at_bufmgr, before_departure, on_wire));

  // the restarted stream recovers random losses
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 33, 64'h00_7A00_0000, 8, 32'h1000_0000, 7, 1'b1);
  reg_write(stream_reg(0, StreamCtrl), (session << 8) | CtrlEnable);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 30;
  start_retx();
  send_packets(streams, 200, 512);
  end_retx_test(streams);
endtask
