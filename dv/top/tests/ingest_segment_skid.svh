// ==========================================================================
// ingest_segment_skid.svh : SEGMENT write with beats in the skid buffer
// ==========================================================================

// Stream 0 cuts 64-byte packets into 16-beat slots. The memory stalls
// until the records and the skid buffer are full, and the stream is then
// disabled and given 192-byte segments. Packets whose first beat the port
// took before the SEGMENT write keep 64 bytes, later ones have 192.
task automatic test_ingest_segment_skid();
  longint unsigned start;
  longint unsigned taken;
  longint unsigned short_packets;
  longint unsigned packets;

  start_test(sampling_name("ingest_segment_skid"));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 4, 64'h00_0400_0000, 1, 32'd0, 6, 1'b0, 1'b1, 'h31,
                         1'b0);
  reg_write(stream_reg(0, StreamRingStride), 16);
  set_enable(0, 1'b1);

  // Records and skid buffer fill with the memory stalled
  u_mem.aw_ready_percent = 0;
  u_mem.w_ready_percent  = 0;
  start                  = cycle;
  sampling_source_done   = 1'b0;
  fork
    begin
      send(0, 40 * IngestBytes);
      sampling_source_done = 1'b1;
    end
  join_none
  sampling_wait_stall();
  if (sampling_source_done) tb_fail("stimulus: every beat taken with the memory stalled");
  taken = u_src.accepted_count;
  $display("NOTE %s: %0d beats taken before the writes", current_test, taken);

  set_enable(0, 1'b0);
  reg_write(stream_reg(0, StreamSegment), 3);
  if (u_src.accepted_count != taken)
    tb_fail($sformatf("stimulus: %0d beats taken during the writes", u_src.accepted_count - taken));
  while (cycle - start < 400) @(posedge clk);
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  wait fork;
  wait_written();

  // The model's cut: one packet per beat taken before the write, then
  // three beats per packet
  packets       = 64'(model.streams[0].packets.size());
  short_packets = 0;
  foreach (model.streams[0].packets[i])
    if (model.streams[0].packets[i].segment_bytes == IngestBytes) short_packets++;
  if (short_packets != taken || packets != taken + (40 - taken + 2) / 3)
    tb_fail($sformatf("model cut %0d packets, %0d of 64-byte segments, lengths%s", packets,
                      short_packets, sampling_lengths(0)));

  check_counters();
  check_stream_pointers(0);
  check_events();
  check_dram_image();

  // The packets leave as frames once the stream is paced and enabled
  reg_write(stream_reg(0, StreamRate), 32'h0800_0000);
  set_enable(0, 1'b1);
  wait_sent('{0});
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  if (stream_frames[0] != model.expected_frames(0))
    tb_fail($sformatf("%0d frames sent, expected %0d", stream_frames[0], model.expected_frames(0)));
  check_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
