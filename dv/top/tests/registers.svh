// ==========================================================================
// registers.svh : register map, access types, errors and suite helpers
// ==========================================================================

// ==========================================================================
// Register suite helpers
// ==========================================================================

// Registers and fields that the model does not predict are checked here
// against the values of the register map
localparam int unsigned RegsEventThreshold  = 32'h0003C;
localparam int unsigned RegsIntCauses       = 32'h0000_01FF;
localparam int unsigned RegsClockGates      = 32'h0000_1FFF;
localparam int unsigned RegsGlobalCounts    = 28;
localparam int unsigned RegsStatStream      = 32'h20000;
localparam int unsigned RegsStatStreamStep  = 32'h00080;
localparam int unsigned RegsStatPath        = 32'h24000;
localparam int unsigned RegsStatPathStep    = 32'h00020;
localparam int unsigned RegsStatPort        = 32'h24400;
localparam int unsigned RegsStatPortStep    = 32'h00020;
localparam int          RegsStreamStats     = 10;
localparam int          RegsPathStats       = 3;
localparam int          RegsPortStats       = 3;
localparam int unsigned RegsEventHiFields   = 32'hFFFF_007F;

// INT_STATUS bits
localparam int unsigned RegsIntEventLevel   = 32'h001;
localparam int unsigned RegsIntEventLost    = 32'h002;
localparam int unsigned RegsIntDramError    = 32'h004;
localparam int unsigned RegsIntSwq0         = 32'h008;
localparam int unsigned RegsIntSwq1         = 32'h010;
localparam int unsigned RegsIntCommit       = 32'h020;
localparam int unsigned RegsIntIngest       = 32'h040;
localparam int unsigned RegsIntStray        = 32'h080;
localparam int unsigned RegsIntLoss         = 32'h100;

// Counter index inside a stream's statistics block
localparam int          RegsStatIngested    = 0;
localparam int          RegsStatBytes       = 1;
localparam int          RegsStatSent        = 2;
localparam int          RegsStatDrops       = 6;
localparam int          RegsStatUnrecovered = 7;
localparam int          RegsStatProtocol    = 9;

// Path register offsets the model has no names for
localparam int unsigned RegsPathFloor       = 32'h10;
localparam int unsigned RegsPathCeiling     = 32'h14;
localparam int unsigned RegsPathRttLimit    = 32'h1C;
localparam int unsigned RegsPathStep        = 32'h20;

// Mismatches are collected, so one run lists every register that differs
int unsigned regs_errors;
string       regs_first_error;
int unsigned regs_int_expected;

// Shared with forked threads
bit          regs_traffic_stop;

function automatic int unsigned regs_stream_stat(input int stream, input int counter);
  return RegsStatStream + RegsStatStreamStep * 32'(stream) + 8 * 32'(counter);
endfunction

function automatic int unsigned regs_path_stat(input int path, input int counter);
  return RegsStatPath + RegsStatPathStep * 32'(path) + 8 * 32'(counter);
endfunction

function automatic int unsigned regs_port_stat(input int port, input int counter);
  return RegsStatPort + RegsStatPortStep * 32'(port) + 8 * 32'(counter);
endfunction

task automatic regs_begin();
  regs_errors       = 0;
  regs_first_error  = "";
  regs_int_expected = 0;
endtask

task automatic regs_mismatch(input string text);
  if (regs_errors == 0) regs_first_error = text;
  regs_errors++;
  $display("NOTE %s: %s", current_test, text);
endtask

// Fails the test with the first of the collected mismatches
task automatic regs_verdict();
  if (regs_errors != 0)
    tb_fail($sformatf("%0d mismatches, first: %s", regs_errors, regs_first_error));
endtask

// ------------------------------------------------------------------------
// Single accesses
// ------------------------------------------------------------------------

task automatic regs_read(input int unsigned addr, output int unsigned data, input string what);
  bit error;
  u_apb.access(1'b0, addr, 0, 4'h0, data, error);
  if (error) regs_mismatch($sformatf("read of 0x%05h (%s) got PSLVERR", addr, what));
endtask

task automatic regs_expect(input int unsigned addr, input int unsigned expected,
                           input int unsigned mask, input string what);
  int unsigned data;
  bit          error;
  u_apb.access(1'b0, addr, 0, 4'h0, data, error);
  if (error) regs_mismatch($sformatf("read of 0x%05h (%s) got PSLVERR", addr, what));
  else if (((data ^ expected) & mask) != 0)
    regs_mismatch($sformatf("0x%05h (%s) read 0x%08h, expected 0x%08h", addr, what, data,
                            expected & mask));
endtask

task automatic regs_expect_read_error(input int unsigned addr, input string what);
  int unsigned unused;
  bit          error;
  u_apb.access(1'b0, addr, 0, 4'h0, unused, error);
  if (!error) regs_mismatch($sformatf("read of 0x%05h (%s) completed without PSLVERR", addr, what));
endtask

task automatic regs_write(input int unsigned addr, input int unsigned data, input string what);
  int unsigned unused;
  bit          error;
  u_apb.access(1'b1, addr, data, 4'hF, unused, error);
  if (error) regs_mismatch($sformatf("write of 0x%08h to 0x%05h (%s) got PSLVERR", data, addr, what));
endtask

