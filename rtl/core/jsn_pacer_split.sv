// ==========================================================================
// jsn_pacer_split.sv : two-path split accumulator per stream
// ==========================================================================

module jsn_pacer_split
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // Data frame lengths of two-path streams
    input logic               update_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // high bits are zero below 128 streams
    input logic [StreamW-1:0] update_stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               update_slot_i,
    input logic [   LenW-1:0] update_length_i,
    input logic [  RateW-1:0] update_rate_i,

    // Taken mode commits
    input logic               clear_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // high bits are zero below 128 streams
    input logic [StreamW-1:0] clear_stream_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sign of the accumulator, 1 sends the next data frame on path B
    output logic [Cfg.num_streams-1:0] positive_o,
    output logic [Cfg.num_streams-1:0] busy_o,
    output logic                       update_busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  localparam logic signed [SplitW-1:0] SplitMax = SplitW'(64'sd1 <<< 47);
  localparam logic signed [SplitW-1:0] SplitMin = -SplitMax;

  logic                                  stage1_valid;
  logic               [    IndexW-1:0]   stage1_stream;
  logic                                  stage1_slot;
  logic               [      LenW-1:0]   stage1_length;
  logic               [     RateW-1:0]   stage1_rate;
  logic                                  stage2_valid;
  logic               [    IndexW-1:0]   stage2_stream;
  logic                                  stage2_slot;
  logic               [SplitProductW-1:0] stage2_product;
  logic signed        [    SplitW-1:0]   stage2_read;
  logic signed        [    SplitW-1:0]   stored;
  logic signed        [    SplitW-1:0]   base;
  logic signed        [  SplitW+1-1:0]   sum;
  logic signed        [    SplitW-1:0]   next_value;
  logic               [NumStreams-1:0]   zero;
  logic               [NumStreams-1:0]   positive;
  logic                                  clear_same;

  // ========================================================================
  // Stage 1: accumulator read, multiplier inputs
  // ========================================================================

  // The multiplier inputs load only with an update, so they hold still
  // between the frames of two-path streams.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= update_valid_i;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_i) begin
      stage1_stream <= IndexW'(update_stream_i);
      stage1_slot   <= update_slot_i;
      stage1_length <= update_length_i;
      stage1_rate   <= update_rate_i;
    end
    if (stage1_valid) begin
      stage2_stream  <= stage1_stream;
      stage2_slot    <= stage1_slot;
      stage2_product <= SplitProductW'(stage1_length) * SplitProductW'(stage1_rate);
      stage2_read    <= stored;
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(SplitW),
      .DEPTH(NumStreams)
  ) u_value (
      .clk    (clk),
      .wr_en  (stage2_valid),
      .wr_addr(stage2_stream),
      .wr_mask({SplitW{1'b1}}),
      .wr_data(next_value),
      .rd_en  (update_valid_i),
      .rd_addr(IndexW'(update_stream_i)),
      .rd_data(stored)
  );

  // ========================================================================
  // Stage 2: add or subtract the product, saturate, write back
  // ========================================================================

  // A commit taken while the update is in flight zeroes the base, so the
  // update lands on the zeroed accumulator. A commit in the write cycle
  // wins over the write.
  assign base = zero[stage2_stream] ? '0 : stage2_read;
  assign sum = stage2_slot ? (SplitW + 1)'(base) - (SplitW + 1)'(stage2_product)
                           : (SplitW + 1)'(base) + (SplitW + 1)'(stage2_product);
  assign next_value = (sum > (SplitW + 1)'(SplitMax)) ? SplitMax
                    : (sum < (SplitW + 1)'(SplitMin)) ? SplitMin : SplitW'(sum);
  assign clear_same = clear_valid_i && (IndexW'(clear_stream_i) == stage2_stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero     <= '1;
      positive <= '0;
    end else begin
      if (stage2_valid && !clear_same) begin
        zero[stage2_stream]     <= 1'b0;
        positive[stage2_stream] <= (next_value > 0);
      end
      if (clear_valid_i) begin
        zero[IndexW'(clear_stream_i)]     <= 1'b1;
        positive[IndexW'(clear_stream_i)] <= 1'b0;
      end
    end
  end

  assign positive_o = positive;

  assign update_busy_o = stage1_valid || stage2_valid;

  always_comb begin
    busy_o = '0;
    if (stage1_valid) busy_o[stage1_stream] = 1'b1;
    if (stage2_valid) busy_o[stage2_stream] = 1'b1;
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_one_update_per_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid_i |-> !busy_o[IndexW'(update_stream_i)])
  else $error("jsn_pacer_split: second update of stream %0d in flight", update_stream_i);

  a_value_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage2_valid |-> next_value <= SplitMax && next_value >= SplitMin)
  else $error("jsn_pacer_split: accumulator out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
