// ==========================================================================
// suite_gaps.svh : gaps inside egress frames after aborts and under reordered reads
// ==========================================================================

`include "tests/gaps_common.svh"

// The tests size their stimulus for the reduced configuration
`ifndef JSN_TB_FULL
`include "tests/gap_after_abort.svh"
`include "tests/gap_retx_both.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  // Each numbered name runs the same test with its own seed and plusargs
  // from the list.
  task automatic run_suite_gaps(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "gap_after_abort_1", "gap_after_abort_2", "gap_retx_both_same_1",
          "gap_retx_both_same_2", "gap_retx_both_port0_first", "gap_retx_both_port1_first",
          "gap_retx_both_in_order":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "gap_after_abort_1", "gap_after_abort_2": test_gap_after_abort(name);
      "gap_retx_both_same_1", "gap_retx_both_same_2": test_gap_retx_both(name, 1, 0, 1'b1, 26);
      "gap_retx_both_port0_first": test_gap_retx_both(name, 1, 6, 1'b1, 26);
      "gap_retx_both_port1_first": test_gap_retx_both(name, -1, 6, 1'b1, 26);
      "gap_retx_both_in_order":    test_gap_retx_both(name, 1, 0, 1'b0, 26);
`endif
      default: ;
    endcase
  endtask
