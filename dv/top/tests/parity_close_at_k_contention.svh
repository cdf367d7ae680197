// ==========================================================================
// parity_close_at_k_contention.svh : groups closing at k on a busy port
// ==========================================================================

task automatic test_parity_close_at_k_contention();
  int streams [$] = '{0, 2, 4, 6, 5};
  int k_of    [$] = '{3, 4, 5, 6, 4};
  int r_of    [$] = '{1, 2, 3, 4, 2};
  int packets [$] = '{24, 24, 25, 24, 24};

  start_test("parity_close_at_k_contention");
  counters_checked = NumCounters;
  u_mem.read_latency             = 26;
  u_mem.reorder                  = 1'b1;
  u_mem.r_valid_percent          = 90;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 85;

  // Four streams on port 0, two per path, in contexts 0 to 3 of the port,
  // offer 28 bytes per cycle of data and up to 28 more of parity, well
  // beyond the port. Stream 5 uses context 0 of port 1.
  for (int i = 0; i < 4; i++) begin
    reg_write(stream_reg(streams[i], StreamModeParity), make_parity(k_of[i], r_of[i], i));
    setup_departing_stream(streams[i], i / 2, 0, 1'b0, i == 3, 30 + i,
                           64'h00_4400_0000 + 64'h0010_0000 * streams[i], 32, 32'h0700_0000);
  end
  reg_write(stream_reg(5, StreamModeParity), make_parity(4, 2, 0));
  setup_departing_stream(5, 2, 1, 1'b1, 1'b0, 35, 64'h00_4500_0000, 32, 32'h0800_0000);
  start_checker();

  for (int t = 0; t < 25; t++)
  foreach (streams[i]) if (t < packets[i]) send(streams[i], 1 + int'($urandom % 2048));
  end_parity_test(streams);

  foreach (model.all_groups[i]) begin
    tlm_group group;
    group = model.all_groups[i];
    if (!group.full)
      tb_fail($sformatf("group %0d of stream %0d closed with %0d of %0d members", group.number,
                        group.stream, group.members.size(), group.k));
  end
  foreach (streams[i])
    if (parity_frames[streams[i]] != packets[i] / k_of[i] * r_of[i])
      tb_fail($sformatf("stream %0d sent %0d parity frames, expected %0d", streams[i],
                        parity_frames[streams[i]], packets[i] / k_of[i] * r_of[i]));
  pass_test();
endtask
