// ==========================================================================
// pacer_time_wake.svh : pacing across bit 31 and the 40-bit time wrap
// ==========================================================================

// The pacer's time is the time base's cycle counter, which is 0 in reset,
// extended by a count of its wraps. Neither can be reached from the pins in
// a simulation, so the test loads them after reset through the time base
// and pacer presets. A stream sends a frame every 3,000 cycles or so and
// idles between them with the pacer's gate closed, while the counter
// crosses the chosen point. Every frame must leave within 260 cycles of
// its ideal time.
task automatic pacer_time_wake(input string name, input int unsigned cycle_start,
                               input int unsigned wraps);
`ifdef JSN_TB_TIME_HOOK
  int          streams[$] = '{0};
  real         mean_rate;
  real         earliest;
  real         latest;
  real         phase;
  int unsigned outside;

  start_test(name);
  u_dut.u_timebase.preset_cycle(cycle_start);
  u_dut.u_pacer.preset_wraps(8'(wraps));
  u_mem.read_latency = 26;

  // 330-byte frames at 0.11 bytes per cycle
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 10, 64'h00_4000_0000, 4, 32'h001C_0000);
  for (int i = 0; i < 6; i++) send(0, 256);
  wait_written();
  wait_sent(streams, 100_000);
  repeat (200) @(posedge clk);
  check_new_frames(0);
  check_new_frames(1);
  pacing_figures(0, 32'h001C_0000, mean_rate, earliest, latest, outside, phase);
  $display("NOTE %s: cycle counter from 0x%08h, wraps 0x%02h, offsets %.0f to %.0f cycles after a phase of %.0f, %.4f bytes per cycle",
           current_test, cycle_start, wraps, earliest, latest, phase, mean_rate);
  if (outside != 0) tb_fail($sformatf("%0d frames more than 260 cycles from their ideal times",
                                      outside));
  check_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
`else
  start_test(name);
  tb_fail($sformatf({"the time base has no preset of its cycle counter and the pacer none of ",
                     "its wrap count, so the time cannot start at 0x%02h_%08h"}, wraps,
                    cycle_start));
`endif
endtask

task automatic test_pacer_wake_bit31();
  pacer_time_wake("pacer_wake_bit31", 32'h7FFF_F800, 0);
endtask

task automatic test_pacer_wake_wrap40();
  pacer_time_wake("pacer_wake_wrap40", 32'hFFFF_F800, 32'hFF);
endtask
