// ==========================================================================
// parity_timeout_short.svh : groups closed short by the group timeout
// ==========================================================================

task automatic test_parity_timeout_short();
  int streams[$] = '{1};
  int waiting;
  int grown;
  int short_groups;

  start_test("parity_timeout_short");
  counters_checked = NumCounters;
  u_mem.read_latency = 26;
  u_mem.reorder      = 1'b1;
  u_src.gap_percent  = 5;

  // 1 byte per cycle, k = 8, r = 2 and a timeout of 5 ticks (320 cycles)
  reg_write(RegGroupTimeout, 5);
  reg_write(stream_reg(1, StreamModeParity), make_parity(8, 2, 1));
  setup_departing_stream(1, 1, 0, 1'b0, 1'b0, 12, 64'h00_4200_0000, 16, 32'h0100_0000);
  start_checker();

  // three bursts of three packets, each left to time out
  for (int b = 0; b < 3; b++) begin
    for (int i = 0; i < 3; i++) send(1, 300);
    wait_written();
    repeat (4000) @(posedge clk);
  end

  // Frames of 138 to 1,098 bytes put the next grant either side of the
  // timeout, and stalls of the port hold members that were granted and
  // fetched but have not departed, which also holds the timeout.
  g_sink[0].u_sink.ready_mode      = ReadyStalls;
  g_sink[0].u_sink.ready_percent   = 95;
  g_sink[0].u_sink.stall_per_mille = 3;
  g_sink[0].u_sink.stall_max       = 600;
  for (int i = 0; i < 40; i++) send(1, 64 + int'($urandom % 961));
  end_parity_test(streams);

  // A group closed by the timeout while the stream's next packet was
  // already committed and waiting, and groups that took a second member
  // because its grant came before the timeout
  waiting      = 0;
  grown        = 0;
  short_groups = 0;
  foreach (model.all_groups[i]) begin
    tlm_group  group;
    tlm_packet last;
    group = model.all_groups[i];
    if (group.stream != 1 || group.full) continue;
    short_groups++;
    last = group.members[group.members.size()-1];
    if (model.streams[1].by_seq.exists(last.seq + 1) &&
        model.streams[1].by_seq[last.seq+1].commit_cycle < group.first_parity_cycle)
      waiting++;
    if (group.members.size() > 1) grown++;
  end
  $display("NOTE %s: %0d groups closed short, %0d by the timeout, %0d with the next packet waiting, %0d with more than one member",
           current_test, short_groups, timeout_closes, waiting, grown);
  if (timeout_closes < 3) tb_fail($sformatf("%0d groups closed by the timeout", timeout_closes));
  if (waiting == 0) tb_fail("no group timed out with the stream's next packet waiting");
  if (grown == 0) tb_fail("no group took a second member before the timeout");
  pass_test();
endtask
