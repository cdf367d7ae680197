// ==========================================================================
// mode_two_paths.svh : one path to two paths and back under traffic
// ==========================================================================

// D is zero when a two-path phase starts, so its first frame takes path A.
// That frame lies at or after the first frame started since the commit
// began, at or before the NEXT_SEQ read, and ahead of the phase's first
// frame on path B. Some such start must keep D within the bound of
// split_check from zero, up to the phase's last frame on path B (the last
// phase runs to its end).
function automatic string modes_split_from_zero(input int phase, input int path_a,
                                                input int path_b, input longint rate_a,
                                                input longint rate_b, input longint frame);
  jsn_tlm_rate_pkg::path_departure_t ordered[$];
  int                                earliest;
  int                                first_b;
  int                                last;
  longint                            bytes_a;
  longint                            bytes_b;
  string                             error;

  earliest = -1;
  first_b  = -1;
  last     = -1;
  foreach (modes_frames[f]) begin
    jsn_tlm_rate_pkg::path_departure_t departure;
    departure = '{cycle: modes_frames[f].start, port: modes_frames[f].port,
                  path: modes_frames[f].path, stream: modes_stream, seq: modes_frames[f].seq,
                  flags: 0, frame_type: TypeData, length: modes_frames[f].length};
    ordered.push_back(departure);
    if (earliest < 0 && modes_frames[f].start >= modes_start[phase]) earliest = f;
    if (modes_frames[f].phase == phase && modes_frames[f].path == path_b) begin
      if (first_b < 0) first_b = f;
      last = f;
    end
    if (modes_frames[f].phase == phase && phase == modes_list.size() - 1) last = f;
  end
  if (earliest < 0 || first_b < 0)
    return $sformatf("stimulus: no frame on path %0d after commit %0d", path_b, phase);

  error = $sformatf(
      "phase %0d: no frame on path %0d from seq %0d up to the NEXT_SEQ read %0d, ahead of the first frame on path %0d (seq %0d)",
      phase, path_a, modes_frames[earliest].seq, modes_seq_read[phase], path_b,
      modes_frames[first_b].seq);
  for (int s = earliest; s < first_b; s++) begin
    if (serial_diff(modes_frames[s].seq, modes_seq_read[phase]) > 0) break;
    error = split_check(ordered, s, last, path_a, path_b, rate_a, rate_b, frame, 0, 0, bytes_a,
                        bytes_b);
    if (error == "") begin
      $display(
          "NOTE %s: phase %0d, D from zero at seq %0d, %0d bytes on path %0d and %0d on path %0d up to seq %0d",
          current_test, phase, modes_frames[s].seq, bytes_a, path_a, bytes_b, path_b,
          modes_frames[last].seq);
      return "";
    end
  end
  return $sformatf("phase %0d: %s", phase, error);
endfunction

task automatic test_mode_two_paths();
  int unsigned mode_one;
  int unsigned mode_two;
  string       error;

  start_test("mode_two_paths");
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // Stream 5 at 8 bytes per cycle. Path A is path 0 on port 0 at 12 bytes
  // per cycle, path B is path 1 on port 1 at 4, so from D of zero the
  // frames go A, B, then about three on A for each on B.
  setup_departing_stream(5, 0, 0, 1'b0, 1'b0, 160, 64'h00_7500_0000, 8, 32'h0800_0000);
  reg_write(path_reg(0, PathRate), 32'h0C00_0000);
  setup_path(1, 1, 32'h0400_0000, 32'd65536);
  mode_one = model.streams[5].mode_active;
  mode_two = mode_one | ModeTwoPath | (32'd1 << 24);

  // The last commit finds D where the first two-path phase left it
  modes_begin(5);
  modes_traffic(5, 110, 200, 512);
  modes_wait_frames(20);
  modes_commit(mode_two, 0);
  modes_wait_frames(48);
  modes_commit(mode_one, 0);
  modes_wait_frames(68);
  modes_commit(mode_two, 0);
  modes_end_test();

  for (int phase = 1; phase < 4; phase += 2) begin
    error = modes_split_from_zero(phase, 0, 1, 64'h0C00_0000, 64'h0400_0000,
                                  64'd512 + 64'(header_bytes(1'b0, 1'b0)) + 64'(AppHeaderBytes));
    if (error != "") tb_fail(error);
  end
  pass_test();
endtask
