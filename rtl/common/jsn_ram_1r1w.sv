// ==========================================================================
// jsn_ram_1r1w.sv : RAM wrapper with one write and one read port
// ==========================================================================

// A read of the address written in the same cycle returns the old data in
// the flop array. The two-port macros have no collision handling and leave
// the result undefined, so callers must not issue one (a_no_collision).
module jsn_ram_1r1w #(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 256,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_mask,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

`ifdef JSN_SRAM_MACROS
  localparam int MacroThreshold = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH) > MacroThreshold;

  // ========================================================================
  // Macro shapes
  // ========================================================================

  // The 64x22 and 64x32 macros are left out because they have no bit mask.
  typedef struct packed {
    int width;
    int depth;
    int area;
  } shape_t;

  localparam int ShapeCount = 8;

  // Area in um2 from the macro datasheets
  // verilog_format: off
  function automatic shape_t shape(input int index);
    case (index)
      //              width  depth    area
      0:       return '{8,    256,   38148};
      1:       return '{16,   256,   57521};
      2:       return '{32,   256,   96267};
      3:       return '{8,    512,   57397};
      4:       return '{16,   512,   88482};
      5:       return '{32,   512,  150650};
      6:       return '{16,  1024,  155154};
      default: return '{32,  1024,  264167};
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

    logic [PaddedWidth-1:0] padded_wr_data;
    logic [PaddedWidth-1:0] padded_wr_mask;
    logic [   RowWidth-1:0] wr_row;
    logic [   RowWidth-1:0] rd_row;
    logic [   RowWidth-1:0] rd_row_last;
    logic [PaddedWidth-1:0] row_rd_data   [Rows];

    assign padded_wr_data = PaddedWidth'(wr_data);
    assign padded_wr_mask = PaddedWidth'(wr_mask);

    if (Rows > 1) begin : g_row_select
      assign wr_row = RowWidth'(wr_addr >> MacroAddrWidth);
      assign rd_row = RowWidth'(rd_addr >> MacroAddrWidth);

      always_ff @(posedge clk) begin
        if (rd_en) rd_row_last <= rd_row;
      end
    end else begin : g_single_row
      assign wr_row      = '0;
      assign rd_row      = '0;
      assign rd_row_last = '0;
    end

    assign rd_data = row_rd_data[rd_row_last][WIDTH-1:0];

    // Port A writes and port B reads
    `define JSN_RAM_1R1W_MACRO(CELL) \
    CELL u_macro ( \
        .A_CLK      (clk), \
        .A_MEN      (write_enable), \
        .A_WEN      (1'b1), \
        .A_REN      (1'b0), \
        .A_ADDR     (macro_wr_addr), \
        .A_DIN      (macro_wr_data), \
        .A_DLY      (1'b1), \
        .A_DOUT     (unused_wr_dout), \
        .A_BM       (macro_wr_mask), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddrWidth{1'b0}}), \
        .A_BIST_DIN ({MacroWidth{1'b0}}), \
        .A_BIST_BM  ({MacroWidth{1'b0}}), \
        .B_CLK      (clk), \
        .B_MEN      (read_enable), \
        .B_WEN      (1'b0), \
        .B_REN      (1'b1), \
        .B_ADDR     (macro_rd_addr), \
        .B_DIN      ({MacroWidth{1'b0}}), \
        .B_DLY      (1'b1), \
        .B_DOUT     (macro_rd_data), \
        .B_BM       ({MacroWidth{1'b0}}), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR({MacroAddrWidth{1'b0}}), \
        .B_BIST_DIN ({MacroWidth{1'b0}}), \
        .B_BIST_BM  ({MacroWidth{1'b0}}) \
    );

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic                      write_enable;
        logic                      read_enable;
        logic [MacroAddrWidth-1:0] macro_wr_addr;
        logic [MacroAddrWidth-1:0] macro_rd_addr;
        logic [    MacroWidth-1:0] macro_wr_data;
        logic [    MacroWidth-1:0] macro_wr_mask;
        logic [    MacroWidth-1:0] macro_rd_data;
        logic [    MacroWidth-1:0] unused_wr_dout;

        assign macro_wr_data = padded_wr_data[column*MacroWidth+:MacroWidth];
        assign macro_wr_mask = padded_wr_mask[column*MacroWidth+:MacroWidth];
        assign macro_wr_addr = MacroAddrWidth'(wr_addr);
        assign macro_rd_addr = MacroAddrWidth'(rd_addr);

        // A write leaves a column idle when its mask slice is empty
        assign write_enable = wr_en && (wr_row == RowWidth'(row)) && (|macro_wr_mask);
        assign read_enable = rd_en && (rd_row == RowWidth'(row));

        assign row_rd_data[row][column*MacroWidth+:MacroWidth] = macro_rd_data;

        case (Shape)
          0: begin : g_256x8
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
          end
          1: begin : g_256x16
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
          2: begin : g_256x32
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end
          3: begin : g_512x8
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end
          4: begin : g_512x16
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end
          5: begin : g_512x32
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end
          6: begin : g_1024x16
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end
          default:
          begin : g_1024x32
            `JSN_RAM_1R1W_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end
        endcase
      end
    end

    `undef JSN_RAM_1R1W_MACRO
`endif
  end else begin : g_flop

    // ======================================================================
    // Flop array and simulation model
    // ======================================================================

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wr_mask[bit_index]) memory[wr_addr][bit_index] <= wr_data[bit_index];
        end
      end
      if (rd_en) rd_data <= memory[rd_addr];
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("jsn_ram_1r1w: write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("jsn_ram_1r1w: read address %0d beyond depth %0d", rd_addr, DEPTH);

  // An empty write mask enables no macro column, so it is no collision
  a_no_collision :
  assert property (@(posedge clk) !(wr_en && rd_en && (|wr_mask) && (wr_addr == rd_addr)))
  else $error("jsn_ram_1r1w: read and write of address %0d in one cycle", rd_addr);
`endif

endmodule
