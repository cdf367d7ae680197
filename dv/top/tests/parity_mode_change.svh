// ==========================================================================
// parity_mode_change.svh : k and r changed in the middle of a group
// ==========================================================================

task automatic test_parity_mode_change();
  int       streams[$] = '{2};
  tlm_group group;
  int       found;

  start_test("parity_mode_change");
  counters_checked = NumCounters;
  u_mem.read_latency = 26;
  u_mem.reorder      = 1'b1;
  u_src.gap_percent  = 5;

  // k = 6, r = 2 in context 1 of port 1, 1 KB packets at 2 bytes per cycle
  reg_write(stream_reg(2, StreamModeParity), make_parity(6, 2, 1));
  setup_departing_stream(2, 2, 1, 1'b1, 1'b0, 60, 64'h00_5000_0000, 16, 32'h0200_0000);
  start_checker();

  // Group 1 closes at k and group 2 holds three members when the mode
  // changes to k = 3, r = 3 in context 2
  for (int i = 0; i < 9; i++) send(2, 1024);
  while (stream_frames[2] < 9) @(posedge clk);
  reg_write(stream_reg(2, StreamModeParity), make_parity(3, 3, 2));
  reg_write(stream_reg(2, StreamCtrl), (model.streams[2].session << 8) | CtrlEnable | CtrlCommit);
  for (int i = 0; i < 9; i++) send(2, 1 + int'($urandom % 1024));
  wait_parity_done(streams);

  // A second change, to k = 4, r = 1 in context 0, under traffic. The
  // timeout closes the last group.
  // The frame checker runs as a child of this task, so the source signals
  // its end by a flag rather than by wait fork.
  reg_write(RegGroupTimeout, 32);
  source_done = 1'b0;
  fork
    begin
      for (int i = 0; i < 20; i++) send(2, 1 + int'($urandom % 1024));
      source_done = 1'b1;
    end
  join_none
  while (stream_frames[2] < 23) @(posedge clk);
  reg_write(stream_reg(2, StreamModeParity), make_parity(4, 1, 0));
  reg_write(stream_reg(2, StreamCtrl), (model.streams[2].session << 8) | CtrlEnable | CtrlCommit);
  wait (source_done);
  end_parity_test(streams);

  // Group 2 kept its old k and r and carried its three members
  found = 0;
  foreach (model.all_groups[i]) begin
    group = model.all_groups[i];
    if (group.number == 2) begin
      found = 1;
      if (group.k != 6 || group.r != 2 || group.members.size() != 3 || group.full)
        tb_fail($sformatf("group 2 closed with k %0d, r %0d and %0d members, expected 6, 2 and 3",
                          group.k, group.r, group.members.size()));
    end
    if (group.number >= 3 && group.number <= 5 && (group.k != 3 || group.r != 3))
      tb_fail($sformatf("group %0d has k %0d, r %0d, expected 3 and 3", group.number, group.k,
                        group.r));
  end
  if (found == 0) tb_fail("no group 2");
  group = model.all_groups[model.all_groups.size()-1];
  if (group.k != 4 || group.r != 1)
    tb_fail($sformatf("last group has k %0d, r %0d, expected 4 and 1", group.k, group.r));
  reg_check(stream_reg(2, StreamParityActive), "after two changes");
  pass_test();
endtask
