// ==========================================================================
// twopath_split.svh : two-path split against the ratio of RATE_NOW
// ==========================================================================

// Checks the accumulator rule over the data frames first..last of a list in
// sequence order. Some starting D in start_low..start_high must keep every
// running D within -frame x rate_a .. frame x rate_b.
function automatic string split_check(
    input jsn_tlm_rate_pkg::path_departure_t ordered[$], input int first, input int last,
    input int path_a, input int path_b, input longint rate_a, input longint rate_b,
    input longint frame, input longint start_low, input longint start_high,
    output longint bytes_a, output longint bytes_b);
  longint sum;
  longint lowest;
  longint highest;
  sum     = 0;
  lowest  = 0;
  highest = 0;
  bytes_a = 0;
  bytes_b = 0;
  for (int i = first; i <= last; i++) begin
    longint low;
    longint high;
    if (ordered[i].path == path_a) begin
      sum += longint'(ordered[i].length) * rate_b;
      bytes_a += longint'(ordered[i].length);
    end else if (ordered[i].path == path_b) begin
      sum -= longint'(ordered[i].length) * rate_a;
      bytes_b += longint'(ordered[i].length);
    end else begin
      return $sformatf("seq %0d left on path %0d", ordered[i].seq, ordered[i].path);
    end
    if (sum < lowest) lowest = sum;
    if (sum > highest) highest = sum;
    low  = -frame * rate_a - lowest;
    high = frame * rate_b - highest;
    if (start_low > low) low = start_low;
    if (start_high < high) high = start_high;
    if (low > high)
      return $sformatf(
          "seq %0d: path A %0d bytes and path B %0d bytes from seq %0d, D spans %.2f maximum frames of both rates, bound 1",
          ordered[i].seq, bytes_a, bytes_b, ordered[first].seq,
          real'(highest - lowest) / real'(frame * (rate_a + rate_b)));
  end
  return "";
endfunction

task automatic test_twopath_split();
  int                                streams [$] = '{0};
  int                                paths   [$] = '{};
  jsn_tlm_rate_pkg::path_departure_t ordered [$];
  longint unsigned                   change;
  longint                            frame;
  longint                            bytes_a;
  longint                            bytes_b;
  int                                after;
  string                             error;

  start_test("twopath_split");
  u_mem.read_latency = 26;

  // Stream 0 at 6 bytes per cycle on path 0 (port 0, 12 bytes per cycle)
  // and path 1 (port 1, 4 bytes per cycle), so neither bucket limits it.
  // Payloads of 200 to 1,536 bytes.
  setup_two_path_stream(0, 0, 0, 1, 1, 35, 64'h00_4500_0000, 24, 32'h0600_0000, 32'h0C00_0000,
                        32'h0400_0000, 32768);
  rate_sync_paths();
  rate_start(0);
  frame = 64'd1536 + 64'(header_bytes(1'b0, 1'b0)) + 64'(AppHeaderBytes);

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 200;
  rate_traffic_shortest = 200;
  rate_traffic_longest  = 1536;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none

  // path 1 up to 12 bytes per cycle half way
  while (stream_frames[0] < 90) @(posedge clk);
  rate_path_write(1, PathRate, 32'h0C00_0000);
  change = cycle;
  while (!rate_traffic_done) @(posedge clk);
  wait_written();
  wait_sent(streams);
  repeat (200) @(posedge clk);
  rate_check_frames();

  // From the commit, D starts at zero
  data_departures(0, ordered);
  after = ordered.size();
  foreach (ordered[i]) if (ordered[i].cycle >= change && after == ordered.size()) after = i;
  if (after < 40 || ordered.size() - after < 40) tb_fail("stimulus: too few frames around the change");
  error = split_check(ordered, 0, after - 1, 0, 1, 64'h0C00_0000, 64'h0400_0000, frame, 0, 0,
                      bytes_a, bytes_b);
  $display("NOTE %s: before the change, path 0 %0d bytes and path 1 %0d bytes (ratio %.3f, rates 3)",
           current_test, bytes_a, bytes_b, real'(bytes_a) / real'(bytes_b));
  if (error != "") tb_fail({"split at rates 12 and 4: ", error});

  // Four frames after the first departure past the change the new ratio
  // holds, from any D the old rates left
  error = split_check(ordered, after + 4, ordered.size() - 1, 0, 1, 64'h0C00_0000, 64'h0C00_0000,
                      frame, -frame * 64'h0C00_0000, frame * 64'h0C00_0000, bytes_a, bytes_b);
  $display("NOTE %s: after the change, path 0 %0d bytes and path 1 %0d bytes (ratio %.3f, rates 1)",
           current_test, bytes_a, bytes_b, real'(bytes_a) / real'(bytes_b));
  if (error != "") tb_fail({"split at rates 12 and 12: ", error});

  rate_finish(streams, paths);
endtask
