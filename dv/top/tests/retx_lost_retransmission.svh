// ==========================================================================
// retx_lost_retransmission.svh : a lost resend is sent again
// ==========================================================================

task automatic test_retx_lost_retransmission();
  int          streams[$] = '{4};
  int unsigned target = 20;
  int          copies;

  start_test("retx_lost_retransmission");
  u_mem.read_latency = 26;

  // Seq 20 and its first two retransmissions are lost, while 3% random
  // loss keeps other packets of the stream being retransmitted
  setup_retx_stream(4, 2, 1, 1'b0, 1'b0, 17, 64'h00_2700_0000, 8, 32'h0800_0000);
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 30;
  g_sink[1].u_sink.drop_data_seqs = '{target};
  g_sink[1].u_sink.drop_retx_seqs = '{target, target};
  start_retx();
  receiver.report_every = 8;

  send_packets(streams, 300, 512);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);
  copies = 0;
  foreach (retx_frames[4][i]) if (retx_frames[4][i].seq == target) copies++;
  if (copies < 3 || !delivered[4].exists(target))
    tb_fail($sformatf("seq %0d retransmitted %0d times, delivered %0b", target, copies,
                      delivered[4].exists(target)));
  check_retx_counters();
  check_next_seq(4);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
