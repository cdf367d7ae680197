// ==========================================================================
// jsn_retx_window.sv : retransmit window engine and window RAM
// ==========================================================================

module jsn_retx_window
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    parameter  type         report_t     = jsn_pkg::report_t,
    parameter  type         ack_t        = jsn_pkg::ack_t,
    parameter  type         event_t      = jsn_pkg::event_t,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Ports        = Cfg.num_ports,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned RecordW      = (Records > 1) ? $clog2(Records) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Reports, the port and loss fraction are not used
    input  logic                             report_valid_i,
    output logic                             report_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  report_t                          report_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Data grants and initial sequence numbers
    input  logic                             grant_valid_i,
    input  logic          [StreamIndexW-1:0] grant_stream_i,
    input  logic          [        SeqW-1:0] grant_seq_i,
    input  logic                             seqset_valid_i,
    input  logic          [StreamIndexW-1:0] seqset_stream_i,
    input  logic          [        SeqW-1:0] seqset_value_i,
    // Oldest pending packet of a stream, record allocated when found
    input  logic                             select_valid_i,
    output logic                             select_ready_o,
    input  logic          [StreamIndexW-1:0] select_stream_i,
    input  logic                             select_probe_i,
    input  logic          [       PathW-1:0] select_path_i,
    output logic                             select_done_o,
    output logic                             select_found_o,
    output logic          [        SeqW-1:0] select_seq_o,
    output logic          [     RecordW-1:0] select_record_o,
    // Check answers of retransmissions
    input  logic                             answer_valid_i,
    output logic                             answer_ready_o,
    input  logic          [StreamIndexW-1:0] answer_stream_i,
    input  logic          [        SeqW-1:0] answer_seq_i,
    input  logic          [     RecordW-1:0] answer_record_i,
    input  grant_status_e                    answer_status_i,
    // Departures of retransmissions
    input  logic          [       Ports-1:0] stamp_valid_i,
    input  logic          [StreamIndexW-1:0] stamp_stream_i      [Ports],
    input  logic          [     RecordW-1:0] stamp_record_i      [Ports],
    input  logic          [ RecordTimeW-1:0] stamp_time_i        [Ports],
    output logic                             record_free_valid_o,
    output logic          [StreamIndexW-1:0] record_free_stream_o,
    output logic          [     Records-1:0] record_free_mask_o,
    // Stream flags for selection and probes
    output logic          [     Streams-1:0] pending_o,
    output logic          [     Streams-1:0] record_full_o,
    output logic          [     Streams-1:0] waiting_o,
    output logic          [     Streams-1:0] open_o,
    output logic          [        SeqW-1:0] probe_seq_o,
    // ACK point and window base, unrecoverable packets
    output logic                             ack_valid_o,
    input  logic                             ack_ready_i,
    output ack_t                             ack_o,
    output logic                             unrec_valid_o,
    input  logic                             unrec_ready_i,
    output event_t                           unrec_o,
    output logic                             ack_rejected_o,
    // RAM enables, and engine, queue, stamp or output that moves at the next edge
    output logic                             ram_enable_o,
    output logic                             busy_o
);

  localparam int unsigned SeqsetDepth = 4;

  // Handshake and base step, a walk over every word, then the map words
  localparam int unsigned ReportBound = 4 + 4 * Words + 2 * MapWords;

  if (Records > MaxRecords) begin : g_records_range
    $error("jsn_retx_window: %0d records per stream, codes hold %0d", Records, MaxRecords);
  end

  typedef struct packed {
    logic [StreamIndexW-1:0] stream;
    logic [SeqW-1:0]         value;
  } seqset_t;

  // ========================================================================
  // Declarations
  // ========================================================================

  // Engine
  window_state_e state_q;
  logic [StreamIndexW-1:0] stream_q;
  logic walk_q;
  logic [1:0] zero_count_q;

  // Current stream of the engine
  logic [StreamIndexW-1:0] op_stream;
  logic [SeqW-1:0] op_ack;
  logic [SeqW-1:0] op_base;
  logic [SeqW-1:0] op_next;
  logic [Words-1:0] op_valid;
  logic [Words-1:0] op_pend_hint;
  logic [Words-1:0] op_closed_hint;
  logic [Records-1:0] op_busy;
  logic op_wait;
  logic op_passed;
  logic [WindowW-1:0] op_wait_index;

  // Context register and loads
  logic reg_valid;
  logic [StreamIndexW-1:0] reg_stream;
  logic choice_valid;
  logic [StreamIndexW-1:0] choice_stream;
  logic hit;
  logic load;
  logic load_read;
  logic shadow_valid;
  logic [StreamIndexW-1:0] shadow_stream;
  logic prefetch_busy;
  logic [StreamIndexW-1:0] prefetch_stream;
  logic prefetch;
  logic swap;
  logic pair_change;
  logic [SeqW-1:0] pair_ack;
  logic [SeqW-1:0] pair_base;
  logic context_ram_enable;
  logic access_ram_enable;
  logic records_ram_enable;
  logic outputs_ram_enable;
  logic context_busy;
  logic outputs_busy;

  // Idle choices
  logic seqset_pending;
  seqset_t seqset_head;
  logic seqset_take;
  logic seqset_room;
  logic close_pending_q;
  logic [StreamIndexW-1:0] close_stream_q;
  logic close_take;
  logic answer_take;
  logic report_take;
  logic select_take;
  logic [StreamIndexW-1:0] report_stream;
  logic [StreamIndexW-1:0] unrec_stream;

  // Records
  logic stamp_waiting;
  logic alloc_write;
  logic [WindowW-1:0] alloc_index;
  logic [RecordTimeW-1:0] record_time[Records];
  logic [WindowW-1:0] record_index[Records];
  logic [PathW-1:0] record_path[Records];
  logic [Records-1:0] record_departed;

  // Steps
  logic [SeqW-1:0] ack_new;
  logic move_valid;
  logic [SeqW-1:0] move_to;
  logic [Words-1:0] move_full;
  logic move_old_zero;
  logic move_new_zero;
  logic move_wait_passed;
  logic [WordIndexW-1:0] zero_word;
  logic [WordPackets-1:0] zero_slots;
  logic [Records-1:0] record_passed;
  logic [Records-1:0] rearm;
  logic walk_start;
  logic walk_end;
  logic map_start;
  logic [WordIndexW-1:0] map_word;
  logic [WordPackets-1:0] map_apply;
  logic [WordPackets-1:0] map_bits;

  // Word read and selection
  logic select_read;
  logic [WordIndexW-1:0] word;
  logic [WordPackets-1:0] word_pending;
  logic [Records-1:0] map_free;
  logic [WordPackets-1:0] map_pending;
  logic [WordPackets-1:0] map_closed;
  logic [WordPackets-1:0] walk_open;
  logic [WordPackets-1:0] walk_passed;
  logic [SeqW-1:0] walk_to;

  // Answers and closes
  logic answer_live;
  logic answer_write;
  logic [SeqW-1:0] answer_offset;
  logic [WindowW-1:0] close_index;
  logic [SeqW-1:0] close_seq;

  // Stream updates of this cycle
  logic upd_ack;
  logic [Words-1:0] upd_valid_clear;
  logic [Words-1:0] upd_valid_set;
  logic [Words-1:0] upd_pend_clear;
  logic [Words-1:0] upd_pend_set;
  logic [Words-1:0] upd_closed_clear;
  logic [Words-1:0] upd_closed_set;
  logic [Records-1:0] upd_busy_clear;
  logic [Records-1:0] upd_busy_set;
  logic upd_wait_set;


  // ========================================================================
  // Idle choices
  // ========================================================================

  jsn_fifo #(
      .T    (seqset_t),
      .DEPTH(SeqsetDepth)
  ) u_seqset (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seqset_valid_i),
      .in_ready (seqset_room),
      .in_data  ({seqset_stream_i, seqset_value_i}),
      .out_valid(seqset_pending),
      .out_ready(seqset_take),
      .out_data (seqset_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign report_stream = StreamIndexW'(report_i.stream);

  // The first waiting request is chosen. A request on a stream other than
  // the one in the register starts a load, and the choice is made again
  // once the register holds the stream.
  always_comb begin
    choice_valid  = 1'b1;
    choice_stream = select_stream_i;
    if (close_pending_q) choice_stream = close_stream_q;
    else if (seqset_pending) choice_stream = seqset_head.stream;
    else if (answer_valid_i) choice_stream = answer_stream_i;
    else if (report_valid_i && !stamp_waiting) choice_stream = report_stream;
    else choice_valid = select_valid_i;
  end

  // A stream in the shadow register is swapped in for one cycle instead of
  // a load, and a stream whose prefetch is filling the shadow waits for it.
  // A load reads the RAMs one cycle after the choice, from the registered
  // stream, to keep the choice off the RAM address and the N read
  // multiplexer.
  assign hit = reg_valid && (reg_stream == choice_stream);
  assign swap = rst_n && (state_q == StIdle) && choice_valid && !hit && shadow_valid &&
      (shadow_stream == choice_stream);
  assign load = rst_n && (state_q == StIdle) && choice_valid && !hit && !swap &&
      !(prefetch_busy && (prefetch_stream == choice_stream));
  assign load_read = (state_q == StFetch);

  // The stream of the report at the input is read into the shadow register
  // while an operation runs, so that the report does not wait for a load
  assign prefetch = rst_n && (state_q != StIdle) && (state_q != StFetch) && (state_q != StLoad) &&
      report_valid_i && !(reg_valid && (reg_stream == report_stream)) && !shadow_valid &&
      !prefetch_busy;

  // A close goes before a NEXT_SEQ write, because its packet was closed
  // when the queue took the event, before the write
  assign close_take = (state_q == StIdle) && hit && close_pending_q;
  assign seqset_take = (state_q == StIdle) && hit && !close_pending_q && seqset_pending;
  assign answer_take = (state_q == StIdle) && hit && !seqset_pending && !close_pending_q &&
      answer_valid_i;
  assign report_ready_o = rst_n && (state_q == StIdle) && hit && !seqset_pending &&
      !close_pending_q && !answer_valid_i && !stamp_waiting;
  assign report_take = report_ready_o && report_valid_i;
  assign select_ready_o = rst_n && (state_q == StIdle) && hit && !seqset_pending &&
      !close_pending_q && !answer_valid_i && !report_take;
  assign select_take = select_ready_o && select_valid_i && !select_probe_i;
  assign answer_ready_o = answer_take;
  assign op_stream = (state_q == StIdle) ? choice_stream : stream_q;
  assign probe_seq_o = op_next;

  // ========================================================================
  // Per-stream state
  // ========================================================================

  jsn_retx_context #(
      .Cfg(Cfg)
  ) u_context (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_i            (load_read),
      .load_stream_i     (stream_q),
      .load_step_i       (state_q == StLoad),
      .reg_valid_o       (reg_valid),
      .reg_stream_o      (reg_stream),
      .prefetch_i        (prefetch),
      .prefetch_stream_i (report_stream),
      .swap_i            (swap),
      .shadow_valid_o    (shadow_valid),
      .shadow_stream_o   (shadow_stream),
      .prefetch_busy_o   (prefetch_busy),
      .prefetch_stream_o (prefetch_stream),
      .upd_reset_i       (seqset_take),
      .upd_reset_value_i (seqset_head.value),
      .upd_base_i        (move_valid),
      .upd_base_value_i  (move_to),
      .upd_ack_i         (upd_ack),
      .upd_ack_value_i   (ack_new),
      .upd_valid_clear_i (upd_valid_clear),
      .upd_valid_set_i   (upd_valid_set),
      .upd_pend_clear_i  (upd_pend_clear),
      .upd_pend_set_i    (upd_pend_set),
      .upd_closed_clear_i(upd_closed_clear),
      .upd_closed_set_i  (upd_closed_set),
      .upd_busy_clear_i  (upd_busy_clear),
      .upd_busy_set_i    (upd_busy_set),
      .upd_wait_set_i    (upd_wait_set),
      .upd_wait_index_i  (answer_seq_i[WindowW-1:0]),
      .op_ack_o          (op_ack),
      .op_base_o         (op_base),
      .op_next_o         (op_next),
      .op_valid_o        (op_valid),
      .op_pend_hint_o    (op_pend_hint),
      .op_closed_hint_o  (op_closed_hint),
      .op_busy_o         (op_busy),
      .op_wait_index_o   (op_wait_index),
      .pair_change_o     (pair_change),
      .pair_ack_o        (pair_ack),
      .pair_base_o       (pair_base),
      .grant_valid_i     (grant_valid_i),
      .grant_stream_i    (grant_stream_i),
      .grant_seq_i       (grant_seq_i),
      .pending_o         (pending_o),
      .record_full_o     (record_full_o),
      .open_o            (open_o),
      .ram_enable_o      (context_ram_enable),
      .busy_o            (context_busy)
  );

  jsn_retx_outputs #(
      .Cfg    (Cfg),
      .ack_t  (ack_t),
      .event_t(event_t)
  ) u_outputs (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid_i       (reg_valid && (state_q != StLoad)),
      .op_stream_i      (reg_stream),
      .pair_change_i    (pair_change),
      .pair_ack_i       (pair_ack),
      .pair_base_i      (pair_base),
      .upd_reset_i      (seqset_take),
      .upd_wait_set_i   (upd_wait_set),
      .upd_wait_seq_i   (answer_seq_i),
      .upd_wait_clear_i (close_take),
      .upd_wait_passed_i(move_wait_passed),
      .op_wait_o        (op_wait),
      .op_passed_o      (op_passed),
      .engine_busy_i    (state_q != StIdle),
      .engine_stream_i  (stream_q),
      .report_valid_i   (report_valid_i),
      .report_stream_i  (report_stream),
      .seqset_valid_i   (seqset_pending),
      .seqset_stream_i  (seqset_head.stream),
      .close_pending_i  (close_pending_q),
      .waiting_o        (waiting_o),
      .ack_valid_o      (ack_valid_o),
      .ack_ready_i      (ack_ready_i),
      .ack_o            (ack_o),
      .unrec_valid_o    (unrec_valid_o),
      .unrec_ready_i    (unrec_ready_i),
      .unrec_o          (unrec_o),
      .unrec_stream_o   (unrec_stream),
      .ram_enable_o     (outputs_ram_enable),
      .busy_o           (outputs_busy)
  );

  // ========================================================================
  // Records
  // ========================================================================

  jsn_retx_records #(
      .Cfg(Cfg)
  ) u_records (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid_i  (alloc_write),
      .alloc_stream_i (reg_stream),
      .alloc_record_i (select_record_o),
      .alloc_index_i  (alloc_index),
      .alloc_path_i   (select_path_i),
      .stamp_valid_i  (stamp_valid_i),
      .stamp_stream_i (stamp_stream_i),
      .stamp_record_i (stamp_record_i),
      .stamp_time_i   (stamp_time_i),
      .stamp_waiting_o(stamp_waiting),
      .read_valid_i   (report_take),
      .read_stream_i  (report_stream),
      .record_time_o  (record_time),
      .record_index_o (record_index),
      .record_path_o  (record_path),
      .record_departed_o(record_departed),
      .ram_enable_o     (records_ram_enable)
  );

  // ========================================================================
  // Base move, report step and map word choice
  // ========================================================================

  // At the handshake the engine stream is the report's stream, so the report
  // takes its ACK point, next sequence number and departed flags from the
  // engine's read ports rather than from three more 128-way multiplexers.
  jsn_retx_step #(
      .Records(Records)
  ) u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .report_take_i     (report_take),
      .report_step_i     (state_q == StReport),
      .zero_step_i       (state_q == StZero),
      .next_step_i       (state_q == StNext),
      .walk_step_i       (state_q == StWalk),
      .walk_q_i          (walk_q),
      .need_clear_i      (close_take),
      .op_base_i         (op_base),
      .op_valid_i        (op_valid),
      .op_closed_hint_i  (op_closed_hint),
      .op_busy_i         (op_busy),
      .op_wait_i         (op_wait),
      .op_wait_index_i   (op_wait_index),
      .report_base_i     (report_i.base),
      .report_loss_map_i (report_i.loss_map),
      .report_echo_i     (report_i.echo_time),
      .report_path_i     (report_i.path),
      .report_ack_point_i(report_i.ack_point),
      .report_ack_i      (op_ack),
      .report_next_i     (op_next),
      .ack_new_o         (ack_new),
      .ack_rejected_o    (ack_rejected_o),
      .record_time_i     (record_time),
      .record_index_i    (record_index),
      .record_path_i     (record_path),
      .record_departed_i (record_departed),
      .walk_to_i         (walk_to),
      .walk_open_i       (walk_open),
      .walk_passed_i     (walk_passed),
      .move_valid_o      (move_valid),
      .move_to_o         (move_to),
      .move_full_o       (move_full),
      .move_old_zero_o   (move_old_zero),
      .move_new_zero_o   (move_new_zero),
      .move_wait_passed_o(move_wait_passed),
      .zero_word_o       (zero_word),
      .zero_slots_o      (zero_slots),
      .record_passed_o   (record_passed),
      .rearm_o           (rearm),
      .walk_start_o      (walk_start),
      .walk_end_o        (walk_end),
      .map_start_o       (map_start),
      .map_word_o        (map_word),
      .map_apply_o       (map_apply),
      .map_bits_o        (map_bits)
  );

  // ========================================================================
  // Answers and closes
  // ========================================================================

  // An answer applies only while its packet is pending in the window. Its
  // record stays busy exactly that long, and the busy bit also drops an
  // answer that meets a NEXT_SEQ write.
  assign answer_offset = answer_seq_i - op_base;
  assign answer_live = (answer_offset < SeqW'(WindowPackets)) && seq_before(
      answer_seq_i, op_next
  ) && op_busy[answer_record_i];

  assign answer_write = answer_take && answer_live &&
      (answer_status_i inside {GrantOk, GrantBelowAck});

  assign close_index = op_wait_index;
  assign close_seq = window_seq(op_base, close_index);

  // ========================================================================
  // Window RAM, word read and selection
  // ========================================================================

  jsn_retx_access #(
      .Cfg(Cfg)
  ) u_access (
      .clk            (clk),
      .rst_n          (rst_n),
      .state_i        (state_q),
      .op_stream_i    (reg_stream),
      .op_base_i      (op_base),
      .op_valid_i     (op_valid),
      .op_pend_hint_i (op_pend_hint),
      .op_busy_i      (op_busy),
      .close_write_i  (close_take && !op_passed),
      .close_index_i  (close_index),
      .answer_write_i (answer_write),
      .answer_index_i (answer_seq_i[WindowW-1:0]),
      .answer_record_i(answer_record_i),
      .answer_status_i(answer_status_i),
      .select_take_i  (select_take),
      .select_read_o  (select_read),
      .select_done_o  (select_done_o),
      .select_found_o (select_found_o),
      .select_seq_o   (select_seq_o),
      .select_record_o(select_record_o),
      .alloc_write_o  (alloc_write),
      .alloc_index_o  (alloc_index),
      .zero_word_i    (zero_word),
      .zero_slots_i   (zero_slots),
      .walk_start_i   (walk_start),
      .map_start_i    (map_start),
      .map_word_i     (map_word),
      .map_apply_i    (map_apply),
      .map_bits_i     (map_bits),
      .rearm_i        (rearm),
      .word_o         (word),
      .word_pending_o (word_pending),
      .map_free_o     (map_free),
      .map_pending_o  (map_pending),
      .map_closed_o   (map_closed),
      .walk_open_o    (walk_open),
      .walk_passed_o  (walk_passed),
      .walk_to_o      (walk_to),
      .ram_enable_o   (access_ram_enable)
  );

  // ========================================================================
  // Engine sequence
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= StIdle;
      stream_q        <= '0;
      walk_q          <= 1'b0;
      zero_count_q    <= '0;
      close_pending_q <= 1'b0;
      close_stream_q  <= '0;
    end else begin
      if (unrec_valid_o && unrec_ready_i) begin
        close_pending_q <= 1'b1;
        close_stream_q  <= unrec_stream;
      end else if (close_take) begin
        close_pending_q <= 1'b0;
      end

      unique case (state_q)
        StIdle: begin
          stream_q <= op_stream;
          if (load) begin
            state_q <= StFetch;
          end else if (close_take) begin
            walk_q <= !op_passed && (close_seq == op_base);
            if (!op_passed && (close_seq == op_base)) state_q <= StNext;
          end else if (report_take) begin
            state_q <= StReport;
          end else if (select_read) begin
            state_q <= StSelect;
          end
        end
        StReport: begin
          walk_q       <= move_valid;
          zero_count_q <= 2'(move_old_zero) + 2'(move_new_zero);
          state_q      <= (move_old_zero || move_new_zero) ? StZero : StNext;
        end
        StZero: begin
          zero_count_q <= zero_count_q - 1'b1;
          if (zero_count_q == 2'd1) state_q <= StNext;
        end
        StNext: begin
          if (walk_start) begin
            state_q <= StWalk;
          end else if (map_start) begin
            state_q <= StMap;
          end else begin
            state_q <= StIdle;
          end
          if (!walk_start) walk_q <= 1'b0;
        end
        StWalk: begin
          walk_q       <= (walk_open == '0);
          zero_count_q <= 2'(move_old_zero) + 2'(move_new_zero);
          if (move_old_zero || move_new_zero) begin
            state_q <= StZero;
          end else if (map_start) begin
            state_q <= StMap;
          end else begin
            state_q <= walk_end ? StIdle : StNext;
          end
        end
        StMap: begin
          state_q <= StNext;
        end
        StSelect: begin
          if (select_done_o) state_q <= StIdle;
        end
        StFetch: begin
          state_q <= StLoad;
        end
        StLoad: begin
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // ========================================================================
  // Stream updates
  // ========================================================================

  always_comb begin
    logic [Words-1:0] word_bit;
    word_bit         = Words'(1) << word;
    upd_ack          = (state_q == StReport) && (ack_new != op_ack);
    upd_valid_clear  = move_valid ? move_full : '0;
    upd_valid_set    = '0;
    upd_pend_clear   = upd_valid_clear;
    upd_pend_set     = '0;
    upd_closed_clear = upd_valid_clear;
    upd_closed_set   = '0;
    upd_busy_clear   = '0;
    upd_busy_set     = '0;
    upd_wait_set     = 1'b0;
    if (state_q == StReport) upd_busy_clear = record_passed & {Records{move_valid}};
    if (state_q == StMap) begin
      upd_valid_set    = word_bit;
      upd_pend_clear   = word_bit;
      upd_pend_set     = (map_pending != '0) ? word_bit : '0;
      upd_closed_clear = word_bit;
      upd_closed_set   = (map_closed != '0) ? word_bit : '0;
      upd_busy_clear   = map_free;
    end
    if ((state_q == StIdle) && close_take && !op_passed) begin
      upd_closed_set = Words'(1) << close_index[WindowW-1:OffsetW];
    end
    if (answer_take) begin
      upd_busy_clear = (answer_live && (answer_status_i == GrantOk)) ? '0 :
          (Records'(1) << answer_record_i);
      upd_wait_set = answer_live && (answer_status_i == GrantLeftRing);
    end
    if (state_q == StSelect) begin
      if (alloc_write) upd_busy_set = Records'(1) << select_record_o;
      if (word_pending == '0) upd_pend_clear = word_bit;
    end
  end

  assign record_free_valid_o = (upd_busy_clear != '0) || seqset_take;
  assign record_free_stream_o = reg_stream;
  assign record_free_mask_o = seqset_take ? '1 : upd_busy_clear;

  // ========================================================================
  // Activity
  // ========================================================================

  assign ram_enable_o = access_ram_enable || records_ram_enable || context_ram_enable ||
      outputs_ram_enable;

  assign busy_o = (state_q != StIdle) || seqset_pending || close_pending_q || stamp_waiting ||
      ack_rejected_o || context_busy || outputs_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_seqset_room :
  assert property (@(posedge clk) disable iff (!rst_n) seqset_valid_i |-> seqset_room)
  else $error("jsn_retx_window: initial sequence number write lost");

  a_close_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_o && unrec_ready_i |-> !close_pending_q)
  else $error("jsn_retx_window: event accepted while a close waits");

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == StReport) |-> ##[1:ReportBound] (state_q == StIdle))
  else $error("jsn_retx_window: report not finished in %0d cycles", ReportBound);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
