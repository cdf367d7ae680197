// ==========================================================================
// suite_gaps.svh : gaps inside egress frames after aborts and under reordered reads
// ==========================================================================

`include "tests/gaps_common.svh"

// The tests size their stimulus for the reduced configuration
`ifndef JSN_TB_FULL
`include "tests/gap_after_abort.svh"
`include "tests/gap_retx_both.svh"
`include "tests/gap_adversary.svh"
`include "tests/gap_overlap.svh"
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
      "gap_adv_both_same_hold", "gap_adv_both_same_newest", "gap_adv_both_skew_hold",
          "gap_adv_both_skew_newest", "gap_adv_filler_hold", "gap_adv_filler_newest",
          "gap_adv_back_to_back", "gap_adv_back_to_back_both", "gap_adv_mid_sizes_hold",
          "gap_adv_mid_sizes_newest", "gap_adv_v6_vlan", "gap_adv_rvalid_phase",
          "gap_adv_rvalid_random", "gap_adv_latency_mixed", "gap_adv_arready_hold",
          "gap_adv_filler_arready", "gap_adv_filler_random", "gap_adv_idle_hold",
          "gap_adv_idle_newest", "gap_adv_segment_newest", "gap_adv_segment_random",
          "gap_adv_segment_short", "gap_adv_skew60_newest", "gap_adv_skew60_plain",
          "gap_adv_chase_newest", "gap_adv_chase_random", "gap_adv_chase_plain",
          "gap_adv_lead_busy_hold", "gap_adv_lead_busy_newest":
      tb_top.test_claimed = 1'b1;
      "gap_ovl_busy_same_hold", "gap_ovl_busy_newest", "gap_ovl_busy_lead_random",
          "gap_ovl_busy_free_first", "gap_ovl_chase_hold", "gap_ovl_chase_newest",
          "gap_ovl_skew300_random", "gap_ovl_skew300_newest", "gap_ovl_v6_vlan_busy",
          "gap_ovl_v6_vlan_chase", "gap_ovl_busy_arready", "gap_ovl_chase_last":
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
      "gap_adv_both_same_hold", "gap_adv_both_same_newest", "gap_adv_both_skew_hold",
          "gap_adv_both_skew_newest", "gap_adv_filler_hold", "gap_adv_filler_newest",
          "gap_adv_back_to_back", "gap_adv_back_to_back_both", "gap_adv_mid_sizes_hold",
          "gap_adv_mid_sizes_newest", "gap_adv_v6_vlan", "gap_adv_rvalid_phase",
          "gap_adv_rvalid_random", "gap_adv_latency_mixed", "gap_adv_arready_hold",
          "gap_adv_filler_arready", "gap_adv_filler_random", "gap_adv_idle_hold",
          "gap_adv_idle_newest", "gap_adv_segment_newest", "gap_adv_segment_random",
          "gap_adv_segment_short", "gap_adv_skew60_newest", "gap_adv_skew60_plain",
          "gap_adv_chase_newest", "gap_adv_chase_random", "gap_adv_chase_plain",
          "gap_adv_lead_busy_hold", "gap_adv_lead_busy_newest":
      test_gap_adversary(name);
      "gap_ovl_busy_same_hold", "gap_ovl_busy_newest", "gap_ovl_busy_lead_random",
          "gap_ovl_busy_free_first", "gap_ovl_chase_hold", "gap_ovl_chase_newest",
          "gap_ovl_skew300_random", "gap_ovl_skew300_newest", "gap_ovl_v6_vlan_busy",
          "gap_ovl_v6_vlan_chase", "gap_ovl_busy_arready", "gap_ovl_chase_last":
      test_gap_overlap(name);
`endif
      default: ;
    endcase
  endtask
