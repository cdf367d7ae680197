// ==========================================================================
// jsn_skid.sv : full-throughput skid buffer for a valid/ready channel
// ==========================================================================

module jsn_skid #(
    parameter type T           = logic,
    // Empty buffer passes the input beat to the output in the same cycle
    parameter bit  FallThrough = 1'b0,
    // Free entry loads in every cycle, beat or not
    parameter bit  LoadIdle    = 1'b0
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

  // Two entries in a ring. s_ready_o comes from a flop, and m_ready_i reaches
  // only the pointers and the level. With LoadIdle set, so does s_valid_i.
  logic [1:0] level_q;
  logic       full_q;
  logic       empty_q;
  logic       write_q;
  logic       read_q;
  T           entry_q [2];

  logic       s_take;
  logic       pass;
  logic       store;
  logic       drain;
  logic [1:0] level_next;

  assign s_ready_o = !full_q;
  assign s_take    = s_valid_i && !full_q;

  // A beat passes straight through only into an empty buffer that is read
  assign pass  = FallThrough && empty_q && m_ready_i;
  assign store = s_take && !pass;
  assign drain = !empty_q && m_ready_i;

  assign level_next = level_q + 2'(store) - 2'(drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      level_q <= level_next;
      full_q  <= level_next == 2'd2;
      empty_q <= level_next == 2'd0;
      write_q <= write_q ^ store;
      read_q  <= read_q ^ drain;
    end
  end

  // Entry at the write pointer is free whenever the buffer is not full
  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (!full_q && (write_q == 1'(index)) && (LoadIdle || s_valid_i)) begin
        entry_q[index] <= s_data_i;
      end
    end
  end

  // Output
  if (FallThrough) begin : g_through
    assign m_valid_o = !empty_q || s_valid_i;
    assign m_data_o  = empty_q ? s_data_i : entry_q[read_q];
  end else begin : g_registered
    assign m_valid_o = !empty_q;
    assign m_data_o  = entry_q[read_q];
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the properties sample the reset

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid_o && !m_ready_i |=> m_valid_o && $stable(m_data_o))
  else $error("jsn_skid: output beat changed before ready");

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level_q <= 2'd2 && full_q == (level_q == 2'd2) && empty_q == (level_q == 2'd0))
  else $error("jsn_skid: level %0d and flags disagree", level_q);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level_q[0] == (write_q ^ read_q))
  else $error("jsn_skid: pointers do not match the level");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
