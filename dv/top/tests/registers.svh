// ==========================================================================
// registers.svh : register reset values, access types and errors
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
      RegCountBase + 4 * (NumCounters - 1)
  };
  int unsigned unmapped[$] = '{
      32'h00008,
      32'h00028,
      32'h0002C,
      32'h0003C,
      32'h0004C,
      32'h00060,
      32'h000FC,
      RegCountBase + 4 * NumCounters,
      32'h00200,
      32'h00FFC,
      path_reg(0, 32'h30),
      path_reg(NumPaths, PathPort),
      stream_reg(NumStreams, StreamCtrl),
      stream_reg(NumStreams + 3, StreamMode),
      SwqDataBase + NumPorts * SwqWindowBytes,
      32'hFFFFC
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
  longint unsigned tod_before;
  longint unsigned tod_seen;
  int unsigned low;
  int unsigned high;
  int unsigned data;

  start_test("registers");

  // reset values of every global register and counter
  for (int unsigned addr = 0; addr < RegCountBase + 4 * NumCounters; addr += 4) begin
    if (addr == RegTodLo || addr == RegTodHi) continue;
    if (!model.reg_mapped(addr)) continue;
    reg_check(addr, "reset value");
  end

  // reset values of every stream register
  for (int s = 0; s < NumStreams; s++)
    for (int unsigned offset = 0; offset < StreamSpacing; offset += 4)
      reg_check(stream_reg(s, offset), $sformatf("reset value of stream %0d", s));

  // path registers: reset values, fields and reserved bits
  for (int p = 0; p < NumPaths; p++) begin
    for (int unsigned offset = PathPort; offset <= PathRetxFraction; offset += 4)
    reg_check(path_reg(p, offset), $sformatf("reset value of path %0d", p));
    reg_write(path_reg(p, PathPort), 32'hFFFF_FFFF);
    reg_write(path_reg(p, PathRate), 32'h1234_5678 + 32'(p));
    reg_write(path_reg(p, PathDepth), 32'h0001_2000 + 32'(p));
    reg_write(path_reg(p, PathRetxFraction), 32'hFFFF_8001);
    for (int unsigned offset = PathPort; offset <= PathRetxFraction; offset += 4)
    reg_check(path_reg(p, offset), $sformatf("path %0d after write", p));
    reg_write(path_reg(p, PathPort), 0);
    reg_check(path_reg(p, PathPort), $sformatf("path %0d after write", p));
  end

  // read-write globals keep what they are given
  reg_write(RegClockEnable, 1);
  reg_check(RegClockEnable);
  reg_write(RegClockEnable, 0);
  reg_check(RegClockEnable);
  reg_write(RegIntMask, 1);
  reg_check(RegIntMask);
  reg_write(RegIntMask, 0);
  reg_check(RegIntMask);
  reg_write(RegTickDiv, 32'h0000_FFFF);
  reg_check(RegTickDiv);
  reg_write(RegTickDiv, 32'd1000);
  reg_check(RegTickDiv);
  reg_write(RegPacerLead, 32'd200);
  reg_check(RegPacerLead);
  reg_write(RegReportPort, 32'h0000_1234);
  reg_check(RegReportPort);
  reg_write(RegGroupTimeout, 32'd100);
  reg_check(RegGroupTimeout);

  // read-only globals, writes refused with no effect
  foreach (global_ro[i]) begin
    reg_write_error(global_ro[i], 32'hFFFF_FFFF);
    if (global_ro[i] != RegTodLo && global_ro[i] != RegTodHi)
      reg_check(global_ro[i], "after refused write");
  end

  // strobes other than all ones
  foreach (global_rw[i]) begin
    reg_write_error(global_rw[i], 32'h0000_0003, 4'b0011);
    reg_check(global_rw[i], "after a partial-strobe write");
  end
  reg_write_error(stream_reg(2, StreamRate), 32'h1234_5678, 4'b1110);
  reg_check(stream_reg(2, StreamRate), "after a partial-strobe write");

  // unmapped addresses, including registers of streams and paths beyond the configuration
  foreach (unmapped[i]) begin
    reg_write_error(unmapped[i], 32'h0000_0001);
    u_apb.read_expect_error(unmapped[i]);
  end

  // stream registers: every field with in-range values
  for (int s = 0; s < NumStreams; s += 3) begin
    foreach (patterns[i]) begin
      reg_write(stream_reg(s, StreamRingBaseLo), patterns[i] & RingBaseLoMask);
      reg_write(stream_reg(s, StreamRingBaseHi), patterns[i] & RingBaseHiMask);
      reg_write(stream_reg(s, StreamRingSlots), patterns[i] % 17);
      reg_write(stream_reg(s, StreamRingStride), (patterns[i] & RingStrideMask) | 1);
      reg_write(stream_reg(s, StreamRate), patterns[i]);
      reg_write(stream_reg(s, StreamRetention), patterns[i] & RetentionMask);
      reg_write(stream_reg(s, StreamMode), modes[i]);
      reg_write(stream_reg(s, StreamModeParity), parity_modes[i]);
      for (int unsigned offset = StreamRingBaseLo; offset <= StreamModeParity; offset += 4)
      reg_check(stream_reg(s, offset), "after write");
    end
    reg_write(stream_reg(s, StreamSegment), 1);
    reg_check(stream_reg(s, StreamSegment), "after write");
    reg_write(stream_reg(s, StreamSegment), 128);
    reg_check(stream_reg(s, StreamSegment), "after write");
    reg_write(stream_reg(s, StreamCtrl), 32'h0000_FF00);
    reg_check(stream_reg(s, StreamCtrl), "after write");
    for (int unsigned offset = StreamModeActive; offset < StreamSpacing; offset += 4) begin
      if (offset == StreamNextSeq) continue;
      reg_write_error(stream_reg(s, offset), 32'hFFFF_FFFF);
      reg_check(stream_reg(s, offset), "after refused write");
    end

    // NEXT_SEQ takes any value on a disabled stream with an empty ring
    foreach (patterns[i]) begin
      reg_write(stream_reg(s, StreamNextSeq), patterns[i] ^ 32'(s));
      reg_check(stream_reg(s, StreamNextSeq), "after write");
    end
    reg_write(stream_reg(s, StreamNextSeq), 0);
  end

  // Mode commit on a disabled stream. The shadow alone changes nothing.
  reg_write(stream_reg(1, StreamMode), 32'h0302_0A05);
  reg_write(stream_reg(1, StreamModeParity), 32'h0201_0208);
  reg_check(stream_reg(1, StreamModeActive), "before commit");
  reg_check(stream_reg(1, StreamParityActive), "before commit");
  reg_write(stream_reg(1, StreamCtrl), 32'h0000_1200 | CtrlCommit);
  reg_check(stream_reg(1, StreamModeActive), "after commit");
  reg_check(stream_reg(1, StreamParityActive), "after commit");
  reg_check(stream_reg(1, StreamCtrl), "after commit");

  // enabled stream: ring and segment writes refused, mode commit accepted
  setup_stream(4, 8, 64'h00_1000_0000, 4, 9, 0, 'h44);
  reg_check(stream_reg(4, StreamStatus), "after enable");
  foreach (ring_regs[i]) begin
    reg_write_error(stream_reg(4, ring_regs[i]), 32'h0000_0002);
    reg_check(stream_reg(4, ring_regs[i]), "after refused write while enabled");
  end
  reg_write(stream_reg(4, StreamMode), 32'h0100_0702);
  reg_write(stream_reg(4, StreamModeParity), 0);
  reg_write(stream_reg(4, StreamCtrl), 32'h0000_4400 | CtrlEnable | CtrlCommit);
  reg_check(stream_reg(4, StreamModeActive), "after commit while enabled");
  reg_check(stream_reg(4, StreamCtrl), "after commit while enabled");
  reg_write(stream_reg(4, StreamRate), 32'h0100_0000);
  reg_check(stream_reg(4, StreamRate), "while enabled");
  reg_write_error(stream_reg(4, StreamNextSeq), 32'h0000_1234);
  reg_check(stream_reg(4, StreamNextSeq), "after refused write while enabled");
  set_enable(4, 1'b0);
  reg_check(stream_reg(4, StreamStatus), "after disable");
  reg_write(stream_reg(4, StreamRingSlots), 3);
  reg_check(stream_reg(4, StreamRingSlots), "after disable");

  // time of day: TOD_LO latches TOD_HI, here across a carry into the high word
  tod_base = 64'h0000_0007_FFFF_F000 - tod_ps / 1000;
  repeat (2) @(posedge clk);
  tod_before = tod_ns;
  reg_read(RegTodLo, low);
  repeat (300) @(posedge clk);
  if (tod_ns[63:32] == tod_before[63:32]) tb_fail("time of day did not carry into the high word");
  reg_read(RegTodHi, high);
  tod_seen = {32'(high), 32'(low)};
  if (tod_seen < tod_before || tod_seen > tod_before + 64)
    tb_fail($sformatf(
            "TOD_HI:TOD_LO read 0x%016h, tod_ns was 0x%016h before the read", tod_seen, tod_before
            ));
  reg_read(RegTodHi, data);
  if (data != high) tb_fail("TOD_HI changed without a TOD_LO read");

  // interrupt and events stay quiet without traffic
  reg_write(RegIntMask, 32'hFFFF_FFFF);
  repeat (4) @(posedge clk);
  if (irq !== 1'b0) tb_fail("irq with no cause");
  reg_read(RegIntStatus, data);
  if (data != 0) tb_fail($sformatf("INT_STATUS 0x%08h with no traffic", data));
  reg_check(RegEventHi, "empty event queue");
  reg_check(RegEventStatus, "empty event queue");

  // every one of the 256 template entries can be named, and none read back
  reg_write(stream_reg(6, StreamMode), 32'h0000_FF00);
  reg_check(stream_reg(6, StreamMode), "naming template 255");
  reg_write(template_word(255, 16), 32'h1234_5678);
  reg_check(template_word(255, 16), "template read");
  reg_check(template_word(0, 0), "template read");

  // Out-of-range values are refused with no effect. The whole word is
  // compared, so bits above a field count.
  foreach (range_errors[i]) begin
    reg_write_error(range_errors[i].addr, range_errors[i].data);
    reg_check(range_errors[i].addr, $sformatf("after refused value 0x%08h", range_errors[i].data));
  end

  // limits themselves are accepted
  foreach (range_limits[i]) begin
    reg_write(range_limits[i].addr, range_limits[i].data);
    reg_check(range_limits[i].addr, $sformatf("after limit value 0x%08h", range_limits[i].data));
  end

  // Reserved bits of registers without a range check are ignored and read as zero
  reg_write(RegReportPort, 32'hFFFF_4A53);
  reg_check(RegReportPort, "after a write with reserved bits set");
  reg_write(stream_reg(6, StreamCtrl), 32'hFFFF_FF00);
  reg_check(stream_reg(6, StreamCtrl), "after a write with reserved bits set");
  reg_write(stream_reg(6, StreamRingBaseLo), 32'hFFFF_FFFF);
  reg_write(stream_reg(6, StreamRingBaseHi), 32'hFFFF_FF12);
  reg_write(stream_reg(6, StreamRetention), 32'hFF12_3456);
  for (int unsigned offset = StreamRingBaseLo; offset <= StreamModeParity; offset += 4)
    reg_check(stream_reg(6, offset), "after a write with reserved bits set");

  check_no_frames();
  pass_test();
endtask
