// ==========================================================================
// gaps_common.svh : frame gap monitor and read error accounting
// ==========================================================================

bit              gap_watch;
bit              gap_open   [NumPorts];
longint unsigned gap_first  [NumPorts];
int unsigned     gap_beats  [NumPorts];
int unsigned     gap_frames [NumPorts];

// The frame open at a port, named from its application header
function automatic string gap_frame_name(input int port);
  egress_frame frame;
  app_header_t header;
  frame_kind_e kind;
  int          app;
  frame = port == 0 ? g_sink[0].u_sink.open_frame : g_sink[1].u_sink.open_frame;
  if (frame == null) return "the frame";
  app = app_offset(frame.bytes);
  if (app < 0 || frame.bytes.size() < app + AppHeaderBytes) return "the frame";
  header = parse_app_header(frame.bytes, app);
  kind   = header_kind(header);
  case (kind)
    FrameData:   return $sformatf("the data frame of stream %0d seq %0d", header.stream, header.seq);
    FrameRetx:   return $sformatf("the retransmission of stream %0d seq %0d", header.stream, header.seq);
    FrameParity: return $sformatf("the parity frame of stream %0d group %0d", header.stream, header.group);
    default:     return $sformatf("the frame of stream %0d", header.stream);
  endcase
endfunction

// The pins are sampled at the falling edge, where they hold what the next
// rising edge takes, so a gap is reported with the cycle of that edge.
initial begin
  gap_watch = 1'b0;
  foreach (gap_open[p]) begin
    gap_open[p]   = 1'b0;
    gap_frames[p] = 0;
  end
  forever begin
    @(negedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      if (!gap_watch || !por_n || !rst_n) begin
        gap_open[p] = 1'b0;
        continue;
      end
      if (gap_open[p] && !m_egress_tvalid[p])
        tb_fail($sformatf(
                "egress port %0d: TVALID low inside a frame at cycle %0d, after %0d beats of %s that started at cycle %0d",
                p, cycle, gap_beats[p], gap_frame_name(p), gap_first[p]));
      if (m_egress_tvalid[p] && m_egress_tready[p]) begin
        if (!gap_open[p]) begin
          gap_first[p] = cycle;
          gap_beats[p] = 0;
        end
        gap_beats[p]++;
        gap_open[p] = !m_egress_tlast[p];
        if (m_egress_tlast[p]) gap_frames[p]++;
      end
    end
  end
end

// Read channel valid on exactly nine cycles in ten at a random phase, or
// with +GAP_RVALID_RANDOM on 90% of the cycles drawn one by one
task automatic gap_read_valid();
  if ($test$plusargs("GAP_RVALID_RANDOM")) begin
    u_mem.r_valid_percent = 90;
  end else begin
    u_mem.r_gap_period = 10;
    u_mem.r_gap_phase  = $urandom % 10;
  end
endtask

// Every frame whose slot a failed read burst covered must be aborted, and
// no other. The rings are sized so that no slot is used twice.
task automatic check_read_aborts(input int streams[$]);
  aborted_t    expected[$];
  tlm_stream   st;
  tlm_packet   packet;
  bit          hit;
  bit          found;
  int unsigned matched;
  string       text;

  foreach (u_mem.read_error_log[e]) begin
    hit = 1'b0;
    foreach (streams[i]) begin
      st = model.streams[streams[i]];
      foreach (st.by_seq[seq]) begin
        packet = st.by_seq[seq];
        if (longint'(u_mem.read_error_log[e].addr) >= packet.slot_addr &&
            longint'(u_mem.read_error_log[e].addr) < packet.slot_addr + st.slot_bytes())
          hit = 1'b1;
      end
    end
    if (!hit)
      tb_fail($sformatf("failed read burst at 0x%0h (cycle %0d) lies in no granted slot",
                        u_mem.read_error_log[e].addr, u_mem.read_error_log[e].cycle));
  end

  foreach (streams[i]) begin
    st = model.streams[streams[i]];
    foreach (st.by_seq[seq]) begin
      packet = st.by_seq[seq];
      hit    = 1'b0;
      foreach (u_mem.read_error_log[e])
        if (longint'(u_mem.read_error_log[e].addr) >= packet.slot_addr &&
            longint'(u_mem.read_error_log[e].addr) < packet.slot_addr + st.slot_bytes())
          hit = 1'b1;
      if (hit) expected.push_back('{stream: streams[i], seq: seq});
    end
  end

  text    = "";
  matched = 0;
  foreach (aborted_frames[a]) begin
    found = 1'b0;
    foreach (expected[x])
      if (expected[x].stream == aborted_frames[a].stream && expected[x].seq == aborted_frames[a].seq)
        found = 1'b1;
    if (found) matched++;
    else
      text = {text, $sformatf(" stream %0d seq %0d aborted with no read error;",
                              aborted_frames[a].stream, aborted_frames[a].seq)};
  end
  foreach (expected[x]) begin
    found = 1'b0;
    foreach (aborted_frames[a])
      if (expected[x].stream == aborted_frames[a].stream && expected[x].seq == aborted_frames[a].seq)
        found = 1'b1;
    if (!found)
      text = {text, $sformatf(" stream %0d seq %0d had a read error and was not aborted;",
                              expected[x].stream, expected[x].seq)};
  end
  if (text != "") tb_fail({"aborted frames:", text});
  note_late_reads(streams);
  $display("NOTE %s: %0d read bursts, %0d failed, %0d returned ahead of an older one, %0d frames aborted",
           current_test, u_mem.read_bursts, u_mem.read_error_log.size(), u_mem.reordered,
           aborted_frames.size());
  model.counts[CountReadError] = expected.size();
endtask

// Aborted frames that ended while a read of their slot was still
// outstanding, the case in which the next frame of the port is read ahead
// of that burst's return
task automatic note_late_reads(input int streams[$]);
  egress_frame     frames[$];
  tlm_stream       st;
  longint unsigned slot;
  int unsigned     late;
  int unsigned     aborted;
  int              stream;
  bit              found;

  late    = 0;
  aborted = 0;
  for (int p = 0; p < NumPorts; p++) begin
    frames = p == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    foreach (frames[f]) begin
      if (!frames[f].aborted || frames[f].reset_abort || frames[f].bytes.size() < 6) continue;
      stream = int'(frames[f].bytes[5]);
      found  = 1'b0;
      foreach (streams[i]) if (streams[i] == stream) found = 1'b1;
      if (!found) continue;
      aborted++;
      st    = model.streams[stream];
      found = 1'b0;
      foreach (u_mem.read_spans[r]) begin
        if (found || u_mem.read_spans[r].issued >= frames[f].last_cycle ||
            u_mem.read_spans[r].done <= frames[f].last_cycle ||
            longint'(u_mem.read_spans[r].addr) < st.ring_base() ||
            longint'(u_mem.read_spans[r].addr) >= st.ring_base() + st.slot_count() * st.slot_bytes())
          continue;
        slot = (longint'(u_mem.read_spans[r].addr) - st.ring_base()) / st.slot_bytes();
        foreach (u_mem.read_error_log[e])
          if ((longint'(u_mem.read_error_log[e].addr) - st.ring_base()) / st.slot_bytes() == slot &&
              longint'(u_mem.read_error_log[e].addr) >= st.ring_base())
            found = 1'b1;
      end
      if (found) late++;
    end
  end
  $display("NOTE %s: %0d of %0d aborted frames ended with a read of their slot outstanding",
           current_test, late, aborted);
endtask
