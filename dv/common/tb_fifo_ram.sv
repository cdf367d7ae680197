// ==========================================================================
// tb_fifo_ram.sv : RAM-backed FIFO against a queue model
// ==========================================================================

module tb_fifo_ram;

  localparam int Seed = 5;
  localparam int Watchdog = 200000;
  localparam int Width = 40;
  localparam int MaxLatency = 2;

  localparam int Configs = 5;
  localparam int Depths[Configs] = '{2, 4, 16, 37, 256};

  typedef logic [Width-1:0] item_t;

  logic               clk;
  int                 errors = 0;
  logic [Configs-1:0] done = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int Depth = Depths[config_index];
    localparam int LevelWidth = $clog2(Depth + 1);

    logic                   rst_n;
    logic                   in_valid;
    logic                   in_ready;
    item_t                  in_data;
    logic                   out_valid;
    logic                   out_ready;
    item_t                  out_data;
    logic  [LevelWidth-1:0] level;

    jsn_fifo_ram #(
        .T    (item_t),
        .DEPTH(Depth)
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
    int    waiting;

    task automatic check(input string what, input bit condition);
      if (!condition) begin
        $display("ERROR %m (depth %0d) at %0t: %s", Depth, $time, what);
        errors++;
      end
    endtask

    // One cycle with inputs set at the falling edge
    task automatic step(input int in_percent, input int out_percent);
      bit push;
      bit pop;
      in_valid  <= ($urandom_range(99) < in_percent);
      in_data   <= item_t'({$urandom(), $urandom()});
      out_ready <= ($urandom_range(99) < out_percent);
      #1;
      check("level", int'(level) == model.size());
      check("in_ready", in_ready == (!first_after_reset && model.size() < Depth));
      check("out_valid while empty", !out_valid || model.size() != 0);
      if (out_valid && model.size() != 0) check("out_data", out_data == model[0]);

      // Entries reach the output within MaxLatency cycles of being due
      waiting = (model.size() != 0 && !out_valid) ? waiting + 1 : 0;
      check($sformatf("output idle for %0d cycles", waiting), waiting <= MaxLatency);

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

    task automatic reset_cycles(input int cycles);
      rst_n = 1'b0;
      for (int cycle = 0; cycle < cycles; cycle++) begin
        in_valid  <= 1'b1;
        out_ready <= 1'b1;
        #1;
        check("out_valid in reset", !out_valid);
        check("in_ready in reset", !in_ready);
        check("level in reset", level == '0);
        @(negedge clk);
      end
      model.delete();
      waiting           = 0;
      rst_n             = 1'b1;
      first_after_reset = 1'b1;
      step(100, 100);
    endtask

    initial begin
      int streamed_in;
      int streamed_out;
      int cycles;
      rst_n             = 1'b0;
      in_valid          = 1'b0;
      in_data           = '0;
      out_ready         = 1'b0;
      first_after_reset = 1'b0;
      pushes            = 0;
      pops              = 0;
      waiting           = 0;
      void'($urandom(Seed + config_index));
      repeat (2) @(negedge clk);
      reset_cycles(1);

      // Balanced, filling and draining traffic with resets in between
      for (int round = 0; round < 4; round++) begin
        repeat (700) step(50, 50);
        repeat (Depth + 300) step(90, 20);
        reset_cycles(1 + round);
        repeat (Depth + 300) step(90, 10);
        repeat (Depth + 300) step(20, 90);
      end

      // Streaming through an empty FIFO and through a half-full one
      for (int fill = 0; fill < 2; fill++) begin
        while (model.size() != 0) step(0, 100);
        if (fill == 1) begin
          while (model.size() < Depth / 2) step(100, 0);
        end
        streamed_in  = pushes;
        streamed_out = pops;
        repeat (300) step(100, 100);
        streamed_in  = pushes - streamed_in;
        streamed_out = pops - streamed_out;
        check($sformatf("streaming in %0d of 300", streamed_in), streamed_in >= 299);
        check($sformatf("streaming out %0d of 300", streamed_out), streamed_out >= 298);
      end

      // Drain from full
      while (model.size() < Depth) step(100, 0);
      cycles = 0;
      while (model.size() != 0) begin
        step(0, 100);
        cycles++;
      end
      check($sformatf("drain of %0d took %0d cycles", Depth, cycles), cycles <= Depth + 2);

      $display("tb_fifo_ram: depth %0d pushed %0d popped %0d", Depth, pushes, pops);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    if (errors != 0) $fatal(1, "TEST FAILED tb_fifo_ram: %0d errors", errors);
    $display("TEST PASSED tb_fifo_ram");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_fifo_ram: watchdog after %0d cycles", Watchdog);
  end

endmodule
