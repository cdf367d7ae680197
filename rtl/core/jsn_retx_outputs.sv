// ==========================================================================
// jsn_retx_outputs.sv : ACK output and unrecoverable event register
// ==========================================================================

module jsn_retx_outputs
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    parameter  type         ack_t        = jsn_pkg::ack_t,
    parameter  type         event_t      = jsn_pkg::event_t,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Stream in the context register and its pair and wait updates
    input  logic                    op_valid_i,
    input  logic [StreamIndexW-1:0] op_stream_i,
    input  logic                    pair_change_i,
    input  logic [        SeqW-1:0] pair_ack_i,
    input  logic [        SeqW-1:0] pair_base_i,
    input  logic                    upd_reset_i,
    input  logic                    upd_wait_set_i,
    input  logic [        SeqW-1:0] upd_wait_seq_i,
    input  logic                    upd_wait_clear_i,
    input  logic                    upd_wait_passed_i,
    output logic                    op_wait_o,
    output logic                    op_passed_o,
    // Stream held by a running operation, report at the input, close waiting
    input  logic                    engine_busy_i,
    input  logic [StreamIndexW-1:0] engine_stream_i,
    input  logic                    report_valid_i,
    input  logic [StreamIndexW-1:0] report_stream_i,
    input  logic                    seqset_valid_i,
    input  logic [StreamIndexW-1:0] seqset_stream_i,
    input  logic                    close_pending_i,
    output logic [     Streams-1:0] waiting_o,
    // ACK point and window base, unrecoverable packets
    output logic                    ack_valid_o,
    input  logic                    ack_ready_i,
    output ack_t                    ack_o,
    output logic                    unrec_valid_o,
    input  logic                    unrec_ready_i,
    output event_t                  unrec_o,
    output logic [StreamIndexW-1:0] unrec_stream_o,
    // RAM enables, and an update or event to send
    output logic                    ram_enable_o,
    output logic                    busy_o
);

  // ========================================================================
  // Declarations
  // ========================================================================

  // Flags per stream
  logic [Streams-1:0] wait_q;
  logic [Streams-1:0] shown_q;
  logic [Streams-1:0] passed_q;
  logic [Streams-1:0] dirty_q;

  // ACK RAM and output
  logic pair_q;
  logic [StreamIndexW-1:0] pair_stream_q;
  logic [SeqW-1:0] pair_ack_q;
  logic [SeqW-1:0] pair_base_q;
  logic [2*SeqW-1:0] pair_rd_data;
  logic ack_load;
  logic [Streams-1:0] ack_ready_streams;
  logic [StreamIndexW-1:0] ack_pick;
  logic ack_any;
  logic [StreamIndexW-1:0] ack_pointer_q;
  logic [StreamIndexW-1:0] ack_stream_q;

  // Wait RAM and event register
  logic [SeqW-1:0] wait_rows_q[Streams];
  logic wait_write;
  logic [SeqW-1:0] wait_rd_data;
  logic unrec_load;
  logic [Streams-1:0] unrec_ready_streams;
  logic [2*Streams-1:0] unrec_both;
  logic [2*Streams-1:0] unrec_lowest;
  logic [Streams-1:0] unrec_onehot;
  logic [StreamIndexW-1:0] unrec_pick;
  logic unrec_any;
  logic [Streams-1:0] unrec_after_q;
  logic [StreamIndexW-1:0] unrec_stream_q;
  logic unrec_held_q;
  logic unrec_hide;
  logic unrec_withdraw;

  // ========================================================================
  // Helpers
  // ========================================================================

  // First set bit at or after start, in rotated order. The lowest bit is
  // isolated and its position ORed together, because a priority loop over
  // 128 positions maps to a chain of multiplexers 128 deep.
  function automatic logic [StreamIndexW-1:0] pick_from(input logic [Streams-1:0] bits,
                                                        input logic [StreamIndexW-1:0] start);
    logic [Streams-1:0] rotated;
    logic [Streams-1:0] lowest;
    logic [StreamIndexW:0] index;
    rotated = Streams'({bits, bits} >> start);
    lowest  = rotated & ~(rotated - 1'b1);
    index   = '0;
    for (int position = 0; position < Streams; position++) begin
      index = index | ({(StreamIndexW + 1) {lowest[position]}} & (StreamIndexW + 1)'(position));
    end
    index = index + (StreamIndexW + 1)'(start);
    if (index >= (StreamIndexW + 1)'(Streams)) index = index - (StreamIndexW + 1)'(Streams);
    return index[StreamIndexW-1:0];
  endfunction

  // ========================================================================
  // Waiting packets
  // ========================================================================

  assign op_wait_o   = wait_q[op_stream_i];
  assign op_passed_o = passed_q[op_stream_i];
  assign waiting_o   = wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q   <= '0;
      shown_q  <= '0;
      passed_q <= '0;
    end else begin
      if (op_valid_i) begin
        if (upd_reset_i || upd_wait_clear_i) begin
          wait_q[op_stream_i]   <= 1'b0;
          shown_q[op_stream_i]  <= 1'b0;
          passed_q[op_stream_i] <= 1'b0;
        end else if (upd_wait_set_i) begin
          wait_q[op_stream_i]   <= 1'b1;
          passed_q[op_stream_i] <= 1'b0;
        end else if (upd_wait_passed_i) begin
          wait_q[op_stream_i]  <= 1'b0;
          shown_q[op_stream_i] <= 1'b0;
        end
      end
      if (unrec_load) shown_q <= shown_q | unrec_onehot;
    end
  end

  // ========================================================================
  // ACK output
  // ========================================================================

  // Pairs are written one cycle after the change, so that the output read
  // can keep away from the row being written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_q <= 1'b0;
    else pair_q <= pair_change_i;
  end

  always_ff @(posedge clk) begin
    if (pair_change_i) begin
      pair_stream_q <= op_stream_i;
      pair_ack_q    <= pair_ack_i;
      pair_base_q   <= pair_base_i;
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(2 * SeqW),
      .DEPTH(Streams)
  ) u_pairs (
      .clk    (clk),
      .wr_en  (pair_q),
      .wr_addr(pair_stream_q),
      .wr_mask('1),
      .wr_data({pair_ack_q, pair_base_q}),
      .rd_en  (ack_load),
      .rd_addr(ack_pick),
      .rd_data(pair_rd_data)
  );

  // The stream of a running operation waits for its end, so a base in the
  // middle of a walk is never sent
  always_comb begin
    ack_ready_streams = dirty_q;
    if (engine_busy_i) ack_ready_streams[engine_stream_i] = 1'b0;
    if (pair_q) ack_ready_streams[pair_stream_q] = 1'b0;
  end

  assign ack_any  = (ack_ready_streams != '0);
  assign ack_pick = pick_from(ack_ready_streams, ack_pointer_q);
  assign ack_load = ack_any && (!ack_valid_o || ack_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_o   <= 1'b0;
      ack_pointer_q <= '0;
      dirty_q       <= '0;
    end else begin
      if (ack_load) begin
        ack_valid_o   <= 1'b1;
        ack_pointer_q <= ack_pick + 1'b1;
        dirty_q[ack_pick] <= 1'b0;
      end else if (ack_ready_i) begin
        ack_valid_o <= 1'b0;
      end
      if (pair_q) dirty_q[pair_stream_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_load) ack_stream_q <= ack_pick;
  end

  always_comb begin
    ack_o           = '0;
    ack_o.stream    = StreamW'(ack_stream_q);
    ack_o.ack_point = pair_rd_data[SeqW+:SeqW];
    ack_o.base      = pair_rd_data[0+:SeqW];
  end

  // ========================================================================
  // Unrecoverable events
  // ========================================================================

  // Wait RAM
  //
  // The rows are read through a one-hot select, so no net of the read fans
  // out to all 128 rows. A binary read address had to drive about a
  // thousand multiplexer inputs, a net that the flow left unbuffered.
  assign wait_write = op_valid_i && upd_wait_set_i && !upd_reset_i && !upd_wait_clear_i;

  always_ff @(posedge clk) begin
    if (wait_write) wait_rows_q[op_stream_i] <= upd_wait_seq_i;
  end

  always_ff @(posedge clk) begin
    if (unrec_load) begin
      logic [SeqW-1:0] row;
      row = '0;
      for (int stream = 0; stream < Streams; stream++) begin
        row = row | ({SeqW{unrec_onehot[stream]}} & wait_rows_q[stream]);
      end
      wait_rd_data <= row;
    end
  end

  // Round robin over the streams with an event to send
  //
  // The pointer is kept as a mask of the streams after the last pick. The
  // masked streams sit in the low half of a double-width vector and all
  // streams in the high half, so the lowest set bit of that vector is the
  // first stream at or after the pointer, wrapping around, without a
  // rotation by the pointer.
  assign unrec_ready_streams = wait_q & ~shown_q & ~passed_q;
  assign unrec_any           = (unrec_ready_streams != '0);
  assign unrec_both          = {unrec_ready_streams, unrec_ready_streams & unrec_after_q};
  assign unrec_lowest        = unrec_both & ~(unrec_both - 1'b1);
  assign unrec_onehot        = unrec_lowest[Streams-1:0] | unrec_lowest[2*Streams-1:Streams];
  assign unrec_load          = unrec_any && !unrec_held_q && !close_pending_i && !seqset_valid_i;
  assign unrec_stream_o      = unrec_stream_q;

  always_comb begin
    unrec_pick = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      unrec_pick = unrec_pick | ({StreamIndexW{unrec_onehot[stream]}} & StreamIndexW'(stream));
    end
  end

  // The held event is offered only while the queue has room and no report
  // of its stream is at the input or in the engine, so it is taken in every
  // cycle it is offered. A report whose base passes the packet therefore
  // always comes first, and the event is withdrawn before it was ever seen.
  assign unrec_hide = (report_valid_i && (report_stream_i == unrec_stream_q)) ||
      (seqset_valid_i && (seqset_stream_i == unrec_stream_q)) ||
      (engine_busy_i && (engine_stream_i == unrec_stream_q));
  assign unrec_valid_o = unrec_held_q && unrec_ready_i && !unrec_hide;
  // A NEXT_SEQ write returns every packet of the stream to idle, so it
  // withdraws the held event as a base passing the packet does
  assign unrec_withdraw = unrec_held_q && op_valid_i && (op_stream_i == unrec_stream_q) &&
      (upd_reset_i || (upd_wait_passed_i && !upd_wait_clear_i && !upd_wait_set_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrec_held_q   <= 1'b0;
      unrec_after_q  <= '1;
      unrec_stream_q <= '0;
    end else begin
      if (unrec_load) begin
        unrec_held_q   <= 1'b1;
        unrec_after_q  <= ~(unrec_onehot | (unrec_onehot - 1'b1));
        unrec_stream_q <= unrec_pick;
      end else if (unrec_valid_o || unrec_withdraw) begin
        unrec_held_q <= 1'b0;
      end
    end
  end

  always_comb begin
    unrec_o        = '0;
    unrec_o.kind   = EvUnrecoverable;
    unrec_o.stream = StreamW'(unrec_stream_q);
    unrec_o.number = wait_rd_data;
    unrec_o.count  = EventCountW'(1);
  end

  // ========================================================================
  // Activity
  // ========================================================================

  assign ram_enable_o = pair_q || ack_load || unrec_load || wait_write;
  assign busy_o = pair_q || (dirty_q != '0) || ack_valid_o || unrec_any || unrec_held_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ))
  else $error("jsn_retx_outputs: ACK update changed before it was taken");

  a_unrec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_held_q && !unrec_valid_o && !unrec_withdraw |=> unrec_held_q && $stable(
      unrec_o
  ))
  else $error("jsn_retx_outputs: event changed before it was taken");

  a_unrec_taken :
  assert property (@(posedge clk) disable iff (!rst_n) unrec_valid_o |-> unrec_ready_i)
  else $error("jsn_retx_outputs: event offered to a full queue");

  a_event_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o |-> wait_q[unrec_stream_q] && shown_q[unrec_stream_q])
  else $error("jsn_retx_outputs: event without a waiting packet");

  a_wait_read :
  assert property (@(posedge clk) disable iff (!rst_n) unrec_load |-> wait_q[unrec_pick])
  else $error("jsn_retx_outputs: wait RAM read for a stream that does not wait");

  a_unrec_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) unrec_any |-> $onehot(unrec_onehot))
  else $error("jsn_retx_outputs: round robin picked %0d streams", $countones(unrec_onehot));

  a_wait_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(wait_write && unrec_load && (op_stream_i == unrec_pick)))
  else $error("jsn_retx_outputs: wait RAM read and write of stream %0d in one cycle", unrec_pick);

  a_seqset_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid_i && upd_reset_i && shown_q[op_stream_i] |->
                   unrec_held_q && (unrec_stream_q == op_stream_i) && !unrec_valid_o)
  else $error("jsn_retx_outputs: NEXT_SEQ write met an event that was taken");

  // A report passes a waiting packet only while its event is held back
  a_pass_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid_i && upd_wait_passed_i && shown_q[op_stream_i] |->
                   unrec_held_q && (unrec_stream_q == op_stream_i) && !unrec_valid_o &&
                   !close_pending_i)
  else $error("jsn_retx_outputs: base passed a packet whose event was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