task automatic regs_write_refused(input int unsigned addr, input int unsigned data,
                                  input logic [3:0] strb, input string what);
  int unsigned unused;
  bit          error;
  u_apb.access(1'b1, addr, data, strb, unused, error);
  if (!error)
    regs_mismatch($sformatf("write of 0x%08h to 0x%05h (%s, strobes %b) completed without PSLVERR",
                            data, addr, what, strb));
endtask

// Write through the model. refused is what the test means to provoke, and
// the model must agree. A different answer from the block is collected.
task automatic regs_put(input int unsigned addr, input int unsigned data, input bit refused = 1'b0,
                        input logic [3:0] strb = 4'hF);
  int unsigned unused;
  bit          error;
  if (model.reg_write(addr, data, strb) != refused)
    tb_fail($sformatf("test expects %s at 0x%05h, the model does not",
                      refused ? "an error" : "no error", addr));
  u_apb.access(1'b1, addr, data, strb, unused, error);
  model.reg_write_done(addr);
  if (error != refused)
    regs_mismatch($sformatf("write of 0x%08h to 0x%05h (strobes %b) %s", data, addr, strb,
                            error ? "got PSLVERR" : "completed without PSLVERR"));
  if (!refused && addr >= StreamBase && addr < StreamBase + StreamSpacing * NumStreams &&
      (addr - StreamBase) % StreamSpacing == StreamCtrl && (data & CtrlCommit) != 0)
    model.commit_complete(int'((addr - StreamBase) / StreamSpacing), cycle);
endtask

task automatic regs_put_refused(input int unsigned addr, input int unsigned data,
                                input logic [3:0] strb = 4'hF);
  regs_put(addr, data, 1'b1, strb);
endtask

// Read compared with the model
task automatic regs_check(input int unsigned addr, input string what = "");
  int unsigned expected;
  int unsigned mask;
  if (model.reg_read(addr, expected, mask)) begin
    regs_expect_read_error(addr, what);
    return;
  end
  regs_expect(addr, expected, mask, what);
  model.reg_read_done(addr);
endtask

// Global counters against the model, as check_counters reads them
task automatic regs_check_counters(input string what);
  for (int i = 0; i < counters_checked; i++) begin
    int unsigned expected;
    int unsigned mask;
    int unsigned data;
    void'(model.reg_read(count_reg(count_e'(i)), expected, mask));
    regs_read(count_reg(count_e'(i)), data, "global counter");
    if (((data ^ expected) & mask) != 0)
      regs_mismatch($sformatf("COUNT[%0d] %0d %s, expected %0d", i, data, what, expected));
  end
endtask

// Low word first, then the high word it latched
task automatic regs_stat(input int unsigned addr, output longint unsigned value,
                         input string what);
  int unsigned low;
  int unsigned high;
  regs_read(addr, low, what);
  regs_read(addr + 4, high, what);
  value = {32'(high), 32'(low)};
endtask

task automatic regs_expect_stat(input int unsigned addr, input longint unsigned expected,
                                input string what);
  longint unsigned value;
  regs_stat(addr, value, what);
  if (value != expected)
    regs_mismatch($sformatf("statistics 0x%05h (%s) read %0d, expected %0d", addr, what, value,
                            expected));
endtask

// ------------------------------------------------------------------------
// Interrupts and events
// ------------------------------------------------------------------------

task automatic regs_set_mask(input int unsigned mask);
  regs_write(RegIntMask, mask, "INT_MASK");
  model.int_mask = mask;
  repeat (3) @(posedge clk);
endtask

// Compares INT_STATUS with the expected causes. irq is then checked with
// no cause enabled, with focus alone, with every cause but focus and with
// every cause. A mismatch is noted and the expectation follows the read,
// so one wrong bit is reported once.
task automatic regs_check_int(input int unsigned focus, input string what);
  int unsigned data;
  int unsigned other;
  regs_read(RegIntStatus, data, "INT_STATUS");
  if (data != regs_int_expected) begin
    regs_mismatch($sformatf("INT_STATUS 0x%03h %s, expected 0x%03h", data, what,
                            regs_int_expected));
    regs_int_expected = data & RegsIntCauses;
  end
  other = RegsIntCauses & ~focus;
  regs_set_mask(0);
  if (irq !== 1'b0) regs_mismatch($sformatf("irq high with INT_MASK 0 %s", what));
  if (focus != 0) begin
    regs_set_mask(focus);
    if (irq !== ((regs_int_expected & focus) != 0))
      regs_mismatch($sformatf("irq %b with INT_MASK 0x%03h %s", irq, focus, what));
  end
  regs_set_mask(other);
  if (irq !== ((regs_int_expected & other) != 0))
    regs_mismatch($sformatf("irq %b with INT_MASK 0x%03h %s", irq, other, what));
  regs_set_mask(RegsIntCauses);
  if (irq !== (regs_int_expected != 0))
    regs_mismatch($sformatf("irq %b with every cause enabled %s", irq, what));
  regs_set_mask(0);
endtask

// A write of 0 changes nothing. A write of 1 clears a sticky cause for
// good, and leaves a level cause as it is.
task automatic regs_write_int(input int unsigned bits, input int unsigned sticky,
                              input string what);
  regs_write(RegIntStatus, 0, "INT_STATUS");
  regs_check_int(bits, {what, " after writing 0"});
  regs_write(RegIntStatus, bits, "INT_STATUS");
  regs_int_expected = regs_int_expected & ~(bits & sticky);
  repeat (40) @(posedge clk);
  regs_check_int(bits, {what, " after writing 1"});
endtask

// Pops the oldest event through EVENT_LO and EVENT_HI
task automatic regs_pop_event(output int kind, output int stream, output int unsigned number,
                              output bit valid);
  int unsigned high;
  regs_read(RegEventLo, number, "EVENT_LO");
  regs_read(RegEventHi, high, "EVENT_HI");
  if ((high & ~RegsEventHiFields) != 0)
    regs_mismatch($sformatf("EVENT_HI 0x%08h has reserved bits set", high));
  valid  = high[31];
  kind   = int'((high >> 16) & 7);
  stream = int'(high & 32'h7F);
endtask

task automatic regs_expect_event(input int kind, input int stream, input int unsigned number,
                                 input string what);
  int          seen_kind;
  int          seen_stream;
  int unsigned seen_number;
  bit          valid;
  regs_pop_event(seen_kind, seen_stream, seen_number, valid);
  if (!valid || seen_kind != kind || seen_stream != stream || seen_number != number)
    regs_mismatch($sformatf(
                  "%s: event valid %0b kind %0d stream %0d number %0d, expected kind %0d stream %0d number %0d",
                  what, valid, seen_kind, seen_stream, seen_number, kind, stream, number));
endtask

// Waits until EVENT_STATUS shows level events, up to limit cycles
task automatic regs_wait_events(input int unsigned level, input int limit = 20_000);
  int unsigned data;
  for (int c = 0; c < limit; c += 20) begin
    u_apb.read(RegEventStatus, data);
    if ((data & 32'hFFFF) >= level) return;
    repeat (20) @(posedge clk);
  end
  regs_mismatch($sformatf("EVENT_STATUS level %0d after %0d cycles, expected %0d",
                          data & 32'hFFFF, limit, level));
endtask

// ------------------------------------------------------------------------
// Reports
// ------------------------------------------------------------------------

// Sends one IPv4 report and waits until its last beat has been taken
task automatic regs_send_report(input int port, input int stream, input int path,
                                input int unsigned session, input int unsigned ack,
                                input int unsigned base, input logic [LossMapBits-1:0] map);
  report_t     report;
  byte_queue_t bytes;
  report         = '{default: 0};
  report.session = session;
  report.stream  = stream;
  report.path    = path;
  report.ack     = ack;
  report.base    = base;
  report.map     = map;
  report_frame(1'b0, 1'b0, model.report_port, report, bytes);
  if (port == 0) begin
    void'(g_report[0].u_report.queue_frame(bytes, 1'b0, 1'b1));
    do @(posedge clk); while (!g_report[0].u_report.idle());
  end else begin
    void'(g_report[1].u_report.queue_frame(bytes, 1'b0, 1'b1));
    do @(posedge clk); while (!g_report[1].u_report.idle());
  end
  model.counts[port == 0 ? CountReportsAccepted0 : CountReportsAccepted1]++;
endtask

// ==========================================================================
// Test
// ==========================================================================

task automatic test_registers();
  int unsigned global_rw[$] = '{
      RegClockEnable,
      RegIntMask,
      RegTickDiv,
      RegPacerLead,
      RegReportPort,
      RegGroupTimeout,
      RegProbeInterval
  };
  int unsigned global_ro[$] = '{
      RegId,
      RegConfig,
      RegTodLo,
      RegTodHi,
      RegEventLo,
      RegEventHi,
      RegSwqStatus0,
      RegSwqStatus1,
      SwqDataBase,
      SwqDataBase + SwqWindowBytes + 32'hFFC,
      RegCountBase,
      RegCountBase + 4 * CountPacketsIngested,
      RegCountBase + 4 * (NumCounters - 1),
      guard_reg(GuardResets),
      guard_reg(GuardReportDrop1)
  };
  int unsigned unmapped[$] = '{
      32'h00008,
      32'h00028,
      32'h0002C,
      32'h0004C,
      32'h00060,
      32'h000FC,
      RegCountBase + 4 * RegsGlobalCounts,
      RegGuardBase + 4 * NumGuardCounters,
      32'h002FC,
      32'h00FFC,
      path_reg(0, 32'h30),
      path_reg(NumPaths - 1, 32'h7C),
      path_reg(NumPaths, PathPort),
      path_reg(32, PathPort),
      stream_reg(NumStreams, StreamCtrl),
      stream_reg(NumStreams + 3, StreamMode),
      stream_reg(128, StreamCtrl),
      32'h03FFC,
      32'h07FFC,
      SwqDataBase + NumPorts * SwqWindowBytes,
      32'h1FFFC,
      32'hFFFFC
  };

  // statistics words outside the counters of the configuration
  int unsigned stat_unmapped[$] = '{
      regs_stream_stat(0, RegsStreamStats),
      regs_stream_stat(0, RegsStreamStats) + 4,
      regs_stream_stat(NumStreams - 1, 15) + 4,
      regs_stream_stat(NumStreams, 0),
      regs_stream_stat(NumStreams, 0) + 4,
      RegsStatPath - 4,
      regs_path_stat(0, RegsPathStats),
      regs_path_stat(NumPaths - 1, RegsPathStats) + 4,
      regs_path_stat(NumPaths, 0),
      regs_path_stat(31, 0),
      RegsStatPort - 4,
      regs_port_stat(0, RegsPortStats),
      regs_port_stat(1, RegsPortStats) + 4,
      regs_port_stat(NumPorts, 0),
      32'h24800,
      32'h3FFFC
  };
  int unsigned ring_regs[$] = '{
      StreamSegment,
      StreamRingBaseLo,
      StreamRingBaseHi,
      StreamRingSlots,
      StreamRingStride
  };
  int unsigned patterns[$] = '{32'hFFFF_FFFF, 32'h5A5A_5A5A, 32'hA5A5_A5A5, 32'h0000_0000};
  int unsigned modes[$] = '{32'h0302_0F0F, 32'h0201_0A0A, 32'h0003_0505, 32'h0000_0000};
  int unsigned parity_modes[$] = '{32'h0302_0420, 32'h0103_021A, 32'h0200_0105, 32'h0000_0000};
  access_t range_errors[$] = '{
      '{stream_reg(3, StreamSegment), 32'd0},
      '{stream_reg(3, StreamSegment), 32'd129},
      '{stream_reg(3, StreamSegment), 32'h0100_0001},
      '{stream_reg(3, StreamRingSlots), 32'd17},
      '{stream_reg(3, StreamRingSlots), 32'h8000_0004},
      '{stream_reg(3, StreamRingStride), 32'd0},
      '{stream_reg(3, StreamRingStride), 32'd4096},
      '{stream_reg(3, StreamRingStride), 32'hFFFF_F081},
      '{RegTickDiv, 32'd0},
      '{RegTickDiv, 32'd65536},
      '{RegTickDiv, 32'hFFFF_0040},
      '{stream_reg(3, StreamMode), 32'h0004_0000},
      '{stream_reg(3, StreamMode), 32'h0000_0004 | (32'(NumPaths) << 16)},
      '{stream_reg(3, StreamMode), 32'h0000_0004 | (32'(NumPaths) << 24)},
      '{stream_reg(3, StreamModeParity), 32'h0000_0121},
      '{stream_reg(3, StreamModeParity), 32'h0000_0508},
      '{stream_reg(3, StreamModeParity), 32'h0000_0108 | (32'(NumContexts) << 16)},
      '{stream_reg(3, StreamModeParity), 32'h0000_0108 | (32'(NumContexts) << 24)}
  };
  access_t range_limits[$] = '{
      '{stream_reg(3, StreamSegment), 32'd128},
      '{stream_reg(3, StreamSegment), 32'd1},
      '{stream_reg(3, StreamRingSlots), 32'd16},
      '{stream_reg(3, StreamRingSlots), 32'd0},
      '{stream_reg(3, StreamRingStride), 32'd4095},
      '{stream_reg(3, StreamRingStride), 32'd1},
      '{RegTickDiv, 32'd65535},
      '{RegTickDiv, 32'd1},
      '{stream_reg(3, StreamMode), 32'h0000_FF04 | (32'(NumPaths - 1) << 16)},
      '{stream_reg(3, StreamMode), 32'h0000_0004 | (32'(NumPaths - 1) << 24)},
      '{stream_reg(3, StreamModeParity), 32'h0000_0420 | (32'(NumContexts - 1) << 16)},
      '{stream_reg(3, StreamModeParity), 32'h0000_0101 | (32'(NumContexts - 1) << 24)}
  };
  int unsigned threshold_errors[$] = '{32'd0, 32'd65, 32'd127, 32'h0000_0081, 32'h8000_0001};
  longint unsigned tod_before;
  longint unsigned tod_seen;
  int unsigned low;
  int unsigned high;
  int unsigned data;
  byte_queue_t bytes;

  start_test("registers");
  regs_begin();

  // ------------------------------------------------------------------------
  // Statistics words
  // ------------------------------------------------------------------------

  // High words before any low-word read since reset
  regs_expect(regs_stream_stat(0, RegsStatDrops) + 4, 0, '1, "high word, nothing latched");
  regs_expect(regs_path_stat(NumPaths - 1, 1) + 4, 0, '1, "high word, nothing latched");
  regs_expect(regs_port_stat(1, 2) + 4, 0, '1, "high word, nothing latched");

  // every counter starts at zero
  for (int s = 0; s < NumStreams; s++)
    for (int c = 0; c < RegsStreamStats; c++)
      regs_expect_stat(regs_stream_stat(s, c), 0, $sformatf("reset value, stream %0d counter %0d", s, c));
  for (int p = 0; p < NumPaths; p++)
    for (int c = 0; c < RegsPathStats; c++)
      regs_expect_stat(regs_path_stat(p, c), 0, $sformatf("reset value, path %0d counter %0d", p, c));
  // The abort beat that each port sends after a reset is a frame of one byte
  for (int n = 0; n < NumPorts; n++)
    for (int c = 0; c < RegsPortStats; c++)
      regs_expect_stat(regs_port_stat(n, c), 1,
                       $sformatf("port %0d counter %0d after the reset abort beat", n, c));

  // read only, low and high words alike
  for (int c = 0; c < RegsStreamStats; c++) begin
    regs_write_refused(regs_stream_stat(NumStreams - 1, c), 32'h1234_5678, 4'hF, "statistics word");
    regs_write_refused(regs_stream_stat(0, c) + 4, 32'h0000_0001, 4'hF, "statistics word");
  end
  regs_write_refused(regs_path_stat(2, 1), 32'hFFFF_FFFF, 4'hF, "statistics word");
  regs_write_refused(regs_port_stat(0, 0) + 4, 32'hFFFF_FFFF, 4'hF, "statistics word");
  regs_write_refused(regs_port_stat(1, 2), 32'h0000_0001, 4'b0001, "statistics word");
  regs_expect_stat(regs_stream_stat(NumStreams - 1, 3), 0, "after refused writes");
  regs_expect_stat(regs_stream_stat(0, 9), 0, "after refused writes");
  regs_expect_stat(regs_path_stat(2, 1), 0, "after refused writes");
  regs_expect_stat(regs_port_stat(0, 0), 1, "after refused writes");
  regs_expect_stat(regs_port_stat(1, 2), 1, "after refused writes");

  // counter indices, streams, paths and ports beyond the configuration
  foreach (stat_unmapped[i]) begin
    regs_expect_read_error(stat_unmapped[i], "unmapped statistics word");
    regs_write_refused(stat_unmapped[i], 32'h0000_0001, 4'hF, "unmapped statistics word");
  end

  // ------------------------------------------------------------------------
  // Global registers and counters
  // ------------------------------------------------------------------------

  // reset values of every global register and counter
  for (int unsigned addr = 0; addr < RegCountBase + 4 * RegsGlobalCounts; addr += 4) begin
    if (addr == RegTodLo || addr == RegTodHi) continue;
    if (addr >= RegCountBase + 4 * NumCounters) begin
      regs_expect(addr, 0, '1, "reset value of a global counter");
      continue;
    end
    if (addr == RegsEventThreshold) begin
      regs_expect(addr, 1, '1, "reset value of EVENT_THRESHOLD");
      continue;
    end
    if (addr == RegIntStatus || addr == RegSwqPop0 || addr == RegSwqPop1) begin
      regs_expect(addr, 0, '1, "reset value");
      continue;
    end
    if (!model.reg_mapped(addr)) continue;
    regs_check(addr, "reset value");
  end
  regs_expect(SwqDataBase, 0, '1, "reset value of the software queue 0 window");
  regs_expect(SwqDataBase + SwqWindowBytes + 32'hFFC, 0, '1,
              "reset value of the software queue 1 window");

  // reset values of every stream register
  for (int s = 0; s < NumStreams; s++)
    for (int unsigned offset = 0; offset < StreamSpacing; offset += 4)
      regs_check(stream_reg(s, offset), $sformatf("reset value of stream %0d", s));

  // ------------------------------------------------------------------------
  // Path registers
  // ------------------------------------------------------------------------

  for (int p = 0; p < NumPaths; p++) begin
    for (int unsigned offset = PathPort; offset <= PathSrtt; offset += 4)
      regs_expect(path_reg(p, offset), 0, '1, $sformatf("reset value of path %0d", p));
    regs_put(path_reg(p, PathPort), 32'hFFFF_FFFF);
    regs_put(path_reg(p, PathRate), 32'h1234_5678 + 32'(p));
    regs_put(path_reg(p, PathDepth), 32'h0001_2000 + 32'(p));
    regs_put(path_reg(p, PathRetxFraction), 32'hFFFF_8001);
    regs_put(path_reg(p, RegsPathFloor), 32'h0080_0000 + 32'(p));
    regs_put(path_reg(p, RegsPathCeiling), 32'h4000_0000 + 32'(p));
    regs_put(path_reg(p, PathLossLimit), 32'hFFFF_0123 + 32'(p));
    regs_put(path_reg(p, RegsPathRttLimit), 32'h0001_86A0 + 32'(p));
    regs_put(path_reg(p, RegsPathStep), 32'h0001_0000 + 32'(p));
    regs_put(path_reg(p, PathShift), 32'h0000_0803);
    for (int unsigned offset = PathPort; offset <= PathShift; offset += 4)
      regs_check(path_reg(p, offset), $sformatf("path %0d after write", p));

    // RATE_NOW follows a RATE write, SRTT stays without reports
    regs_expect(path_reg(p, PathRateNow), 32'h1234_5678 + 32'(p), '1,
                $sformatf("RATE_NOW of path %0d after a RATE write", p));
    regs_expect(path_reg(p, PathSrtt), 0, '1, $sformatf("SRTT of path %0d", p));
    regs_put_refused(path_reg(p, PathRateNow), 32'h0000_0001);
    regs_put_refused(path_reg(p, PathSrtt), 32'h0000_0001);
    regs_expect(path_reg(p, PathRateNow), 32'h1234_5678 + 32'(p), '1,
                $sformatf("RATE_NOW of path %0d after a refused write", p));
    regs_expect(path_reg(p, PathSrtt), 0, '1, $sformatf("SRTT of path %0d after a refused write", p));

    // RTT gain g above 8
    regs_put_refused(path_reg(p, PathShift), 32'h0000_0903);
    regs_put_refused(path_reg(p, PathShift), 32'h0000_0F00);
    regs_check(path_reg(p, PathShift), $sformatf("path %0d after a refused SHIFT", p));

    regs_put(path_reg(p, PathShift), 0);
    regs_put(path_reg(p, PathPort), 0);
    regs_check(path_reg(p, PathPort), $sformatf("path %0d after write", p));
  end

  // ------------------------------------------------------------------------
  // Read-write globals
  // ------------------------------------------------------------------------

  regs_put(RegTickDiv, 32'h0000_FFFF);
  regs_check(RegTickDiv);
  regs_put(RegTickDiv, 32'd1000);
  regs_check(RegTickDiv);
  regs_put(RegPacerLead, 32'd200);
  regs_check(RegPacerLead);
  regs_put(RegReportPort, 32'h0000_1234);
  regs_check(RegReportPort);
  regs_put(RegGroupTimeout, 32'd100);
  regs_check(RegGroupTimeout);
  regs_put(RegProbeInterval, 32'hFFFF_FFFF);
  regs_check(RegProbeInterval, "after a write with reserved bits set");
  regs_put(RegProbeInterval, 32'd1024);

  // One bit per clock gate and per cause. Reserved bits read as zero.
  regs_write(RegClockEnable, 32'hFFFF_FFFF, "CLOCK_ENABLE");
  regs_expect(RegClockEnable, RegsClockGates, '1, "CLOCK_ENABLE after writing ones");
  regs_write(RegClockEnable, 32'h0000_0AAA, "CLOCK_ENABLE");
  regs_expect(RegClockEnable, 32'h0000_0AAA, '1, "CLOCK_ENABLE");
  regs_write(RegClockEnable, 0, "CLOCK_ENABLE");
  regs_expect(RegClockEnable, 0, '1, "CLOCK_ENABLE");
  model.clock_enable = 0;
  regs_write(RegIntMask, 32'hFFFF_FFFF, "INT_MASK");
  regs_expect(RegIntMask, RegsIntCauses, '1, "INT_MASK after writing ones");
  regs_write(RegIntMask, 32'h0000_0155, "INT_MASK");
  regs_expect(RegIntMask, 32'h0000_0155, '1, "INT_MASK");
  regs_write(RegIntMask, 0, "INT_MASK");
  regs_expect(RegIntMask, 0, '1, "INT_MASK");
  model.int_mask = 0;

  // EVENT_THRESHOLD takes 1 to 64, compared on the whole word
  regs_write(RegsEventThreshold, 32'd64, "EVENT_THRESHOLD");
  regs_expect(RegsEventThreshold, 32'd64, '1, "EVENT_THRESHOLD at its upper limit");
  foreach (threshold_errors[i]) begin
    regs_write_refused(RegsEventThreshold, threshold_errors[i], 4'hF, "EVENT_THRESHOLD out of range");
    regs_expect(RegsEventThreshold, 32'd64, '1, "EVENT_THRESHOLD after a refused value");
  end
  regs_write(RegsEventThreshold, 32'd1, "EVENT_THRESHOLD");
  regs_expect(RegsEventThreshold, 32'd1, '1, "EVENT_THRESHOLD at its lower limit");
  regs_write(RegsEventThreshold, 32'd37, "EVENT_THRESHOLD");
  regs_expect(RegsEventThreshold, 32'd37, '1, "EVENT_THRESHOLD");
  regs_write_refused(RegsEventThreshold, 32'd5, 4'b0111, "EVENT_THRESHOLD, partial strobes");
  regs_expect(RegsEventThreshold, 32'd37, '1, "EVENT_THRESHOLD after a partial-strobe write");
  regs_write(RegsEventThreshold, 32'd1, "EVENT_THRESHOLD");

  // W1C registers with nothing set, write-only registers read as zero
  regs_write(RegIntStatus, 32'hFFFF_FFFF, "INT_STATUS");
  regs_expect(RegIntStatus, 0, '1, "INT_STATUS after writing ones with no cause");
  regs_put(RegEventStatus, 32'hFFFF_FFFF);
  regs_check(RegEventStatus, "EVENT_STATUS after writing ones");
  regs_expect(RegEventStatus, 0, '1, "EVENT_STATUS after writing ones");
  regs_write(RegSwqPop0, 32'h0000_0001, "SWQ_POP0 on an empty queue");
  regs_write(RegSwqPop1, 32'hFFFF_FFFF, "SWQ_POP1 on an empty queue");
  regs_expect(RegSwqPop0, 0, '1, "write-only SWQ_POP0");
  regs_expect(RegSwqPop1, 0, '1, "write-only SWQ_POP1");
  regs_check(RegSwqStatus0, "SWQ_STATUS0 after a pop of an empty queue");
  regs_check(RegSwqStatus1, "SWQ_STATUS1 after a pop of an empty queue");

  // read-only globals, writes refused with no effect
  foreach (global_ro[i]) begin
    regs_put_refused(global_ro[i], 32'hFFFF_FFFF);
    if (global_ro[i] != RegTodLo && global_ro[i] != RegTodHi)
      regs_check(global_ro[i], "after refused write");
  end
  for (int i = NumCounters; i < RegsGlobalCounts; i++) begin
    regs_write_refused(RegCountBase + 4 * i, 32'hFFFF_FFFF, 4'hF, "global counter");
    regs_expect(RegCountBase + 4 * i, 0, '1, "global counter after a refused write");
  end

  // strobes other than all ones
  foreach (global_rw[i]) begin
    regs_put(global_rw[i], 32'h0000_0003, 1'b1, 4'b0011);
    regs_check(global_rw[i], "after a partial-strobe write");
  end
  regs_put(stream_reg(2, StreamRate), 32'h1234_5678, 1'b1, 4'b1110);
  regs_check(stream_reg(2, StreamRate), "after a partial-strobe write");
  regs_put(path_reg(1, PathDepth), 32'h0000_0100, 1'b1, 4'b0000);
  regs_check(path_reg(1, PathDepth), "after a write with no strobes");
  regs_put(template_word(3, 0), 32'h1234_5678, 1'b1, 4'b1000);
  regs_write_refused(RegIntStatus, 32'hFFFF_FFFF, 4'b0001, "INT_STATUS, partial strobes");

  // unmapped addresses, including registers of streams and paths beyond the configuration
  foreach (unmapped[i]) begin
    regs_write_refused(unmapped[i], 32'h0000_0001, 4'hF, "unmapped");
    regs_expect_read_error(unmapped[i], "unmapped");
  end

  // ------------------------------------------------------------------------
  // Template and software queue windows
  // ------------------------------------------------------------------------

  // every one of the 256 template entries can be named, and none read back
  regs_put(stream_reg(6, StreamMode), 32'h0000_FF00);
  regs_check(stream_reg(6, StreamMode), "naming template 255");
  regs_put(template_word(255, 16), 32'h1234_5678);
  regs_put(template_word(255, 31), 32'h1234_5678);
  regs_expect_read_error(template_word(255, 31), "last word of the template window");
  regs_expect_read_error(template_word(255, 16), "template read");
  regs_expect_read_error(template_word(0, 0), "template read");

  // Windows are read only. A frame in queue 0 shows the window and pop
  // rules, and a refused pop leaves it in place.
  bytes = random_payload(70);
  swq_send(0, bytes, 1'b0);
  regs_write_refused(SwqDataBase, 32'h0000_0001, 4'hF, "software queue 0 window");
  regs_write_refused(SwqDataBase + SwqWindowBytes + 32'h10, 32'h0000_0001, 4'hF,
                     "software queue 1 window");
  regs_write_refused(RegSwqPop0, 32'h0000_0001, 4'b0001, "SWQ_POP0, partial strobes");
  regs_check(RegSwqStatus0, "SWQ_STATUS0 after a refused pop");
  for (int unsigned w = 0; w < 20; w++)
    regs_check(SwqDataBase + 4 * w, "SWQ_DATA0 after a refused pop");
  regs_expect(SwqDataBase + 4 * 1023, 0, '1, "last word of the window beyond the frame");
  regs_write(RegSwqPop0, 32'h0000_0002, "SWQ_POP0 with bit 0 clear");
  regs_check(RegSwqStatus0, "SWQ_STATUS0 after a write with bit 0 clear");
  regs_put(RegSwqPop0, 32'h0000_0001);
  regs_check(RegSwqStatus0, "SWQ_STATUS0 after a pop");

  // ------------------------------------------------------------------------
  // Stream registers
  // ------------------------------------------------------------------------

  for (int s = 0; s < NumStreams; s += 3) begin
    foreach (patterns[i]) begin
      regs_put(stream_reg(s, StreamRingBaseLo), patterns[i] & RingBaseLoMask);
      regs_put(stream_reg(s, StreamRingBaseHi), patterns[i] & RingBaseHiMask);
      regs_put(stream_reg(s, StreamRingSlots), patterns[i] % 17);
      regs_put(stream_reg(s, StreamRingStride), (patterns[i] & RingStrideMask) | 1);
      regs_put(stream_reg(s, StreamRate), patterns[i]);
      regs_put(stream_reg(s, StreamRetention), patterns[i] & RetentionMask);
      regs_put(stream_reg(s, StreamMode), modes[i]);
      regs_put(stream_reg(s, StreamModeParity), parity_modes[i]);
      for (int unsigned offset = StreamRingBaseLo; offset <= StreamModeParity; offset += 4)
      regs_check(stream_reg(s, offset), "after write");
    end
    regs_put(stream_reg(s, StreamSegment), 1);
    regs_check(stream_reg(s, StreamSegment), "after write");
    regs_put(stream_reg(s, StreamSegment), 128);
    regs_check(stream_reg(s, StreamSegment), "after write");
    regs_put(stream_reg(s, StreamCtrl), 32'h0000_FF00);
    regs_check(stream_reg(s, StreamCtrl), "after write");
    for (int unsigned offset = StreamModeActive; offset < StreamSpacing; offset += 4) begin
      if (offset == StreamNextSeq) continue;
      regs_put_refused(stream_reg(s, offset), 32'hFFFF_FFFF);
      regs_check(stream_reg(s, offset), "after refused write");
    end

    // NEXT_SEQ takes any value on a disabled stream with an empty ring
    foreach (patterns[i]) begin
      regs_put(stream_reg(s, StreamNextSeq), patterns[i] ^ 32'(s));
      regs_check(stream_reg(s, StreamNextSeq), "after write");
    end
    regs_put(stream_reg(s, StreamNextSeq), 0);
  end

  // Mode commit on a disabled stream. The shadow alone changes nothing.
  regs_put(stream_reg(1, StreamMode), 32'h0302_0A05);
  regs_put(stream_reg(1, StreamModeParity), 32'h0201_0208);
  regs_check(stream_reg(1, StreamModeActive), "before commit");
  regs_check(stream_reg(1, StreamParityActive), "before commit");
  regs_put(stream_reg(1, StreamCtrl), 32'h0000_1200 | CtrlCommit);
  regs_check(stream_reg(1, StreamModeActive), "after commit");
  regs_check(stream_reg(1, StreamParityActive), "after commit");
  regs_check(stream_reg(1, StreamCtrl), "after commit");

  // a commit with partial strobes is refused and takes nothing
  regs_put(stream_reg(2, StreamMode), 32'h0000_0300);
  regs_put(stream_reg(2, StreamCtrl), 32'h0000_0000 | CtrlCommit, 1'b1, 4'b0001);
  regs_check(stream_reg(2, StreamModeActive), "after a commit with partial strobes");

  // enabled stream: ring and segment writes refused, mode commit accepted
  setup_stream(4, 8, 64'h00_1000_0000, 4, 9, 0, 'h44);
  regs_check(stream_reg(4, StreamStatus), "after enable");
  foreach (ring_regs[i]) begin
    regs_put_refused(stream_reg(4, ring_regs[i]), 32'h0000_0002);
    regs_check(stream_reg(4, ring_regs[i]), "after refused write while enabled");
  end
  regs_put(stream_reg(4, StreamMode), 32'h0100_0702);
  regs_put(stream_reg(4, StreamModeParity), 0);
  regs_put(stream_reg(4, StreamCtrl), 32'h0000_4400 | CtrlEnable | CtrlCommit);
  regs_check(stream_reg(4, StreamModeActive), "after commit while enabled");
  regs_check(stream_reg(4, StreamCtrl), "after commit while enabled");
  regs_put(stream_reg(4, StreamRate), 32'h0100_0000);
  regs_check(stream_reg(4, StreamRate), "while enabled");
  regs_put_refused(stream_reg(4, StreamNextSeq), 32'h0000_1234);
  regs_check(stream_reg(4, StreamNextSeq), "after refused write while enabled");
  set_enable(4, 1'b0);
  regs_check(stream_reg(4, StreamStatus), "after disable");
  regs_put(stream_reg(4, StreamRingSlots), 3);
  regs_check(stream_reg(4, StreamRingSlots), "after disable");

  // ------------------------------------------------------------------------
  // Refused commits
  // ------------------------------------------------------------------------

  // Stream 1 holds contexts 1 and 2 of port 0. Path 0 moves to port 1.
  regs_put(path_reg(0, PathPort), 1);

  // context 1 of port 1 is free, context 1 of port 0 is not
  regs_put(stream_reg(5, StreamMode), 32'h0000_0000);
  regs_put(stream_reg(5, StreamModeParity), 32'h0001_0104);
  regs_put(stream_reg(5, StreamCtrl), 32'h0000_5500 | CtrlCommit);
  regs_put(stream_reg(6, StreamMode), 32'h0001_0000);
  regs_put(stream_reg(6, StreamModeParity), 32'h0001_0104);
  regs_put_refused(stream_reg(6, StreamCtrl), 32'h0000_6600 | CtrlCommit);
  regs_check(stream_reg(6, StreamModeActive), "after a commit refused for a bound context");
  regs_check(stream_reg(6, StreamParityActive), "after a commit refused for a bound context");

  // Equal context numbers on two ports are two contexts. On one port
  // they are one, and equal paths are refused whatever the parity.
  regs_put(stream_reg(6, StreamMode), 32'h0100_0004);
  regs_put(stream_reg(6, StreamModeParity), 32'h0303_0104);
  regs_put(stream_reg(6, StreamCtrl), 32'h0000_6600 | CtrlCommit);
  regs_check(stream_reg(6, StreamModeActive), "after a two-path commit");
  regs_put(stream_reg(7, StreamMode), 32'h0201_0004);
  regs_put(stream_reg(7, StreamModeParity), 32'h0000_0104);
  regs_put_refused(stream_reg(7, StreamCtrl), 32'h0000_7700 | CtrlCommit);
  regs_put(stream_reg(7, StreamMode), 32'h0202_0004);
  regs_put(stream_reg(7, StreamModeParity), 32'h0000_0000);
  regs_put_refused(stream_reg(7, StreamCtrl), 32'h0000_7700 | CtrlCommit);
  regs_check(stream_reg(7, StreamModeActive), "after refused commits");
  regs_check(stream_reg(7, StreamParityActive), "after refused commits");
  regs_check(stream_reg(7, StreamCtrl), "after refused commits");
  regs_check(count_reg(CountCommitRefused), "COMMIT_REFUSED");

  // ------------------------------------------------------------------------
  // NEXT_SEQ with packets in the ring
  // ------------------------------------------------------------------------

  regs_put(stream_reg(7, StreamMode), 0);
  setup_stream(7, 1, 64'h00_1100_0000, 3, 2, 0, 'h77);
  send(7, 100);
  wait_written();
  set_enable(7, 1'b0);
  regs_put_refused(stream_reg(7, StreamNextSeq), 32'h0000_0007);
  regs_check(stream_reg(7, StreamNextSeq), "after a refused write with the ring not empty");
  repeat (40) @(posedge clk);
  regs_expect_stat(regs_stream_stat(7, RegsStatIngested), 2, "PACKETS_INGESTED of stream 7");
  regs_expect_stat(regs_stream_stat(7, RegsStatBytes), 100, "BYTES_INGESTED of stream 7");

  // ------------------------------------------------------------------------
  // Time of day
  // ------------------------------------------------------------------------

  // TOD_LO latches TOD_HI, here across a carry into the high word
  tod_base = 64'h0000_0007_FFFF_F000 - tod_ps / 1000;
  repeat (2) @(posedge clk);
  tod_before = tod_ns;
  reg_read(RegTodLo, low);
  repeat (300) @(posedge clk);
  if (tod_ns[63:32] == tod_before[63:32]) tb_fail("time of day did not carry into the high word");
  reg_read(RegTodHi, high);
  tod_seen = {32'(high), 32'(low)};
  if (tod_seen < tod_before || tod_seen > tod_before + 64)
    regs_mismatch($sformatf(
                  "TOD_HI:TOD_LO read 0x%016h, tod_ns was 0x%016h before the read", tod_seen,
                  tod_before));
  reg_read(RegTodHi, data);
  if (data != high) regs_mismatch("TOD_HI changed without a TOD_LO read");

  // ------------------------------------------------------------------------
  // Interrupt and events without traffic
  // ------------------------------------------------------------------------

  // Stream 7 dropped nothing and refused commits set cause 5 only
  regs_int_expected = RegsIntCommit;
  regs_check_int(RegsIntCommit, "after refused commits");
  regs_write_int(RegsIntCommit, RegsIntCommit, "commit refused");
  regs_check(RegEventHi, "empty event queue");
  regs_check(RegEventStatus, "empty event queue");

  // ------------------------------------------------------------------------
  // Range checks
  // ------------------------------------------------------------------------

  // Out-of-range values are refused with no effect. The whole word is
  // compared, so bits above a field count.
  foreach (range_errors[i]) begin
    regs_put_refused(range_errors[i].addr, range_errors[i].data);
    regs_check(range_errors[i].addr, $sformatf("after refused value 0x%08h", range_errors[i].data));
  end

  // limits themselves are accepted
  foreach (range_limits[i]) begin
    regs_put(range_limits[i].addr, range_limits[i].data);
    regs_check(range_limits[i].addr, $sformatf("after limit value 0x%08h", range_limits[i].data));
  end

  // Reserved bits of registers without a range check are ignored and read as zero
  regs_put(RegReportPort, 32'hFFFF_4A53);
  regs_check(RegReportPort, "after a write with reserved bits set");
  regs_put(stream_reg(6, StreamCtrl), 32'hFFFF_FF00);
  regs_check(stream_reg(6, StreamCtrl), "after a write with reserved bits set");
  regs_put(stream_reg(6, StreamRingBaseLo), 32'hFFFF_FFFF);
  regs_put(stream_reg(6, StreamRingBaseHi), 32'hFFFF_FF12);
  regs_put(stream_reg(6, StreamRetention), 32'hFF12_3456);
  for (int unsigned offset = StreamRingBaseLo; offset <= StreamModeParity; offset += 4)
    regs_check(stream_reg(6, offset), "after a write with reserved bits set");

  regs_check_counters("at the end");
  for (int i = NumCounters; i < RegsGlobalCounts; i++)
    regs_expect(RegCountBase + 4 * i, 0, '1, "global counter at the end");
  check_no_frames();
  regs_verdict();
  pass_test();
endtask
