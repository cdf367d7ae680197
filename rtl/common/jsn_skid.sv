// ==========================================================================
// jsn_skid.sv : full-throughput skid buffer for a valid/ready channel
// ==========================================================================

module jsn_skid #(
    parameter type T = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  s_valid_i,
    output logic  s_ready_o,
    input  T      s_data_i,
    output logic  m_valid_o,
    input  logic  m_ready_i,
    output T      m_data_o
);

  logic  out_valid_q;
  T      out_data_q;
  logic  spare_valid_q;
  T      spare_data_q;
  logic  s_take;
  logic  m_take;
  logic  out_load;

  // Ready comes from a flop, so the input side sees no logic of the output
  // side. A beat that arrives while the output waits goes to the spare.
  assign s_ready_o = !spare_valid_q;
  assign s_take    = s_valid_i && s_ready_o;
  assign m_take    = out_valid_q && m_ready_i;
  assign out_load  = !out_valid_q || m_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (out_load) out_valid_q <= spare_valid_q || s_take;
      if (out_load) spare_valid_q <= 1'b0;
      else if (s_take) spare_valid_q <= 1'b1;
    end
  end

  // Data registers load only with a beat, to keep them still when idle
  always_ff @(posedge clk) begin
    if (out_load && spare_valid_q) out_data_q <= spare_data_q;
    else if (out_load && s_take) out_data_q <= s_data_i;
    if (!out_load && s_take) spare_data_q <= s_data_i;
  end

  assign m_valid_o = out_valid_q;
  assign m_data_o  = out_data_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the properties sample the reset

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid_o && !m_ready_i |=> m_valid_o && $stable(m_data_o))
  else $error("jsn_skid: output beat changed before ready");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spare_valid_q |-> out_valid_q)
  else $error("jsn_skid: spare holds a beat with the output empty");

  a_spare_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spare_valid_q && m_ready_i |=> m_valid_o && m_data_o == $past(spare_data_q))
  else $error("jsn_skid: spare beat not sent next");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   1'b1 |=> 2'(out_valid_q) + 2'(spare_valid_q) ==
                   $past(2'(out_valid_q) + 2'(spare_valid_q) + 2'(s_take) - 2'(m_take)))
  else $error("jsn_skid: beat lost or made up");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
