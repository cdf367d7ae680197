// ==========================================================================
// parity_basic.svh : k = 4, r = 2, losses rebuilt from parity
// ==========================================================================

task automatic test_parity_basic();
  int          streams [$] = '{0};
  int unsigned rebuilt [$] = '{1, 5, 6, 9, 61};
  int unsigned resent  [$] = '{12, 13};

  start_test("parity_basic");
  counters_checked = NumCounters;
  u_mem.read_latency             = 26;
  u_mem.reorder                  = 1'b1;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;

  // Groups hold sequence numbers 4g - 4 to 4g - 1. Group 1 loses member 1,
  // group 2 members 1 and 2, group 3 member 1 and parity frame 4, group 4
  // members 0 and 1 and parity frame 4, which is one loss too many, and
  // group 5 both parity frames. The last group is closed short by the
  // timeout with two members and loses its second.
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = '{1, 5, 6, 9, 12, 13, 61};
  g_sink[0].u_sink.drop_parity    = '{
      parity_drop_key(0, 3, 4), parity_drop_key(0, 4, 4), parity_drop_key(0, 5, 4),
      parity_drop_key(0, 5, 5)
  };

  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 2, 0));
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 10, 64'h00_4000_0000, 16, 32'h0800_0000);
  start_retx();
  receiver.parity_hold = 4000;

  send_random(0, 62, 1, 1024);
  end_parity_retx(streams);

  foreach (rebuilt[i]) begin
    if (!receiver.streams[0].recovered.exists(rebuilt[i]))
      tb_fail($sformatf("seq %0d was not rebuilt from parity", rebuilt[i]));
    if (was_resent(0, rebuilt[i]))
      tb_fail($sformatf("seq %0d was resent although its group could rebuild it", rebuilt[i]));
  end
  foreach (resent[i])
    if (!was_resent(0, resent[i]))
      tb_fail($sformatf("seq %0d, lost with too little parity, was not resent", resent[i]));
  if (recovered_packets[0] != rebuilt.size())
    tb_fail($sformatf("%0d members rebuilt, expected %0d", recovered_packets[0], rebuilt.size()));
  pass_test();
endtask
