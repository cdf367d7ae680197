// ==========================================================================
// suite_latency.svh : retransmit latency of short and paired long resends
// ==========================================================================

`include "tests/latency_common.svh"
`include "tests/retx_latency_short_packets.svh"
`include "tests/retx_latency_both_ports.svh"

  // Runs the named test of this suite, known is 0 for a name it does not
  // have. The test is claimed before it starts, as in the other suites.
  // Each numbered or suffixed name runs the same test with its own seed
  // and plusargs from the list.
  task automatic run_suite_latency(input string name, output bit known);
    known = 1'b1;
    case (name)
      "retx_latency_short_packets", "retx_latency_short_packets_read90",
          "retx_latency_both_idle", "retx_latency_both_idle_read90",
          "retx_latency_both_loaded", "retx_latency_both_loaded_read90",
          "retx_latency_both_skew", "retx_latency_both_large_segment":
      tb_top.test_claimed = 1'b1;
      default: known = 1'b0;
    endcase
    case (name)
      "retx_latency_short_packets", "retx_latency_short_packets_read90":
      test_retx_latency_short_packets(name);
      "retx_latency_both_idle", "retx_latency_both_idle_read90":
      test_retx_latency_both_ports(name, PairIdle);
      "retx_latency_both_skew": test_retx_latency_both_ports(name, PairSkew);
      "retx_latency_both_loaded", "retx_latency_both_loaded_read90":
      test_retx_latency_both_ports(name, PairLoaded);
      "retx_latency_both_large_segment": test_retx_latency_both_ports(name, PairLargeSegment);
      default: ;
    endcase
  endtask
