// ==========================================================================
// tb_timebase.sv : time base testbench
// ==========================================================================

`timescale 1ns / 1ps

module tb_timebase;

  import jsn_pkg::*;

  localparam longint CycleLimit = 400_000;

  // ========================================================================
  // Clock, reset and DUT
  // ========================================================================

  logic                   clk;
  logic                   rst_n;
  logic       [TimeW-1:0] tod_ns;
  logic                   cfg_wr_valid;
  cfg_write_t             cfg_wr;
  time_t                  time_now;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  jsn_timebase #(
      .Cfg(JsnCfgSmall)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tod_ns_i      (tod_ns),
      .cfg_wr_valid_i(cfg_wr_valid),
      .cfg_wr_i      (cfg_wr),
      .time_o        (time_now)
  );

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL timebase_watchdog: %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ========================================================================
  // Error bookkeeping
  // ========================================================================

  int    errors;
  int    checks;
  int    tests_failed;
  string first_error;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      if (errors == 0) first_error = message;
      errors++;
      $display("  error at cycle %0d: %s", cycle, message);
    end
  endfunction

  task automatic finish_test(input string name);
    if (checks == 0) check(1'b0, "no checks ran");
    if (errors == 0) begin
      $display("PASS timebase_%s (%0d checks)", name, checks);
    end else begin
      $display("FAIL timebase_%s: %0d errors, first: %s", name, errors, first_error);
      tests_failed++;
    end
    errors      = 0;
    checks      = 0;
    first_error = "";
  endtask

  // ========================================================================
  // Reference model
  // ========================================================================

  // The period that starts at a tick is the value of the last write before
  // that tick. Inputs change at the negedge and outputs are read there too.
  logic   [TimeW-1:0] model_tod;
  logic   [TimeW-1:0] model_tod_next;
  longint             model_cycle;
  int                 model_period;
  int                 model_pending_period;
  int                 model_countdown;
  longint             model_ticks;
  bit                 model_tick;
  bit                 monitor_enable;
  longint             tick_cycles          [$];

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        model_tod            = '0;
        model_cycle          = 0;
        model_period         = 64;
        model_pending_period = 64;
        model_countdown      = 64;
        model_ticks          = 0;
        model_tick           = 1'b0;
      end else begin
        // State after the edge that ended the previous cycle
        model_tod   = model_tod_next;
        model_cycle = model_cycle + 1;
        model_countdown--;
        model_tick = (model_countdown == 0);
        if (model_tick) begin
          model_ticks++;
          model_period    = model_pending_period;
          model_countdown = model_period;
        end
        if (monitor_enable) begin
          check(time_now.tod == model_tod, $sformatf("tod %h, expected %h", time_now.tod, model_tod
                ));
          check(time_now.cycle == 32'(model_cycle), $sformatf(
                "cycle %0d, expected %0d", time_now.cycle, model_cycle));
          check(time_now.tick == model_tick, $sformatf(
                "tick %0b, expected %0b", time_now.tick, model_tick));
          check(time_now.ticks == 32'(model_ticks), $sformatf(
                "ticks %0d, expected %0d", time_now.ticks, model_ticks));
          if (time_now.tick) tick_cycles.push_back(cycle);
        end
      end
    end

  // ========================================================================
  // Stimulus
  // ========================================================================

  // Inputs for the current cycle, set at the negedge after the model step
  task automatic next_cycle(input bit write, input logic [19:0] addr, input logic [31:0] data);
    @(negedge clk);
    #1;
    tod_ns         = {$urandom, $urandom};
    model_tod_next = tod_ns;
    cfg_wr_valid   = write;
    cfg_wr.addr    = addr;
    cfg_wr.data    = data;
    if (write && addr == RegTickDiv && data[15:0] != '0) model_pending_period = int'(data[15:0]);
  endtask

  task automatic idle(input int count);
    repeat (count) next_cycle(1'b0, 20'($urandom), $urandom);
  endtask

  task automatic write_tick_div(input logic [31:0] value);
    next_cycle(1'b1, RegTickDiv, value);
  endtask

  task automatic do_reset();
    monitor_enable = 1'b0;
    rst_n          = 1'b0;
    cfg_wr_valid   = 1'b0;
    repeat (3) @(negedge clk);
    #1;
    tod_ns         = '0;
    model_tod_next = '0;
    rst_n          = 1'b1;
    @(negedge clk);
    #1;
    monitor_enable = 1'b1;
    tick_cycles.delete();
  endtask

  // Distances between the ticks seen since the last clear
  function automatic bit periods_are(input int expected[$]);
    if (tick_cycles.size() < expected.size() + 1) return 1'b0;
    foreach (expected[i]) begin
      if (tick_cycles[i+1] - tick_cycles[i] != longint'(expected[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic test_reset_and_count();
    do_reset();
    idle(64 * 4 + 10);
    check(tick_cycles.size() == 4, $sformatf("%0d ticks in 266 cycles", tick_cycles.size()));
    check(periods_are('{64, 64, 64}), "default period is not 64");
    finish_test("reset_and_count");
  endtask

  task automatic test_period_change();
    do_reset();

    // A write mid-period applies from the next tick
    idle(20);
    write_tick_div(32'd5);
    tick_cycles.delete();
    idle(64 + 30);
    check(periods_are('{5, 5, 5}), "period 5 not applied at the next tick");

    // Writes right before a tick, on a tick and right after it
    for (int offset = -2; offset <= 2; offset++) begin
      write_tick_div(32'd12);
      wait (time_now.tick);
      idle(12 + offset - 1);
      write_tick_div(32'd7);
      idle(60);
    end

    // Extremes, a zero write is ignored, and other addresses are ignored
    write_tick_div(32'd1);
    idle(10);
    write_tick_div(32'd0);
    idle(10);
    next_cycle(1'b1, RegPacerLead, 32'd3);
    idle(10);
    write_tick_div(32'd65535);
    idle(70000);
    write_tick_div(32'd3);
    idle(65600);
    write_tick_div(32'h0001_0002);
    idle(40);

    // Random periods and write times
    for (int index = 0; index < 60; index++) begin
      write_tick_div(32'($urandom_range(40, 1)));
      idle($urandom_range(80));
    end
    finish_test("period_change");
  endtask

  task automatic test_reset_mid_run();
    do_reset();
    write_tick_div(32'd9);
    idle(50);
    #2;
    rst_n          = 1'b0;
    monitor_enable = 1'b0;
    #1;
    check(time_now == '0, "time base outputs not cleared by reset");
    @(negedge clk);
    #1;
    rst_n          = 1'b1;
    tod_ns         = 64'h0123_4567_89AB_CDEF;
    model_tod_next = tod_ns;
    cfg_wr_valid   = 1'b0;
    @(negedge clk);
    #1;
    check(time_now.tod == 64'h0123_4567_89AB_CDEF, "tod in the first cycle after reset");
    check(time_now.cycle == 32'd1, "cycle in the first cycle after reset");
    monitor_enable = 1'b1;
    tick_cycles.delete();
    idle(64 * 3 + 5);
    check(periods_are('{64, 64}), "period after reset is not the reset value");
    finish_test("reset_mid_run");
  endtask

  // ========================================================================
  // Sequence
  // ========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle        = 0;
    errors       = 0;
    checks       = 0;
    tests_failed = 0;
    tod_ns       = '0;
    cfg_wr_valid = 1'b0;
    cfg_wr       = '0;

    test_reset_and_count();
    test_period_change();
    test_reset_mid_run();

    $display("timebase: %0d tests failed, %0d cycles", tests_failed, cycle);
    $finish;
  end

endmodule
