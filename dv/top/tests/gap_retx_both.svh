// ==========================================================================
// gap_retx_both.svh : 8 KB retransmissions on both ports at once
// ==========================================================================

int gap_senders[$];
bit gap_sent;

task automatic gap_sender(input int packets);
  send_packets(gap_senders, packets, 8192);
  gap_sent = 1'b1;
endtask

// Each round loses one first departure on each port and reports both
// losses by hand. The report of port 1 leaves skew cycles after that of
// port 0 (before it when negative), with a new magnitude drawn up to
// max_skew in each round. +GAP_RATE sets the stream rate and
// +GAP_LATENCY the read latency in cycles.
task automatic test_gap_retx_both(input string name, input int skew_sign, input int max_skew,
                                  input bit reorder, input int latency);
  int              streams[$] = '{0, 1};
  int unsigned     lost   [$] = '{5, 12, 19, 26, 33, 40};
  report_t         first  [$];
  report_t         second [$];
  int              index  [NumPorts] [$];
  int              skew;
  int              waited;
  longint unsigned ended  [NumPorts];
  longint unsigned start  [NumPorts];
  longint unsigned last   [NumPorts];
  int unsigned     departure[NumPorts];
  int unsigned     rate;

  start_test(name);
  gap_watch          = 1'b1;
  u_mem.read_latency = latency;
  if ($value$plusargs("GAP_LATENCY=%d", latency)) u_mem.read_latency = latency;
  u_mem.reorder      = reorder;
  gap_read_valid();
  if (!$value$plusargs("GAP_RATE=%h", rate)) rate = 32'h1400_0000;

  // One 8 KB stream per port near two thirds of the line rate, so both
  // data buffers refill all the time
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 54, 64'h00_9400_0000, 128, rate);
  setup_retx_stream(1, 2, 1, 1'b0, 1'b0, 55, 64'h00_9500_0000, 128, rate);
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = lost;
  start_retx();
  reports_automatic = 1'b0;

  gap_senders = streams;
  gap_sent    = 1'b0;
  fork
    gap_sender(48);
  join_none

  foreach (lost[r]) begin
    waited = 0;
    while (stream_frames[0] < int'(lost[r]) + 3 || stream_frames[1] < int'(lost[r]) + 3) begin
      @(negedge clk);
      if (++waited > 100_000) tb_fail($sformatf("round %0d: seq %0d not passed on both ports", r,
                                                lost[r] + 3));
    end

    // reports of the receiver with no loss fraction, so the path rates hold
    first.delete();
    second.delete();
    receiver.make_reports(0, first);
    receiver.make_reports(1, second);
    foreach (index[p]) index[p].delete();
    foreach (first[i]) begin
      first[i].loss_fraction = 0;
      index[0].push_back(queue_report(0, first[i], 0, cycle));
    end
    foreach (second[i]) begin
      second[i].loss_fraction = 0;
      index[1].push_back(queue_report(1, second[i], 0, cycle));
    end
    report_waiting.delete();

    skew = max_skew == 0 ? 0 : skew_sign * (1 + int'($urandom % max_skew));
    if (skew >= 0) begin
      foreach (index[0][i]) launch_report(index[0][i]);
      repeat (skew) @(negedge clk);
      foreach (index[1][i]) launch_report(index[1][i]);
    end else begin
      foreach (index[1][i]) launch_report(index[1][i]);
      repeat (-skew) @(negedge clk);
      foreach (index[0][i]) launch_report(index[0][i]);
    end

    waited = 0;
    while (!was_resent(0, lost[r]) || !was_resent(1, lost[r])) begin
      @(negedge clk);
      if (++waited > 20_000) tb_fail($sformatf("round %0d: seq %0d not resent on both ports", r,
                                               lost[r]));
    end
    for (int p = 0; p < NumPorts; p++) begin
      ended[p] = report_end(index[p][0]);
      first_retx(p, p, lost[r], start[p], last[p], departure[p]);
    end
    $display("NOTE %s: seq %0d, reports end at cycles %0d and %0d, retransmissions at cycles %0d-%0d and %0d-%0d (ToD %0d and %0d)",
             current_test, lost[r], ended[0], ended[1], start[0], last[0], start[1], last[1],
             departure[0], departure[1]);
  end

  reports_automatic = 1'b1;
  wait (gap_sent);
  if (aborted_frames.size() != 0) tb_fail($sformatf("aborted frames %p", aborted_frames));
  $display("NOTE %s: %0d read bursts, %0d returned ahead of an older one", current_test,
           u_mem.read_bursts, u_mem.reordered);
  end_retx_test(streams, 1'b0, 200_000);
endtask
