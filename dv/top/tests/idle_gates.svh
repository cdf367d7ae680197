// ==========================================================================
// idle_gates.svh : clock gates closed and RAMs disabled when idle
// ==========================================================================

localparam int IdleSettleCycles = 5000;
localparam int IdleWindowCycles = 20_000;
localparam int ForcedCycles = 1000;

// Counts from the probes since the last clear, one line per offender
function automatic string idle_offenders(input bit gates_closed, input bit rams_idle);
  string text;
  text = "";
  foreach (jsn_tb_power_pkg::probe_names[i]) begin
    if (jsn_tb_power_pkg::probe_counts[i] == 0) continue;
    if (jsn_tb_power_pkg::probe_kinds[i] == jsn_tb_power_pkg::ProbeGate && !gates_closed) continue;
    if (jsn_tb_power_pkg::probe_kinds[i] == jsn_tb_power_pkg::ProbeRam && !rams_idle) continue;
    $display(
        "NOTE %s: %s %s: %0d %s", current_test,
        jsn_tb_power_pkg::probe_kinds[i] == jsn_tb_power_pkg::ProbeGate ? "gate" : "RAM",
        jsn_tb_power_pkg::probe_names[i], jsn_tb_power_pkg::probe_counts[i],
        jsn_tb_power_pkg::probe_kinds[i] == jsn_tb_power_pkg::ProbeGate ? "clock edges" : "enabled cycles");
    text = {text, $sformatf(" %s", jsn_tb_power_pkg::probe_names[i])};
  end
  return text;
endfunction

// Keeps a failure for the verdict and shows it at once, so that a later
// stop still leaves it in the log
function automatic void idle_failure(inout string failures, input string text);
  $display("NOTE %s: power check failed: %s", current_test, text);
  failures = {failures, " ", text, ";"};
endfunction

// Clears the probe counters between clock edges, waits and returns the
// offenders found over the window
task automatic idle_window(input int cycles, input bit gates_closed, input bit rams_idle,
                           output string offenders);
  @(negedge clk);
  jsn_tb_power_pkg::probe_clear();
  repeat (cycles) @(negedge clk);
  offenders = idle_offenders(gates_closed, rams_idle);
endtask

