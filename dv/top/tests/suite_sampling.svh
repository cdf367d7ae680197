// ==========================================================================
// suite_sampling.svh : ingest sampling at the port; APB and pins around engine reset
// ==========================================================================

`include "tests/sampling_common.svh"
`include "tests/ingest_segment_skid.svh"
`include "tests/ingest_enable_skid.svh"
`include "tests/ingest_enable_boundary.svh"
`include "tests/apb_reset_refused.svh"
`include "tests/apb_reset_exit_cycle.svh"

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  // The full-size build runs the same tests under names of their own.
  task automatic run_suite_sampling(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifdef JSN_TB_FULL
      "ingest_segment_skid_full", "ingest_enable_skid_full", "ingest_enable_boundary_full",
          "apb_reset_refused_full", "apb_reset_exit_cycle_full":
      tb_top.test_claimed = 1'b1;
`else
      "ingest_segment_skid", "ingest_enable_skid", "ingest_enable_boundary", "apb_reset_refused",
          "apb_reset_exit_cycle":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifdef JSN_TB_FULL
      "ingest_segment_skid_full":    test_ingest_segment_skid();
      "ingest_enable_skid_full":     test_ingest_enable_skid();
      "ingest_enable_boundary_full": test_ingest_enable_boundary();
      "apb_reset_refused_full":      test_apb_reset_refused();
      "apb_reset_exit_cycle_full":   test_apb_reset_exit_cycle();
`else
      "ingest_segment_skid":         test_ingest_segment_skid();
      "ingest_enable_skid":          test_ingest_enable_skid();
      "ingest_enable_boundary":      test_ingest_enable_boundary();
      "apb_reset_refused":           test_apb_reset_refused();
      "apb_reset_exit_cycle":        test_apb_reset_exit_cycle();
`endif
      default: ;
    endcase
  endtask
