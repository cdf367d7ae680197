// ==========================================================================
// jsn_ram_sp.sv : single-port RAM wrapper with bit write mask
// ==========================================================================

module jsn_ram_sp #(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 256,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wmask,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

`ifdef JSN_SRAM_MACROS
  localparam int MacroThreshold = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH) > MacroThreshold;

  // ========================================================================
  // Macro shapes
  // ========================================================================

  // The 8192x32 macro is left out because it has no bit mask.
  typedef struct packed {
    int width;
    int depth;
    int area;
  } shape_t;

  localparam int ShapeCount = 17;

  // Area in um2 from the macro datasheets
  // verilog_format: off
  function automatic shape_t shape(input int index);
    case (index)
      //              width  depth    area
      0:       return '{64,    64,   50489};
      1:       return '{8,    256,   17547};
      2:       return '{16,   256,   28127};
      3:       return '{32,   256,   49489};
      4:       return '{48,   256,   70850};
      5:       return '{64,   256,   93181};
      6:       return '{8,    512,   26138};
      7:       return '{16,   512,   45309};
      8:       return '{32,   512,   79720};
      9:       return '{64,   512,  150102};
      10:      return '{8,   1024,   49419};
      11:      return '{16,  1024,   79674};
      12:      return '{32,  1024,  140183};
      13:      return '{64,  1024,  263946};
      14:      return '{64,  2048,  491634};
      15:      return '{8,   4096,  146413};
      default: return '{16,  4096,  257609};
    endcase
  endfunction
  // verilog_format: on

  function automatic longint tiled_area(input int index);
    shape_t candidate;
    int     columns;
    int     rows;
    candidate = shape(index);
    columns   = (WIDTH + candidate.width - 1) / candidate.width;
    rows      = (DEPTH + candidate.depth - 1) / candidate.depth;
    return longint'(columns) * longint'(rows) * longint'(candidate.area);
  endfunction

  // Smallest total macro area
  function automatic int best_shape();
    int best;
    best = 0;
    for (int index = 1; index < ShapeCount; index++) begin
      if (tiled_area(index) < tiled_area(best)) best = index;
    end
    return best;
  endfunction

  localparam int Shape = best_shape();
  localparam int MacroWidth = shape(Shape).width;
  localparam int MacroDepth = shape(Shape).depth;
  localparam int MacroAddrWidth = $clog2(MacroDepth);
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int PaddedWidth = Columns * MacroWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef JSN_SRAM_MACROS

    // ======================================================================
    // Tiles
    // ======================================================================

    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] padded_wmask;
    logic [   RowWidth-1:0] row_select;
    logic [   RowWidth-1:0] row_read;
    logic [PaddedWidth-1:0] row_rdata    [Rows];

    assign padded_wdata = PaddedWidth'(wdata);
    assign padded_wmask = PaddedWidth'(wmask);

    if (Rows > 1) begin : g_row_select
      assign row_select = RowWidth'(addr >> MacroAddrWidth);

      // Output row follows the last read only, so rdata holds across writes
      always_ff @(posedge clk) begin
        if (en && !we) row_read <= row_select;
      end
    end else begin : g_single_row
      assign row_select = '0;
      assign row_read   = '0;
    end

    assign rdata = row_rdata[row_read][WIDTH-1:0];

    // Macro pins, one instance per tile
    `define JSN_RAM_SP_MACRO(CELL) \
    CELL u_macro ( \
        .A_CLK      (clk), \
        .A_MEN      (macro_enable), \
        .A_WEN      (we), \
        .A_REN      (!we), \
        .A_ADDR     (macro_addr), \
        .A_DIN      (macro_wdata), \
        .A_DLY      (1'b1), \
        .A_DOUT     (macro_rdata), \
        .A_BM       (macro_wmask), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddrWidth{1'b0}}), \
        .A_BIST_DIN ({MacroWidth{1'b0}}), \
        .A_BIST_BM  ({MacroWidth{1'b0}}) \
    );

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic                      macro_enable;
        logic [MacroAddrWidth-1:0] macro_addr;
        logic [    MacroWidth-1:0] macro_wdata;
        logic [    MacroWidth-1:0] macro_wmask;
        logic [    MacroWidth-1:0] macro_rdata;

        assign macro_wdata = padded_wdata[column*MacroWidth+:MacroWidth];
        assign macro_wmask = padded_wmask[column*MacroWidth+:MacroWidth];
        assign macro_addr = MacroAddrWidth'(addr);

        // A write leaves a column idle when its mask slice is empty
        assign macro_enable = en && (row_select == RowWidth'(row)) && (!we || (|macro_wmask));

        assign row_rdata[row][column*MacroWidth+:MacroWidth] = macro_rdata;

        case (Shape)
          0: begin : g_64x64
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end
          1: begin : g_256x8
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
          end
          2: begin : g_256x16
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end
          3: begin : g_256x32
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end
          4: begin : g_256x48
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
          end
          5: begin : g_256x64
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end
          6: begin : g_512x8
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
          end
          7: begin : g_512x16
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end
          8: begin : g_512x32
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end
          9: begin : g_512x64
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end
          10: begin : g_1024x8
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          end
          11: begin : g_1024x16
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end
          12: begin : g_1024x32
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end
          13: begin : g_1024x64
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end
          14: begin : g_2048x64
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
          end
          15: begin : g_4096x8
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
          end
          default:
          begin : g_4096x16
            `JSN_RAM_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
          end
        endcase
      end
    end

    `undef JSN_RAM_SP_MACRO
`endif
  end else begin : g_flop

    // ======================================================================
    // Flop array and simulation model
    // ======================================================================

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask[bit_index]) memory[addr][bit_index] <= wdata[bit_index];
        end
      end
      if (en && !we) rdata <= memory[addr];
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (int'(addr) < DEPTH))
  else $error("jsn_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
`endif

endmodule
