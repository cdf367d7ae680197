// ==========================================================================
// reset_mid_traffic.svh : reset with writes outstanding, then restart
// ==========================================================================

task automatic test_reset_mid_traffic();
  byte_queue_t     beat;
  int unsigned     data;
  bit              error;
  bit              accepted;
  int              waits;
  longint unsigned first_cycle;
  longint unsigned accept_cycle;
  int unsigned     first_waits;

  // The sinks hold TREADY low from the start, so the abort beat after the
  // first reset is still waiting when the engine reset comes
  for (int p = 0; p < NumPorts; p++) hold_egress(p, 1'b1);
  start_test("reset_mid_traffic");
  u_mem.aw_ready_percent  = 80;
  u_mem.w_ready_percent   = 80;
  u_mem.write_latency     = 300;
  u_src.gap_percent       = 10;

  setup_stream(0, 8, 64'h00_0B00_0000, 6, 9, 0, 'h80);
  setup_stream(1, 2, 64'h00_0C00_0040, 6, 3, 0, 'h81);

  // traffic cut by the reset while write responses are outstanding
  fork
    begin
      send(0, 3000);
      if (rst_n) send(1, 500);
      if (rst_n) send(0, 6000);
    end
  join_none
  while (u_mem.write_bursts < 12) @(posedge clk);
  repeat (5) @(posedge clk);

  // Engine reset alone, with a W beat and the abort beat of each egress
  // port waiting since the edge before. The guard finishes the cut
  // transfer and drains the
  // write responses, which keeps the engine in reset after rst_n rises.
  // Then an APB read and an ingest beat in the first cycle.
  // rst_n falls only while a transfer is in progress or the source is idle,
  // and no transfer starts after it. A first beat offered before the engine
  // reset would wait until the release, and the release waits for the
  // sending thread.
  u_mem.w_ready_percent = 0;
  waits = 0;
  for (int c = 0; c < 20_000 && waits < 2; c++) begin
    @(posedge clk);
    #5;
    if (m_axi_wvalid && !m_axi_wready && m_egress_tvalid == 2'b11 && m_egress_tready == 2'b00 &&
        !(u_src.sending && !u_src.in_transfer))
      waits++;
    else waits = 0;
  end
  if (waits < 2)
    tb_fail("stimulus: no moment with a W beat and both abort beats waiting");
  stall_reset(10);
  u_mem.w_ready_percent = 80;
  for (int p = 0; p < NumPorts; p++) hold_egress(p, 1'b0);
  wait_stalled_taken();
  wait fork;
  repeat (6) @(posedge clk);
  release_reset();
  if (u_mem.guard_b_drained == 0) tb_fail("no write response outstanding at the reset");
  if (model.guard_counts[GuardWHeld] != 1 || model.guard_counts[GuardEgressHeld0] != 1 ||
      model.guard_counts[GuardEgressHeld1] != 1)
    tb_fail("stimulus: the W beat and the abort beats were not waiting at the reset");
  first_cycle = cycle;
  beat        = random_payload(20);
  fork
    u_apb.access(1'b0, RegId, 0, 4'h0, apb_data, apb_error);
  join_none
  u_src.offer(0, beat, 1, accepted);
  accept_cycle = u_src.last_accept_cycle;
  wait fork;
  data  = apb_data;
  error = apb_error;
  if (!accepted) tb_fail("ingest beat not accepted in the first cycle after reset");
  if (accept_cycle != first_cycle) tb_fail("ingest beat accepted late");
  if (error || data != IdValue)
    tb_fail($sformatf("first APB read after reset: 0x%08h, error %0b", data, error));
  first_waits = u_apb.last_wait_cycles;
  u_src.idle();

  // Responses drained by the guard are not stray. Stray ones from a faulty
  // controller, sent before any new write, are counted.
  u_mem.inject_stray(2, 3);
  wait (u_mem.stray_b_sent == 2 && u_mem.stray_r_sent == 3);
  repeat (20) @(posedge clk);

  // the first access completes like any later one
  reg_read(RegId, data);
  if (first_waits != u_apb.last_wait_cycles)
    tb_fail($sformatf(
            "first APB read after reset took %0d wait cycles, a later one %0d",
            first_waits,
            u_apb.last_wait_cycles
            ));

  model.counts[CountStrayWriteResp] = 2;
  model.counts[CountStrayReadResp]  = 3;
  check_counters();
  for (int s = 0; s < 2; s++) check_stream_pointers(s);
  reg_check(stream_reg(0, StreamCtrl), "after reset");
  check_guard_counters("after the reset");

  // restart with new sessions: numbering starts again at slot 0
  setup_stream(0, 8, 64'h00_0B00_0000, 6, 9, 0, 'h90);
  setup_stream(1, 2, 64'h00_0C00_0040, 6, 3, 0, 'h91);
  send(1, 300);
  send(0, 2000);
  wait_written();
  if (model.streams[0].packets[0].slot_addr != 64'h00_0B00_0000) tb_fail("model slot 0 misplaced");
  check_counters();
  for (int s = 0; s < 2; s++) check_stream_pointers(s);
  check_events();
  check_dram_image();
  check_guard_counters("after the restart");

  for (int p = 0; p < NumPorts; p++) begin
    int unsigned aborts;
    aborts = (p == 0) ? g_sink[0].u_sink.reset_aborts : g_sink[1].u_sink.reset_aborts;
    if (aborts != 2)
      tb_fail($sformatf("egress port %0d sent %0d reset abort beats, expected 2", p, aborts));
  end
  check_no_frames();
  pass_test();
endtask
