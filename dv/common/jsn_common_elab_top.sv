// ==========================================================================
// jsn_common_elab_top.sv : macro-mapped shapes for the Yosys elaboration check
// ==========================================================================

module jsn_common_elab_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         test_en_i,
    input  logic         enable,
    input  logic         write,
    input  logic [ 11:0] address,
    input  logic [511:0] data,
    output logic [511:0] sp_wide_rdata,
    output logic [ 63:0] sp_deep_rdata,
    output logic [ 31:0] sp_rows_rdata,
    output logic [ 71:0] sp_padded_rdata,
    output logic [ 15:0] sp_flop_rdata,
    output logic [511:0] dual_wide_rdata,
    output logic [ 39:0] dual_tiled_rdata,
    output logic         fifo_in_ready,
    output logic         fifo_out_valid,
    output logic [ 39:0] fifo_out_data,
    output logic [  8:0] fifo_level,
    output logic         gated_clk,
    output logic         sync_rst_n
);

  // ========================================================================
  // Single-port shapes
  // ========================================================================

  jsn_ram_sp #(
      .WIDTH(512),
      .DEPTH(128)
  ) u_sp_wide (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (address[6:0]),
      .wmask(data),
      .wdata(data),
      .rdata(sp_wide_rdata)
  );

  jsn_ram_sp #(
      .WIDTH(64),
      .DEPTH(2048)
  ) u_sp_deep (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (address[10:0]),
      .wmask(data[63:0]),
      .wdata(data[127:64]),
      .rdata(sp_deep_rdata)
  );

  jsn_ram_sp #(
      .WIDTH(32),
      .DEPTH(1536)
  ) u_sp_rows (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (address[10:0]),
      .wmask(data[31:0]),
      .wdata(data[63:32]),
      .rdata(sp_rows_rdata)
  );

  jsn_ram_sp #(
      .WIDTH(72),
      .DEPTH(100)
  ) u_sp_padded (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (address[6:0]),
      .wmask(data[71:0]),
      .wdata(data[143:72]),
      .rdata(sp_padded_rdata)
  );

  jsn_ram_sp #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_sp_flop (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (address[5:0]),
      .wmask(data[15:0]),
      .wdata(data[31:16]),
      .rdata(sp_flop_rdata)
  );

  // ========================================================================
  // Two-port shapes
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(512),
      .DEPTH(128)
  ) u_dual_wide (
      .clk    (clk),
      .wr_en  (enable && write),
      .wr_addr(address[6:0]),
      .wr_mask(data),
      .wr_data(data),
      .rd_en  (enable && !write),
      .rd_addr(address[11:5]),
      .rd_data(dual_wide_rdata)
  );

  jsn_ram_1r1w #(
      .WIDTH(40),
      .DEPTH(1100)
  ) u_dual_tiled (
      .clk    (clk),
      .wr_en  (enable && write),
      .wr_addr(address[10:0]),
      .wr_mask(data[39:0]),
      .wr_data(data[79:40]),
      .rd_en  (enable && !write),
      .rd_addr(address[11:1]),
      .rd_data(dual_tiled_rdata)
  );

  // ========================================================================
  // FIFO on macros, clock gate and reset synchronizer
  // ========================================================================

  jsn_fifo_ram #(
      .T    (logic [39:0]),
      .DEPTH(256)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enable),
      .in_ready (fifo_in_ready),
      .in_data  (data[39:0]),
      .out_valid(fifo_out_valid),
      .out_ready(write),
      .out_data (fifo_out_data),
      .level    (fifo_level)
  );

  jsn_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (enable),
      .test_en_i(test_en_i),
      .clk_o    (gated_clk)
  );

  jsn_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en_i(test_en_i),
      .rst_n_o  (sync_rst_n)
  );

endmodule
