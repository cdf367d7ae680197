// ==========================================================================
// jsn_parity_readout.sv : streams one parity row to the framer
// ==========================================================================

module jsn_parity_readout
  import jsn_pkg::*;
  import jsn_parity_pkg::*;
#(
    parameter type rd_req_t  = jsn_parity_pkg::parity_rd_req_t,
    parameter type rd_beat_t = jsn_pkg::egress_beat_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  rd_req_t             req_i,
    input  logic                req_busy_i,
    input  logic    [ LenW-1:0] req_length_i,
    input  logic                req_meta_valid_i,
    input  logic    [   RW-1:0] req_rows_i,
    input  logic    [CsumW-1:0] req_csum_i,

    output logic            active_o,
    output logic [CtxW-1:0] active_ctx_o,

    output logic                   read_o,
    output logic [ ParityRowW-1:0] read_row_o,
    output logic                   read_meta_o,
    output logic [       CtxW-1:0] read_ctx_o,
    output logic [ParityBeatW-1:0] read_beat_o,
    input  logic                   grant_i,

    input logic [ParityRows-1:0][EgressDataW-1:0] even_rdata_i,
    input logic [ParityRows-1:0][EgressDataW-1:0] odd_rdata_i,
    input logic [ParityRows-1:0][ParityMetaW-1:0] meta_rdata_i,

    output logic                 beat_valid_o,
    input  logic                 beat_ready_i,
    output rd_beat_t             beat_o,
    output logic     [CsumW-1:0] row_csum_o,
    output logic     [ LenW-1:0] row_length_o,
    output logic                 busy_o
);

  localparam int unsigned Lanes = EgressKeepW;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned CountW = ParityBeatW + 2;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);

  // ========================================================================
  // Request
  // ========================================================================

  logic                  active_q;
  logic [      CtxW-1:0] ctx_q;
  logic [ParityRowW-1:0] row_q;
  logic [      LenW-1:0] length_q;
  logic [     CsumW-1:0] csum_q;
  logic [    CountW-1:0] total_q;
  logic [    CountW-1:0] issued_q;
  logic                  row_ok_q;
  logic                  meta_ok_q;
  logic                  request_take;
  logic                  finish;
  logic [    CountW-1:0] request_total;

  assign req_ready_o   = !active_q && !req_busy_i;
  assign request_take  = req_valid_i && req_ready_o;

  // Metadata beat plus the payload beats up to the row length
  assign request_total = CountW'(1) + CountW'((req_length_i + LenW'(Lanes - 1)) >> LaneW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      if (request_take) active_q <= 1'b1;
      else if (finish) active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      ctx_q     <= req_i.ctx;
      row_q     <= req_i.row;
      length_q  <= req_length_i;
      csum_q    <= req_csum_i;
      total_q   <= request_total;
      row_ok_q  <= RW'(req_i.row) < req_rows_i;
      meta_ok_q <= req_meta_valid_i && (RW'(req_i.row) < req_rows_i);
    end
  end

  assign active_o     = active_q;
  assign active_ctx_o = ctx_q;
  assign row_csum_o   = csum_q;
  assign row_length_o = length_q;

  // ========================================================================
  // RAM reads
  // ========================================================================

  logic                   pending_q;
  logic [     CountW-1:0] pending_index_q;
  logic [     LevelW-1:0] level;
  logic                   issue;
  logic [ParityBeatW-1:0] payload_beat;
  logic                   fifo_room;

  // Reads are issued only while the FIFO has room for every one in flight
  assign read_o = active_q && (issued_q < total_q) &&
      ((LevelW + 1)'(level) + (LevelW + 1)'(pending_q) < (LevelW + 1)'(FifoDepth));
  assign issue = read_o && grant_i;
  assign payload_beat = ParityBeatW'(issued_q - CountW'(1));

  assign read_row_o = row_q;
  assign read_meta_o = (issued_q == '0);
  assign read_ctx_o = ctx_q;
  assign read_beat_o = payload_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (request_take) issued_q <= '0;
      else if (issue) issued_q <= issued_q + CountW'(1);
      pending_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) pending_index_q <= issued_q;
  end

  // ========================================================================
  // Beat assembly
  // ========================================================================

  rd_beat_t                   push_beat;
  logic     [EgressDataW-1:0] payload_word;
  logic     [     CountW-1:0] pending_beat;
  logic     [       LenW-1:0] beat_start;
  logic                       pop;

  assign pending_beat = pending_index_q - CountW'(1);
  assign beat_start   = LenW'(pending_beat) << LaneW;
  assign payload_word = pending_beat[0] ? odd_rdata_i[row_q] : even_rdata_i[row_q];

  always_comb begin
    push_beat = '0;
    if (pending_index_q == '0) begin
      push_beat.data = meta_ok_q ? EgressDataW'(meta_rdata_i[row_q]) : '0;
      push_beat.keep = EgressKeepW'({ParityMetaBytes{1'b1}});
    end else begin
      push_beat.data = row_ok_q ? payload_word : '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        push_beat.keep[lane] = (beat_start + LenW'(lane)) < length_q;
      end
    end
    push_beat.last = (pending_index_q == total_q - CountW'(1));
  end

  jsn_fifo #(
      .T           (rd_beat_t),
      .DEPTH       (FifoDepth),
      .FALL_THROUGH(1'b0)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_q),
      .in_ready (fifo_room),
      .in_data  (push_beat),
      .out_valid(beat_valid_o),
      .out_ready(beat_ready_i),
      .out_data (beat_o),
      .level    (level)
  );

  assign pop    = beat_valid_o && beat_ready_i;
  assign finish = pop && beat_o.last;

  // A row whose beats fill the FIFO waits for its frame with the clock
  // stopped
  assign busy_o = read_o || pending_q || pop;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_o && !beat_ready_i |=>
      beat_valid_o && $stable(
      beat_o
  ))
  else $error("jsn_parity_readout: beat dropped or changed while waiting");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> fifo_room)
  else $error("jsn_parity_readout: beat pushed into a full FIFO");

  a_no_beat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> !beat_valid_o && !pending_q)
  else $error("jsn_parity_readout: beat outside a readout");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> issued_q <= total_q)
  else $error("jsn_parity_readout: more reads than beats");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
