// ==========================================================================
// tb_csum_tree.sv : ones'-complement tree against a reference loop
// ==========================================================================

module tb_csum_tree;

  localparam int Seed = 13;
  localparam int Cycles = 6000;
  localparam int Watchdog = 100000;

  localparam int Configs = 10;
  localparam int WordCounts[Configs] = '{1, 2, 2, 5, 5, 16, 16, 32, 32, 32};
  localparam int Pipelines[Configs] = '{0, 0, 1, 0, 2, 0, 4, 0, 2, 5};

  logic               clk;
  int                 errors = 0;
  logic [Configs-1:0] done = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int NumWords = WordCounts[config_index];
    localparam int Pipeline = Pipelines[config_index];

    typedef struct {
      logic [15:0] sum;
      longint      due;
    } result_t;

    logic                      rst_n;
    logic                      in_valid;
    logic [NumWords-1:0][15:0] in_words;
    logic                      out_valid;
    logic [        15:0]       out_sum;

    jsn_csum_tree #(
        .NUM_WORDS(NumWords),
        .PIPELINE (Pipeline)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_words (in_words),
        .out_valid(out_valid),
        .out_sum  (out_sum)
    );

    result_t                      expected       [$];
    logic    [NumWords-1:0][15:0] held_words;
    logic    [NumWords-1:0][15:0] input_register;

    assign input_register = u_dut.words;
    longint        cycle;
    logic   [15:0] last_sum;
    bit            hold_known;
    int            results;

    // End-around carry after every word
    function automatic logic [15:0] reference_sum(input logic [NumWords-1:0][15:0] words);
      logic [16:0] sum;
      sum = '0;
      for (int index = 0; index < NumWords; index++) begin
        sum = {1'b0, sum[15:0]} + {1'b0, words[index]};
        sum = {1'b0, sum[15:0]} + 17'(sum[16]);
      end
      return sum[15:0];
    endfunction

    // Corner values are drawn often, whole vectors of them now and then
    function automatic logic [15:0] random_value(input int kind);
      case (kind)
        0:       return 16'hffff;
        1:       return 16'h0000;
        2:       return 16'hfffe;
        3:       return 16'h0001;
        default: return 16'($urandom());
      endcase
    endfunction

    function automatic logic [NumWords-1:0][15:0] random_words();
      logic [NumWords-1:0][15:0] words;
      int                        vector_kind;
      vector_kind = $urandom_range(15);
      for (int index = 0; index < NumWords; index++) begin
        words[index] = random_value((vector_kind < 2) ? vector_kind : $urandom_range(9));
      end
      return words;
    endfunction

    task automatic check(input string what, input bit condition);
      if (!condition) begin
        $display("ERROR %m (%0d words, pipeline %0d) at cycle %0d: %s", NumWords, Pipeline, cycle,
                 what);
        errors++;
      end
    endtask

    task automatic step(input int valid_percent);
      in_valid <= ($urandom_range(99) < valid_percent);
      in_words <= random_words();
      #1;
      if (out_valid) begin
        check("output without input", expected.size() != 0);
        if (expected.size() != 0) begin
          check($sformatf("sum %h, expected %h", out_sum, expected[0].sum),
                out_sum == expected[0].sum);
          check($sformatf("latency, due in cycle %0d", expected[0].due), expected[0].due == cycle);
          void'(expected.pop_front());
          results++;
        end
      end else if (rst_n) begin
        if (hold_known) check("sum changed while idle", out_sum == last_sum);
        if (expected.size() != 0) check("result overdue", expected[0].due > cycle);
      end
      last_sum   = out_sum;
      hold_known = rst_n;
      held_words = input_register;
      @(posedge clk);
      cycle++;
      if (rst_n && in_valid)
        expected.push_back('{reference_sum(in_words), cycle + longint'(Pipeline)});
      @(negedge clk);
      if (!in_valid) check("input register loaded while idle", input_register == held_words);
    endtask

    // Reset in mid-traffic, then present a word vector in the first cycle after it
    task automatic reset_cycles(input int cycles);
      rst_n = 1'b0;
      for (int count = 0; count < cycles; count++) begin
        step(50);
        check("out_valid in reset", !out_valid);
      end
      expected.delete();
      rst_n = 1'b1;
      step(100);
    endtask

    initial begin
      rst_n      = 1'b0;
      in_valid   = 1'b0;
      in_words   = '0;
      cycle      = 0;
      last_sum   = '0;
      hold_known = 1'b0;
      results    = 0;
      void'($urandom(Seed + config_index));
      repeat (2) @(negedge clk);
      reset_cycles(1);

      for (int round = 0; round < 3; round++) begin
        repeat (Cycles / 6) step(50);
        repeat (Cycles / 6) step(95);
        reset_cycles(1 + round);
      end
      repeat (Pipeline + 2) step(0);
      check("results left over", expected.size() == 0);

      $display("tb_csum_tree: %0d words pipeline %0d checked %0d sums", NumWords, Pipeline,
               results);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    if (errors != 0) $fatal(1, "TEST FAILED tb_csum_tree: %0d errors", errors);
    $display("TEST PASSED tb_csum_tree");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_csum_tree: watchdog after %0d cycles", Watchdog);
  end

endmodule
