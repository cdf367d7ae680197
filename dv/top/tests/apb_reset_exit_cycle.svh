// ==========================================================================
// apb_reset_exit_cycle.svh : APB access in the first cycle out of reset
// ==========================================================================

// rst_n is low for 4 cycles with every port idle, so the engine leaves
// reset on the third edge after rst_n rises (cycle E). A TICK_DIV write
// has its setup phase in cycle E - 1 and its access phase in cycle E, and
// must be carried out with the wait states of a normal access.
task automatic test_apb_reset_exit_cycle();
  longint unsigned rise;
  longint unsigned setup;
  longint unsigned exit_cycle;
  string           report;

  start_test(sampling_name("apb_reset_exit_cycle"));
  repeat (20) @(posedge clk);
  if (guard_busy() || s_ingest_tvalid || s_report_tvalid != 0)
    tb_fail("stimulus: ports not idle before the reset");

  @(posedge clk);
  #3;
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  drain_monitors();
  model.reset();
  rst_n      = 1'b1;
  rise       = cycle;
  exit_cycle = rise + 3;

  // Setup phase in cycle E - 1. The ingest and report ports are looked at
  // in the middle of cycles E - 1 and E.
  repeat (2) @(posedge clk);
  #1;
  setup = cycle;
  fork
    u_apb.access(1'b1, RegTickDiv, 32'd101, 4'hF, sampling_unused, sampling_error);
    begin
      #2;
      sampling_ready_before = '{s_ingest_tready, s_report_tready[0]};
      @(posedge clk);
      #1.5;
      sampling_held = engine_held;
      #1.5;
      sampling_ready_after = '{s_ingest_tready, s_report_tready[0]};
    end
  join
  if (setup + 1 != exit_cycle) tb_fail("stimulus: setup phase not in the cycle before E");
  if (sampling_held) tb_fail($sformatf("stimulus: testbench holds the engine in reset in cycle %0d", exit_cycle));
  $display("NOTE %s: rst_n rose in cycle %0d, E = %0d, write completed in cycle %0d after %0d wait states, pslverr %0b",
           current_test, rise, exit_cycle, sampling_pready_cycle, u_apb.last_wait_cycles, sampling_error);

  report = "";
  if (sampling_ready_before[0] !== 1'b0 || sampling_ready_before[1] !== 1'b0)
    report = {report, $sformatf(" ingest and report TREADY %b %b in cycle E - 1, expected 0 0;",
                                sampling_ready_before[0], sampling_ready_before[1])};
  if (sampling_ready_after[0] !== 1'b1 || sampling_ready_after[1] !== 1'b1)
    report = {report, $sformatf(" ingest and report TREADY %b %b in cycle E, expected 1 1;",
                                sampling_ready_after[0], sampling_ready_after[1])};
  if (sampling_error) report = {report, " write got pslverr;"};
  if (u_apb.last_wait_cycles < 2 || u_apb.last_wait_cycles > 53)
    report = {report, $sformatf(" write took %0d wait states, expected 2 to 53;",
                                u_apb.last_wait_cycles)};
  void'(model.reg_write(RegTickDiv, 32'd101, 4'hF));
  if (report != "") begin
    int unsigned data;
    u_apb.read(RegTickDiv, data);
    tb_fail($sformatf("access phase in cycle E:%s TICK_DIV reads %0d", report, data));
  end
  reg_check(RegTickDiv, "after the write in cycle E");
  check_counters();
  pass_test();
endtask
