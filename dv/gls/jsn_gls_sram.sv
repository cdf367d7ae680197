// ==========================================================================
// jsn_gls_sram.sv : SRAM macro models for gate-level simulation
// ==========================================================================

// The netlist instantiates the macros by their library names, so this file
// holds two port models and one small module per macro.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

`timescale 1ns / 1ps

// ==========================================================================
// Single port
// ==========================================================================

// Data leaves on A_DOUT at the rising edge of the read, one cycle after the
// address, and holds until the next read. A write with A_REN high writes
// through. In Icarus an unknown enable, address or BIST enable loses the
// output, and an unknown write loses the word (every word when the address
// is unknown), because the macro's behaviour is then undefined. BIST mode
// is not modelled.
module jsn_gls_sram_1p #(
    parameter int ADDR_WIDTH = 8,
    parameter int WIDTH      = 32
) (
    input  wire                  A_CLK,
    input  wire                  A_MEN,
    input  wire                  A_WEN,
    input  wire                  A_REN,
    input  wire [ADDR_WIDTH-1:0] A_ADDR,
    input  wire [     WIDTH-1:0] A_DIN,
    input  wire                  A_DLY,
    output wire [     WIDTH-1:0] A_DOUT,
    input  wire [     WIDTH-1:0] A_BM,
    input  wire                  A_BIST_CLK,
    input  wire                  A_BIST_EN,
    input  wire                  A_BIST_MEN,
    input  wire                  A_BIST_WEN,
    input  wire                  A_BIST_REN,
    input  wire [ADDR_WIDTH-1:0] A_BIST_ADDR,
    input  wire [     WIDTH-1:0] A_BIST_DIN,
    input  wire [     WIDTH-1:0] A_BIST_BM
);

  localparam int Depth = 1 << ADDR_WIDTH;

  reg [WIDTH-1:0] memory[Depth];
  reg [WIDTH-1:0] dout;

  assign A_DOUT = dout;

  always @(posedge A_CLK) begin
`ifndef VERILATOR
    if (A_BIST_EN !== 1'b0 || A_MEN === 1'bx ||
        (A_MEN === 1'b1 && ^{A_WEN, A_REN, A_ADDR} === 1'bx)) begin
      dout <= {WIDTH{1'bx}};
      if (A_MEN !== 1'b0 && A_WEN !== 1'b0) begin
        if (^A_ADDR === 1'bx) begin
          for (int word = 0; word < Depth; word++) memory[word] <= {WIDTH{1'bx}};
        end else begin
          memory[A_ADDR] <= {WIDTH{1'bx}};
        end
      end
    end else
`endif
    if (A_MEN) begin
      if (A_WEN) begin
        memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
        if (A_REN) dout <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end else if (A_REN) begin
        dout <= memory[A_ADDR];
      end
    end
  end

endmodule

// ==========================================================================
// Two ports
// ==========================================================================

// Each port behaves as the single port above. A read and a write of one
// word at the same edge are undefined in the macro and must not occur
// (the RAM wrapper asserts this), and the model returns the old data.
module jsn_gls_sram_2p #(
    parameter int ADDR_WIDTH = 8,
    parameter int WIDTH      = 32
) (
    input  wire                  A_CLK,
    input  wire                  A_MEN,
    input  wire                  A_WEN,
    input  wire                  A_REN,
    input  wire [ADDR_WIDTH-1:0] A_ADDR,
    input  wire [     WIDTH-1:0] A_DIN,
    input  wire                  A_DLY,
    output wire [     WIDTH-1:0] A_DOUT,
    input  wire [     WIDTH-1:0] A_BM,
    input  wire                  A_BIST_CLK,
    input  wire                  A_BIST_EN,
    input  wire                  A_BIST_MEN,
    input  wire                  A_BIST_WEN,
    input  wire                  A_BIST_REN,
    input  wire [ADDR_WIDTH-1:0] A_BIST_ADDR,
    input  wire [     WIDTH-1:0] A_BIST_DIN,
    input  wire [     WIDTH-1:0] A_BIST_BM,
    input  wire                  B_CLK,
    input  wire                  B_MEN,
    input  wire                  B_WEN,
    input  wire                  B_REN,
    input  wire [ADDR_WIDTH-1:0] B_ADDR,
    input  wire [     WIDTH-1:0] B_DIN,
    input  wire                  B_DLY,
    output wire [     WIDTH-1:0] B_DOUT,
    input  wire [     WIDTH-1:0] B_BM,
    input  wire                  B_BIST_CLK,
    input  wire                  B_BIST_EN,
    input  wire                  B_BIST_MEN,
    input  wire                  B_BIST_WEN,
    input  wire                  B_BIST_REN,
    input  wire [ADDR_WIDTH-1:0] B_BIST_ADDR,
    input  wire [     WIDTH-1:0] B_BIST_DIN,
    input  wire [     WIDTH-1:0] B_BIST_BM
);

  localparam int Depth = 1 << ADDR_WIDTH;

  reg [WIDTH-1:0] memory[Depth];
  reg [WIDTH-1:0] dout_a;
  reg [WIDTH-1:0] dout_b;

  assign A_DOUT = dout_a;
  assign B_DOUT = dout_b;

  // Port A
  always @(posedge A_CLK) begin
`ifndef VERILATOR
    if (A_BIST_EN !== 1'b0 || A_MEN === 1'bx ||
        (A_MEN === 1'b1 && ^{A_WEN, A_REN, A_ADDR} === 1'bx)) begin
      dout_a <= {WIDTH{1'bx}};
      if (A_MEN !== 1'b0 && A_WEN !== 1'b0) begin
        if (^A_ADDR === 1'bx) begin
          for (int word = 0; word < Depth; word++) memory[word] <= {WIDTH{1'bx}};
        end else begin
          memory[A_ADDR] <= {WIDTH{1'bx}};
        end
      end
    end else
`endif
    if (A_MEN) begin
      if (A_WEN) begin
        memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
        if (A_REN) dout_a <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end else if (A_REN) begin
        dout_a <= memory[A_ADDR];
      end
    end
  end

  // Port B
  always @(posedge B_CLK) begin
`ifndef VERILATOR
    if (B_BIST_EN !== 1'b0 || B_MEN === 1'bx ||
        (B_MEN === 1'b1 && ^{B_WEN, B_REN, B_ADDR} === 1'bx)) begin
      dout_b <= {WIDTH{1'bx}};
      if (B_MEN !== 1'b0 && B_WEN !== 1'b0) begin
        if (^B_ADDR === 1'bx) begin
          for (int word = 0; word < Depth; word++) memory[word] <= {WIDTH{1'bx}};
        end else begin
          memory[B_ADDR] <= {WIDTH{1'bx}};
        end
      end
    end else
`endif
    if (B_MEN) begin
      if (B_WEN) begin
        memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
        if (B_REN) dout_b <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      end else if (B_REN) begin
        dout_b <= memory[B_ADDR];
      end
    end
  end

endmodule

// ==========================================================================
// Macros by library name
// ==========================================================================

`define JSN_GLS_SRAM_1P(NAME, ADDR, DATA) \
module NAME ( \
    input  wire              A_CLK, \
    input  wire              A_MEN, \
    input  wire              A_WEN, \
    input  wire              A_REN, \
    input  wire [ADDR - 1:0] A_ADDR, \
    input  wire [DATA - 1:0] A_DIN, \
    input  wire              A_DLY, \
    output wire [DATA - 1:0] A_DOUT, \
    input  wire [DATA - 1:0] A_BM, \
    input  wire              A_BIST_CLK, \
    input  wire              A_BIST_EN, \
    input  wire              A_BIST_MEN, \
    input  wire              A_BIST_WEN, \
    input  wire              A_BIST_REN, \
    input  wire [ADDR - 1:0] A_BIST_ADDR, \
    input  wire [DATA - 1:0] A_BIST_DIN, \
    input  wire [DATA - 1:0] A_BIST_BM \
); \
  jsn_gls_sram_1p #( \
      .ADDR_WIDTH(ADDR), \
      .WIDTH     (DATA) \
  ) u_sram ( \
      .A_CLK      (A_CLK), \
      .A_MEN      (A_MEN), \
      .A_WEN      (A_WEN), \
      .A_REN      (A_REN), \
      .A_ADDR     (A_ADDR), \
      .A_DIN      (A_DIN), \
      .A_DLY      (A_DLY), \
      .A_DOUT     (A_DOUT), \
      .A_BM       (A_BM), \
      .A_BIST_CLK (A_BIST_CLK), \
      .A_BIST_EN  (A_BIST_EN), \
      .A_BIST_MEN (A_BIST_MEN), \
      .A_BIST_WEN (A_BIST_WEN), \
      .A_BIST_REN (A_BIST_REN), \
      .A_BIST_ADDR(A_BIST_ADDR), \
      .A_BIST_DIN (A_BIST_DIN), \
      .A_BIST_BM  (A_BIST_BM) \
  ); \
endmodule

`define JSN_GLS_SRAM_2P(NAME, ADDR, DATA) \
module NAME ( \
    input  wire              A_CLK, \
    input  wire              A_MEN, \
    input  wire              A_WEN, \
    input  wire              A_REN, \
    input  wire [ADDR - 1:0] A_ADDR, \
    input  wire [DATA - 1:0] A_DIN, \
    input  wire              A_DLY, \
    output wire [DATA - 1:0] A_DOUT, \
    input  wire [DATA - 1:0] A_BM, \
    input  wire              A_BIST_CLK, \
    input  wire              A_BIST_EN, \
    input  wire              A_BIST_MEN, \
    input  wire              A_BIST_WEN, \
    input  wire              A_BIST_REN, \
    input  wire [ADDR - 1:0] A_BIST_ADDR, \
    input  wire [DATA - 1:0] A_BIST_DIN, \
    input  wire [DATA - 1:0] A_BIST_BM, \
    input  wire              B_CLK, \
    input  wire              B_MEN, \
    input  wire              B_WEN, \
    input  wire              B_REN, \
    input  wire [ADDR - 1:0] B_ADDR, \
    input  wire [DATA - 1:0] B_DIN, \
    input  wire              B_DLY, \
    output wire [DATA - 1:0] B_DOUT, \
    input  wire [DATA - 1:0] B_BM, \
    input  wire              B_BIST_CLK, \
    input  wire              B_BIST_EN, \
    input  wire              B_BIST_MEN, \
    input  wire              B_BIST_WEN, \
    input  wire              B_BIST_REN, \
    input  wire [ADDR - 1:0] B_BIST_ADDR, \
    input  wire [DATA - 1:0] B_BIST_DIN, \
    input  wire [DATA - 1:0] B_BIST_BM \
); \
  jsn_gls_sram_2p #( \
      .ADDR_WIDTH(ADDR), \
      .WIDTH     (DATA) \
  ) u_sram ( \
      .A_CLK      (A_CLK), \
      .A_MEN      (A_MEN), \
      .A_WEN      (A_WEN), \
      .A_REN      (A_REN), \
      .A_ADDR     (A_ADDR), \
      .A_DIN      (A_DIN), \
      .A_DLY      (A_DLY), \
      .A_DOUT     (A_DOUT), \
      .A_BM       (A_BM), \
      .A_BIST_CLK (A_BIST_CLK), \
      .A_BIST_EN  (A_BIST_EN), \
      .A_BIST_MEN (A_BIST_MEN), \
      .A_BIST_WEN (A_BIST_WEN), \
      .A_BIST_REN (A_BIST_REN), \
      .A_BIST_ADDR(A_BIST_ADDR), \
      .A_BIST_DIN (A_BIST_DIN), \
      .A_BIST_BM  (A_BIST_BM), \
      .B_CLK      (B_CLK), \
      .B_MEN      (B_MEN), \
      .B_WEN      (B_WEN), \
      .B_REN      (B_REN), \
      .B_ADDR     (B_ADDR), \
      .B_DIN      (B_DIN), \
      .B_DLY      (B_DLY), \
      .B_DOUT     (B_DOUT), \
      .B_BM       (B_BM), \
      .B_BIST_CLK (B_BIST_CLK), \
      .B_BIST_EN  (B_BIST_EN), \
      .B_BIST_MEN (B_BIST_MEN), \
      .B_BIST_WEN (B_BIST_WEN), \
      .B_BIST_REN (B_BIST_REN), \
      .B_BIST_ADDR(B_BIST_ADDR), \
      .B_BIST_DIN (B_BIST_DIN), \
      .B_BIST_BM  (B_BIST_BM) \
  ); \
endmodule

// Shapes with a bit mask, as the RAM wrappers pick them
//                name                              address  data
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist,          6,   64)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_256x8_c3_bm_bist,          8,    8)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist,         8,   16)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist,         8,   32)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist,         8,   48)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist,         8,   64)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_512x8_c3_bm_bist,          9,    8)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist,         9,   16)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist,         9,   32)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist,         9,   64)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist,        10,    8)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist,       10,   16)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist,       10,   32)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist,       10,   64)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist,       11,   64)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_4096x8_c3_bm_bist,        12,    8)
`JSN_GLS_SRAM_1P(RM_IHPSG13_1P_4096x16_c3_bm_bist,       12,   16)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_256x8_c2_bm_bist,          8,    8)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_256x16_c2_bm_bist,         8,   16)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_256x32_c2_bm_bist,         8,   32)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_512x8_c2_bm_bist,          9,    8)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_512x16_c2_bm_bist,         9,   16)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_512x32_c2_bm_bist,         9,   32)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist,       10,   16)
`JSN_GLS_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist,       10,   32)

`undef JSN_GLS_SRAM_1P
`undef JSN_GLS_SRAM_2P

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
