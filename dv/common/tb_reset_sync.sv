// ==========================================================================
// tb_reset_sync.sv : both synchronizer modes and the test bypass
// ==========================================================================

module tb_reset_sync;

  localparam int Seed = 19;
  localparam int Rounds = 400;
  localparam int Watchdog = 100000;

  logic clk;
  // One reset drives both modes, so it is flopped both ways here only
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic test_en_i;
  logic rst_n_o;
  int   errors;

  logic rst_n_sync_o;

  jsn_reset_sync u_dut (
      .clk      (clk),
      .init_n   (1'b1),
      .rst_n    (rst_n),
      .test_en_i(test_en_i),
      .rst_n_o  (rst_n_o)
  );

  // Both edges synchronized, checked by its own assertion and below
  jsn_reset_sync #(
      .SyncAssert(1'b1)
  ) u_dut_sync (
      .clk      (clk),
      .init_n   (1'b1),
      .rst_n    (rst_n),
      .test_en_i(1'b0),
      .rst_n_o  (rst_n_sync_o)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Both-edge mode: the output is the input of two edges before
  logic [1:0] sampled;

  initial begin
    repeat (3) @(posedge clk);
    forever begin
      @(posedge clk);
      #0.1;
      check($sformatf("both-edge output %b, input two edges before %b", rst_n_sync_o, sampled[1]),
            rst_n_sync_o == sampled[1]);
    end
  end

  always @(posedge clk) sampled <= {sampled[0], rst_n};

  task automatic check(input string what, input bit condition);
    if (!condition) begin
      $display("ERROR at %0t: %s", $time, what);
      errors++;
    end
  endtask

  // Stimulus stays on whole nanoseconds away from the clock edges, and each
  // check looks 0.1 ns after a change and then steps back onto the grid
  task automatic wait_off_edge(input int limit);
    int delay;
    delay = 1 + $urandom_range(limit);
    repeat (delay) #1;
    if (($time % 5) == 0) #1;
  endtask

  initial begin
    int edges;
    errors    = 0;
    rst_n     = 1'b1;
    test_en_i = 1'b0;
    void'($urandom(Seed));
    repeat (3) @(posedge clk);

    for (int round = 0; round < Rounds; round++) begin
      test_en_i = ($urandom_range(7) == 0);
      wait_off_edge(30);

      // Assertion reaches the output without a clock
      rst_n = 1'b0;
      #0.1;
      check("output still released after rst_n fell", rst_n_o == 1'b0);
      #0.9;
      wait_off_edge(30);
      check("output released during reset", rst_n_o == 1'b0);

      // Release: at once in test mode, otherwise on the second rising edge
      rst_n = 1'b1;
      #0.1;
      if (test_en_i) begin
        check("bypass did not follow rst_n", rst_n_o == 1'b1);
        #0.9;
      end else begin
        edges = 0;
        while (rst_n_o == 1'b0 && edges < 4) begin
          @(posedge clk);
          edges++;
          #0.1;
        end
        check($sformatf("released after %0d edges, expected 2", edges), edges == 2);
        #0.9;
      end
      wait_off_edge(30);
      check("output not released", rst_n_o == 1'b1);
    end

    if (errors != 0) $fatal(1, "TEST FAILED tb_reset_sync: %0d errors", errors);
    $display("tb_reset_sync: %0d reset pulses checked", Rounds);
    $display("TEST PASSED tb_reset_sync");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_reset_sync: watchdog after %0d cycles", Watchdog);
  end

endmodule
