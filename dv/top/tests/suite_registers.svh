// ==========================================================================
// suite_registers.svh : register, interrupt and event queue tests
// ==========================================================================

// The tests use the helpers of registers.svh, which only the reduced
// configuration builds
`ifndef JSN_TB_FULL
  `include "tests/regs_interrupts.svh"
  `include "tests/regs_event_overflow.svh"
  `include "tests/regs_reset_first_cycle.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The claim is made before the test starts, because the dispatcher
  // looks for it 1 ns after starting the suites and a test ends the
  // simulation without returning.
  task automatic run_suite_registers(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "regs_interrupts", "regs_event_overflow", "regs_reset_first_cycle":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "regs_interrupts":        test_regs_interrupts();
      "regs_event_overflow":    test_regs_event_overflow();
      "regs_reset_first_cycle": test_regs_reset_first_cycle();
`endif
      default: ;
    endcase
  endtask
