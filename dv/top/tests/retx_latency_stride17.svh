// ==========================================================================
// retx_latency_stride17.svh : retransmit latency over 1 KB slots
// ==========================================================================

// 1 KB payloads in slots of 17 units, so each slot starts 64 bytes further
// into its KB than the one before
task automatic test_retx_latency_stride17();
  int streams[$] = '{0};

  retx_latency_start("retx_latency_stride17");
  retx_latency_case(0, 16, 8, 64'h00_5800_0000, 60, 50);
  retx_latency_verdict(streams);
endtask
