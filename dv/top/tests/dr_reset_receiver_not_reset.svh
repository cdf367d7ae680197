// ==========================================================================
// dr_reset_receiver_not_reset.svh : engine reset, receiver keeps its state
// ==========================================================================

task automatic test_dr_reset_receiver_not_reset();
  int          streams[$] = '{1};
  report_t     stale;
  byte_queue_t bytes;
  int unsigned old_ack;
  int unsigned old_session;

  start_test("dr_reset_receiver_not_reset");
  u_mem.read_latency = 26;

  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 29, 64'h00_3A00_0000, 4, 32'h1800_0000, 10);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  start_retx();
  send_packets(streams, 600, 256);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);
  old_ack     = receiver.streams[1].ack;
  old_session = receiver.streams[1].session;

  // Engine reset. The stream restarts at sequence 0 with a new session.
  // Reports still waiting to leave are dropped, because one sent after the
  // reset would go to software while the scheduler counts it as accepted.
  g_sink[0].u_sink.drop_mode = DropNone;
  report_waiting.delete();
  reset_dut();
  foreach (stream_frames[s]) stream_frames[s] = 0;
  foreach (delivered[s]) delivered[s].delete();
  foreach (unrecoverable[s]) unrecoverable[s].delete();
  retx_frames[1].delete();
  last_release_retx[1] = 0;
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 29, 64'h00_3A00_0000, 4, 32'h1800_0000, 10);
  reg_write(stream_reg(1, StreamCtrl), ((old_session + 1) << 8) | CtrlEnable);
  send_packets(streams, 20, 256);
  wait_written();
  wait_sent(streams);

  // The old receiver's report goes to software and changes nothing. The
  // same ACK point under the new session is beyond the next sequence
  // number and is rejected.
  stale         = '{default: 0};
  stale.session = old_session;
  stale.stream  = 1;
  stale.path    = 0;
  stale.ack     = old_ack;
  stale.base    = 2;
  stale.map     = '1;
  report_frame(1'b0, 1'b0, model.report_port, stale, bytes);
  swq_send(0, bytes, 1'b0);
  stale.session = old_session + 1;
  stale.map     = '0;
  report_frame(1'b0, 1'b0, model.report_port, stale, bytes);
  void'(g_report[0].u_report.queue_frame(bytes, 1'b0, 1'b1));
  model.counts[CountReportsAccepted0]++;
  model.counts[CountAckRejected]++;

  // new losses after it are recovered
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  start_retx();
  send_packets(streams, 300, 256);
  end_retx_test(streams);
endtask
