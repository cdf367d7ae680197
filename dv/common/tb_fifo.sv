// ==========================================================================
// tb_fifo.sv : flop FIFO against a queue model
// ==========================================================================

module tb_fifo;

  localparam int Seed = 3;
  localparam int Watchdog = 100000;

  // Every depth runs in both output modes
  localparam int Configs = 10;
  localparam int Depths[Configs] = '{1, 1, 2, 2, 3, 3, 4, 4, 7, 7};
  localparam bit FallThroughs[Configs] = '{1, 0, 1, 0, 1, 0, 1, 0, 1, 0};

  typedef struct packed {
    logic [11:0] payload;
    logic [3:0]  tag;
  } item_t;

  logic               clk;
  int                 errors = 0;
  logic [Configs-1:0] done = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int Depth = Depths[config_index];
    localparam bit FallThrough = FallThroughs[config_index];
    localparam int LevelWidth = $clog2(Depth + 1);

    logic                   rst_n;
    logic                   in_valid;
    logic                   in_ready;
    item_t                  in_data;
    logic                   out_valid;
    logic                   out_ready;
    item_t                  out_data;
    logic  [LevelWidth-1:0] level;

    jsn_fifo #(
        .T           (item_t),
        .DEPTH       (Depth),
        .FALL_THROUGH(FallThrough)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (level)
    );

    item_t model[$];
    bit    first_after_reset;
    int    pushes;
    int    pops;

    task automatic check(input string what, input bit condition);
      if (!condition) begin
        $display("ERROR %m (depth %0d, fall-through %0d) at %0t: %s", Depth, FallThrough, $time,
                 what);
        errors++;
      end
    endtask

    // One cycle with inputs set at the falling edge
    task automatic step(input int in_percent, input int out_percent);
      bit push;
      bit pop;
      in_valid  <= ($urandom_range(99) < in_percent);
      in_data   <= item_t'($urandom());
      out_ready <= ($urandom_range(99) < out_percent);
      #1;
      check("level", int'(level) == model.size());
      check("out_valid", out_valid == (model.size() != 0));
      check("in_ready", in_ready == (!first_after_reset && model.size() < Depth));
      if (out_valid && model.size() != 0) check("out_data", out_data == model[0]);
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end
      first_after_reset = 1'b0;
      @(negedge clk);
    endtask

    // Reset in mid-traffic, then offer an entry in the first cycle after it
    task automatic reset_cycles(input int cycles);
      rst_n = 1'b0;
      for (int cycle = 0; cycle < cycles; cycle++) begin
        in_valid  <= 1'b1;
        in_data   <= item_t'($urandom());
        out_ready <= 1'b1;
        #1;
        check("out_valid in reset", !out_valid);
        check("in_ready in reset", !in_ready);
        check("level in reset", level == '0);
        @(negedge clk);
      end
      model.delete();
      rst_n             = 1'b1;
      first_after_reset = 1'b1;
      step(100, 100);
    endtask

    initial begin
      int streamed;
      rst_n             = 1'b0;
      in_valid          = 1'b0;
      in_data           = '0;
      out_ready         = 1'b0;
      first_after_reset = 1'b0;
      pushes            = 0;
      pops              = 0;
      void'($urandom(Seed + config_index));
      repeat (2) @(negedge clk);
      reset_cycles(1);

      // Balanced, filling and draining traffic with resets in between
      for (int round = 0; round < 4; round++) begin
        repeat (700) step(50, 50);
        repeat (300) step(90, 20);
        reset_cycles(1 + round);
        repeat (300) step(90, 10);
        repeat (300) step(20, 90);
      end

      // Back-to-back streaming from a half-full FIFO
      repeat (Depth) step(100, 0);
      repeat (Depth / 2) step(0, 100);
      streamed = pushes;
      repeat (300) step(100, 100);
      streamed = pushes - streamed;
      if (Depth >= 2) check($sformatf("throughput %0d of 300", streamed), streamed >= 299);
      else check($sformatf("throughput %0d of 300", streamed), streamed >= 149);

      $display("tb_fifo: depth %0d fall-through %0d pushed %0d popped %0d", Depth, FallThrough,
               pushes, pops);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    if (errors != 0) $fatal(1, "TEST FAILED tb_fifo: %0d errors", errors);
    $display("TEST PASSED tb_fifo");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_fifo: watchdog after %0d cycles", Watchdog);
  end

endmodule
