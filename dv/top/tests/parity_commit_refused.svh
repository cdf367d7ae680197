// ==========================================================================
// parity_commit_refused.svh : commits that would share a bound context
// ==========================================================================

task automatic test_parity_commit_refused();
  int          streams[$] = '{0, 3};
  int unsigned mode_two_path;

  start_test("parity_commit_refused");
  counters_checked = NumCounters;
  u_mem.read_latency = 26;

  // Stream 0 binds context 2 of port 0. Stream 3 shares port 0 through
  // path 1. Both send 1 KB packets at 1 byte per cycle.
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 1, 2));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 50, 64'h00_4C00_0000, 16, 32'h0100_0000);
  setup_departing_stream(3, 1, 0, 1'b0, 1'b0, 53, 64'h00_4D00_0000, 16, 32'h0100_0000);
  start_checker();
  for (int i = 0; i < 8; i++) send(0, 1000);

  // Context 2 of port 0 is bound to stream 0
  reg_write(stream_reg(3, StreamModeParity), make_parity(3, 2, 2));
  reg_write_error(stream_reg(3, StreamCtrl), (model.streams[3].session << 8) | CtrlEnable |
                  CtrlCommit);
  reg_check(stream_reg(3, StreamParityActive), "after a refused commit");
  reg_check(stream_reg(3, StreamModeActive), "after a refused commit");
  reg_check(stream_reg(3, StreamCtrl), "after a refused commit");

  // Two-path modes of the disabled stream 5: equal paths, then one context
  // of port 1 for both paths, then two contexts of port 1
  setup_path(2, 1, 32'h2000_0000, 32'd65536);
  setup_path(3, 1, 32'h2000_0000, 32'd65536);
  setup_stream(5, 16, 64'h00_4E00_0000, 4, 17, 0, 'h55, 1'b0);
  reg_write(stream_reg(5, StreamMode), make_mode(1'b0, 1'b0, 55, 2) | ModeTwoPath | (2 << 24));
  reg_write_error(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);
  mode_two_path = make_mode(1'b0, 1'b0, 55, 2) | ModeTwoPath | (3 << 24);
  reg_write(stream_reg(5, StreamMode), mode_two_path);
  reg_write(stream_reg(5, StreamModeParity), make_parity(4, 1, 1, 1));
  reg_write_error(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);
  reg_check(stream_reg(5, StreamModeActive), "after refused two-path commits");
  reg_write(stream_reg(5, StreamModeParity), make_parity(4, 1, 1, 3));
  reg_write(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);
  reg_check(stream_reg(5, StreamModeActive), "after a two-path commit");
  reg_check(stream_reg(5, StreamParityActive), "after a two-path commit");
  reg_write(stream_reg(5, StreamModeParity), 0);
  reg_write(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);

  // Stream 0 leaves parity while a group of two members is open. The
  // commit closes the group, whose parity frame takes the next pacing slot
  // about a thousand cycles later, and the context stays bound until then.
  wait_parity_done('{0});
  for (int i = 0; i < 2; i++) send(0, 1000);
  while (stream_frames[0] < 10) @(posedge clk);
  reg_write(stream_reg(0, StreamModeParity), 0);
  reg_write(stream_reg(0, StreamCtrl), (model.streams[0].session << 8) | CtrlEnable | CtrlCommit);
  reg_write_error(stream_reg(3, StreamCtrl), (model.streams[3].session << 8) | CtrlEnable |
                  CtrlCommit);
  reg_check(stream_reg(3, StreamParityActive), "while stream 0's last group owes parity");

  // Once that frame has left the context is free
  wait_parity_done('{0});
  repeat (200) @(posedge clk);
  reg_write(stream_reg(3, StreamCtrl), (model.streams[3].session << 8) | CtrlEnable | CtrlCommit);
  reg_check(stream_reg(3, StreamParityActive), "after stream 0's binding ended");
  for (int i = 0; i < 6; i++) send(3, 1000);
  for (int i = 0; i < 2; i++) send(0, 1000);
  end_parity_test(streams);

  if (model.counts[CountCommitRefused] != 4)
    tb_fail($sformatf("%0d commits refused by the model, expected 4",
                      model.counts[CountCommitRefused]));
  if (parity_frames[0] != 3 || parity_frames[3] != 4)
    tb_fail($sformatf("parity frames %0d and %0d, expected 3 and 4", parity_frames[0],
                      parity_frames[3]));
  pass_test();
endtask
