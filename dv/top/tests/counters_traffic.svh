// ==========================================================================
// counters_traffic.svh : statistics counters after mixed traffic
// ==========================================================================

task automatic test_counters_traffic();
  int streams[$] = '{0, 1, 2, 3};

  start_test("counters_traffic");
  counters_checked               = NumCounters;
  u_mem.read_latency             = 26;
  u_mem.reorder                  = 1'b1;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;

  // Before any count the high words read zero
  reg_check(stream_stat_reg(0, StreamStatSent) + 4, "high word before any low-word read");

  // Stream 0 on path 0 (port 0) with k = 4, r = 2. Stream 1 IPv6 with a
  // tag on path 1 (port 1). Stream 2 over paths 2 (port 0) and 3 (port 1).
  // Stream 3 on path 1 with k = 3, r = 1 in context 0 of port 1.
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 2, 0));
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 40, 64'h00_6000_0000, 16, 32'h0600_0000);
  setup_retx_stream(1, 1, 1, 1'b1, 1'b1, 41, 64'h00_6100_0000, 16, 32'h0600_0000);
  setup_two_path_stream(2, 2, 0, 3, 1, 42, 64'h00_6200_0000, 8, 32'h0600_0000, 32'h0800_0000,
                        32'h0800_0000, 32768);
  reg_write(stream_reg(3, StreamModeParity), make_parity(3, 1, 0));
  setup_departing_stream(3, 1, 1, 1'b0, 1'b1, 43, 64'h00_6300_0000, 8, 32'h0400_0000, 7, 1'b1, 1'b1,
                         -1, 1'b0);
  reg_write(path_reg(1, PathRetxFraction), 32'h0000_8000);
  set_enable(3, 1'b1);

  // 2% random loss on both ports, and the last data frame of stream 1 so
  // that a probe must show it
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = '{39};
  rate_sync_paths();
  rate_start(16);
  reports_automatic    = 1'b1;
  receiver.parity_hold = 4000;

  stat_send(streams, 40, '{64, 1, 300, 64}, '{1024, 1024, 512, 512});

  wait_written();
  wait_parity_done(streams);
  wait_settled(streams);
  rate_check_frames();
  finish_retx(streams);
  foreach (streams[i]) begin
    check_next_seq(streams[i]);
    note_groups(streams[i]);
  end
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (model.counts[CountParityFrames] == 0 || model.counts[CountRetxGranted] == 0 ||
      model.counts[CountProbes] == 0)
    tb_fail($sformatf(
            "stimulus: %0d parity frames, %0d retransmissions, %0d probes",
            model.counts[CountParityFrames],
            model.counts[CountRetxGranted],
            model.counts[CountProbes]
            ));

  // More than 32 cycles have passed since the last count
  stat_check("after traffic");
  $display("NOTE %s: %0d retransmissions, %0d probes, %0d parity frames, port bytes %0d and %0d",
           current_test, model.counts[CountRetxGranted], model.counts[CountProbes], stat_total(
           StreamStatParity), model.port_stats[0][PortStatBytes],
           model.port_stats[1][PortStatBytes]);

  // No count reaches 2^32 here, so the latch is checked on zero high words
  // read in an interleaved order
  stat_check_latch(stream_stat_reg(0, StreamStatSent), port_stat_reg(1, PortStatBytes));
  stat_check_latch(path_stat_reg(2, PathStatBytes), stream_stat_reg(3, StreamStatBytes));
  stat_check_read_only();

  // a second read gives the same values
  stat_check("read again");
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
