// ==========================================================================
// tb_jsn_tlm_rate.sv : directed self-test of the rate law model
// ==========================================================================

module tb_jsn_tlm_rate;
  import jsn_tlm_rate_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void expect_value(string what, int unsigned seen, int unsigned expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("ERROR %s: seen 0x%08h, expected 0x%08h", what, seen, expected);
    end
  endfunction

  task automatic sample(ref rate_path_t p, input int unsigned loss, input int unsigned rtt,
                        input int unsigned now, input int unsigned rate, input int unsigned srtt,
                        input bit decrease, input string what);
    bit decreased;
    rate_sample(p, loss, rtt, now, decreased);
    expect_value({what, " rate"}, p.rate_now, rate);
    expect_value({what, " srtt"}, p.srtt, srtt);
    expect_value({what, " decrease"}, 32'(decreased), 32'(decrease));
  endtask

  initial begin
    rate_path_t p;
    bit decreased;
    bit used;

    // ======================================================================
    // Hold-off
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathFloor,   32'h0100_0000);
    rate_write(p, RatePathCeiling, 32'h1000_0000);
    rate_write(p, RatePathLoss,    32'h0000_1000);
    rate_write(p, RatePathStep,    32'h0080_0000);
    rate_write(p, RatePathShift,   32'h0000_0002);
    rate_write(p, RatePathRate,    32'h0800_0000);

    sample(p, 32'h2000, 1000, 10000, 32'h0600_0000, 1000, 1, "first change");
    sample(p, 32'h2000, 1000, 10500, 32'h0600_0000, 1000, 0, "inside srtt");
    sample(p, 32'h0000, 2000, 10999, 32'h0600_0000, 2000, 0, "srtt grown");
    sample(p, 32'h0000,  500, 11000, 32'h0680_0000,  500, 0, "srtt shrunk");
    sample(p, 32'h1000,  500, 11500, 32'h0700_0000,  500, 0, "loss at limit");
    expect_value("change time", p.last_change, 11500);

    // A RATE write keeps the running hold-off
    rate_write(p, RatePathRate, 32'h0200_0000);
    sample(p, 32'hFFFF, 500, 11600, 32'h0200_0000, 500, 0, "write then held");
    sample(p, 32'hFFFF, 500, 12000, 32'h0180_0000, 500, 1, "write then free");

    // Change time wraps with the time of day
    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathShift,   32'h0000_0001);
    rate_write(p, RatePathStep,    32'h0000_0010);
    rate_write(p, RatePathRate,    32'h0000_1000);
    sample(p, 0, 600, 32'hFFFF_FF00, 32'h0000_1010, 600, 0, "before wrap");
    sample(p, 0, 600, 32'h0000_0100, 32'h0000_1010, 600, 0, "wrap held");
    sample(p, 0, 600, 32'h0000_0158, 32'h0000_1020, 600, 0, "wrap free");

    // ======================================================================
    // Clamp
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathFloor,   32'h0400_0000);
    rate_write(p, RatePathCeiling, 32'h0200_0000);
    rate_write(p, RatePathShift,   32'h0000_0001);
    rate_write(p, RatePathRate,    32'h0300_0000);
    sample(p, 0, 10, 100, 32'h0200_0000, 10, 0, "ceiling under floor, increase");
    rate_write(p, RatePathRate, 32'h0300_0000);
    sample(p, 32'h0001, 10, 200, 32'h0200_0000, 10, 1, "ceiling under floor, decrease");

    rate_reset(p);
    rate_write(p, RatePathFloor,   32'h0100_0000);
    rate_write(p, RatePathCeiling, 32'h0400_0000);
    rate_write(p, RatePathShift,   32'h0000_0001);
    rate_write(p, RatePathRate,    32'h0180_0000);
    sample(p, 32'h0001, 10, 100, 32'h0100_0000, 10, 1, "floor");
    rate_write(p, RatePathStep, 32'h0500_0000);
    sample(p, 0, 10, 200, 32'h0400_0000, 10, 0, "ceiling");

    // Ceiling left at reset forces the rate to zero
    rate_reset(p);
    rate_write(p, RatePathShift, 32'h0000_0003);
    rate_write(p, RatePathRate,  32'h0100_0000);
    sample(p, 0, 10, 100, 32'h0000_0000, 10, 0, "ceiling zero");

    // ======================================================================
    // Rate law off
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathStep,    32'h0100_0000);
    rate_write(p, RatePathShift,   32'h0000_0300);
    rate_write(p, RatePathRate,    32'h0200_0000);
    sample(p, 32'hFFFF, 800, 100, 32'h0200_0000, 800, 0, "n zero, loss");
    sample(p, 32'h0000, 0,   200, 32'h0200_0000, 700, 0, "n zero, quiet");
    expect_value("n zero, not changed", 32'(p.changed), 0);
    rate_write(p, RatePathShift, 32'h0000_0301);
    sample(p, 32'h0000, 700, 210, 32'h0300_0000, 700, 0, "n one, not held");

    // ======================================================================
    // RTT gain
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathShift,   32'h0000_0000);
    sample(p, 0, 1000, 1, 0, 1000, 0, "g 0 first");
    sample(p, 0, 3560, 2, 0, 3560, 0, "g 0 second");
    rate_write(p, RatePathShift, 32'h0000_0800);
    sample(p, 0, 6120, 3, 0, 3570, 0, "g 8 up");
    sample(p, 0, 0,    4, 0, 3556, 0, "g 8 down");
    rate_write(p, RatePathShift, 32'h0000_0300);
    sample(p, 0, 3555, 5, 0, 3555, 0, "g 3 down by one");
    rate_write(p, RatePathShift, 32'h0000_0100);
    sample(p, 0, 32'hFFFF_FFF0, 6, 0, 32'h8000_06E9, 0, "g 1 large up");
    sample(p, 0, 32'h0000_0010, 7, 0, 32'h4000_037C, 0, "g 1 large down");

    // First sample ignores the gain
    rate_reset(p);
    rate_write(p, RatePathShift, 32'h0000_0800);
    sample(p, 0, 5000, 1, 0, 5000, 0, "g 8 first");

    // ======================================================================
    // RTT limit
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathLoss,    32'h0000_FFFF);
    rate_write(p, RatePathRtt,     32'd1500);
    rate_write(p, RatePathStep,    32'h0000_0100);
    rate_write(p, RatePathShift,   32'h0000_0004);
    rate_write(p, RatePathRate,    32'h0001_0000);
    sample(p, 0, 1500, 100,   32'h0001_0100, 1500, 0, "srtt at limit");
    sample(p, 0, 1501, 10000, 32'h0000_F0F0, 1501, 1, "srtt over limit");
    rate_write(p, RatePathRtt, 0);
    sample(p, 0, 32'hFFFF_0000, 32'hFFFF_2710, 32'h0000_F1F0, 32'hFFFF_0000, 0, "limit zero");

    // ======================================================================
    // Decrease and increase edges
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathShift,   32'h0000_000F);
    rate_write(p, RatePathRate,    32'h0000_7FFF);
    sample(p, 1, 1, 100, 32'h0000_7FFF, 1, 1, "n 15 small rate");
    rate_write(p, RatePathRate, 32'hFFFF_FFFF);
    sample(p, 1, 1, 200, 32'hFFFE_0000, 1, 1, "n 15 top rate");

    rate_write(p, RatePathStep, 32'h0002_0000);
    sample(p, 0, 1, 300, 32'hFFFF_FFFF, 1, 0, "increase saturates");
    sample(p, 0, 1, 400, 32'hFFFF_FFFF, 1, 0, "increase at top");
    rate_write(p, RatePathCeiling, 32'hFFFF_8000);
    sample(p, 0, 1, 500, 32'hFFFF_8000, 1, 0, "increase to ceiling");

    // ======================================================================
    // Report form
    // ======================================================================

    rate_reset(p);
    rate_write(p, RatePathCeiling, 32'hFFFF_FFFF);
    rate_write(p, RatePathStep,    32'h0000_0001);
    rate_write(p, RatePathShift,   32'h0000_0001);
    used = rate_report(p, 0, 0, 5000, decreased);
    expect_value("echo zero used", 32'(used), 0);
    expect_value("echo zero srtt", 32'(p.have_srtt), 0);
    used = rate_report(p, 0, 32'hFFFF_FF00, 32'h0000_0200, decreased);
    expect_value("echo used", 32'(used), 1);
    expect_value("echo srtt across wrap", p.srtt, 32'h300);
    expect_value("echo rate", p.rate_now, 1);
    expect_value("echo decrease", 32'(decreased), 0);

    if (errors == 0) $display("PASS tlm_rate_selftest (%0d checks)", checks);
    else $display("FAIL tlm_rate_selftest: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
