// ==========================================================================
// suite_order.svh : probes, retransmissions and data frames at a port; retransmit latency
// ==========================================================================

`include "tests/order_common.svh"
`include "tests/retx_latency_common.svh"
`include "tests/retx_latency_stride17.svh"
`include "tests/retx_latency_sizes.svh"
`include "tests/probe_data_order.svh"

// The test sizes its stimulus for the reduced configuration
`ifndef JSN_TB_FULL
`include "tests/probe_wait_late_data.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  task automatic run_suite_order(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "probe_wait_late_data": tb_top.test_claimed = 1'b1;
`endif
      "probe_data_order", "retx_latency_stride17", "retx_latency_sizes":
      tb_top.test_claimed = 1'b1;
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "probe_wait_late_data":  test_probe_wait_late_data();
`endif
      "probe_data_order":      test_probe_data_order();
      "retx_latency_stride17": test_retx_latency_stride17();
      "retx_latency_sizes":    test_retx_latency_sizes();
      default: ;
    endcase
  endtask