task automatic test_idle_gates();
  int    streams[$] = '{0, 1};
  string failures;
  string offenders;
  int    gates;
  int    opened;
  int    accessed;
  int    frames_before[NumPorts];

  start_test("idle_gates");
  counters_checked   = NumCounters;
  u_mem.read_latency = 26;
  u_src.gap_percent  = 5;
  failures           = "";

  gates              = jsn_tb_power_pkg::probes_of(jsn_tb_power_pkg::ProbeGate);
  $display("NOTE %s: %0d clock gates and %0d RAMs probed", current_test, gates,
           jsn_tb_power_pkg::probes_of(jsn_tb_power_pkg::ProbeRam));
  if (gates != 13 || jsn_tb_power_pkg::probes_of(jsn_tb_power_pkg::ProbeRam) == 0)
    tb_fail($sformatf(
            "%0d clock gates probed, expected 13, and %0d RAMs",
            gates,
            jsn_tb_power_pkg::probes_of(
                jsn_tb_power_pkg::ProbeRam
            )
            ));

  // Stream 0 on path 0 (port 0) with k = 4, r = 2, stream 1 on path 1
  // (port 1). Both ports lose frames, so both report ports carry reports
  // and retransmissions follow. Probes stay on at 16 ticks.
  reg_write(RegGroupTimeout, 16);
  reg_write(stream_reg(0, StreamModeParity), make_parity(4, 2, 0));
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 80, 64'h00_8000_0000, 16, 32'h0800_0000);
  setup_retx_stream(1, 1, 1, 1'b0, 1'b1, 81, 64'h00_8100_0000, 8, 32'h0800_0000);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 30;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 30;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = '{29};
  start_retx(16);
  receiver.parity_hold = 4000;

  // ------------------------------------------------------------------------
  // Busy: every gate opens and RAMs are used
  // ------------------------------------------------------------------------

  @(negedge clk);
  jsn_tb_power_pkg::probe_clear();
  stat_send(streams, 30, '{64, 64}, '{1024, 512});
  wait_written();
  wait_parity_done(streams);
  wait_settled(streams);
  opened   = 0;
  accessed = 0;
  foreach (jsn_tb_power_pkg::probe_names[i]) begin
    if (jsn_tb_power_pkg::probe_kinds[i] == jsn_tb_power_pkg::ProbeRam) begin
      if (jsn_tb_power_pkg::probe_counts[i] != 0) accessed++;
    end else if (jsn_tb_power_pkg::probe_counts[i] != 0) begin
      opened++;
    end else begin
      idle_failure(failures, $sformatf(
                   "gate %s never opened in traffic", jsn_tb_power_pkg::probe_names[i]));
    end
  end
  $display("NOTE %s: in traffic %0d of %0d gates opened and %0d RAMs were enabled", current_test,
           opened, gates, accessed);
  if (accessed == 0) idle_failure(failures, "no RAM enabled in traffic");

  // ------------------------------------------------------------------------
  // Idle
  // ------------------------------------------------------------------------

  // Any probe granted before the last acknowledgement leaves and is
  // acknowledged, then the threads stop, so no APB access or report
  // follows. The streams stay enabled with probes on.
  repeat (4000) @(posedge clk);
  threads_running = 1'b0;
  repeat (event_gap + 50) @(posedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  foreach (streams[i])
    if (!stream_settled(streams[i]))
      tb_fail($sformatf("stream %0d not settled when the threads stopped", streams[i]));
  if (unrecoverable[0].size() != 0 || unrecoverable[1].size() != 0 || other_events.size() != 0)
    tb_fail("events read in traffic");
  if (model.counts[CountRetxGranted] == 0 || model.counts[CountProbes] == 0 ||
      model.counts[CountParityFrames] == 0)
    tb_fail($sformatf(
            "stimulus: %0d retransmissions, %0d probes, %0d parity frames",
            model.counts[CountRetxGranted],
            model.counts[CountProbes],
            model.counts[CountParityFrames]
            ));

  repeat (IdleSettleCycles) @(posedge clk);
  frames_before[0] = frames_on(0);
  frames_before[1] = frames_on(1);
  idle_window(IdleWindowCycles, 1'b1, 1'b1, offenders);
  if (offenders != "")
    idle_failure(failures, $sformatf("idle for %0d cycles, active:%s", IdleWindowCycles, offenders
                 ));
  if (frames_on(0) != frames_before[0] || frames_on(1) != frames_before[1])
    idle_failure(failures, "frames sent in the idle window");

  // ------------------------------------------------------------------------
  // CLOCK_ENABLE
  // ------------------------------------------------------------------------

  // All ones keep every gate open, so each passes every edge of its clock
  reg_write(RegClockEnable, 32'h0000_1FFF);
  repeat (20) @(posedge clk);
  @(negedge clk);
  jsn_tb_power_pkg::probe_clear();
  repeat (ForcedCycles) @(negedge clk);
  foreach (jsn_tb_power_pkg::probe_names[i]) begin
    if (jsn_tb_power_pkg::probe_kinds[i] != jsn_tb_power_pkg::ProbeGate) continue;
    if (jsn_tb_power_pkg::probe_counts[i] != jsn_tb_power_pkg::probe_clocks[i] ||
        jsn_tb_power_pkg::probe_clocks[i] != ForcedCycles)
      idle_failure(failures, $sformatf(
                   "gate %s passed %0d of %0d edges with CLOCK_ENABLE set",
                   jsn_tb_power_pkg::probe_names[i],
                   jsn_tb_power_pkg::probe_counts[i],
                   jsn_tb_power_pkg::probe_clocks[i]
                   ));
  end
  reg_check(RegClockEnable, "CLOCK_ENABLE");

  // cleared, the gates close again
  reg_write(RegClockEnable, 32'h0000_0000);
  repeat (IdleSettleCycles) @(posedge clk);
  idle_window(IdleWindowCycles / 4, 1'b1, 1'b1, offenders);
  if (offenders != "")
    idle_failure(failures, $sformatf("with CLOCK_ENABLE cleared, active:%s", offenders));

  if (failures != "") tb_fail({"power:", failures});
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  check_retx_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
