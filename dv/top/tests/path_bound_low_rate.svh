// ==========================================================================
// path_bound_low_rate.svh : every frame of a slow, shallow path in its bound
// ==========================================================================

// Path 0 gets half a byte per cycle and a DEPTH of 1,024 bytes, three
// maximum frames, and its stream nearly all of it. The sink loses 5% of the
// frames and the receiver reports after every four without waiting for
// parity to rebuild them, so retransmissions,
// probes and the parity frames of k = 4, r = 1 share the bucket with the
// data. The path monitor charges every frame at its first beat and fails
// any window whose bytes exceed DEPTH + RATE x W.
task automatic test_path_bound_low_rate();
  int streams[$] = '{0};
  int kinds[4];

  start_test("path_bound_low_rate");
  counters_checked                = NumCounters;
  u_mem.read_latency              = 26;
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 50;

  reg_write(RegGroupTimeout, 32);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 1, 0));
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 10, 64'h00_4000_0000, 4, 32'h0070_0000, 5);
  reg_write(path_reg(0, PathRate), 32'h0080_0000);
  reg_write(path_reg(0, PathDepth), 1024);
  start_retx(16);
  receiver.report_every = 4;
  receiver.parity_hold  = 0;

  send_random(0, 150, 64, 256);
  end_parity_retx(streams, 600_000);

  // every kind of frame left on the path
  kinds = '{0, 0, 0, 0};
  foreach (u_path_mon.departures[i]) begin
    jsn_tlm_rate_pkg::path_departure_t entry;
    entry = u_path_mon.departures[i];
    if (entry.path != 0) continue;
    if (entry.frame_type == 2) kinds[1]++;
    else if ((entry.flags & FlagProbe) != 0) kinds[3]++;
    else if ((entry.flags & FlagRetx) != 0) kinds[2]++;
    else kinds[0]++;
  end
  $display("NOTE %s: path 0 sent %0d data, %0d parity, %0d retransmitted and %0d probe frames, %0d windows over the bound",
           current_test, kinds[0], kinds[1], kinds[2], kinds[3], u_path_mon.violations);
  if (kinds[0] == 0 || kinds[1] == 0 || kinds[2] == 0 || kinds[3] == 0)
    tb_fail("stimulus: a kind of frame never left on path 0");
  pass_test();
endtask
