// ==========================================================================
// rate_holdoff.svh : reports inside one SRTT change only SRTT
// ==========================================================================

task automatic test_rate_holdoff();
  int streams[$] = '{0};
  int paths  [$] = '{0};

  start_test("rate_holdoff");
  u_mem.read_latency = 26;

  // g = 0, so SRTT is the last sample. n = 2, STEP 0.25.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 33, 64'h00_4300_0000, 8, 32'h1000_0000);
  reg_write(path_reg(0, PathRate), 32'h0400_0000);
  reg_write(path_reg(0, PathDepth), 16384);
  rate_sync_paths();
  rate_law(0, 32'h0080_0000, 32'h0800_0000, 32'h0000_1000, 0, 32'h0040_0000, 32'h0000_0002);
  rate_start();

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 120;
  rate_traffic_shortest = 512;
  rate_traffic_longest  = 512;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none
  wait_frames(0, 8);

  // The first change of a path is never held off
  rate_report(0, 0, 32'h4000, 20000, "first change");
  if (rate_paths[0].rate_now != 32'h0300_0000) tb_fail("stimulus: first change not taken");

  // 5 us later, inside the 20 us SRTT: SRTT moves to 30 us, nothing else
  rate_wait_since(0, 5000);
  rate_report(0, 0, 32'h4000, 30000, "inside the hold-off");
  if (rate_paths[0].rate_now != 32'h0300_0000 || rate_decreases != 1)
    tb_fail("stimulus: second report not held off");
  rate_check_decreases("after the held report");

  // 20 us after the change with an 8 us sample: the new SRTT ends the hold-off
  rate_wait_since(0, 20000);
  rate_report(0, 0, 32'h4000, 8000, "hold-off against the new SRTT");
  if (rate_paths[0].rate_now != 32'h0240_0000) tb_fail("stimulus: third report held off");

  // 2 us later a loss-free report is held
  rate_wait_since(0, 2000);
  rate_report(0, 0, 0, 8000, "held increase");
  if (rate_paths[0].rate_now != 32'h0240_0000) tb_fail("stimulus: increase not held off");

  // A RATE write does not start or end the hold-off
  rate_path_write(0, PathRate, 32'h0400_0000);
  u_path_mon.expect_rate(0, cycle, cycle, 32'h0400_0000);
  rate_wait_since(0, 4000);
  rate_report(0, 0, 32'h4000, 8000, "held after a RATE write");
  if (rate_paths[0].rate_now != 32'h0400_0000) tb_fail("stimulus: report after RATE not held");
  rate_wait_since(0, 14000);
  rate_report(0, 0, 32'h4000, 8000, "change from the written rate");
  if (rate_paths[0].rate_now != 32'h0300_0000) tb_fail("stimulus: change after RATE not taken");
  rate_check_decreases("after the hold-off reports");

  rate_finish(streams, paths);
endtask
