// ==========================================================================
// jsn_ingest.sv : ingest segmenter and DRAM write master
// ==========================================================================

module jsn_ingest
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      alloc_req_t   = jsn_pkg::alloc_req_t,
    parameter type      alloc_rsp_t   = jsn_pkg::alloc_rsp_t,
    parameter type      commit_req_t  = jsn_pkg::commit_req_t,
    parameter type      commit_rsp_t  = jsn_pkg::commit_rsp_t,
    parameter type      stat_stream_t = jsn_pkg::stat_stream_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  time_t                          time_i,
    input  logic                           cfg_wr_valid_i,
    input  cfg_write_t                     cfg_wr_i,
    input  logic                           s_tvalid_i,
    output logic                           s_tready_o,
    input  logic         [IngestDataW-1:0] s_tdata_i,
    input  logic         [IngestKeepW-1:0] s_tkeep_i,
    input  logic                           s_tlast_i,
    input  logic         [    StreamW-1:0] s_tdest_i,
    input  logic                           s_sample_valid_i,
    input  logic                           s_sample_enabled_i,
    input  logic         [  SegUnitsW-1:0] s_sample_segment_i,
    input  logic         [    StreamW-1:0] lookup_stream_i,
    output logic                           lookup_enabled_o,
    output logic         [  SegUnitsW-1:0] lookup_segment_o,
    output logic                           alloc_req_valid_o,
    input  logic                           alloc_req_ready_i,
    output alloc_req_t                     alloc_req_o,
    input  logic                           alloc_rsp_valid_i,
    input  alloc_rsp_t                     alloc_rsp_i,
    output logic                           commit_valid_o,
    input  logic                           commit_ready_i,
    output commit_req_t                    commit_o,
    input  logic                           commit_rsp_valid_i,
    input  commit_rsp_t                    commit_rsp_i,
    output logic [Cfg.num_streams-1:0]     stopped_o,
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,
    output axi_addr_t                      aw_o,
    output logic                           w_valid_o,
    input  logic                           w_ready_i,
    output axi_wdata_t                     w_o,
    input  logic                           b_valid_i,
    output logic                           b_ready_o,
    input  axi_bresp_t                     b_i,
    output count_pulse_t                   count_o,
    output logic                           active_o,
    output logic                           stat_commit_valid_o,
    output stat_stream_t                   stat_commit_o,
    output logic                           stat_protocol_valid_o,
    output stat_stream_t                   stat_protocol_o
);

  // ========================================================================
  // Sizes
  // ========================================================================

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned StreamIdxW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned StageBeats = Cfg.stage_beats;
  localparam int unsigned StageIdxW = $clog2(StageBeats);
  localparam int unsigned KeepIndexW = $clog2(IngestKeepW);
  localparam int unsigned NumRecords = 16;
  localparam int unsigned RecIdxW = $clog2(NumRecords);
  localparam int unsigned MaxBeats = MaxPayload / BeatBytes;
  localparam int unsigned BeatCountW = $clog2(MaxBeats + 1);
  localparam int unsigned BeatBits = $clog2(BeatBytes);
  localparam int unsigned ByteCountW = $clog2(BeatBytes + 1);
  localparam int unsigned CsumWords = IngestDataW / 16;
  localparam int unsigned CsumPipeline = 1;
  localparam int unsigned CsumLatency = CsumPipeline + 1;
  localparam int unsigned CloseDelay = CsumLatency + 1;
  localparam int unsigned SegmentReset = 128;

  typedef logic [RecIdxW:0] rec_ptr_t;
  typedef logic [StageIdxW:0] stage_ptr_t;

  // ========================================================================
  // Record pointers
  // ========================================================================

  // Records are opened at the first beat and freed at the commit's
  // response. The pointers follow one another: commit response, commit,
  // write response, write schedule, allocation response, allocation
  // request and open.
  rec_ptr_t                   open_ptr;
  rec_ptr_t                   request_ptr;
  rec_ptr_t                   response_ptr;
  rec_ptr_t                   bresp_ptr;
  rec_ptr_t                   commit_ptr;
  rec_ptr_t                   counted_ptr;

  // ========================================================================
  // Stream configuration copy
  // ========================================================================

  logic                       stream_enable   [NumStreams];
  logic     [ NumStreams-1:0] stream_stopped;
  logic     [  SegUnitsW-1:0] stream_segment  [NumStreams];
  logic                       cfg_stream_hit;
  logic     [ StreamIdxW-1:0] cfg_stream;
  logic     [            5:0] cfg_offset;

  assign cfg_stream = StreamIdxW'(cfg_wr_i.addr[6+:StreamW]);
  assign cfg_offset = cfg_wr_i.addr[5:0];
  assign cfg_stream_hit = cfg_wr_valid_i &&
      (cfg_wr_i.addr[ApbAddrW-1:6+StreamW] == RegStreamBase[ApbAddrW-1:6+StreamW]) &&
      (32'(cfg_wr_i.addr[6+:StreamW]) < NumStreams);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        stream_enable[s]  <= 1'b0;
        stream_segment[s] <= SegUnitsW'(SegmentReset);
      end
    end else if (cfg_stream_hit) begin
      if (cfg_offset == StrCtrl) stream_enable[cfg_stream] <= cfg_wr_i.data[0];
      if (cfg_offset == StrSegment) stream_segment[cfg_stream] <= cfg_wr_i.data[SegUnitsW-1:0];
    end
  end

  // A repeated write error of one slot stops its stream until a CTRL write
  // with bit 0 clear. A stop in the same cycle as that write wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_stopped <= '0;
    end else begin
      if (cfg_stream_hit && (cfg_offset == StrCtrl) && !cfg_wr_i.data[0]) begin
        stream_stopped[cfg_stream] <= 1'b0;
      end
      if (commit_rsp_valid_i && commit_rsp_i.stopped) begin
        stream_stopped[StreamIdxW'(commit_rsp_i.stream)] <= 1'b1;
      end
    end
  end

  assign stopped_o = stream_stopped;

  // Lookup for the port buffer, which samples a beat's stream one cycle
  // after its handshake at the port
  assign lookup_enabled_o = stream_enable[StreamIdxW'(lookup_stream_i)] &&
      !stream_stopped[StreamIdxW'(lookup_stream_i)];
  assign lookup_segment_o = stream_segment[StreamIdxW'(lookup_stream_i)];

  // ========================================================================
  // Beat classification
  // ========================================================================

  logic                  in_transfer_q;
  logic                  discard_q;
  logic [   StreamW-1:0] transfer_stream_q;
  logic                  packet_open_q;
  logic [BeatCountW-1:0] packet_beats_q;
  logic [ SegUnitsW-1:0] packet_segment_q;
  logic [   RecIdxW-1:0] packet_index_q;

  logic                  accept;
  logic                  first_beat;
  logic                  dest_in_range;
  logic                  dest_enabled;
  logic                  live_enabled;
  logic [ SegUnitsW-1:0] live_segment;
  logic [   StreamW-1:0] beat_stream;
  logic                  keep_full;
  logic                  keep_contiguous;
  logic                  discard_beat;
  logic                  protocol_error;
  logic                  write_beat;
  logic                  open_packet;
  logic [BeatCountW-1:0] beats_next;
  logic [ SegUnitsW-1:0] segment_now;
  logic                  close_with_beat;
  logic                  close_on_error;
  logic [ByteCountW-1:0] keep_bytes;
  logic [      LenW-1:0] close_length;
  logic [   RecIdxW-1:0] beat_index;

  assign accept = s_tvalid_i && s_tready_o;
  assign first_beat = !in_transfer_q;
  assign dest_in_range = 32'(s_tdest_i) < NumStreams;
  // A beat that waited in the port buffer brings the values of its
  // handshake there, and any other beat reads the table
  assign live_enabled = stream_enable[StreamIdxW'(s_tdest_i)] &&
      !stream_stopped[StreamIdxW'(s_tdest_i)];
  assign dest_enabled = dest_in_range && (s_sample_valid_i ? s_sample_enabled_i : live_enabled);
  assign beat_stream = first_beat ? s_tdest_i : transfer_stream_q;

  // Contiguous from byte 0: no kept byte above a dropped one
  assign keep_full = &s_tkeep_i;
  assign keep_contiguous = s_tkeep_i[0] &&
      ((s_tkeep_i[IngestKeepW-1:1] & ~s_tkeep_i[IngestKeepW-2:0]) == '0);

  assign discard_beat = first_beat ? !dest_enabled : discard_q;
  assign protocol_error = !discard_beat && (!keep_contiguous || (!s_tlast_i && !keep_full) ||
                                            (!first_beat && (s_tdest_i != transfer_stream_q)));
  assign write_beat = accept && !discard_beat && !protocol_error;
  assign open_packet = write_beat && !packet_open_q;
  assign beats_next = packet_open_q ? packet_beats_q + 1'b1 : BeatCountW'(1);
  assign live_segment = stream_segment[StreamIdxW'(beat_stream)];
  assign segment_now = packet_open_q ? packet_segment_q :
      s_sample_valid_i ? s_sample_segment_i : live_segment;
  assign close_with_beat = write_beat && (s_tlast_i || (BeatCountW'(segment_now) == beats_next));
  assign close_on_error = accept && protocol_error && packet_open_q;

  always_comb begin
    keep_bytes = '0;
    for (int i = 0; i < IngestKeepW; i++) keep_bytes = keep_bytes + ByteCountW'(s_tkeep_i[i]);
  end

  // An error ends the packet after its last full beat
  always_comb begin
    if (close_on_error) begin
      close_length = LenW'(packet_beats_q) << BeatBits;
    end else begin
      close_length = (LenW'(beats_next - 1'b1) << BeatBits) + LenW'(keep_bytes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_transfer_q     <= 1'b0;
      discard_q         <= 1'b0;
      transfer_stream_q <= '0;
      packet_open_q     <= 1'b0;
      packet_beats_q    <= '0;
      packet_segment_q  <= '0;
      packet_index_q    <= '0;
    end else if (accept) begin
      in_transfer_q <= !s_tlast_i;
      discard_q     <= !s_tlast_i && (discard_beat || protocol_error);
      if (first_beat) transfer_stream_q <= s_tdest_i;
      packet_open_q <= write_beat && !close_with_beat;
      if (write_beat) packet_beats_q <= beats_next;
      if (open_packet) begin
        packet_segment_q <= segment_now;
        packet_index_q   <= open_ptr[RecIdxW-1:0];
      end
    end
  end

  assign beat_index = packet_open_q ? packet_index_q : open_ptr[RecIdxW-1:0];

  // ========================================================================
  // Packet records
  // ========================================================================

  logic [    StreamW-1:0] rec_stream          [NumRecords];
  logic [  SegUnitsW-1:0] rec_segment         [NumRecords];
  logic [      TimeW-1:0] rec_time            [NumRecords];
  logic [      SlotW-1:0] rec_slot            [NumRecords];
  logic [           31:0] rec_number          [NumRecords];
  logic [   AxiAddrW-1:0] rec_addr            [NumRecords];
  logic [ BeatCountW-1:0] rec_beats           [NumRecords];
  logic [       LenW-1:0] rec_length          [NumRecords];
  logic [      CsumW-1:0] rec_csum            [NumRecords];
  logic                   rec_closed          [NumRecords];
  logic                   rec_error           [NumRecords];

  logic                   records_full;
  logic                   need_record;
  logic                   request_take;
  logic                   finalize;
  logic [    RecIdxW-1:0] finalize_index;
  logic [       LenW-1:0] finalize_length;
  logic [      CsumW-1:0] csum_total;
  logic                   commit_take;
  logic                   bresp_done;
  logic                   bresp_failed;
  logic [    RecIdxW-1:0] response_index;
  logic [    RecIdxW-1:0] counted_index;

  assign response_index = response_ptr[RecIdxW-1:0];
  assign counted_index = counted_ptr[RecIdxW-1:0];
  assign records_full = (open_ptr - counted_ptr) == rec_ptr_t'(NumRecords);
  assign need_record = !packet_open_q && !(in_transfer_q && discard_q);

  always_ff @(posedge clk) begin
    if (open_packet) begin
      rec_stream[open_ptr[RecIdxW-1:0]]  <= beat_stream;
      rec_segment[open_ptr[RecIdxW-1:0]] <= segment_now;
      rec_time[open_ptr[RecIdxW-1:0]]    <= time_i.tod;
    end
    if (write_beat) rec_beats[beat_index] <= beats_next;
    if (alloc_rsp_valid_i) begin
      rec_slot[response_index]   <= alloc_rsp_i.slot;
      rec_addr[response_index]   <= alloc_rsp_i.addr;
      rec_number[response_index] <= alloc_rsp_i.number;
    end
    if (finalize) begin
      rec_length[finalize_index] <= finalize_length;
      rec_csum[finalize_index]   <= csum_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRecords; r++) begin
        rec_closed[r] <= 1'b0;
        rec_error[r]  <= 1'b0;
      end
    end else begin
      if (open_packet) rec_closed[open_ptr[RecIdxW-1:0]] <= 1'b0;
      if (finalize) rec_closed[finalize_index] <= 1'b1;
      if (bresp_done) rec_error[bresp_ptr[RecIdxW-1:0]] <= bresp_failed;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ptr     <= '0;
      request_ptr  <= '0;
      response_ptr <= '0;
      commit_ptr   <= '0;
      counted_ptr  <= '0;
    end else begin
      if (open_packet) open_ptr <= open_ptr + 1'b1;
      if (request_take) request_ptr <= request_ptr + 1'b1;
      if (alloc_rsp_valid_i) response_ptr <= response_ptr + 1'b1;
      if (commit_take) commit_ptr <= commit_ptr + 1'b1;
      if (commit_rsp_valid_i) counted_ptr <= counted_ptr + 1'b1;
    end
  end

  // ========================================================================
  // Allocation requests
  // ========================================================================

  assign alloc_req_valid_o   = request_ptr != open_ptr;
  assign alloc_req_o.stream  = rec_stream[request_ptr[RecIdxW-1:0]];
  assign alloc_req_o.segment = rec_segment[request_ptr[RecIdxW-1:0]];
  assign request_take        = alloc_req_valid_o && alloc_req_ready_i;

  // ========================================================================
  // Payload checksum
  // ========================================================================

  logic [  CsumWords-1:0][15:0] csum_words;
  logic                         csum_valid;
  logic [           15:0]       csum_sum;
  logic [CsumLatency-1:0]       first_tag;
  logic [CsumLatency-1:0]       sum_tag;
  logic [           15:0]       csum_acc;

  // Big-endian words, dropped bytes read as zero
  always_comb begin
    for (int w = 0; w < CsumWords; w++) begin
      csum_words[w][15:8] = s_tdata_i[16*w+:8] & {8{s_tkeep_i[2*w]}};
      csum_words[w][7:0]  = s_tdata_i[16*w+8+:8] & {8{s_tkeep_i[2*w+1]}};
    end
  end

  jsn_csum_tree #(
      .NUM_WORDS(CsumWords),
      .PIPELINE (CsumPipeline)
  ) u_csum_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_beat),
      .in_words (csum_words),
      .out_valid(csum_valid),
      .out_sum  (csum_sum)
  );

  // Beat and first-beat tags travel beside the tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_tag <= '0;
      sum_tag   <= '0;
    end else begin
      first_tag <= {first_tag[CsumLatency-2:0], open_packet};
      sum_tag   <= {sum_tag[CsumLatency-2:0], write_beat};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_acc <= '0;
    end else if (csum_valid) begin
      csum_acc <= first_tag[CsumLatency-1] ? csum_sum : csum_add(csum_acc, csum_sum);
    end
  end

  assign csum_total = csum_acc;

  // ========================================================================
  // Packet close
  // ========================================================================

  // A close waits until the tree has summed the packet's last beat. The next
  // packet's first sum lands one cycle later, so the total is read in time.
  logic               close_valid[CloseDelay];
  logic [RecIdxW-1:0] close_index[CloseDelay];
  logic [   LenW-1:0] close_len  [CloseDelay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < CloseDelay; d++) close_valid[d] <= 1'b0;
    end else begin
      close_valid[0] <= close_with_beat || close_on_error;
      for (int d = 1; d < CloseDelay; d++) close_valid[d] <= close_valid[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (close_with_beat || close_on_error) begin
      close_index[0] <= beat_index;
      close_len[0]   <= close_length;
    end
    for (int d = 1; d < CloseDelay; d++) begin
      if (close_valid[d-1]) begin
        close_index[d] <= close_index[d-1];
        close_len[d]   <= close_len[d-1];
      end
    end
  end

  assign finalize        = close_valid[CloseDelay-1];
  assign finalize_index  = close_index[CloseDelay-1];
  assign finalize_length = close_len[CloseDelay-1];

  // ========================================================================
  // Staging buffer
  // ========================================================================

  stage_ptr_t                   stage_wr_ptr;
  stage_ptr_t                   stage_rd_ptr;
  logic                         stage_full;
  logic                         stage_pop;
  logic       [            2:0] stage_count;
  logic       [IngestDataW-1:0] stage_data;
  logic       [ KeepIndexW-1:0] stage_last_byte;
  logic       [ KeepIndexW-1:0] keep_last_byte;
  logic                         stage_busy;

  assign stage_full = (stage_wr_ptr - stage_rd_ptr) == stage_ptr_t'(StageBeats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_ptr <= '0;
      stage_rd_ptr <= '0;
    end else begin
      if (write_beat) stage_wr_ptr <= stage_wr_ptr + 1'b1;
      if (stage_pop) stage_rd_ptr <= stage_rd_ptr + 1'b1;
    end
  end

  // A written beat's tkeep is contiguous, so its last byte index is kept
  assign keep_last_byte = KeepIndexW'(keep_bytes - 1'b1);

  // The beat checks decide the push a cycle ahead of the RAM write, to keep
  // them off the RAM mask. The data load with every accepted beat, so only
  // the push flag waits on the checks. The buffer's count includes this beat.
  logic                   push_q;
  logic [IngestDataW-1:0] push_data_q;
  logic [ KeepIndexW-1:0] push_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= write_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      push_data_q <= s_tdata_i;
      push_side_q <= keep_last_byte;
    end
  end

  jsn_ingest_stage #(
      .DataW(IngestDataW),
      .SideW(KeepIndexW),
      .Depth(StageBeats)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_q),
      .push_data_i(push_data_q),
      .push_side_i(push_side_q),
      .pop_i      (stage_pop),
      .out_count_o(stage_count),
      .out_data_o (stage_data),
      .out_side_o (stage_last_byte),
      .busy_o     (stage_busy)
  );

  // Held low in reset. A full staging buffer, or a full record table when
  // the next beat may open a packet, are the only other reasons.
  assign s_tready_o = rst_n && !stage_full && !(records_full && need_record);

  // ========================================================================
  // Write master
  // ========================================================================

  logic [   RecIdxW-1:0] schedule_index;
  logic [   RecIdxW-1:0] w_index;
  descriptor_t           descriptor;
  logic                  bresp_stray;
  logic                  write_busy;

  always_comb begin
    descriptor               = '0;
    descriptor.sample_time   = rec_time[w_index];
    descriptor.length        = 16'(rec_length[w_index]);
    descriptor.csum          = rec_csum[w_index];
    descriptor.packet_number = rec_number[w_index];
    descriptor.stream        = 8'(rec_stream[w_index]);
  end

  jsn_ingest_write #(
      .NumRecords(NumRecords)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .response_ptr_i   (response_ptr),
      .schedule_index_o (schedule_index),
      .schedule_beats_i (rec_beats[schedule_index]),
      .schedule_addr_i  (rec_addr[schedule_index]),
      .schedule_closed_i(rec_closed[schedule_index]),
      .stage_count_i    (stage_count),
      .stage_data_i     (stage_data),
      .stage_last_byte_i(stage_last_byte),
      .stage_pop_o      (stage_pop),
      .w_index_o        (w_index),
      .descriptor_i     (descriptor),
      .bresp_done_o     (bresp_done),
      .bresp_error_o    (bresp_failed),
      .bresp_ptr_o      (bresp_ptr),
      .bresp_stray_o    (bresp_stray),
      .aw_valid_o       (aw_valid_o),
      .aw_ready_i       (aw_ready_i),
      .aw_o             (aw_o),
      .w_valid_o        (w_valid_o),
      .w_ready_i        (w_ready_i),
      .w_o              (w_o),
      .b_valid_i        (b_valid_i),
      .b_ready_o        (b_ready_o),
      .b_i              (b_i),
      .busy_o           (write_busy)
  );

  // ========================================================================
  // Commit
  // ========================================================================

  logic [RecIdxW-1:0] commit_index;

  assign commit_index         = commit_ptr[RecIdxW-1:0];
  assign commit_valid_o       = commit_ptr != bresp_ptr;
  assign commit_o.stream      = rec_stream[commit_index];
  assign commit_o.slot        = rec_slot[commit_index];
  assign commit_o.write_error = rec_error[commit_index];
  assign commit_take          = commit_valid_o && commit_ready_i;

  // ========================================================================
  // Counters
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else begin
      count_o                     <= '0;
      count_o[CntIngestDisabled]  <= accept && first_beat && !dest_enabled;
      count_o[CntIngestProtocol]  <= accept && protocol_error;
      count_o[CntWriteError]      <= commit_rsp_valid_i && commit_rsp_i.dropped;
      count_o[CntStrayWriteResp]  <= bresp_stray;
      count_o[CntPacketsIngested] <= commit_rsp_valid_i && !commit_rsp_i.dropped;
    end
  end

  // ========================================================================
  // Statistics
  // ========================================================================

  // A packet is counted at its commit response, which tells whether the
  // buffer manager kept it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_commit_valid_o   <= 1'b0;
      stat_protocol_valid_o <= 1'b0;
    end else begin
      stat_commit_valid_o   <= commit_rsp_valid_i && !commit_rsp_i.dropped;
      stat_protocol_valid_o <= accept && protocol_error;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_rsp_valid_i) begin
      stat_commit_o.stream <= rec_stream[counted_index];
      stat_commit_o.amount <= StatAmountW'(rec_length[counted_index]);
    end
    if (accept && protocol_error) begin
      stat_protocol_o.stream <= beat_stream;
      stat_protocol_o.amount <= StatAmountW'(1);
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // The gate is open in reset, because a reset held from power-up has no
  // falling edge and is then applied by the clock alone. The burst queue
  // raises its in_ready on the first edge after reset, so the gate stays
  // open for that edge too.
  logic settled_q;
  logic close_pending;
  logic pulses_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_comb begin
    close_pending = 1'b0;
    for (int d = 0; d < CloseDelay; d++) close_pending = close_pending || close_valid[d];
  end

  assign pulses_pending = (count_o != '0) || stat_commit_valid_o || stat_protocol_valid_o;

  assign active_o = !rst_n || !settled_q || cfg_wr_valid_i || s_tvalid_i || alloc_rsp_valid_i ||
      commit_rsp_valid_i || b_valid_i || alloc_req_valid_o || commit_valid_o || write_busy ||
      stage_busy || close_pending ||
      (sum_tag != '0) || (first_tag != '0) || pulses_pending;

  logic unused_inputs;
  assign unused_inputs = ^{time_i.cycle, time_i.tick, time_i.ticks, cfg_wr_i.data,
                           alloc_rsp_i.stream, commit_rsp_i.stream, lookup_stream_i};

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  // Pointer wrap needs a power of two, and a full burst must fit
  initial begin
    assert ((StageBeats & (StageBeats - 1)) == 0 && StageBeats >= MaxBurstBeats)
    else $fatal(1, "jsn_ingest: stage_beats %0d unusable", StageBeats);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n

  // Handshakes
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_req_valid_o && !alloc_req_ready_i |=>
                   alloc_req_valid_o && $stable(
      alloc_req_o
  ))
  else $error("jsn_ingest: allocation request changed before it was taken");

  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_o
  ))
  else $error("jsn_ingest: commit changed before it was taken");

  // Buffers
  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write_beat |-> !stage_full)
  else $error("jsn_ingest: beat written into a full staging buffer");

  a_stage_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> stage_rd_ptr != stage_wr_ptr)
  else $error("jsn_ingest: staging buffer read while empty");

  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) open_packet |-> !records_full)
  else $error("jsn_ingest: packet opened with every record in use");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_rsp_valid_i |-> response_ptr != request_ptr)
  else $error("jsn_ingest: allocation response with no request outstanding");

  a_response_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_rsp_valid_i |-> alloc_rsp_i.stream == rec_stream[response_index])
  else $error("jsn_ingest: allocation response for another stream");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_rsp_valid_i |-> (counted_ptr != commit_ptr) &&
                   (commit_rsp_i.stream == rec_stream[counted_index]))
  else $error("jsn_ingest: commit response with no commit outstanding");

  a_response_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_rsp_valid_i |-> alloc_rsp_i.addr[BeatBits-1:0] == '0)
  else $error("jsn_ingest: slot address not 64-byte aligned");

  // Activity, checked whenever the gate is open
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_wr_valid_i || s_tvalid_i || alloc_rsp_valid_i || commit_rsp_valid_i ||
                   b_valid_i |-> active_o)
  else $error("jsn_ingest: input valid while inactive");

  a_active_stage :
  assert property (@(posedge clk) disable iff (!rst_n) stage_busy |-> active_o)
  else $error("jsn_ingest: staging RAM busy while inactive");

  // Configuration
  a_segment_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_stream_hit && (cfg_offset == StrSegment) |->
                   (cfg_wr_i.data >= 1) && (cfg_wr_i.data <= MaxBeats))
  else $error("jsn_ingest: SEGMENT write of %0d out of range", cfg_wr_i.data);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
