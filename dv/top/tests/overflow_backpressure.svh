// ==========================================================================
// overflow_backpressure.svh : full ring under the backpressure policy
// ==========================================================================

task automatic test_overflow_backpressure();
  longint unsigned last_accept;
  longint unsigned count;

  start_test("overflow_backpressure");
  u_mem.aw_ready_percent = 70;
  u_mem.w_ready_percent  = 80;
  u_mem.write_latency    = 16;
  u_src.gap_percent      = 20;

  setup_stream(0, 2, 64'h00_0900_0040, 2, 3, ModeBackpressure, 'h70);
  setup_stream(1, 2, 64'h00_0A00_0000, 4, 3, 0, 'h71);

  // Forty packets (80 beats) for four slots and the 2 KB staging buffer.
  // The source must stall on a later packet.
  source_done = 1'b0;
  fork
    begin
      for (int t = 0; t < 40; t++) send(0, 128);
      send(1, 64);
      source_done = 1'b1;
    end
  join_none

  // wait for the stall
  count       = u_src.accepted_count;
  last_accept = cycle;
  while (cycle - last_accept < 400) begin
    @(posedge clk);
    if (u_src.accepted_count != count) begin
      count       = u_src.accepted_count;
      last_accept = cycle;
    end
  end
  if (source_done) tb_fail("every beat was accepted with the ring full");
  if (model.allocated_packets(0) != 4)
    tb_fail($sformatf("%0d packets got a slot, expected 4", model.allocated_packets(0)));

  // TREADY stays low with the source waiting
  repeat (2000) begin
    @(posedge clk);
    if (s_ingest_tready) tb_fail("s_ingest_tready rose with the ring full and nothing sent");
    if (!s_ingest_tvalid) tb_fail("source stopped offering its beat");
  end
  wait_written();

  check_counters();
  check_stream_pointers(0);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
