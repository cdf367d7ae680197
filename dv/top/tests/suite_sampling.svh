// ==========================================================================
// suite_sampling.svh : ingest sampling at the port; APB and pins around engine reset
// ==========================================================================

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  task automatic run_suite_sampling(input string name, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask
