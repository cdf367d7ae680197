// ==========================================================================
// jsn_formal_retx_close.sv : one unrecoverable event per closed packet
// ==========================================================================

module jsn_formal_retx_close
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter int unsigned StreamIndexW = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    unrec_valid_o,
    input logic                    unrec_ready_i,
    input event_t                  unrec_o,
    input logic [StreamIndexW-1:0] unrec_stream,
    input logic                    close_take,
    input logic                    op_passed,
    input logic [StreamIndexW-1:0] op_stream,
    input logic [        SeqW-1:0] close_seq
);

  // ========================================================================
  // Event owed a close
  // ========================================================================

  // At most one event waits for its close, so every accepted event is
  // followed, without a random pick
  logic                    accept;
  logic                    owed_q;
  logic [StreamIndexW-1:0] owed_stream_q;
  logic [            31:0] owed_number_q;

  assign accept = unrec_valid_o && unrec_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else if (accept) begin
      owed_q <= 1'b1;
    end else if (close_take) begin
      owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      owed_stream_q <= unrec_stream;
      owed_number_q <= unrec_o.number;
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // A packet is written closed only for an accepted event, of its own
  // stream and sequence number, and one event closes one packet. A close
  // whose packet the window base has already passed writes nothing.

  a_formal_close_owed :
  assert property (@(posedge clk) disable iff (!rst_n) close_take |-> owed_q)
  else $error("jsn_retx_window: packet closed without an accepted event");

  a_formal_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !owed_q)
  else $error("jsn_retx_window: second event accepted before the first closed its packet");

  a_formal_close_stream :
  assert property (@(posedge clk) disable iff (!rst_n) close_take |-> op_stream == owed_stream_q)
  else $error("jsn_retx_window: close applied to another stream than its event");

  a_formal_close_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   close_take && !op_passed |-> close_seq == owed_number_q)
  else $error("jsn_retx_window: close applied to another packet than its event");

  c_formal_close : cover property (@(posedge clk) disable iff (!rst_n) close_take && !op_passed);
  c_formal_close_passed : cover property (@(posedge clk) disable iff (!rst_n) close_take && op_passed);

endmodule

bind jsn_retx_window jsn_formal_retx_close #(
    .StreamIndexW(StreamIndexW)
) u_formal_retx_close (
    .clk          (clk),
    .rst_n        (rst_n),
    .unrec_valid_o(unrec_valid_o),
    .unrec_ready_i(unrec_ready_i),
    .unrec_o      (unrec_o),
    .unrec_stream (unrec_stream),
    .close_take   (close_take),
    .op_passed    (op_passed),
    .op_stream    (op_stream),
    .close_seq    (close_seq)
);
