// ==========================================================================
// retx_path_change.svh : path changes under traffic, path rates held
// ==========================================================================

task automatic test_retx_path_change();
  int          streams[$] = '{0, 1};
  int unsigned modes[$];
  int unsigned rates[NumPaths];
  int unsigned depths[NumPaths];
  egress_frame frames[$];

  start_test("retx_path_change");
  u_mem.read_latency = 26;

  // Paths 0 and 1 on port 0 at 6 and 4 bytes per cycle with 8 KB buckets,
  // below the 12 bytes per cycle that stream 0 asks for, so the path
  // buckets pace it. Stream 0 moves between them four times.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 24, 64'h00_3400_0000, 8, 32'h0C00_0000);
  setup_retx_stream(1, 2, 1, 1'b0, 1'b0, 25, 64'h00_3500_0000, 8, 32'h0800_0000);
  setup_path(1, 0, 32'h0400_0000, 8192);
  reg_write(path_reg(0, PathRate), 32'h0600_0000);
  reg_write(path_reg(0, PathDepth), 8192);
  reg_write(path_reg(0, PathRetxFraction), 32'h0000_8000);
  reg_write(path_reg(1, PathRetxFraction), 32'h0000_8000);
  for (int p = 0; p < NumPaths; p++) begin
    rates[p]  = model.path_regs[p][1];
    depths[p] = model.path_regs[p][2];
  end
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  start_retx();

  modes = '{model.streams[0].mode_active};
  mode_queue[0] = modes;
  for (int round = 0; round < 4; round++) begin
    int unsigned mode;
    send_packets(streams, 40, 512);
    mode = make_mode(1'b0, 1'b0, 24, round % 2 == 0 ? 1 : 0, 1'b1);
    mode_queue[0].push_back(mode);
    reg_write(stream_reg(0, StreamMode), mode);
    reg_write(stream_reg(0, StreamCtrl), (model.streams[0].session << 8) | CtrlCommit | CtrlEnable);
  end
  send_packets(streams, 40, 512);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);

  // Every departure of a path: the bytes it started in any window ending
  // there fit the bucket depth plus the rate over the window, with one
  // maximum frame of slack because the bucket is charged at the grant.
  frames = g_sink[0].u_sink.frames;
  for (int p = 0; p < 2; p++) begin
    longint unsigned starts[$];
    int unsigned     lengths[$];
    foreach (frames[i]) begin
      int          app;
      app_header_t header;
      if (frames[i].reset_abort || frames[i].aborted) continue;
      app    = app_offset(frames[i].bytes);
      header = parse_app_header(frames[i].bytes, app);
      if (int'(header.path) != p) continue;
      starts.push_back(frames[i].first_cycle);
      lengths.push_back(frames[i].bytes.size());
    end
    for (int k = 0; k < starts.size(); k++) begin
      real bytes;
      bytes = 0.0;
      for (int j = k; j >= 0; j--) begin
        real allowed;
        bytes += real'(lengths[j]);
        allowed = real'(depths[p]) + 600.0 +
            real'(rates[p]) / 16777216.0 * real'(starts[k] - starts[j]);
        if (bytes > allowed)
          tb_fail($sformatf(
                  "path %0d sent %0.0f bytes from cycle %0d to %0d, above %0.0f", p, bytes,
                  starts[j], starts[k], allowed));
      end
    end
    $display("NOTE %s: path %0d carried %0d frames", current_test, p, starts.size());
  end
  if (mode_queue[0].size() != 1) tb_fail($sformatf("%0d mode changes not seen", mode_queue[0].size() - 1));
  check_retx_counters();
  check_next_seq(0);
  check_next_seq(1);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
