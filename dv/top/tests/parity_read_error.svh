// ==========================================================================
// parity_read_error.svh : read errors poison their groups
// ==========================================================================

task automatic test_parity_read_error();
  int        streams[$] = '{0};
  tlm_stream st;

  start_test("parity_read_error");
  counters_checked = NumCounters;
  u_mem.read_latency = 26;
  u_mem.reorder      = 1'b1;
  u_src.gap_percent  = 5;

  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 2, 3));
  setup_retx_stream(0, 1, 0, 1'b0, 1'b1, 14, 64'h00_4A00_0000, 16, 32'h0800_0000);
  st = model.streams[0];

  // A payload read of packet 5 (group 2) and the descriptor read of
  // packet 22 (group 6) fail once, so their retransmissions read good
  // data. Packet 14 is lost in the network and rebuilt from group 4.
  u_mem.read_error_once.push_back(st.slot_address(5) + 64 + 512);
  u_mem.read_error_once.push_back(st.slot_address(22));
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = '{14};
  start_retx();
  receiver.parity_hold = 3000;

  for (int i = 0; i < 40; i++) begin
    while (int'(model.allocated_packets(0)) - stream_frames[0] >= 16) @(posedge clk);
    send(0, 1024);
  end
  model.counts[CountReadError] = 2;
  end_parity_retx(streams);

  if (aborted_frames.size() != 2 || aborted_frames[0].seq != 5 || aborted_frames[1].seq != 22)
    tb_fail($sformatf("aborted data frames %p, expected seq 5 and 22", aborted_frames));
  if (aborted_parity.size() != 4 || aborted_parity[0].seq != 2 || aborted_parity[3].seq != 6)
    tb_fail($sformatf("aborted parity frames %p, expected two of group 2 and two of group 6",
                      aborted_parity));
  if (!was_resent(0, 5) || !was_resent(0, 22)) tb_fail("seq 5 or 22 was not resent");
  if (!receiver.streams[0].recovered.exists(14)) tb_fail("seq 14 was not rebuilt from parity");
  pass_test();
endtask
