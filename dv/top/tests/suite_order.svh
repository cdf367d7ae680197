// ==========================================================================
// suite_order.svh : probes, retransmissions and data frames at a port; retransmit latency
// ==========================================================================

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  task automatic run_suite_order(input string name, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask
