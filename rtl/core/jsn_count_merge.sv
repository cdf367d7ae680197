// ==========================================================================
// jsn_count_merge.sv : merge two ports' counter pulses without loss
// ==========================================================================

module jsn_count_merge
  import jsn_pkg::*;
#(
    parameter type count_t = jsn_pkg::count_pulse_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  count_t port0_i,
    input  count_t port1_i,
    output count_t merged_o
);

  count_t pending_q;

  // A pulse of both ports in one cycle sends one now and one in the next
  // cycle. Each port pulses a counter at most once per frame, so one pending
  // pulse per counter is enough.
  assign merged_o = port0_i | port1_i | pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (port0_i & port1_i) | (pending_q & (port0_i | port1_i));
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_no_third_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q & port0_i & port1_i) == '0)
  else $error("jsn_count_merge: three pulses of one counter within two cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
