// ==========================================================================
// retx_latency_sizes.svh : retransmit latency from 64 bytes to 8 KB
// ==========================================================================

// One stream per payload size, each with a ring base a further 64 bytes
// into its KB, and 16 losses each, so the slots read take every 64-byte
// position of a KB that their stride reaches
task automatic test_retx_latency_sizes();
  int segments[$] = '{1, 2, 16, 17, 32, 33, 128};
  int streams [$];

  retx_latency_start("retx_latency_sizes");
  foreach (segments[i]) begin
    retx_latency_case(i, segments[i], 8, 64'h00_6000_0000 + 64'(i) * 64'h0100_0000 + 64'(64 * i),
                      20, 16);
    streams.push_back(i);
  end
  retx_latency_verdict(streams);
endtask
