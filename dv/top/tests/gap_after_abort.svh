// ==========================================================================
// gap_after_abort.svh : no gap in the frame after a read-error abort
// ==========================================================================

// Each port carries two streams whose rates add up to more than the line
// rate, so a frame is fetched just before it leaves and an early read error
// sends it out aborted with bursts still outstanding. +GAP_RATE sets the
// stream rate, +GAP_LONGEST the longest payload, +GAP_ERROR_LOW and
// +GAP_ERROR_HIGH the range of the failing share of bursts (per mille),
// and +GAP_LATENCY_ENDS gives each burst a latency of 1 or 26 cycles only.
// +GAP_RVALID_RANDOM draws RVALID at 90% in each cycle in place of the
// fixed one cycle in ten.
task automatic test_gap_after_abort(input string name);
  int          streams[$] = '{0, 1, 2, 3};
  int unsigned rate;
  int unsigned packets;
  int unsigned longest;
  int unsigned error_low;
  int unsigned error_high;
  string       error;

  start_test(name);
  counters_checked = NumCounters;
  gap_watch        = 1'b1;

  // Reads answer 1 to 26 cycles after the AR handshake, out of order
  // between IDs, and one beat fails in 15 to 30% of the bursts
  u_mem.read_latency              = 1;
  u_mem.read_latency_max          = 26;
  u_mem.reorder                   = 1'b1;
  u_mem.read_latency_ends         = $test$plusargs("GAP_LATENCY_ENDS");
  if (!$value$plusargs("GAP_ERROR_LOW=%d", error_low)) error_low = 150;
  if (!$value$plusargs("GAP_ERROR_HIGH=%d", error_high)) error_high = 300;
  u_mem.read_error_beat_per_mille = error_low + $urandom % (error_high - error_low + 1);
  gap_read_valid();
  if (!$value$plusargs("GAP_RATE=%h", rate)) rate = 32'h1400_0000;
  if (!$value$plusargs("GAP_PACKETS=%d", packets)) packets = 30;
  if (!$value$plusargs("GAP_LONGEST=%d", longest)) longest = 8192;
  $display("NOTE %s: %0d per mille of the read bursts fail, RVALID %s, stream rate 0x%08h",
           current_test, u_mem.read_error_beat_per_mille,
           u_mem.r_gap_period != 0 ? $sformatf("low at phase %0d of 10", u_mem.r_gap_phase) :
                                     "drawn at 90%", rate);

  // Two 8 KB streams per port, parity on one stream of each port. No
  // report comes, so probes are turned off.
  reg_write(RegProbeInterval, 0);
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 1, 0));
  reg_write(stream_reg(3, StreamModeParity), make_parity(3, 2, 1));
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 50, 64'h00_9000_0000, 128, rate);
  setup_departing_stream(1, 1, 0, 1'b0, 1'b1, 51, 64'h00_9100_0000, 128, rate);
  setup_departing_stream(2, 2, 1, 1'b1, 1'b0, 52, 64'h00_9200_0000, 128, rate);
  setup_departing_stream(3, 3, 1, 1'b0, 1'b0, 53, 64'h00_9300_0000, 128, rate);
  start_checker();

  for (int i = 0; i < int'(packets); i++) foreach (streams[s]) send_random(streams[s], 1, 1, int'(longest));

  // end of a parity test, with the read errors counted from the memory
  wait_written();
  wait_parity_done(streams);
  repeat (200) @(posedge clk);
  threads_running = 1'b0;
  @(negedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  check_read_aborts(streams);
  foreach (streams[i]) begin
    error = model.resolve_releases(streams[i]);
    if (error != "") tb_fail(error);
    error = model.check_accounted(streams[i]);
    if (error != "") tb_fail(error);
    note_groups(streams[i]);
  end
  check_counters();
  foreach (streams[i]) check_stream_pointers(streams[i]);
  check_pcap(0);
  check_pcap(1);
  $display("NOTE %s: %0d and %0d frames ended without a gap", current_test, gap_frames[0],
           gap_frames[1]);
  pass_test();
endtask
