// ==========================================================================
// jsn_formal_arb.sv : register requests of the buffer manager issue in time
// ==========================================================================

module jsn_formal_arb
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mode_valid_i,
    input logic status_valid_i,
    input logic seq_valid_i,
    input logic ack_valid_i,
    input logic issue_valid_o,
    input op_e  issue_op_o
);

  localparam int unsigned WaitW = 6;

  logic [WaitW-1:0] mode_wait_q;
  logic [WaitW-1:0] status_wait_q;
  logic [WaitW-1:0] seq_wait_q;
  logic             mode_issue;
  logic             status_issue;
  logic             seq_issue;
  logic [WaitW-1:0] ack_wait_q;
  logic             ack_issue;

  assign mode_issue   = issue_valid_o && (issue_op_o == OpMode);
  assign status_issue = issue_valid_o && (issue_op_o == OpStatus);
  assign seq_issue    = issue_valid_o && (issue_op_o == OpSeq);
  assign ack_issue    = issue_valid_o && (issue_op_o == OpAck);

  // Cycles a request has waited without being issued, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wait_q   <= '0;
      status_wait_q <= '0;
      seq_wait_q    <= '0;
      ack_wait_q    <= '0;
    end else begin
      mode_wait_q   <= (mode_valid_i && !mode_issue) ?
          ((mode_wait_q == '1) ? mode_wait_q : mode_wait_q + 1'b1) : '0;
      status_wait_q <= (status_valid_i && !status_issue) ?
          ((status_wait_q == '1) ? status_wait_q : status_wait_q + 1'b1) : '0;
      seq_wait_q    <= (seq_valid_i && !seq_issue) ?
          ((seq_wait_q == '1) ? seq_wait_q : seq_wait_q + 1'b1) : '0;
      ack_wait_q    <= (ack_valid_i && !ack_issue) ?
          ((ack_wait_q == '1) ? ack_wait_q : ack_wait_q + 1'b1) : '0;
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // A mode commit, status read or NEXT_SEQ write is issued within 32
  // cycles of its request under any other traffic

`ifdef FORMAL
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (rst_n && !init) begin
      p_mode_wait : assert (mode_wait_q < WaitW'(RegisterWait));
      p_status_wait : assert (status_wait_q < WaitW'(RegisterWait));
      p_seq_wait : assert (seq_wait_q < WaitW'(RegisterWait));
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      p_ack_wait : assert (ack_wait_q < WaitW'(AckWait));
      c_ack_late : cover (ack_issue && (ack_wait_q > WaitW'(PromoteWait + 4)));
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      c_mode_late : cover (mode_issue && (mode_wait_q > WaitW'(8)));
      c_status_late : cover (status_issue && (status_wait_q > WaitW'(8)));
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_mode_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mode_valid_i && !mode_issue |-> mode_wait_q < WaitW'(RegisterWait - 1))
  else $error("jsn_formal_arb: mode commit waited %0d cycles", RegisterWait);

  a_formal_status_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_valid_i && !status_issue |-> status_wait_q < WaitW'(RegisterWait - 1))
  else $error("jsn_formal_arb: status read waited %0d cycles", RegisterWait);

  a_formal_seq_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_valid_i && !seq_issue |-> seq_wait_q < WaitW'(RegisterWait - 1))
  else $error("jsn_formal_arb: NEXT_SEQ write waited %0d cycles", RegisterWait);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_bufmgr_arb jsn_formal_arb u_formal_arb (
    .clk           (clk),
    .rst_n         (rst_n),
    .mode_valid_i  (mode_valid_i),
    .status_valid_i(status_valid_i),
    .seq_valid_i   (seq_valid_i),
    .ack_valid_i   (ack_valid_i),
    .issue_valid_o (issue_valid_o),
    .issue_op_o    (issue_op_o)
);
