// ==========================================================================
// mode_parity_context.svh : parity context moved under traffic
// ==========================================================================

// The model tells a group's context only from the commit history, so a
// stream's binding of a context is taken as held while any of its groups
// the model puts on that context owes parity frames
function automatic bit modes_context_in_use(input int stream, input int context_index);
  foreach (model.all_groups[i])
    if (model.all_groups[i].stream == stream && model.all_groups[i].context_index == context_index &&
        !model.all_groups[i].finished())
      return 1'b1;
  return 1'b0;
endfunction

task automatic test_mode_parity_context();
  int unsigned mode;
  int unsigned last_seq;
  tlm_group    short_group;

  start_test("mode_parity_context");
  counters_checked               = NumCounters;
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 26;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // Stream 3 binds context 2 of port 0 through path 1 and stays disabled
  setup_path(1, 0, 32'h2000_0000, 32'd65536);
  reg_write(stream_reg(3, StreamModeParity), make_parity(4, 1, 2));
  setup_stream(3, 8, 64'h00_7B00_0000, 4, 9, make_mode(1'b0, 1'b0, 151, 1), 'hB3, 1'b0);

  // Stream 0 in context 1 with k = 10, r = 2 at 8 bytes per cycle on path 0
  reg_write(stream_reg(0, StreamModeParity), make_parity(10, 2, 1));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 150, 64'h00_7A00_0000, 8, 32'h0800_0000);
  mode = model.streams[0].mode_active;

  modes_begin(0);
  modes_traffic(0, 80, 200, 512);

  // Context 2 is bound to stream 3, so the commit is refused and the
  // group open at it goes on to k members
  modes_wait_frames(13);
  modes_commit_refused(mode, make_parity(10, 2, 2));
  modes_wait_frames(22);
  modes_commit(mode, make_parity(10, 2, 3));

  // Context 1 is free once its last group has been read out, and stream 0
  // now holds context 3
  modes_wait_frames(55);
  while (modes_context_in_use(0, 1)) @(posedge clk);
  repeat (100) @(posedge clk);
  reg_write(stream_reg(3, StreamModeParity), make_parity(4, 1, 1));
  reg_write(stream_reg(3, StreamCtrl), 32'h0000_B300 | CtrlCommit);
  reg_check(stream_reg(3, StreamParityActive), "PARITY_ACTIVE of stream 3 in context 1");
  reg_write(stream_reg(3, StreamModeParity), make_parity(4, 1, 3));
  reg_write_error(stream_reg(3, StreamCtrl), 32'h0000_B300 | CtrlCommit);
  reg_check(stream_reg(3, StreamParityActive), "PARITY_ACTIVE of stream 3 after a refused commit");
  modes_end_test(1'b1);

  // The taken commit is the only one that closes a group short, apart from
  // the last group, which the timeout closes. Frames of both modes look
  // alike, so the short group marks the switch: its last member is before
  // the NEXT_SEQ read and the next frame was granted after the commit began.
  short_group = null;
  foreach (model.all_groups[i]) begin
    tlm_group group;
    group = model.all_groups[i];
    if (group.stream != 0 || group.full || group == model.all_groups[model.all_groups.size()-1])
      continue;
    if (short_group != null)
      tb_fail($sformatf("groups %0d and %0d of stream 0 closed short, one commit was taken",
                        short_group.number, group.number));
    short_group = group;
  end
  if (short_group == null) tb_fail("stimulus: no group of stream 0 open at the taken commit");
  last_seq = short_group.members[short_group.members.size()-1].seq;
  if (serial_diff(last_seq, modes_seq_read[1]) >= 0)
    tb_fail($sformatf("group %0d closed at seq %0d, at or after the NEXT_SEQ read %0d",
                      short_group.number, last_seq, modes_seq_read[1]));
  foreach (modes_frames[f])
    if (modes_frames[f].seq == last_seq + 1 && modes_frames[f].start < modes_start[1])
      tb_fail($sformatf("seq %0d opened a group but left at cycle %0d, before the commit began at %0d",
                        last_seq + 1, modes_frames[f].start, modes_start[1]));
  $display("NOTE %s: commit closed group %0d after seq %0d with %0d of %0d members",
           current_test, short_group.number, last_seq, short_group.members.size(),
           short_group.k);
  if (model.counts[CountCommitRefused] != 2)
    tb_fail($sformatf("%0d commits refused by the model, expected 2",
                      model.counts[CountCommitRefused]));
  pass_test();
endtask
