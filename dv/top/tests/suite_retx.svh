// ==========================================================================
// suite_retx.svh : retransmit scheduler collision tests
// ==========================================================================

`include "tests/retx_collide_common.svh"
`ifndef JSN_TB_FULL
`include "tests/retx_report_meets_answer.svh"
`include "tests/retx_report_during_walk.svh"
`include "tests/retx_commit_each_cycle.svh"
`include "tests/retx_reset_mid_retx.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  task automatic run_suite_retx(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "retx_report_meets_answer", "retx_report_during_walk", "retx_commit_each_cycle",
          "retx_reset_mid_retx":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "retx_report_meets_answer": test_retx_report_meets_answer();
      "retx_report_during_walk":  test_retx_report_during_walk();
      "retx_commit_each_cycle":   test_retx_commit_each_cycle();
      "retx_reset_mid_retx":      test_retx_reset_mid_retx();
`endif
      default: ;
    endcase
  endtask
