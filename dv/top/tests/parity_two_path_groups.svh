// ==========================================================================
// parity_two_path_groups.svh : one group per path of a two-path stream
// ==========================================================================

task automatic test_parity_two_path_groups();
  int streams[$] = '{0};
  int groups_on[2];

  start_test("parity_two_path_groups");
  counters_checked = NumCounters;
  u_mem.read_latency = 26;
  u_mem.reorder      = 1'b1;
  u_src.gap_percent  = 5;

  // Path A is path 0 on port 0 with context 0, path B path 2 on port 1
  // with context 1. Both paths run at 32 bytes per cycle, so the split
  // follows equal rates.
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 2, 0, 1));
  setup_path(2, 1, 32'h2000_0000, 32'd65536);
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 70, 64'h00_5200_0000, 16, 32'h0800_0000, 7,
                         1'b1, 1'b1, -1, 1'b0);
  reg_write(stream_reg(0, StreamMode), make_mode(1'b0, 1'b0, 70, 0, 1'b1) | ModeTwoPath |
            (2 << 24));
  reg_write(stream_reg(0, StreamCtrl), (model.streams[0].session << 8) | CtrlEnable | CtrlCommit);
  start_checker();

  for (int i = 0; i < 40; i++) send(0, 1024);
  end_parity_test(streams);

  // Every group stays on one path, and both paths carry groups
  groups_on[0] = 0;
  groups_on[1] = 0;
  foreach (model.all_groups[i]) begin
    tlm_group group;
    group = model.all_groups[i];
    groups_on[group.path == 0 ? 0 : 1]++;
  end
  $display("NOTE %s: %0d groups on path 0 and %0d on path 2", current_test, groups_on[0],
           groups_on[1]);
  if (groups_on[0] == 0 || groups_on[1] == 0) tb_fail("the groups did not use both paths");
  pass_test();
endtask
