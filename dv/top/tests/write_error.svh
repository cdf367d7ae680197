// ==========================================================================
// write_error.svh : DRAM write errors on payload and descriptor bursts
// ==========================================================================

task automatic test_write_error();
  int unsigned status;
  tlm_stream   st;

  start_test("write_error");
  u_mem.aw_ready_percent = 70;
  u_mem.w_ready_percent  = 85;
  u_mem.write_latency    = 20;
  u_src.gap_percent      = 10;

  // 1 KB segments, each packet has two or more payload bursts
  setup_stream(0, 16, 64'h00_0600_0200, 6, 17, 0, 'h55);
  st = model.streams[0];

  // payload burst of packet 3 and descriptor burst of packet 6, once each
  u_mem.write_error_once.push_back(st.slot_address(3) + 64 + 700);
  u_mem.write_error_packets[6] = 1'b1;

  if (irq !== 1'b0) tb_fail("irq high before any error");
  for (int t = 0; t < 5; t++) send(0, 2000);
  wait_written();

  if (model.rewinds.size() != 2 || model.rewinds[0].number != 3 || model.rewinds[1].number != 6)
    tb_fail($sformatf("stimulus: %0d write errors of live packets, expected packets 3 and 6",
                      model.rewinds.size()));
  check_counters();
  check_stream_pointers(0);

  // interrupt cause, then the drop events with their packet numbers
  reg_read(RegIntStatus, status);
  if (status == 0) tb_fail("INT_STATUS is 0 after two write errors");
  if (irq !== 1'b0) tb_fail("irq high with INT_MASK 0");
  reg_write(RegIntMask, 32'hFFFF_FFFF);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) tb_fail("irq low with a cause pending and INT_MASK set");
  check_events();
  reg_write(RegIntStatus, 32'hFFFF_FFFF);
  repeat (2) @(posedge clk);
  reg_read(RegIntStatus, status);
  if (status != 0)
    tb_fail($sformatf("INT_STATUS 0x%08h after events read and causes cleared", status));
  if (irq !== 1'b0) tb_fail("irq high after causes cleared");

  check_dram_image();
  check_no_frames();
  pass_test();
endtask
