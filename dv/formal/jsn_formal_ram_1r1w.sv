// ==========================================================================
// jsn_formal_ram_1r1w.sv : read engine RAM holding only address tags
// ==========================================================================

// Replaces rtl/common/jsn_ram_1r1w.sv in the dram_rd proof. The read engine's
// payload RAM feeds only the data of its output beats, and the proof compares
// bits 33:0 of each half of a beat, so only those bits are stored. Every other
// bit reads as zero. The read timing is that of the flop model.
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

  localparam int HalfWidth = WIDTH / 2;
  localparam int TagWidth  = 34;

  logic [TagWidth-1:0] low_q [DEPTH];
  logic [TagWidth-1:0] high_q[DEPTH];
  logic [TagWidth-1:0] low_mask;
  logic [TagWidth-1:0] high_mask;

  assign low_mask  = wr_mask[TagWidth-1:0];
  assign high_mask = wr_mask[HalfWidth+:TagWidth];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      low_q[wr_addr]  <= (low_q[wr_addr] & ~low_mask) | (wr_data[TagWidth-1:0] & low_mask);
      high_q[wr_addr] <= (high_q[wr_addr] & ~high_mask) | (wr_data[HalfWidth+:TagWidth] & high_mask);
    end
    if (rd_en) begin
      rd_data                      <= '0;
      rd_data[TagWidth-1:0]        <= low_q[rd_addr];
      rd_data[HalfWidth+:TagWidth] <= high_q[rd_addr];
    end
  end

endmodule
