// ==========================================================================
// jsn_stats_egress.sv : frame ends and counters of one egress port
// ==========================================================================

module jsn_stats_egress
  import jsn_pkg::*;
#(
    parameter type depart_t = jsn_pkg::depart_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          depart_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // kind, stream and path only
    input  depart_t                       depart_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          beat_i,
    input  logic        [EgressKeepW-1:0] keep_i,
    input  logic                          last_i,
    input  logic                          user_i,
    output logic                          end_valid_o,
    output logic                          end_departed_o,
    output frame_kind_e                   end_kind_o,
    output logic        [    StreamW-1:0] end_stream_o,
    output logic        [      PathW-1:0] end_path_o,
    output logic        [StatAmountW-1:0] end_bytes_o,
    output logic        [      StatW-1:0] frames_o,
    output logic        [      StatW-1:0] bytes_o,
    output logic        [      StatW-1:0] aborts_o
);

  localparam int KeepCountW = $clog2(EgressKeepW + 1);

  // ========================================================================
  // Open frame
  // ========================================================================

  logic                          open_q;
  logic                          departed_q;
  frame_kind_e                   kind_q;
  logic        [    StreamW-1:0] stream_q;
  logic        [      PathW-1:0] path_q;
  logic        [StatAmountW-1:0] bytes_q;
  logic        [ KeepCountW-1:0] beat_bytes;
  logic        [StatAmountW-1:0] bytes_before;

  always_comb begin
    beat_bytes = '0;
    for (int lane = 0; lane < EgressKeepW; lane++) begin
      beat_bytes = beat_bytes + KeepCountW'(keep_i[lane]);
    end
  end

  assign bytes_before = depart_valid_i ? '0 : bytes_q;
  // The abort beat that a port sends after an engine reset has no departure.
  // It counts on the port only.
  assign end_valid_o    = beat_i && last_i;
  assign end_departed_o = depart_valid_i || (open_q && departed_q);
  assign end_kind_o   = depart_valid_i ? depart_i.kind : kind_q;
  assign end_stream_o = depart_valid_i ? depart_i.stream : stream_q;
  assign end_path_o   = depart_valid_i ? depart_i.path : path_q;
  assign end_bytes_o  = bytes_before + StatAmountW'(beat_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      departed_q <= 1'b0;
      kind_q     <= KindData;
      stream_q <= '0;
      path_q   <= '0;
      bytes_q  <= '0;
    end else if (beat_i) begin
      open_q     <= !last_i;
      departed_q <= end_departed_o;
      if (depart_valid_i) begin
        kind_q   <= depart_i.kind;
        stream_q <= depart_i.stream;
        path_q   <= depart_i.path;
      end
      if (!last_i) bytes_q <= end_bytes_o;
    end
  end

  // ========================================================================
  // Port counters
  // ========================================================================

  logic [StatW-1:0] frames_q;
  logic [StatW-1:0] bytes_total_q;
  logic [StatW-1:0] aborts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q      <= '0;
      bytes_total_q <= '0;
      aborts_q      <= '0;
    end else if (end_valid_o) begin
      frames_q      <= frames_q + 1'b1;
      bytes_total_q <= bytes_total_q + StatW'(end_bytes_o);
      if (user_i) aborts_q <= aborts_q + 1'b1;
    end
  end

  assign frames_o = frames_q;
  assign bytes_o  = bytes_total_q;
  assign aborts_o = aborts_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_depart_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) depart_valid_i |-> beat_i && !open_q)
  else $error("jsn_stats_egress: departure without a first beat");

  a_frame_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_i |-> 33'(bytes_before) + 33'(beat_bytes) < 33'(2 ** StatAmountW))
  else $error("jsn_stats_egress: frame longer than %0d bytes", 2 ** StatAmountW - 1);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
