// ==========================================================================
// jsn_gls_sram_tb.sv : SRAM models against the PDK behavioural cores
// ==========================================================================

`timescale 1ns / 1ps

module jsn_gls_sram_tb;

  localparam int Cycles = 20000;

  reg         clk;
  reg         a_men;
  reg         a_wen;
  reg         a_ren;
  reg  [ 7:0] a_addr;
  reg  [63:0] a_din;
  reg  [63:0] a_bm;
  reg         b_men;
  reg         b_wen;
  reg         b_ren;
  reg  [ 7:0] b_addr;
  reg  [31:0] b_din;
  reg  [31:0] b_bm;
  reg         w_men;
  reg  [ 7:0] w_addr;
  reg  [31:0] w_din;
  reg  [31:0] w_bm;

  wire [63:0] single_model;
  wire [63:0] single_reference;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] two_model_a;
  wire [31:0] two_model_b;
  wire [31:0] two_reference_a;
  wire [31:0] two_reference_b;
  /* verilator lint_on UNUSEDSIGNAL */

  integer     cycle;
  integer     mismatches = 0;
  integer     reads = 0;
  integer     unknown_reads = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Single port, 256 x 64
  RM_IHPSG13_1P_256x64_c2_bm_bist u_single (
      .A_CLK      (clk),
      .A_MEN      (a_men),
      .A_WEN      (a_wen),
      .A_REN      (a_ren),
      .A_ADDR     (a_addr),
      .A_DIN      (a_din),
      .A_DLY      (1'b1),
      .A_DOUT     (single_model),
      .A_BM       (a_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'h00),
      .A_BIST_DIN (64'h0),
      .A_BIST_BM  (64'h0)
  );

  SRAM_1P_behavioral_bm_bist #(
      .P_DATA_WIDTH(64),
      .P_ADDR_WIDTH(8)
  ) u_single_reference (
      .A_CLK      (clk),
      .A_MEN      (a_men),
      .A_WEN      (a_wen),
      .A_REN      (a_ren),
      .A_ADDR     (a_addr),
      .A_DIN      (a_din),
      .A_DLY      (1'b1),
      .A_DOUT     (single_reference),
      .A_BM       (a_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'h00),
      .A_BIST_DIN (64'h0),
      .A_BIST_BM  (64'h0)
  );

  // Two ports, 256 x 32, written on A and read on B as the wrapper does
  RM_IHPSG13_2P_256x32_c2_bm_bist u_two (
      .A_CLK      (clk),
      .A_MEN      (w_men),
      .A_WEN      (1'b1),
      .A_REN      (1'b0),
      .A_ADDR     (w_addr),
      .A_DIN      (w_din),
      .A_DLY      (1'b1),
      .A_DOUT     (two_model_a),
      .A_BM       (w_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'h00),
      .A_BIST_DIN (32'h0),
      .A_BIST_BM  (32'h0),
      .B_CLK      (clk),
      .B_MEN      (b_men),
      .B_WEN      (b_wen),
      .B_REN      (b_ren),
      .B_ADDR     (b_addr),
      .B_DIN      (b_din),
      .B_DLY      (1'b1),
      .B_DOUT     (two_model_b),
      .B_BM       (b_bm),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR(8'h00),
      .B_BIST_DIN (32'h0),
      .B_BIST_BM  (32'h0)
  );

  SRAM_2P_behavioral_bm_bist #(
      .P_DATA_WIDTH(32),
      .P_ADDR_WIDTH(8)
  ) u_two_reference (
      .A_CLK      (clk),
      .A_MEN      (w_men),
      .A_WEN      (1'b1),
      .A_REN      (1'b0),
      .A_ADDR     (w_addr),
      .A_DIN      (w_din),
      .A_DLY      (1'b1),
      .A_DOUT     (two_reference_a),
      .A_BM       (w_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'h00),
      .A_BIST_DIN (32'h0),
      .A_BIST_BM  (32'h0),
      .B_CLK      (clk),
      .B_MEN      (b_men),
      .B_WEN      (b_wen),
      .B_REN      (b_ren),
      .B_ADDR     (b_addr),
      .B_DIN      (b_din),
      .B_DLY      (1'b1),
      .B_DOUT     (two_reference_b),
      .B_BM       (b_bm),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR(8'h00),
      .B_BIST_DIN (32'h0),
      .B_BIST_BM  (32'h0)
  );

  // Random accesses on a small address range, so that words are reused
  task automatic drive();
    a_men  = ($urandom % 4) != 0;
    a_wen  = 1'($urandom % 2);
    a_ren  = 1'($urandom % 2);
    a_addr = 8'($urandom % 24);
    a_din  = {$urandom, $urandom};
    a_bm   = ($urandom % 2) != 0 ? {64{1'b1}} : {$urandom, $urandom};
    w_men  = 1'($urandom % 2);
    w_addr = 8'($urandom % 24);
    w_din  = $urandom;
    w_bm   = ($urandom % 2) != 0 ? {32{1'b1}} : $urandom;
    b_men  = ($urandom % 4) != 0;
    b_wen  = 1'b0;
    b_ren  = 1'b1;
    b_din  = 32'h0;
    b_bm   = 32'h0;
    // No read of the word written in the same cycle (undefined in the macro)
    do b_addr = 8'($urandom % 24); while (w_men && b_men && b_addr == w_addr);
  endtask

  task automatic compare(input integer cycle_index);
    if (single_model !== single_reference || two_model_b !== two_reference_b) begin
      if (mismatches < 10)
        $display("MISMATCH cycle %0d: single %h expected %h, two %h expected %h", cycle_index,
                 single_model, single_reference, two_model_b, two_reference_b);
      mismatches = mismatches + 1;
    end
    if (^single_model === 1'bx) unknown_reads = unknown_reads + 1;
  endtask

  initial begin
    drive();
    for (cycle = 0; cycle < Cycles; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      compare(cycle);
      if (a_men && a_ren && !a_wen) reads = reads + 1;
      drive();
    end
`ifndef VERILATOR
    // Unwritten words read as unknown in Icarus
    if (unknown_reads == 0) begin
      $display("FAIL gls_sram: no unknown read of an unwritten word");
      $finish;
    end
`endif
    if (mismatches == 0)
      $display("PASS gls_sram: %0d cycles, %0d reads, %0d reads of unwritten words", Cycles,
               reads, unknown_reads);
    else $display("FAIL gls_sram: %0d mismatches in %0d cycles", mismatches, Cycles);
    $finish;
  end

endmodule
