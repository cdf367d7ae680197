// ==========================================================================
// suite_counters.svh : statistics counter, idle and reset tests
// ==========================================================================

`include "tests/counters_common.svh"

// The tests size their stimulus for the reduced configuration
`ifndef JSN_TB_FULL
`include "tests/counters_traffic.svh"
`include "tests/counters_errors.svh"
`include "tests/counters_reset.svh"
`include "tests/idle_gates.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, because the dispatcher
  // looks for a claim 1 ns after it starts the suites and a test ends the
  // simulation without returning.
  task automatic run_suite_counters(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "counters_traffic", "counters_errors", "counters_reset", "idle_gates":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "counters_traffic": test_counters_traffic();
      "counters_errors":  test_counters_errors();
      "counters_reset":   test_counters_reset();
      "idle_gates":       test_idle_gates();
`endif
      default: ;
    endcase
  endtask
