// ==========================================================================
// apb_reset_refused.svh : APB accesses inside an engine reset
// ==========================================================================

// A TICK_DIV write, a TOD_LO read and an EVENT_HI read with both phases in
// the engine reset are refused and leave nothing behind. A TOD_LO read
// carried out would latch TOD_HI, which must still read 0 after the reset.
task automatic test_apb_reset_refused();
  string       report;
  string       item;
  int unsigned data;

  start_test(sampling_name("apb_reset_refused"));
  repeat (20) @(posedge clk);

  @(posedge clk);
  #3;
  rst_n = 1'b0;
  @(posedge clk);
  sampling_refused(1'b1, RegTickDiv, 32'd102, "TICK_DIV write", item);
  report = item;
  sampling_refused(1'b0, RegTodLo, 0, "TOD_LO read", item);
  report = {report, item};
  sampling_refused(1'b0, RegEventHi, 0, "EVENT_HI read", item);
  report = {report, item};
  if (rst_n !== 1'b0) tb_fail("stimulus: accesses ran past the reset");
  repeat (2) @(posedge clk);
  release_reset();

  // what the reset left
  repeat (4) @(posedge clk);
  u_apb.read(RegTodHi, data);
  if (data != 0) report = {report, $sformatf(" TOD_HI reads 0x%08h before any TOD_LO read;", data)};
  u_apb.read(RegTickDiv, data);
  if (data != TickDivReset)
    report = {report, $sformatf(" TICK_DIV reads %0d, reset value %0d;", data, TickDivReset)};
  if (report != "") tb_fail({"accesses in engine reset:", report});
  reg_check(RegEventStatus, "after the reset");
  reg_check(RegEventHi, "after the reset");
  check_counters();
  check_guard_counters("after the reset");
  pass_test();
endtask
