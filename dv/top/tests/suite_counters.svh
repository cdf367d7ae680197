// ==========================================================================
// suite_counters.svh : statistics counter, idle and reset tests
// ==========================================================================

  // Runs the named test of this suite, known is 0 for a name it does not have
  task automatic run_suite_counters(input string name, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask
