// ==========================================================================
// mode_overflow_policy.svh : backpressure to drop-oldest and back
// ==========================================================================

// Waits until the ingest port has held a beat for span cycles in a row
task automatic modes_wait_held(input int span, input int limit, input string what);
  int run;
  run = 0;
  for (int c = 0; c < limit; c++) begin
    @(posedge clk);
    if (s_ingest_tvalid && !s_ingest_tready) run++;
    else run = 0;
    if (run >= span) return;
  end
  tb_fail($sformatf("%s: ingest not held for %0d cycles in a row within %0d cycles", what, span,
                    limit));
endtask

// Settles the slot releases the model recorded. The model does not see a
// policy change, so each release is settled here by when its slot was
// allocated. The allocation lies between the new packet's first beat
// (its sample time) and its commit. A granted packet was reclaimed early.
// An unsent one was dropped, which only drop-oldest allows, so its
// allocation must fall between the start of commit 1 and the end of
// commit 2.
function automatic string modes_resolve(input int stream);
  tlm_stream st;
  st = model.streams[stream];
  while (st.released.size() != 0) begin
    tlm_packet victim;
    tlm_packet taker;
    victim = st.released.pop_front();
    if (victim.write_error) continue;
    taker = null;
    foreach (st.packets[i])
      if (longint'(st.packets[i].number) == longint'(victim.number) + longint'(st.slot_count()))
        taker = st.packets[i];
    if (taker == null)
      return $sformatf("packet %0d of stream %0d released with no packet in its slot",
                       victim.number, stream);
    if (victim.granted) begin
      model.counts[CountEarlyReclaim]++;
      continue;
    end
    if (taker.commit_cycle < modes_start[1] || taker.sample_time > modes_end_tod[2])
      return $sformatf(
          "packet %0d of stream %0d was never sent and lost its slot to packet %0d (first beat at %0d ns, committed at cycle %0d) under backpressure, drop-oldest ran from cycle %0d to %0d ns",
          victim.number, stream, taker.number, taker.sample_time, taker.commit_cycle,
          modes_start[1], modes_end_tod[2]);
    victim.dropped = 1'b1;
    foreach (st.sendable[i]) begin
      if (st.sendable[i] == victim) begin
        st.sendable.delete(i);
        break;
      end
    end
    model.push_event(EventDropOldest, stream, victim.number);
    model.counts[CountDropOldest]++;
    if (st.send < longint'(victim.number) + 1) st.send = longint'(victim.number) + 1;
  end
  return "";
endfunction

task automatic test_mode_overflow_policy();
  int unsigned mode_hold;
  int unsigned mode_drop;
  int unsigned drops;
  int unsigned drops_back;
  int unsigned level;
  int unsigned allocated;
  string       error;

  start_test("mode_overflow_policy");
  u_mem.ar_ready_percent = 85;
  u_mem.read_latency     = 20;
  reg_write(RegProbeInterval, 0);

  // Eight-slot ring of 512-byte packets sent at 4 bytes per cycle, about
  // 150 cycles a frame. The source sends as fast as the port takes it.
  setup_departing_stream(7, 0, 0, 1'b0, 1'b0, 170, 64'h00_7700_0000, 8, 32'h0400_0000, 3, 1'b1);
  mode_hold = model.streams[7].mode_active;
  mode_drop = mode_hold & ~ModeBackpressure;
  modes_begin(7, 1'b1);
  modes_traffic(7, 110, 512, 512, 1_000_000);

  // Backpressure drops nothing, and the port is held on the full ring
  modes_wait_frames(12);
  u_apb.read(count_reg(CountDropOldest), drops);
  u_apb.read(RegEventStatus, level);
  if (drops != 0 || (level & 32'hFFFF) != 0)
    tb_fail($sformatf("DROP_OLDEST %0d and %0d events under backpressure, expected none", drops,
                      level & 32'hFFFF));
  modes_wait_held(60, 20_000, "backpressure");
  modes_commit(mode_drop, 0);

  // Drop-oldest while the ring stays full, then backpressure again with
  // the source still sending
  allocated = model.allocated_packets(7);
  while (model.allocated_packets(7) < allocated + 14) @(posedge clk);
  modes_commit(mode_hold, 0);
  repeat (64) @(posedge clk);
  u_apb.read(count_reg(CountDropOldest), drops_back);
  modes_wait_held(60, 20_000, "backpressure after the commit back");

  wait (source_done);
  wait_written();
  wait_quiet(0, 3000);
  modes_stop();
  error = modes_resolve(7);
  if (error != "") tb_fail(error);
  error = model.check_accounted(7);
  if (error != "") tb_fail(error);
  error = modes_verify();
  if (error != "") tb_fail(error);
  modes_note();

  u_apb.read(count_reg(CountDropOldest), drops);
  if (drops != drops_back)
    tb_fail($sformatf("DROP_OLDEST %0d at the end, %0d after the commit back to backpressure",
                      drops, drops_back));
  if (model.counts[CountDropOldest] == 0) tb_fail("stimulus: nothing dropped under drop-oldest");
  $display("NOTE %s: %0d packets, %0d sent, %0d dropped, %0d early reclaims", current_test,
           model.allocated_packets(7), stream_frames[7], model.counts[CountDropOldest],
           model.counts[CountEarlyReclaim]);
  check_counters();
  check_stream_pointers(7);
  check_events();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
