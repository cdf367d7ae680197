// ==========================================================================
// jsn_csum_tree.sv : ones'-complement adder tree over 16-bit words
// ==========================================================================

module jsn_csum_tree #(
    parameter  int NUM_WORDS = 32,
    parameter  int PIPELINE  = 0,
    localparam int WordWidth = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic [NUM_WORDS-1:0][WordWidth-1:0] in_words,
    output logic                                out_valid,
    output logic [WordWidth-1:0]                out_sum
);

  // Partial sums carry their overflow upwards and are folded once at the
  // root, which gives the same result as an end-around carry at every node.
  localparam int Levels = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 0;
  localparam int SumWidth = WordWidth + Levels;

  // ========================================================================
  // Tree shape
  // ========================================================================

  function automatic int level_count(input int level);
    int count;
    count = NUM_WORDS;
    for (int step = 0; step < level; step++) count = (count + 1) / 2;
    return count;
  endfunction

  // Adder levels 1 to Levels and the fold share PIPELINE + 1 stages evenly
  function automatic int level_stage(input int level);
    return ((level - 1) * (PIPELINE + 1)) / (Levels + 1);
  endfunction

  function automatic bit register_after(input int level);
    return level_stage(level + 1) != level_stage(level);
  endfunction

  // ========================================================================
  // Input register
  // ========================================================================

  logic [NUM_WORDS-1:0][WordWidth-1:0] words;
  logic                                words_valid;

  // Held while idle, so the tree does not toggle
  always_ff @(posedge clk) begin
    if (in_valid) words <= in_words;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_valid <= 1'b0;
    end else begin
      words_valid <= in_valid;
    end
  end

  // ========================================================================
  // Adder levels
  // ========================================================================

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Count = level_count(level);

    logic [SumWidth-1:0] node  [Count];
    logic                valid;

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < Count; index++) begin : g_node
        assign node[index] = SumWidth'(words[index]);
      end
      assign valid = words_valid;
    end else begin : g_add
      localparam int BelowCount = level_count(level - 1);

      logic [SumWidth-1:0] sums[Count];

      for (genvar index = 0; index < Count; index++) begin : g_node
        if (2 * index + 1 < BelowCount) begin : g_pair
          assign sums[index] = g_level[level-1].node[2*index] + g_level[level-1].node[2*index+1];
        end else begin : g_pass
          assign sums[index] = g_level[level-1].node[2*index];
        end
      end

      if (register_after(level)) begin : g_register
        always_ff @(posedge clk) begin
          if (g_level[level-1].valid) node <= sums;
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid <= 1'b0;
          end else begin
            valid <= g_level[level-1].valid;
          end
        end
      end else begin : g_wire
        assign node  = sums;
        assign valid = g_level[level-1].valid;
      end
    end
  end

  // ========================================================================
  // End-around fold
  // ========================================================================

  logic [SumWidth-1:0] total;
  logic [ WordWidth:0] fold;

  assign total = g_level[Levels].node[0];

  // The second fold cannot carry again, because the first leaves at most
  // 2^16 + 2^Levels - 2
  assign fold = (WordWidth + 1)'(total[WordWidth-1:0]) + (WordWidth + 1)'(total >> WordWidth);
  assign out_sum = fold[WordWidth-1:0] + WordWidth'(fold[WordWidth]);

  assign out_valid = g_level[Levels].valid;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NUM_WORDS >= 1)
    else $fatal(1, "jsn_csum_tree: NUM_WORDS must be at least 1");
    assert (PIPELINE >= 0 && PIPELINE <= Levels)
    else $fatal(1, "jsn_csum_tree: PIPELINE %0d beyond %0d adder levels", PIPELINE, Levels);
  end

  // A gated clock may have no edge between a reset and its release, so the
  // past value at the first edge after a reset is from before the reset.
  // That edge is not checked.
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid_q <= 1'b0;
    else past_valid_q <= 1'b1;
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid && past_valid_q |-> $stable(
      out_sum
  ))
  else $error("jsn_csum_tree: sum changed without a valid input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
