// ==========================================================================
// report_software_queue.svh : frames for software, queue full, interrupts
// ==========================================================================

task automatic test_report_software_queue();
  byte_queue_t bytes;
  report_t     report;
  int unsigned data;

  start_test("report_software_queue");
  reg_write(RegIntMask, 32'h18);

  // a short frame, a long one and an errored report on port 0, an odd
  // length frame on port 1
  bytes = random_payload(60);
  swq_send(0, bytes, 1'b0);
  bytes = random_payload(1500);
  swq_send(0, bytes, 1'b0);
  report = '{default: 0};
  report.stream = 0;
  report_frame(1'b0, 1'b0, model.report_port, report, bytes);
  swq_send(0, bytes, 1'b1);
  bytes = random_payload(333);
  swq_send(1, bytes, 1'b0);
  swq_check_status();
  if (!irq) tb_fail("irq low with both software queues holding frames");

  // read every frame back through the windows and pop it
  for (int p = 0; p < NumPorts; p++) begin
    while (model.swq[p].size() != 0) swq_read_pop(p);
  end
  swq_check_status();
  reg_read(RegIntStatus, data);
  if ((data & 32'h18) != 0) tb_fail($sformatf("INT_STATUS 0x%0h with both queues empty", data));
  if (irq) tb_fail("irq high with both software queues empty");

  // Four 1,000-byte frames fill queue 0, because each takes 1,024 bytes.
  // A 64-byte frame that would fit at its exact length is dropped, and a
  // frame longer than the queue is always dropped.
  for (int i = 0; i < 4; i++) begin
    bytes = random_payload(1000);
    swq_send(0, bytes, 1'b0);
  end
  bytes = random_payload(64);
  swq_send(0, bytes, 1'b0);
  swq_read_pop(0);
  bytes = random_payload(4097);
  swq_send(0, bytes, 1'b0);
  bytes = random_payload(1024);
  swq_send(0, bytes, 1'b0);
  swq_check_status();

  // 128 frames on queue 1, where both limits meet
  for (int i = 0; i < 130; i++) begin
    bytes = random_payload(14);
    swq_send(1, bytes, 1'b0);
  end
  swq_check_status();
  for (int p = 0; p < NumPorts; p++) begin
    while (model.swq[p].size() != 0) swq_read_pop(p);
  end
  swq_check_status();
  check_counters();
  pass_test();
endtask
