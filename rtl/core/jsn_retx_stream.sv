// ==========================================================================
// jsn_retx_stream.sv : per-stream window state, ACK and event outputs
// ==========================================================================

module jsn_retx_stream
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    parameter  type         ack_t        = jsn_pkg::ack_t,
    parameter  type         event_t      = jsn_pkg::event_t,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Ports        = Cfg.num_ports,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned RecordW      = (Records > 1) ? $clog2(Records) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Stream of the engine and its update
    input  logic   [StreamIndexW-1:0] op_stream_i,
    input  logic                      upd_reset_i,
    input  logic   [        SeqW-1:0] upd_reset_value_i,
    input  logic                      upd_base_i,
    input  logic   [        SeqW-1:0] upd_base_value_i,
    input  logic                      upd_ack_i,
    input  logic   [        SeqW-1:0] upd_ack_value_i,
    input  logic   [       Words-1:0] upd_valid_clear_i,
    input  logic   [       Words-1:0] upd_valid_set_i,
    input  logic   [       Words-1:0] upd_pend_clear_i,
    input  logic   [       Words-1:0] upd_pend_set_i,
    input  logic   [       Words-1:0] upd_closed_clear_i,
    input  logic   [       Words-1:0] upd_closed_set_i,
    input  logic   [     Records-1:0] upd_busy_clear_i,
    input  logic   [     Records-1:0] upd_busy_set_i,
    input  logic                      upd_wait_set_i,
    input  logic                      upd_wait_clear_i,
    input  logic                      upd_wait_passed_i,
    input  logic   [     WindowW-1:0] upd_wait_index_i,
    input  logic                      upd_dirty_i,
    // State of the engine stream
    output logic   [        SeqW-1:0] op_ack_o,
    output logic   [        SeqW-1:0] op_base_o,
    output logic   [        SeqW-1:0] op_next_o,
    output logic   [       Words-1:0] op_valid_o,
    output logic   [       Words-1:0] op_pend_hint_o,
    output logic   [       Words-1:0] op_closed_hint_o,
    output logic   [     Records-1:0] op_busy_o,
    output logic                      op_wait_o,
    output logic                      op_passed_o,
    output logic   [     WindowW-1:0] op_wait_index_o,
    output logic   [     Records-1:0] op_departed_o,
    // Data grants and departures of retransmissions
    input  logic                      grant_valid_i,
    input  logic   [StreamIndexW-1:0] grant_stream_i,
    input  logic   [        SeqW-1:0] grant_seq_i,
    input  logic   [       Ports-1:0] stamp_valid_i,
    input  logic   [StreamIndexW-1:0] stamp_stream_i    [Ports],
    input  logic   [     RecordW-1:0] stamp_record_i    [Ports],
    // Stream held by a running operation, report at the input, close waiting
    input  logic                      engine_busy_i,
    input  logic   [StreamIndexW-1:0] engine_stream_i,
    input  logic                      report_valid_i,
    input  logic   [StreamIndexW-1:0] report_stream_i,
    input  logic                      close_pending_i,
    // Stream flags for selection and probes
    output logic   [     Streams-1:0] pending_o,
    output logic   [     Streams-1:0] record_full_o,
    output logic   [     Streams-1:0] waiting_o,
    output logic   [     Streams-1:0] open_o,
    input  logic   [StreamIndexW-1:0] probe_stream_i,
    output logic   [        SeqW-1:0] probe_seq_o,
    // ACK point and window base, unrecoverable packets
    output logic                      ack_valid_o,
    input  logic                      ack_ready_i,
    output ack_t                      ack_o,
    output logic                      unrec_valid_o,
    input  logic                      unrec_ready_i,
    output event_t                    unrec_o,
    output logic   [StreamIndexW-1:0] unrec_stream_o,
    // An update or event to send, or one waiting for its handshake
    output logic                      busy_o
);

  // ========================================================================
  // Declarations
  // ========================================================================

  // Per-stream state
  logic [SeqW-1:0] ack_q[Streams];
  logic [SeqW-1:0] base_q[Streams];
  logic [SeqW-1:0] next_q[Streams];
  logic [Streams-1:0] open_q;
  logic [Words-1:0] valid_q[Streams];
  logic [Words-1:0] pend_hint_q[Streams];
  logic [Words-1:0] closed_hint_q[Streams];
  logic [Records-1:0] busy_q[Streams];
  logic [Records-1:0] departed_q[Streams];
  logic [Streams-1:0] wait_q;
  logic [Streams-1:0] shown_q;
  logic [Streams-1:0] passed_q;
  logic [WindowW-1:0] wait_index_q[Streams];
  logic [Streams-1:0] dirty_q;

  // Decoded streams and next masks of the engine stream
  logic [Streams-1:0] op_select;
  logic [Streams-1:0] grant_select;
  logic [Ports-1:0][Streams-1:0] stamp_select;
  logic [Ports-1:0][Records-1:0] stamp_records;
  logic [Words-1:0] valid_next;
  logic [Words-1:0] pend_hint_next;
  logic [Words-1:0] closed_hint_next;
  logic [Records-1:0] busy_next;

  // ACK output
  logic ack_load;
  logic [Streams-1:0] ack_ready_streams;
  logic [StreamIndexW-1:0] ack_pick;
  logic ack_any;
  logic [StreamIndexW-1:0] ack_pointer_q;

  // Event output
  logic unrec_load;
  logic [Streams-1:0] unrec_ready_streams;
  logic [StreamIndexW-1:0] unrec_pick;
  logic unrec_any;
  logic [StreamIndexW-1:0] unrec_pointer_q;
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
  // Reads
  // ========================================================================

  assign op_ack_o         = ack_q[op_stream_i];
  assign op_base_o        = base_q[op_stream_i];
  assign op_next_o        = next_q[op_stream_i];
  assign op_valid_o       = valid_q[op_stream_i];
  assign op_pend_hint_o   = pend_hint_q[op_stream_i];
  assign op_closed_hint_o = closed_hint_q[op_stream_i];
  assign op_busy_o        = busy_q[op_stream_i];
  assign op_wait_o        = wait_q[op_stream_i];
  assign op_passed_o      = passed_q[op_stream_i];
  assign op_wait_index_o  = wait_index_q[op_stream_i];
  assign op_departed_o    = departed_q[op_stream_i];

  // ========================================================================
  // Updates
  // ========================================================================

  // Stream and record decodes
  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      op_select[stream]    = (StreamIndexW'(stream) == op_stream_i);
      grant_select[stream] = grant_valid_i && (grant_stream_i == StreamIndexW'(stream));
      for (int port = 0; port < Ports; port++) begin
        stamp_select[port][stream] = stamp_valid_i[port] &&
            (stamp_stream_i[port] == StreamIndexW'(stream));
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int record = 0; record < Records; record++) begin
        stamp_records[port][record] = (stamp_record_i[port] == RecordW'(record));
      end
    end
  end

  // The masks of the engine stream are updated once from its read and
  // written back, so no stream needs update logic of its own
  always_comb begin
    valid_next       = (op_valid_o & ~upd_valid_clear_i) | upd_valid_set_i;
    pend_hint_next   = (op_pend_hint_o & ~upd_pend_clear_i) | upd_pend_set_i;
    closed_hint_next = (op_closed_hint_o & ~upd_closed_clear_i) | upd_closed_set_i;
    busy_next        = (op_busy_o & ~upd_busy_clear_i) | upd_busy_set_i;
    if (upd_reset_i) begin
      valid_next       = '0;
      pend_hint_next   = '0;
      closed_hint_next = '0;
      busy_next        = '0;
    end
  end

  // The engine changes one stream per cycle. Grants, stamps and the output
  // registers change the streams they name.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        ack_q[stream]         <= '0;
        base_q[stream]        <= '0;
        next_q[stream]        <= '0;
        valid_q[stream]       <= '0;
        pend_hint_q[stream]   <= '0;
        closed_hint_q[stream] <= '0;
        busy_q[stream]        <= '0;
        departed_q[stream]    <= '0;
        wait_index_q[stream]  <= '0;
      end
      open_q   <= '0;
      wait_q   <= '0;
      shown_q  <= '0;
      passed_q <= '0;
      dirty_q  <= '0;
    end else begin
      for (int stream = 0; stream < Streams; stream++) begin
        if (op_select[stream]) begin
          if (upd_reset_i) begin
            ack_q[stream]  <= upd_reset_value_i;
            base_q[stream] <= upd_reset_value_i;
          end else begin
            if (upd_base_i) base_q[stream] <= upd_base_value_i;
            if (upd_ack_i) ack_q[stream] <= upd_ack_value_i;
          end
          valid_q[stream]       <= valid_next;
          pend_hint_q[stream]   <= pend_hint_next;
          closed_hint_q[stream] <= closed_hint_next;
          busy_q[stream]        <= busy_next;
        end
      end

      // Open flag and next sequence number
      for (int stream = 0; stream < Streams; stream++) begin
        if (upd_reset_i && op_select[stream]) begin
          next_q[stream] <= upd_reset_value_i;
          open_q[stream] <= 1'b0;
        end else if (grant_select[stream]) begin
          next_q[stream] <= grant_seq_i + 1'b1;
          open_q[stream] <= 1'b1;
        end else if (upd_ack_i && op_select[stream]) begin
          open_q[stream] <= (upd_ack_value_i != op_next_o);
        end
      end

      // Departed flags
      for (int stream = 0; stream < Streams; stream++) begin
        logic [Records-1:0] departed;
        departed = departed_q[stream];
        for (int port = 0; port < Ports; port++) begin
          if (stamp_select[port][stream]) departed = departed | stamp_records[port];
        end
        if (op_select[stream] && (upd_reset_i || (upd_busy_set_i != '0))) begin
          departed = upd_reset_i ? '0 : (departed & ~upd_busy_set_i);
        end
        departed_q[stream] <= departed;
      end

      // Packets waiting for the event queue
      for (int stream = 0; stream < Streams; stream++) begin
        if (op_select[stream]) begin
          if (upd_reset_i) begin
            wait_q[stream]   <= shown_q[stream];
            passed_q[stream] <= shown_q[stream];
          end else if (upd_wait_clear_i) begin
            wait_q[stream]   <= 1'b0;
            shown_q[stream]  <= 1'b0;
            passed_q[stream] <= 1'b0;
          end else if (upd_wait_set_i) begin
            wait_q[stream]       <= 1'b1;
            passed_q[stream]     <= 1'b0;
            wait_index_q[stream] <= upd_wait_index_i;
          end else if (upd_wait_passed_i) begin
            wait_q[stream]  <= 1'b0;
            shown_q[stream] <= 1'b0;
          end
        end
        if (unrec_load && (unrec_pick == StreamIndexW'(stream))) shown_q[stream] <= 1'b1;
      end

      // Streams whose ACK point or base changed
      for (int stream = 0; stream < Streams; stream++) begin
        if (op_select[stream] && (upd_reset_i || upd_dirty_i)) begin
          dirty_q[stream] <= 1'b1;
        end else if (ack_load && (ack_pick == StreamIndexW'(stream))) begin
          dirty_q[stream] <= 1'b0;
        end
      end
    end
  end

  // ========================================================================
  // Stream flags
  // ========================================================================

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      pending_o[stream]     = ((pend_hint_q[stream] & valid_q[stream]) != '0);
      record_full_o[stream] = (busy_q[stream] == '1);
    end
  end

  assign waiting_o         = wait_q;
  assign open_o            = open_q;
  assign probe_seq_o       = next_q[probe_stream_i];

  // ========================================================================
  // ACK output
  // ========================================================================

  // A stream that changes again while its update waits is sent once more.
  // The stream of a running operation waits for its end, so a base in the
  // middle of a walk is never sent.
  assign ack_ready_streams = dirty_q & ~(engine_busy_i ? (Streams'(1) << engine_stream_i) : '0);
  assign ack_any           = (ack_ready_streams != '0);
  assign ack_pick          = pick_from(ack_ready_streams, ack_pointer_q);
  assign ack_load          = ack_any && (!ack_valid_o || ack_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_o   <= 1'b0;
      ack_pointer_q <= '0;
    end else begin
      if (ack_load) begin
        ack_valid_o   <= 1'b1;
        ack_pointer_q <= ack_pick + 1'b1;
      end else if (ack_ready_i) begin
        ack_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ack_load) begin
      ack_o.stream    <= StreamW'(ack_pick);
      ack_o.ack_point <= ack_q[ack_pick];
      ack_o.base      <= base_q[ack_pick];
    end
  end

  // ========================================================================
  // Unrecoverable events
  // ========================================================================

  assign unrec_ready_streams = wait_q & ~shown_q & ~passed_q;
  assign unrec_any           = (unrec_ready_streams != '0);
  assign unrec_pick          = pick_from(unrec_ready_streams, unrec_pointer_q);
  assign unrec_load          = unrec_any && !unrec_held_q && !close_pending_i;
  assign unrec_stream_o      = unrec_stream_q;

  // The held event is offered only while the queue has room and no report
  // of its stream is at the input or in the engine, so it is taken in every
  // cycle it is offered. A report whose base passes the packet therefore
  // always comes first, and the event is withdrawn before it was ever seen.
  assign unrec_hide = (report_valid_i && (report_stream_i == unrec_stream_q)) ||
      (engine_busy_i && (engine_stream_i == unrec_stream_q));
  assign unrec_valid_o = unrec_held_q && unrec_ready_i && !unrec_hide;
  assign unrec_withdraw = unrec_held_q && upd_wait_passed_i && !upd_reset_i &&
      !upd_wait_clear_i && !upd_wait_set_i && (op_stream_i == unrec_stream_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrec_held_q    <= 1'b0;
      unrec_pointer_q <= '0;
      unrec_stream_q  <= '0;
    end else begin
      if (unrec_load) begin
        unrec_held_q    <= 1'b1;
        unrec_pointer_q <= unrec_pick + 1'b1;
        unrec_stream_q  <= unrec_pick;
      end else if (unrec_valid_o || unrec_withdraw) begin
        unrec_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unrec_load) begin
      unrec_o.kind   <= EvUnrecoverable;
      unrec_o.stream <= StreamW'(unrec_pick);
      unrec_o.number <= window_seq(base_q[unrec_pick], wait_index_q[unrec_pick]);
      unrec_o.count  <= EventCountW'(1);
    end
  end

  assign busy_o = (dirty_q != '0) || ack_valid_o || unrec_any || unrec_held_q;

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
  else $error("jsn_retx_stream: ACK update changed before it was taken");

  a_unrec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_held_q && !unrec_valid_o && !unrec_withdraw |=> unrec_held_q && $stable(
      unrec_o
  ))
  else $error("jsn_retx_stream: event changed before it was taken");

  a_unrec_taken :
  assert property (@(posedge clk) disable iff (!rst_n) unrec_valid_o |-> unrec_ready_i)
  else $error("jsn_retx_stream: event offered to a full queue");

  a_event_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o |-> wait_q[unrec_stream_q] && shown_q[unrec_stream_q])
  else $error("jsn_retx_stream: event without a waiting packet");

  // A report passes a waiting packet only while its event is held back
  a_pass_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
                   upd_wait_passed_i && shown_q[op_stream_i] |->
                   unrec_held_q && (unrec_stream_q == op_stream_i) && !unrec_valid_o &&
                   !close_pending_i)
  else $error("jsn_retx_stream: base passed a packet whose event was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
