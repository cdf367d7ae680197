// ==========================================================================
// jsn_pacer_count.sv : sendable packet count per stream
// ==========================================================================

module jsn_pacer_count
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t    Cfg    = JsnCfgDefault,
    localparam int unsigned IndexW = $clog2(Cfg.num_streams)
) (
    input logic clk,
    input logic rst_n,

    // Sendable notes
    input logic              note_valid_i,
    input logic [IndexW-1:0] note_stream_i,
    input logic              note_dropped_i,

    // Grant responses
    input logic              rsp_valid_i,
    input logic [IndexW-1:0] rsp_stream_i,
    input logic              rsp_ok_i,
    input logic              rsp_empty_i,
    input logic              rsp_parity_i,

    // Packets left after this cycle's events
    input  logic [         IndexW-1:0] query_stream_i,
    output logic                       query_more_o,
    output logic [Cfg.num_streams-1:0] has_packets_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;

  logic [    CountW-1:0] count       [NumStreams];
  logic [NumStreams-1:0] has_packets;
  logic                  rsp_same;
  logic                  rsp_taken;
  logic [    CountW-1:0] note_count;
  logic [    CountW-1:0] rsp_count;

  assign rsp_same  = note_valid_i && rsp_valid_i && (note_stream_i == rsp_stream_i);
  assign rsp_taken = rsp_ok_i && !rsp_parity_i;

  // ========================================================================
  // Count updates
  // ========================================================================

  // An empty grant means nothing was committed when the buffer manager
  // looked, so the count restarts from any note in the same cycle. Stale,
  // wait and parity answers leave the count as it is.
  always_comb begin
    int signed value;
    value = 0;
    if (rsp_same && rsp_empty_i && !rsp_parity_i) begin
      note_count = note_dropped_i ? '0 : CountW'(1);
    end else begin
      value = int'(count[note_stream_i]) + (note_dropped_i ? -1 : 1)
            - ((rsp_same && rsp_taken) ? 1 : 0);
      note_count = (value < 0) ? '0 : CountW'(value);
    end
    if (rsp_parity_i || !(rsp_ok_i || rsp_empty_i)) rsp_count = count[rsp_stream_i];
    else if (rsp_empty_i || count[rsp_stream_i] == '0) rsp_count = '0;
    else rsp_count = count[rsp_stream_i] - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) count[stream] <= '0;
      has_packets <= '0;
    end else begin
      if (note_valid_i) begin
        count[note_stream_i]       <= note_count;
        has_packets[note_stream_i] <= (note_count != '0);
      end
      if (rsp_valid_i && !rsp_same) begin
        count[rsp_stream_i]       <= rsp_count;
        has_packets[rsp_stream_i] <= (rsp_count != '0);
      end
    end
  end

  // ========================================================================
  // Outputs
  // ========================================================================

  always_comb begin
    if (note_valid_i && query_stream_i == note_stream_i) query_more_o = (note_count != '0);
    else if (rsp_valid_i && query_stream_i == rsp_stream_i) query_more_o = (rsp_count != '0);
    else query_more_o = has_packets[query_stream_i];
  end

  assign has_packets_o = has_packets;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_note_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   note_valid_i && note_dropped_i && !(rsp_same && rsp_empty_i)
                   |-> count[note_stream_i] != '0)
  else $error("jsn_pacer_count: drop note for stream %0d with no sendable packet", note_stream_i);

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_i && rsp_taken |-> count[rsp_stream_i] != '0 || rsp_same)
  else $error("jsn_pacer_count: granted stream %0d had no sendable packet", rsp_stream_i);

  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   note_valid_i && !note_dropped_i |-> count[note_stream_i] != '1)
  else $error("jsn_pacer_count: sendable count of stream %0d overflows", note_stream_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
