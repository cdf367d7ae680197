// ==========================================================================
// suite_modes.svh : mode field boundary tests
// ==========================================================================

  // Runs the named test of this suite, known is 0 for a name it does not have
  task automatic run_suite_modes(input string name, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask
