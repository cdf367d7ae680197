// ==========================================================================
// tb_clock_gate.sv : clock gate edges and glitch freedom
// ==========================================================================

module tb_clock_gate;

  localparam int Seed = 17;
  localparam int Changes = 4000;
  localparam longint Period = 10;
  localparam longint Half = Period / 2;
  localparam int Watchdog = 100000;

  logic clk_i;
  logic en_i;
  logic test_en_i;
  logic clk_o;
  int   errors;
  int   expected_edges;
  int   gated_edges;
  bit   running;

  jsn_clock_gate u_dut (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

  // Rising edges fall at Half modulo Period and falling edges at 0
  initial begin
    clk_i = 1'b0;
    forever #(Half) clk_i = ~clk_i;
  end

  task automatic check(input string what, input bit condition);
    if (!condition) begin
      $display("ERROR at %0t: %s", $time, what);
      errors++;
    end
  endtask

  // Enables change at random times away from the clock edges, so both the
  // open and the closed phase of the latch see changes
  initial begin
    longint delay;
    errors         = 0;
    expected_edges = 0;
    gated_edges    = 0;
    running        = 1'b1;
    en_i           = 1'b0;
    test_en_i      = 1'b0;
    void'($urandom(Seed));
    for (int change = 0; change < Changes; change++) begin
      delay = 1 + longint'($urandom_range(13));
      if ((($time + delay) % Half) == 0) delay++;
      repeat (int'(delay)) #1;
      en_i = ($urandom_range(2) != 0);
      if ($urandom_range(15) == 0) test_en_i = ~test_en_i;
    end
    running = 1'b0;
    #(2 * Period);

    check($sformatf("%0d gated edges, expected %0d", gated_edges, expected_edges),
          gated_edges == expected_edges);
    if (errors != 0) $fatal(1, "TEST FAILED tb_clock_gate: %0d errors", errors);
    $display("tb_clock_gate: %0d of %0d clock edges passed", gated_edges, $time / Period);
    $display("TEST PASSED tb_clock_gate");
    $finish;
  end

  // Expected edges from the enable seen at each rising edge
  initial begin
    forever begin
      @(posedge clk_i);
      if (running && (en_i || test_en_i)) expected_edges++;
    end
  end

  initial begin
    forever begin
      @(negedge clk_i);
      #1;
      check("clk_o high while clk_i is low", clk_o == 1'b0);
    end
  end

  // Every change of clk_o must line up with a clock edge
  initial begin
    forever begin
      @(clk_o);
      if (clk_o) begin
        check("clk_o rose away from a rising clock edge", ($time % Period) == Half);
        check("clk_o rose while disabled", en_i || test_en_i);
        if (running) gated_edges++;
      end else begin
        check("clk_o fell away from a falling clock edge", ($time % Period) == 0);
      end
    end
  end

  initial begin
    #(Watchdog * Period);
    $fatal(1, "TEST FAILED tb_clock_gate: watchdog after %0d cycles", Watchdog);
  end

endmodule
