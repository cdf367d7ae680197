// ==========================================================================
// jsn_formal_arb_top.sv : arbiter proof environment
// ==========================================================================

module jsn_formal_arb_top
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
  import jsn_formal_pkg::*;
(
    input logic               clk,
    input logic               tick,
    input logic               commit_valid,
    input logic [StreamW-1:0] commit_stream,
    input logic               ack_valid,
    input logic [StreamW-1:0] ack_stream,
    input logic               grant_valid,
    input logic [StreamW-1:0] grant_stream,
    input logic               retx_valid,
    input logic [StreamW-1:0] retx_stream,
    input logic               alloc_valid,
    input logic [StreamW-1:0] alloc_stream,
    input logic               mode_valid,
    input logic [StreamW-1:0] mode_stream,
    input logic               status_valid,
    input logic [StreamW-1:0] status_stream,
    input logic               seq_valid,
    input logic [StreamW-1:0] seq_stream,
    input logic               close_valid,
    input logic [StreamW-1:0] close_stream,
    input logic               read_free,
    input logic               active_valid,
    input logic [        1:0] active_stream,
    input logic               active
);
  localparam int unsigned Streams = JsnCfgFormal.num_streams;

  logic               rst_n;
  logic               init;
  logic               issue_valid;
  op_e                issue_op;
  logic [StreamW-1:0] issue_stream;
  logic               busy;
  logic [        2:0] stage_valid_q;
  logic [StreamW-1:0] stage_stream_q   [3];
  logic               mode_q;
  logic               status_q;
  logic               seq_q;
  logic               seq_done_q;
  logic [StreamW-1:0] mode_stream_q;
  logic [StreamW-1:0] status_stream_q;
  logic [StreamW-1:0] seq_stream_q;
  logic               ack_q;
  logic [StreamW-1:0] ack_stream_q;
  logic [        3:0] register_since_q;
  logic               register_issue;

  jsn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init (init)
  );

  // The pipeline stages hold the streams issued one, two and three cycles
  // earlier
  always_ff @(posedge clk) begin
    if (init) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], issue_valid};
    end
    stage_stream_q[0] <= issue_stream;
    stage_stream_q[1] <= stage_stream_q[0];
    stage_stream_q[2] <= stage_stream_q[1];
  end

  // Register requests are held until issued. The register unit serves one
  // APB access at a time, so a mode commit and a status read never wait
  // together, and it sends a NEXT_SEQ write only after the status read of
  // the previous one. Every other request is free.
  always_ff @(posedge clk) begin
    mode_q          <= !init && mode_valid && !(issue_valid && issue_op == OpMode);
    status_q        <= !init && status_valid && !(issue_valid && issue_op == OpStatus);
    seq_q           <= !init && seq_valid && !(issue_valid && issue_op == OpSeq);
    mode_stream_q   <= mode_stream;
    status_stream_q <= status_stream;
    seq_stream_q    <= seq_stream;
    if (init) seq_done_q <= 1'b1;
    else if (seq_valid && issue_valid && issue_op == OpSeq) seq_done_q <= 1'b0;
    else if (status_valid && issue_valid && issue_op == OpStatus) seq_done_q <= 1'b1;
  end

  // ACK points are held until issued, as the retransmit scheduler's
  // output register holds them
  always_ff @(posedge clk) begin
    ack_q        <= !init && ack_valid && !(issue_valid && issue_op == OpAck);
    ack_stream_q <= ack_stream;
  end

  always_comb begin
    if (!init && ack_q) assume (ack_valid && ack_stream == ack_stream_q);
  end

  // A mode commit or status read comes RegisterGap cycles or more after the
  // issue of the one before, as one APB access at a time allows
  assign register_issue = issue_valid && (issue_op inside {OpMode, OpStatus});

  always_ff @(posedge clk) begin
    if (init) register_since_q <= 4'(RegisterGap);
    else if (register_issue) register_since_q <= 4'd1;
    else if (register_since_q != 4'(RegisterGap)) register_since_q <= register_since_q + 4'd1;
  end

  always_comb begin
    if (!init) begin
      if (!mode_q && mode_valid) assume (register_since_q == 4'(RegisterGap));
      if (!status_q && status_valid) assume (register_since_q == 4'(RegisterGap));
    end
  end

  always_comb begin
    if (init) begin
      assume (!mode_valid && !status_valid && !seq_valid);
    end else begin
      if (mode_q) assume (mode_valid && mode_stream == mode_stream_q);
      if (status_q) assume (status_valid && status_stream == status_stream_q);
      if (seq_q) assume (seq_valid && seq_stream == seq_stream_q);
      if (!seq_q && seq_valid) assume (seq_done_q);
      assume (!(mode_valid && status_valid));
      assume (32'(commit_stream) < Streams && 32'(ack_stream) < Streams);
      assume (32'(grant_stream) < Streams && 32'(retx_stream) < Streams);
      assume (32'(alloc_stream) < Streams && 32'(mode_stream) < Streams);
      assume (32'(status_stream) < Streams && 32'(seq_stream) < Streams);
      assume (32'(close_stream) < Streams);
    end
  end

  jsn_bufmgr_arb #(
      .NUM_STREAMS(Streams)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick_i         (tick),
      .commit_valid_i (commit_valid),
      .commit_stream_i(commit_stream),
      .ack_valid_i    (ack_valid),
      .ack_stream_i   (ack_stream),
      .grant_valid_i  (grant_valid),
      .grant_stream_i (grant_stream),
      .retx_valid_i   (retx_valid),
      .retx_stream_i  (retx_stream),
      .alloc_valid_i  (alloc_valid),
      .alloc_stream_i (alloc_stream),
      .mode_valid_i   (mode_valid),
      .mode_stream_i  (mode_stream),
      .status_valid_i (status_valid),
      .status_stream_i(status_stream),
      .seq_valid_i    (seq_valid),
      .seq_stream_i   (seq_stream),
      .close_valid_i  (close_valid),
      .close_stream_i (close_stream),
      .read_free_i    (read_free),
      .stage1_valid_i (stage_valid_q[0]),
      .stage1_stream_i(stage_stream_q[0]),
      .stage2_valid_i (stage_valid_q[1]),
      .stage2_stream_i(stage_stream_q[1]),
      .stage3_valid_i (stage_valid_q[2]),
      .stage3_stream_i(stage_stream_q[2]),
      .active_valid_i (active_valid),
      .active_stream_i(active_stream),
      .active_i       (active),
      .issue_valid_o  (issue_valid),
      .issue_op_o     (issue_op),
      .issue_stream_o (issue_stream),
      .busy_o         (busy)
  );
endmodule
