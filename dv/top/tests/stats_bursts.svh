// ==========================================================================
// stats_bursts.svh : statistics counters under their densest bursts
// ==========================================================================

jsn_tlm_rate_pkg::rate_path_t stat_rates[int];

// Rate law registers go to the bus directly, because the model package
// does not map path offsets from 0x10
task automatic stat_rate_write(ref jsn_tlm_rate_pkg::rate_path_t entry, input int path,
                               input int unsigned offset, input int unsigned data);
  u_apb.write(path_reg(path, offset), data);
  jsn_tlm_rate_pkg::rate_write(entry, offset, data);
endtask

// Protocol errors and drops go to every stream but stream 0, which carries
// the retransmissions, up to stream 64. The full-size build runs the test
// as stats_bursts_64.
task automatic test_stats_bursts();
  int              retx[$] = '{0};
  int              others[$];
  int              transfers;
  int              packets;
  int              rounds;
  int              index;
  int              full_map;
  longint unsigned first;
  longint unsigned last;
  int unsigned     data;
  int unsigned     decreases;

  start_test(NumStreams > 8 ? "stats_bursts_64" : "stats_bursts");
  counters_checked       = NumCounters;
  u_mem.write_latency    = 16;
  u_mem.read_latency     = 26;
  u_src.gap_percent      = 0;
  for (int s = 1; s < NumStreams && s <= 64; s++) others.push_back(s);

  // Four slots of 64 bytes each under drop-oldest and at rate 0, so every
  // packet from the fifth of a stream drops one
  foreach (others[i])
    setup_stream(others[i], 1, 64'h00_8000_0000 + 64'h1_0000 * others[i], 2, 2,
                 make_mode(1'b0, 1'b0, others[i], 0), 'h40 + others[i]);

  // ------------------------------------------------------------------------
  // Protocol errors back to back
  // ------------------------------------------------------------------------

  // One-beat transfers with a hole in TKEEP give an error in every cycle,
  // and three-beat ones keep their first beat as a packet
  first     = 0;
  transfers = 0;
  for (int r = 0; r < 4; r++)
    foreach (others[i]) begin
      send(others[i], 64, FaultKeepHole, 0);
      if (first == 0) first = u_src.last_accept_cycle;
      send(others[i], 150, FaultKeepPartial, 1);
      transfers += 2;
    end
  last = u_src.last_accept_cycle;
  wait_written();
  $display("NOTE %s: %0d protocol errors in %0d cycles", current_test, transfers, last - first + 1);
  if (model.counts[CountIngestProtocol] != transfers)
    tb_fail($sformatf("stimulus: model counts %0d protocol errors, expected %0d",
                      model.counts[CountIngestProtocol], transfers));
  if (last - first + 1 > 64'(3 * transfers))
    tb_fail("stimulus: protocol errors did not come back to back");
  check_events();
  stat_check("after back-to-back protocol errors");

  // ------------------------------------------------------------------------
  // Every stream dropping at once
  // ------------------------------------------------------------------------

  rounds  = 24;
  packets = 0;
  first   = cycle;
  for (int r = 0; r < rounds; r++)
    foreach (others[i]) begin
      send(others[i], 64);
      packets++;
    end
  last = u_src.last_accept_cycle;
  wait_written();
  $display("NOTE %s: %0d packets over %0d streams in %0d cycles, %0d drops, %0d events lost",
           current_test, packets, others.size(), last - first, model.counts[CountDropOldest],
           model.counts[CountEventsLost]);
  if (model.counts[CountDropOldest] < 32'(packets - 4 * others.size()))
    tb_fail($sformatf("stimulus: %0d drops in the model", model.counts[CountDropOldest]));
  // The source offers every packet back to back. Below 512-byte segments
  // the block gives no sustained ingest rate, so the bound is loose.
  if (last - first > 64'(8 * packets)) tb_fail("stimulus: drops did not come back to back");
  check_events();
  stat_check("after every stream dropped at once");

  // ------------------------------------------------------------------------
  // One loss map closing 256 packets
  // ------------------------------------------------------------------------

  // Stream 0 loses sequence numbers 0 to 255 from a four-slot ring, and the
  // receiver's first report comes after all 300 frames, so its map marks
  // all 256 and each has left the ring. Software reads the queue often.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 60, 64'h00_7000_0000, 1, 32'h0800_0000, 2, 1'b1);
  for (int unsigned n = 0; n < 256; n++) g_sink[0].u_sink.drop_data_seqs.push_back(n);
  g_sink[0].u_sink.drop_stream = 0;
  start_retx(16);
  receiver.report_every = 100_000;
  receiver.report_timer = 64'd1_000_000_000;
  report_delay          = 100;
  event_gap             = 16;
  send_packets(retx, 300, 64);
  wait_written();
  for (int c = 0; c < 100_000 && stream_frames[0] < 300; c++) @(posedge clk);
  repeat (500) @(posedge clk);
  receiver.report_every = 16;
  receiver.report_timer = 2000;
  for (int c = 0; c < 300_000 && unrecoverable[0].size() < 256; c++) @(posedge clk);
  wait_settled(retx, 300_000);
  reports_automatic = 1'b0;
  reg_write(RegProbeInterval, 0);
  repeat (1000) @(posedge clk);

  full_map = 0;
  foreach (report_log[r])
    if (report_log[r].sent && report_log[r].report.stream == 0 && report_log[r].report.base == 0 &&
        report_log[r].report.map == '1)
      full_map++;
  $display("NOTE %s: %0d reports marked all 256, %0d unrecoverable events", current_test, full_map,
           unrecoverable[0].size());
  if (full_map == 0) tb_fail("no report marked 256 packets at once");
  if (unrecoverable[0].size() != 256)
    tb_fail($sformatf("%0d unrecoverable events, expected 256", unrecoverable[0].size()));
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  begin
    string error;
    error = model.resolve_releases(0);
    if (error != "") tb_fail(error);
  end
  stat_check("after one map closed 256 packets");

  // ------------------------------------------------------------------------
  // Rate decreases on every path at once
  // ------------------------------------------------------------------------

  // Every report is above a LOSS_LIMIT of 0, so each decreases its path by
  // 1/16 whatever its take time. Rounds are 4,000 cycles apart, far beyond
  // any hold-off, and up to 16 reports leave back to back on both ports.
  for (int p = 1; p < NumPaths; p++) setup_path(p, p % 2, 32'h2000_0000, 32'd65536);
  for (int p = 0; p < NumPaths; p++) begin
    jsn_tlm_rate_pkg::rate_path_t entry;
    jsn_tlm_rate_pkg::rate_reset(entry);
    entry.rate_now = model.path_regs[p][1];
    stat_rate_write(entry, p, jsn_tlm_rate_pkg::RatePathFloor, 32'h0100_0000);
    stat_rate_write(entry, p, jsn_tlm_rate_pkg::RatePathCeiling, 32'hFFFF_FFFF);
    stat_rate_write(entry, p, jsn_tlm_rate_pkg::RatePathShift, 4);
    stat_rates[p] = entry;
  end
  report_spacing = 0;
  decreases      = 0;
  for (int r = 0; r < 4; r++) begin
    int burst[$];
    for (int p = 0; p < NumPaths; p++) begin
      report_t report;
      report               = '{default: 0};
      report.session       = model.streams[0].session;
      report.stream        = 0;
      report.path          = p;
      report.ack           = receiver.streams[0].ack;
      report.base          = report.ack;
      report.loss_fraction = 32'hFFFF;
      report.echo          = tod_ns[31:0] - 1000;
      index                = queue_report(p % 2, report, p % 4, cycle + 64'(p / 16) * 400);
      burst.push_back(index);
    end
    foreach (burst[i]) begin
      for (int c = 0; c < 4000 && report_end(burst[i]) == 0; c++) @(posedge clk);
      if (report_end(burst[i]) == 0) tb_fail("rate report not sent");
    end
    repeat (400) @(posedge clk);
    for (int p = 0; p < NumPaths; p++) begin
      jsn_tlm_rate_pkg::rate_path_t entry;
      bit decreased;
      entry = stat_rates[p];
      void'(jsn_tlm_rate_pkg::rate_report(entry, 32'hFFFF, report_log[burst[p]].report.echo,
                                          tod_ns[31:0], decreased));
      stat_rates[p] = entry;
      if (decreased) begin
        decreases++;
        model.path_stats[p][PathStatDecreases]++;
      end
      u_path_mon.expect_rate(p, cycle, cycle, entry.rate_now);
      u_apb.read(path_reg(p, jsn_tlm_rate_pkg::RatePathRateNow), data);
      if (data != entry.rate_now)
        tb_fail($sformatf("round %0d: path %0d RATE_NOW 0x%08h, expected 0x%08h", r, p, data,
                          entry.rate_now));
    end
    repeat (3600) @(posedge clk);
  end
  model.counts[CountRateDecrease] += decreases;
  $display("NOTE %s: %0d rate decreases over %0d paths", current_test, decreases, NumPaths);
  if (decreases != 32'(4 * NumPaths))
    tb_fail($sformatf("stimulus: %0d rate decreases in the model, expected %0d", decreases,
                      4 * NumPaths));
  for (int p = 0; p < NumPaths; p++) u_apb.write(path_reg(p, jsn_tlm_rate_pkg::RatePathShift), 0);

  threads_running = 1'b0;
  repeat (event_gap + 100) @(posedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  reg_read(RegEventStatus, data);
  if ((data & 32'hFFFF) != 0) tb_fail("event queue not empty at the end");
  stat_check("after rate decreases on every path");
  check_next_seq(0);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
