// ==========================================================================
// jsn_formal_report_fifo_top.sv : report FIFO proof environment
// ==========================================================================

module jsn_formal_report_fifo_top
  import jsn_pkg::*;
  import jsn_formal_pkg::*;
(
    input logic       clk,
    input logic [1:0] in_valid,
    input logic [3:0] in_data [2],
    input logic       out_ready,
    input logic [15:0] free_seq,
    input logic [31:0] free_const
);
  localparam jsn_cfg_t Cfg = JsnCfgFormal;
  typedef logic [3:0] small_report_t;

  logic          rst_n;
  logic          init;
  logic          out_valid;
  small_report_t out_data;
  count_pulse_t  count;
  logic          active;
  logic [1:0]    in_valid_q [3];

  jsn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init (init)
  );

  // A parser sends a report at most every four cycles, and not in the
  // first cycle after reset because a report takes more than one beat.
  // Reset low in the first cycle marks it.
  always_ff @(posedge clk) begin
    in_valid_q[0] <= init ? 2'b11 : in_valid;
    in_valid_q[1] <= init ? 2'b00 : in_valid_q[0];
    in_valid_q[2] <= init ? 2'b00 : in_valid_q[1];
  end

  always_comb begin
    if (!init) assume ((in_valid & (in_valid_q[0] | in_valid_q[1] | in_valid_q[2])) == '0);
    if (init) assume (in_valid == '0);
  end

  jsn_formal_free u_free (
      .clk      (clk),
      .init     (init),
      .seq_i    (free_seq),
      .const_i  (free_const),
      .any_seq  (),
      .any_const()
  );

  jsn_report_fifo #(
      .Cfg     (Cfg),
      .report_t(small_report_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .count_o    (count),
      .active_o   (active)
  );
endmodule
