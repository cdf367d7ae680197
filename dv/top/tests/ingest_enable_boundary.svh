// ==========================================================================
// ingest_enable_boundary.svh : first beats around the disabling pready
// ==========================================================================

// Fills every ingest record of stream 0 with one-beat packets while the
// memory is stalled, so that the next first beat waits in the skid buffer
task automatic sampling_fill_records();
  u_mem.aw_ready_percent = 0;
  u_mem.w_ready_percent  = 0;
  for (int t = 0; t < 16; t++) send(0, IngestBytes);
  repeat (20) @(posedge clk);
endtask

// Offers a 3-beat transfer to stream 0 so that its first beat is taken
// offset cycles after the setup phase of a CTRL write that disables the
// stream. Returns when the write has completed, with the transfer still
// being sent.
task automatic sampling_disable_race(input int offset, input int unsigned waits,
                                     input string what);
  longint unsigned setup;
  @(posedge clk);
  #1;
  setup           = cycle;
  sampling_offset = offset;
  fork
    reg_write(stream_reg(0, StreamCtrl), 32'h33 << 8);
    begin
      repeat (sampling_offset) @(posedge clk);
      send(0, 3 * IngestBytes);
    end
  join_any
  if (u_apb.last_wait_cycles != waits)
    tb_fail($sformatf("stimulus: CTRL write %s took %0d wait states, %0d before", what,
                      u_apb.last_wait_cycles, waits));
  repeat (4) @(posedge clk);
  $display("NOTE %s: setup in cycle %0d, pready in cycle %0d, first beat %s in cycle %0d",
           current_test, setup, sampling_pready_cycle, what, sampling_first_beat_cycle);
endtask

task automatic test_ingest_enable_boundary();
  int unsigned waits;

  start_test(sampling_name("ingest_enable_boundary"));
  setup_stream(0, 1, 64'h00_0600_0000, 6, 2, 0, 'h33);

  // Wait states of a CTRL write with the records full
  sampling_fill_records();
  reg_write(stream_reg(0, StreamCtrl), (32'h33 << 8) | 1);
  waits = u_apb.last_wait_cycles;
  reg_write(stream_reg(0, StreamCtrl), (32'h33 << 8) | 1);
  if (u_apb.last_wait_cycles != waits)
    tb_fail($sformatf("stimulus: CTRL writes took %0d and %0d wait states", waits,
                      u_apb.last_wait_cycles));

  // First beat in the cycle before pready, so the transfer is kept
  sampling_disable_race(int'(waits), waits, "before pready");
  if (sampling_first_beat_cycle + 1 != sampling_pready_cycle)
    tb_fail("stimulus: first beat not taken in the cycle before pready");
  repeat (100) @(posedge clk);
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  wait fork;
  repeat (400) @(posedge clk);
  drain_monitors();
  check_counters();
  wait_written();

  // First beat in the pready cycle, so the transfer is discarded
  set_enable(0, 1'b1);
  sampling_fill_records();
  sampling_disable_race(int'(waits) + 1, waits, "with pready");
  if (sampling_first_beat_cycle != sampling_pready_cycle)
    tb_fail("stimulus: first beat not taken in the pready cycle");
  repeat (100) @(posedge clk);
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent  = 100;
  wait fork;
  wait_written();

  if (model.counts[CountIngestDisabled] != 1 || model.streams[0].packets.size() != 35)
    tb_fail($sformatf("model: %0d transfers discarded and %0d packets kept, expected 1 and 35",
                      model.counts[CountIngestDisabled], model.streams[0].packets.size()));
  check_counters();
  check_stream_pointers(0);
  check_events();
  check_dram_image();
  check_no_frames();
  pass_test();
endtask
