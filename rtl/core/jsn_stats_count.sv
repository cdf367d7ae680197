// ==========================================================================
// jsn_stats_count.sv : counter RAM of one event source
// ==========================================================================

module jsn_stats_count
  import jsn_pkg::*;
#(
    parameter  int Words     = 128,
    parameter  int AmountW   = StatAmountW,
    localparam int AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 add_valid_i,
    input  logic [AddrWidth-1:0] add_addr_i,
    input  logic [  AmountW-1:0] add_amount_i,
    input  logic                 read_valid_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    StatW-1:0] read_count_o,
    output logic                 spill_valid_o,
    output logic [AddrWidth-1:0] spill_addr_o,
    output logic [  AmountW-1:0] spill_amount_o,
    output logic                 busy_o
);

  // ========================================================================
  // Issue, reads first
  // ========================================================================

  logic [    Words-1:0] word_valid_q;
  logic                 issue_valid;
  logic                 issue_write;
  logic [AddrWidth-1:0] issue_addr;
  logic                 forward;
  logic                 stored;
  logic                 ram_rd_en;

  logic                 s1_valid_q;
  logic                 s1_write_q;
  logic                 s1_forward_q;
  logic                 s1_stored_q;
  logic [AddrWidth-1:0] s1_addr_q;
  logic [  AmountW-1:0] s1_amount_q;

  // A count that meets a read of this RAM leaves on the spill port instead
  assign issue_write    = add_valid_i && !read_valid_i;
  assign issue_valid    = read_valid_i || issue_write;
  assign issue_addr     = read_valid_i ? read_addr_i : add_addr_i;
  assign spill_valid_o  = add_valid_i && read_valid_i;
  assign spill_addr_o   = add_addr_i;
  assign spill_amount_o = add_amount_i;

  // The RAM cannot read the word written in the same cycle, so an operation
  // right behind a write of its word takes the written value instead
  assign forward        = s1_valid_q && s1_write_q && (s1_addr_q == issue_addr);
  assign stored         = word_valid_q[issue_addr] && !forward;
  assign ram_rd_en      = issue_valid && stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_write_q   <= 1'b0;
      s1_forward_q <= 1'b0;
      s1_stored_q  <= 1'b0;
    end else begin
      s1_valid_q   <= issue_valid;
      s1_write_q   <= issue_write;
      s1_forward_q <= issue_valid && forward;
      s1_stored_q  <= issue_valid && stored;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s1_addr_q   <= issue_addr;
      s1_amount_q <= issue_write ? add_amount_i : '0;
    end
  end

  // ========================================================================
  // Update and write
  // ========================================================================

  logic [StatW-1:0] ram_rd_data;
  logic [StatW-1:0] old_count;
  logic [StatW-1:0] new_count;
  logic [StatW-1:0] last_count_q;
  logic             ram_wr_en;

  assign old_count    = s1_forward_q ? last_count_q : (s1_stored_q ? ram_rd_data : '0);
  assign new_count    = old_count + StatW'(s1_amount_q);
  assign ram_wr_en    = s1_valid_q && s1_write_q;
  assign read_count_o = old_count;

  always_ff @(posedge clk) begin
    if (ram_wr_en) last_count_q <= new_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= '0;
    end else if (ram_wr_en) begin
      word_valid_q[s1_addr_q] <= 1'b1;
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(StatW),
      .DEPTH(Words)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(s1_addr_q),
      .wr_mask('1),
      .wr_data(new_count),
      .rd_en  (ram_rd_en),
      .rd_addr(issue_addr),
      .rd_data(ram_rd_data)
  );

  assign busy_o = s1_valid_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_add_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid_i |-> int'(add_addr_i) < Words)
  else $error("jsn_stats_count: address %0d beyond %0d", add_addr_i, Words);

  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_i |-> int'(read_addr_i) < Words)
  else $error("jsn_stats_count: read address %0d beyond %0d", read_addr_i, Words);

  a_ram_enable_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ram_rd_en || ram_wr_en) |-> (issue_valid || busy_o))
  else $error("jsn_stats_count: RAM enabled with nothing to do");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
