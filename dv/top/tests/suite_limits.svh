// ==========================================================================
// suite_limits.svh : counter bursts, window ends, time wraps, event meets
// ==========================================================================

`include "tests/stats_bursts.svh"
`include "tests/path_parity_short.svh"
`include "tests/segment_lowered.svh"

// The tests size their stimulus for the reduced configuration
`ifndef JSN_TB_FULL
`include "tests/retx_map_beyond_window.svh"
`include "tests/event_meet_drop.svh"
`include "tests/pacer_time_wake.svh"
`include "tests/parity_rate_zero.svh"
`include "tests/path_bound_low_rate.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, because the dispatcher
  // looks for a claim 1 ns after it starts the suites and a test ends the
  // simulation without returning.
  task automatic run_suite_limits(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifdef JSN_TB_FULL
      "stats_bursts_64", "path_parity_short_128", "path_parity_full_128",
          "segment_lowered_reads_128", "segment_lowered_path_128":
      tb_top.test_claimed = 1'b1;
`else
      "stats_bursts", "retx_map_beyond_window", "event_meet_drop", "pacer_wake_bit31",
          "pacer_wake_wrap40", "parity_rate_zero", "path_bound_low_rate", "path_parity_short",
          "path_parity_full", "segment_lowered_reads", "segment_lowered_path":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifdef JSN_TB_FULL
      "stats_bursts_64":        test_stats_bursts();
      "path_parity_short_128":  test_path_parity(name, 70, 2, 1'b1);
      "path_parity_full_128":   test_path_parity(name, 70, 2, 1'b0);
      "segment_lowered_reads_128": test_segment_lowered(name, 70, 21, 1'b0);
      "segment_lowered_path_128":  test_segment_lowered(name, 70, 21, 1'b1);
`else
      "stats_bursts":           test_stats_bursts();
      "retx_map_beyond_window": test_retx_map_beyond_window();
      "event_meet_drop":        test_event_meet_drop();
      "pacer_wake_bit31":       test_pacer_wake_bit31();
      "pacer_wake_wrap40":      test_pacer_wake_wrap40();
      "parity_rate_zero":       test_parity_rate_zero();
      "path_bound_low_rate":    test_path_bound_low_rate();
      "path_parity_short":      test_path_parity(name, 6, 2, 1'b1);
      "path_parity_full":       test_path_parity(name, 6, 2, 1'b0);
      "segment_lowered_reads":  test_segment_lowered(name, 3, 1, 1'b0);
      "segment_lowered_path":   test_segment_lowered(name, 3, 1, 1'b1);
`endif
      default: ;
    endcase
  endtask
