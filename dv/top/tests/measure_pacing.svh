// ==========================================================================
// measure_pacing.svh : one stream's rate and departure offsets
// ==========================================================================

task automatic test_measure_pacing();
  int unsigned rate;
  int unsigned packets;
  real         setting;
  real         mean_rate;
  real         rate_error;
  real         earliest;
  real         latest;
  real         phase;
  int unsigned outside;
  bit          missed;

  start_test("measure_pacing");
  if (!$value$plusargs("PACKETS=%d", packets)) packets = 10_000;
  u_mem.write_latency = 10;
  u_mem.read_latency  = 26;
  u_mem.reorder       = 1'b1;

  // e bytes per cycle, so the reciprocal has no short binary form. 64-byte
  // packets make 138-byte frames, one every 50.8 cycles. The ring is kept
  // full under backpressure, so the stream never runs dry.
  rate                = 32'h02B7_E151;
  void'($value$plusargs("RATE=%h", rate));
  setting             = real'(rate) / 16777216.0;
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 5, 64'h00_8100_0000, 1, rate, 6, 1'b1);

  fork
    for (int t = 0; t < (packets + 15) / 16; t++) send(0, 16 * IngestBytes);
  join_none
  wait_frames(0, packets, 100 * packets);
  check_new_frames(0);
  wait fork;
  wait_sent('{0});
  check_new_frames(0);

  // +GAPS prints the shortest start-to-start gap, which at a rate above the
  // limit of one frame per stream per pick-to-descriptor time is that limit
  if ($test$plusargs("GAPS")) begin
    longint unsigned shortest = '1;
    for (int i = 1; i < departures[0].size(); i++)
      if (departures[0][i].start - departures[0][i-1].start < shortest)
        shortest = departures[0][i].start - departures[0][i-1].start;
    $display("MEASURE pacing: shortest gap between two departures %0d cycles", shortest);
  end

  // Mean rate over the first 10,000 departures
  while (departures[0].size() > packets) void'(departures[0].pop_back());
  pacing_figures(0, rate, mean_rate, earliest, latest, outside, phase);
  rate_error = 100.0 * (mean_rate - setting) / setting;
  missed     = rate_error > 0.01 || rate_error < -0.01 || outside != 0;
  $display("MEASURE pacing: %0d departures of stream 0, rate set to %.6f bytes per cycle",
           departures[0].size(), setting);
  $display(
      "MEASURE pacing: mean rate %.6f bytes per cycle, error %.5f%% (target within 0.01%%): %s",
      mean_rate, rate_error, target_text(rate_error > 0.01 || rate_error < -0.01));
  $display(
      "MEASURE pacing: offsets from the ideal times %.1f to %.1f cycles, %0d outside 260 (target every departure within 260 cycles either side): %s",
      earliest, latest, outside, target_text(outside != 0));
  $display(
      "MEASURE pacing: schedule phase %.1f cycles after the first commit (offsets %.1f to %.1f from a schedule started at the commit)",
      phase, earliest + phase, latest + phase);
  if (missed) tb_fail("a pacing target was missed");
  pass_test();
endtask
