// ==========================================================================
// rate_change_mid_frame.svh : stream and path RATE written mid-frame
// ==========================================================================

task automatic test_rate_change_mid_frame();
  int                                streams   [$] = '{0};
  int                                paths     [$] = '{};
  jsn_tlm_rate_pkg::path_departure_t ordered   [$];
  longint unsigned                   stream_write;
  longint unsigned                   path_write;
  int                                on_wire;
  int                                last;
  real                               spread    [2];
  int unsigned                       data;
  int unsigned                       count;

  start_test("rate_change_mid_frame");
  u_mem.read_latency = 26;

  // 8 KB segments, frames of 8,266 bytes and 259 beats. The stream runs at
  // 4 bytes per cycle on path 0, whose 32 bytes per cycle do not limit it.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 34, 64'h00_4400_0000, 128, 32'h0400_0000, 4);
  reg_write(path_reg(0, PathDepth), 16896);
  rate_sync_paths();
  rate_start(0);

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 14;
  rate_traffic_shortest = 8192;
  rate_traffic_longest  = 8192;
  rate_traffic_backlog  = 6;
  fork
    rate_send_random();
  join_none

  // stream RATE halved while the fifth frame is on the wire
  rate_wait_on_wire(0, 4);
  count = frames_on(0);
  reg_write(stream_reg(0, StreamRate), 32'h0200_0000);
  stream_write = cycle;
  if (frames_on(0) != count) tb_fail("stimulus: frame ended before the stream RATE write");

  // path RATE down to 1 byte per cycle while the tenth frame is on the on_wire
  rate_wait_on_wire(0, 9);
  count = frames_on(0);
  rate_path_write(0, PathRate, 32'h0100_0000);
  path_write = cycle;
  u_apb.read(path_reg(0, jsn_tlm_rate_pkg::RatePathRateNow), data);
  if (frames_on(0) != count) tb_fail("stimulus: frame ended before the path RATE write");
  if (data != 32'h0100_0000)
    tb_defer($sformatf("RATE_NOW 0x%08h just after RATE 0x01000000 was written", data));
  wait_frames(0, 14, 60_000);
  while (!rate_traffic_done) @(posedge clk);

  // Ideal times from frame 1 on, the gap after the frame on the on_wire at the
  // stream write taken at the old or the new rate. Each spread is the
  // distance between the earliest and latest start from its schedule.
  data_departures(0, ordered);
  on_wire = -1;
  last = -1;
  foreach (ordered[i]) begin
    if (ordered[i].cycle < stream_write) on_wire = i;
    if (ordered[i].cycle < path_write) last = i;
  end
  if (on_wire < 2 || last < on_wire + 3) tb_fail("stimulus: too few frames around the stream RATE write");
  for (int option = 0; option < 2; option++) begin
    real ideal;
    real lowest;
    real highest;
    ideal   = real'(ordered[1].cycle);
    lowest  = 0.0;
    highest = 0.0;
    for (int i = 1; i <= last; i++) begin
      real offset;
      offset = real'(ordered[i].cycle) - ideal;
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
      ideal += real'(ordered[i].length) / (i < on_wire || (i == on_wire && option == 0) ? 4.0 : 2.0);
    end
    spread[option] = highest - lowest;
  end
  $display("NOTE %s: stream RATE written at cycle %0d during seq %0d, spread %.0f cycles with the old rate for the next gap, %.0f with the new",
           current_test, stream_write, ordered[on_wire].seq, spread[0], spread[1]);
  if (spread[0] > 520.0 && spread[1] > 520.0)
    tb_fail($sformatf("departures before the path write spread %.0f cycles from their ideal times, above 2 x 260",
                      spread[0] < spread[1] ? spread[0] : spread[1]));
  $display("NOTE %s: path RATE written at cycle %0d during seq %0d, %0d frames after it",
           current_test, path_write, ordered[last].seq, ordered.size() - last - 1);

  rate_finish(streams, paths);
endtask
