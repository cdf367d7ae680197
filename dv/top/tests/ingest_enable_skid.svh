// ==========================================================================
// ingest_enable_skid.svh : disable with a first beat in the skid buffer
// ==========================================================================

// The memory stalls while a 17-beat and a 5-beat transfer are offered. The
// port takes the first transfer and the start of the second, and the
// stream is then disabled. The second transfer's first beat was taken
// while the stream was enabled, so all five of its packets are kept.
task automatic test_ingest_enable_skid();
  longint unsigned start;
  longint unsigned taken;
  longint unsigned first_beat;

  start_test(sampling_name("ingest_enable_skid"));
  setup_stream(0, 1, 64'h00_0500_0000, 6, 2, 0, 'h32);

  // Records and skid buffer fill with the memory stalled
  u_mem.aw_ready_percent = 0;
  u_mem.w_ready_percent  = 0;
  start                  = cycle;
  sampling_source_done   = 1'b0;
  fork
    begin
      send(0, 17 * IngestBytes);
      send(0, 5 * IngestBytes);
      sampling_source_done = 1'b1;
    end
  join_none
  sampling_wait_stall();
  taken      = u_src.accepted_count;
  first_beat = sampling_first_beat_cycle;
  if (taken <= 17 || taken >= 22)
    tb_fail($sformatf("stimulus: %0d beats taken with the memory stalled, expected 18 to 21", taken));

  reg_write(stream_reg(0, StreamCtrl), 32'h32 << 8);
  if (u_src.accepted_count != taken)
    tb_fail($sformatf("stimulus: %0d beats taken during the write", u_src.accepted_count - taken));
  $display("NOTE %s: %0d beats taken, first beat of the second transfer in cycle %0d, CTRL write completed in cycle %0d",
           current_test, taken, first_beat, sampling_pready_cycle);
  while (cycle - start < 400) @(posedge clk);
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  wait fork;

  // Counters first, so a lost transfer is reported as such
  repeat (2000) @(posedge clk);
  drain_monitors();
  if (model.streams[0].packets.size() != 22)
    tb_fail($sformatf("model kept %0d packets, expected 22", model.streams[0].packets.size()));
  check_counters();
  wait_written();
  check_stream_pointers(0);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
