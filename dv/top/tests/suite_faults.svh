// ==========================================================================
// suite_faults.svh : write error, event withdrawal and path change tests
// ==========================================================================

`include "tests/faults_common.svh"
`include "tests/write_error_bursts.svh"
`ifdef JSN_TB_FULL
`include "tests/measure_throughput_loss.svh"
`endif
`ifndef JSN_TB_FULL
`include "tests/retx_event_withdrawn.svh"
`include "tests/write_error_rewind.svh"
`include "tests/retx_path_change_offsets.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, because the dispatcher
  // looks for a claim 1 ns after it starts the suites and a test ends the
  // simulation without returning.
  task automatic run_suite_faults(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifdef JSN_TB_FULL
      "write_error_bursts_8", "write_error_bursts_64", "measure_throughput_loss":
      tb_top.test_claimed = 1'b1;
`else
      "write_error_bursts_1", "write_error_random", "retx_event_withdrawn",
          "retx_path_change_offsets", "write_error_consecutive_2", "write_error_consecutive_3",
          "write_error_drop_oldest_wait", "write_error_event_counts", "write_error_stuck_slot":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifdef JSN_TB_FULL
      "write_error_bursts_8":     write_error_bursts(8);
      "write_error_bursts_64":    write_error_bursts(64);
      "measure_throughput_loss":  test_measure_throughput_loss();
`else
      "write_error_bursts_1":     write_error_bursts(1);
      "write_error_random":       test_write_error_random();
      "retx_event_withdrawn":     test_retx_event_withdrawn();
      "retx_path_change_offsets": test_retx_path_change_offsets();
      "write_error_consecutive_2": write_error_consecutive(2);
      "write_error_consecutive_3": write_error_consecutive(3);
      "write_error_drop_oldest_wait": test_write_error_drop_oldest_wait();
      "write_error_event_counts": test_write_error_event_counts();
      "write_error_stuck_slot": test_write_error_stuck_slot();
`endif
      default: ;
    endcase
  endtask
