// ==========================================================================
// mode_parity_k_r.svh : parity k and r changed under traffic
// ==========================================================================

function automatic tlm_group modes_group_of(input int stream, input int unsigned seq);
  foreach (model.all_groups[i]) begin
    if (model.all_groups[i].stream != stream) continue;
    foreach (model.all_groups[i].members[m])
      if (model.all_groups[i].members[m].seq == seq) return model.all_groups[i];
  end
  return null;
endfunction

// The group of the last frame before commit i closes with the old k and r,
// short when the commit found it open, and the group of the first frame
// after it opens with the new ones
task automatic modes_check_groups(input int phase, input bit need_short);
  tlm_group    closing;
  tlm_group    opening;
  int          last_old;
  int          first_new;
  int unsigned next_number;
  last_old  = -1;
  first_new = -1;
  foreach (modes_frames[f]) begin
    if (modes_frames[f].phase < phase) last_old = f;
    if (modes_frames[f].phase >= phase && first_new < 0) first_new = f;
  end
  if (last_old < 0 || first_new < 0) tb_fail($sformatf("stimulus: no frames around commit %0d", phase));
  closing = modes_group_of(modes_stream, modes_frames[last_old].seq);
  opening = modes_group_of(modes_stream, modes_frames[first_new].seq);
  if (closing == null || opening == null)
    tb_fail($sformatf("commit %0d: seq %0d or %0d is in no parity group", phase,
                      modes_frames[last_old].seq, modes_frames[first_new].seq));
  if (closing.k != parity_k(modes_parity[phase-1]) || closing.r != parity_r(modes_parity[phase-1]) ||
      !closing.finished())
    tb_fail($sformatf(
            "commit %0d: group %0d of the last old-mode frame has k %0d, r %0d and %0d of its parity frames",
            phase, closing.number, closing.k, closing.r, closing.parity_sent));
  if (need_short && closing.full)
    tb_fail($sformatf("stimulus: group %0d had its k members before commit %0d", closing.number,
                      phase));
  next_number = (closing.number + 1) & 32'hFFFF;
  if (next_number == 0) next_number = 1;
  if (opening.k != parity_k(modes_parity[phase]) || opening.r != parity_r(modes_parity[phase]) ||
      opening.number != next_number || opening.members[0].seq != modes_frames[first_new].seq)
    tb_fail($sformatf(
            "commit %0d: first new-mode frame seq %0d is in group %0d (k %0d, r %0d), expected index 0 of group %0d with k %0d, r %0d",
            phase, modes_frames[first_new].seq, opening.number, opening.k, opening.r, next_number,
            parity_k(modes_parity[phase]), parity_r(modes_parity[phase])));
  $display("NOTE %s: commit %0d closed group %0d with %0d of %0d members, group %0d opened with k %0d, r %0d",
           current_test, phase, closing.number, closing.members.size(), closing.k, opening.number,
           opening.k, opening.r);
endtask

task automatic test_mode_parity_k_r();
  int unsigned mode;

  start_test("mode_parity_k_r");
  counters_checked               = NumCounters;
  u_mem.ar_ready_percent         = 85;
  u_mem.read_latency             = 26;
  u_mem.reorder                  = 1'b1;
  u_src.gap_percent              = 5;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  reg_write(RegProbeInterval, 0);

  // k = 12, r = 2 in context 1 of port 0, 8 bytes per cycle on path 2
  reg_write(stream_reg(6, StreamModeParity), make_parity(12, 2, 1));
  setup_departing_stream(6, 2, 0, 1'b0, 1'b0, 140, 64'h00_7600_0000, 8, 32'h0800_0000);
  mode = model.streams[6].mode_active;

  // The first commit comes two frames into the third group, so that group
  // is open at the commit whatever the frames fetched ahead
  modes_begin(6);
  modes_traffic(6, 90, 200, 512);
  modes_wait_frames(26);
  modes_commit(mode, make_parity(9, 3, 1));
  modes_wait_frames(58);
  modes_commit(mode, make_parity(4, 1, 1));
  modes_end_test(1'b1);
  modes_check_groups(1, 1'b1);
  modes_check_groups(2, 1'b0);
  pass_test();
endtask
