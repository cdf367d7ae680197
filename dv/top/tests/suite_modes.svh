// ==========================================================================
// suite_modes.svh : mode field boundary tests
// ==========================================================================

`ifndef JSN_TB_FULL
  `include "tests/mode_common.svh"
  `include "tests/mode_ip_version.svh"
  `include "tests/mode_vlan.svh"
  `include "tests/mode_template.svh"
  `include "tests/mode_path.svh"
  `include "tests/mode_two_paths.svh"
  `include "tests/mode_parity_k_r.svh"
  `include "tests/mode_parity_context.svh"
  `include "tests/mode_overflow_policy.svh"
`endif

  // Runs the named test of this suite, known is 0 for a name it does not have.
  // The test is claimed before it runs, because the dispatcher checks the
  // claim one time step after it starts the suites.
  task automatic run_suite_modes(input string name, output bit known);
    known = 1'b1;
    case (name)
`ifndef JSN_TB_FULL
      "mode_ip_version", "mode_vlan", "mode_template", "mode_path", "mode_two_paths",
      "mode_parity_k_r", "mode_parity_context", "mode_overflow_policy":
      tb_top.test_claimed = 1'b1;
`endif
      default: known = 1'b0;
    endcase
    case (name)
`ifndef JSN_TB_FULL
      "mode_ip_version":      test_mode_ip_version();
      "mode_vlan":            test_mode_vlan();
      "mode_template":        test_mode_template();
      "mode_path":            test_mode_path();
      "mode_two_paths":       test_mode_two_paths();
      "mode_parity_k_r":      test_mode_parity_k_r();
      "mode_parity_context":  test_mode_parity_context();
      "mode_overflow_policy": test_mode_overflow_policy();
`endif
      default: ;
    endcase
  endtask
