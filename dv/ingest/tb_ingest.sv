// ==========================================================================
// tb_ingest.sv : unit testbench of the ingest segmenter
// ==========================================================================

module tb_ingest;
  import jsn_pkg::*;
  import tb_ingest_pkg::*;

`ifdef TB_STAGE_BEATS
  localparam jsn_cfg_t Cfg = '{
      num_streams: JsnCfgSmall.num_streams,
      num_paths: JsnCfgSmall.num_paths,
      num_ports: JsnCfgSmall.num_ports,
      num_read_ids: JsnCfgSmall.num_read_ids,
      num_parity_ctx: JsnCfgSmall.num_parity_ctx,
      window_packets: JsnCfgSmall.window_packets,
      egress_buf_beats: JsnCfgSmall.egress_buf_beats,
      retx_area_beats: JsnCfgSmall.retx_area_beats,
      num_checkpoints: JsnCfgSmall.num_checkpoints,
      num_reads_tracked: JsnCfgSmall.num_reads_tracked,
      wheel_slots: JsnCfgSmall.wheel_slots,
      num_templates: JsnCfgSmall.num_templates,
      stage_beats: `TB_STAGE_BEATS,
      event_depth: JsnCfgSmall.event_depth,
      report_fifo_depth: JsnCfgSmall.report_fifo_depth,
      swq_bytes: JsnCfgSmall.swq_bytes,
      retx_slots: JsnCfgSmall.retx_slots
  };
`else
  localparam jsn_cfg_t Cfg = JsnCfgSmall;
`endif
  localparam int NumStreams = Cfg.num_streams;
  localparam int StageBeats = Cfg.stage_beats;

  // Packet records of the design (unit datasheet, commit queue)
  localparam int CommitQueue = 16;

  // Packet numbers of the stand-in run ahead of the slots, as after write
  // errors, so the descriptor must carry the number of the alloc response
  localparam logic [31:0] NumberOffset = 32'h0010_0003;

  // Throughput target with 8,192-byte segments and the margin of the check
  localparam real ThroughputTarget = 128.0 / 129.0;
  localparam real ThroughputMargin = 0.002;

  localparam int DrainLimit = 60000;
  localparam int MaxErrors = 20;

  // ========================================================================
  // Design under test
  // ========================================================================

  logic                           clk;
  logic                           rst_n;
  time_t                          time_i;
  logic                           cfg_wr_valid;
  cfg_write_t                     cfg_wr;
  logic                           s_tvalid;
  logic                           s_tready;
  logic         [IngestDataW-1:0] s_tdata;
  logic         [IngestKeepW-1:0] s_tkeep;
  logic                           s_tlast;
  logic         [    StreamW-1:0] s_tdest;
  logic                           alloc_req_valid;
  logic                           alloc_req_ready;
  alloc_req_t                     alloc_req;
  logic                           alloc_rsp_valid;
  alloc_rsp_t                     alloc_rsp;
  logic                           commit_valid;
  logic                           commit_ready;
  commit_req_t                    commit;
  logic                           commit_rsp_valid;
  commit_rsp_t                    commit_rsp;
  logic [NumStreams-1:0]          stopped;
  logic                           aw_valid;
  logic                           aw_ready;
  axi_addr_t                      aw;
  logic                           w_valid;
  logic                           w_ready;
  axi_wdata_t                     w;
  logic                           b_valid;
  logic                           b_ready;
  axi_bresp_t                     b;
  count_pulse_t                   count;
  logic                           active;
  logic                           stat_commit_valid;
  stat_stream_t                   stat_commit;
  logic                           stat_protocol_valid;
  stat_stream_t                   stat_protocol;
  logic                           dut_clk;

  // Port mode puts the port's skid buffer in front of the unit, as in
  // jsn_top, and the source then drives the buffer
  bit                             port_mode;
  logic                           src_ready;
  logic                           skid_tready;
  logic                           in_tvalid;
  logic         [IngestDataW-1:0] in_tdata;
  logic         [IngestKeepW-1:0] in_tkeep;
  logic                           in_tlast;
  logic         [    StreamW-1:0] in_tdest;
  time_t                          in_time;
  logic                           skid_tvalid;
  logic         [IngestDataW-1:0] skid_tdata;
  logic         [IngestKeepW-1:0] skid_tkeep;
  logic                           skid_tlast;
  logic         [    StreamW-1:0] skid_tdest;
  logic         [      TimeW-1:0] skid_tod;
  logic                           skid_sample_valid;
  logic                           sample_valid;
  logic                           sample_enabled;
  logic         [  SegUnitsW-1:0] sample_segment;
  logic         [    StreamW-1:0] lookup_stream;
  logic                           lookup_enabled;
  logic         [  SegUnitsW-1:0] lookup_segment;

  jsn_ingest_skid u_skid (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_tvalid_i        (port_mode && s_tvalid),
      .s_tready_o        (skid_tready),
      .s_tdata_i         (s_tdata),
      .s_tkeep_i         (s_tkeep),
      .s_tlast_i         (s_tlast),
      .s_tdest_i         (s_tdest),
      .s_tod_i           (time_i.tod),
      .m_tvalid_o        (skid_tvalid),
      .m_tready_i        (s_tready),
      .m_tdata_o         (skid_tdata),
      .m_tkeep_o         (skid_tkeep),
      .m_tlast_o         (skid_tlast),
      .m_tdest_o         (skid_tdest),
      .m_tod_o           (skid_tod),
      .m_sample_valid_o  (skid_sample_valid),
      .m_sample_enabled_o(sample_enabled),
      .m_sample_segment_o(sample_segment),
      .lookup_stream_o   (lookup_stream),
      .lookup_enabled_i  (lookup_enabled),
      .lookup_segment_i  (lookup_segment)
  );

  // The port is held in reset, as the port guard does
  assign src_ready    = port_mode ? skid_tready && rst_n : s_tready;
  assign in_tvalid    = port_mode ? skid_tvalid : s_tvalid;
  assign in_tdata     = port_mode ? skid_tdata : s_tdata;
  assign in_tkeep     = port_mode ? skid_tkeep : s_tkeep;
  assign in_tlast     = port_mode ? skid_tlast : s_tlast;
  assign in_tdest     = port_mode ? skid_tdest : s_tdest;
  assign sample_valid = port_mode && skid_sample_valid;

  always_comb begin
    in_time = time_i;
    if (port_mode) in_time.tod = skid_tod;
  end

  // The unit runs on a clock gated by its own activity. TB_UNGATED gives
  // it the free clock.
`ifdef TB_UNGATED
  assign dut_clk = clk;
`else
  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (active),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );
`endif

  jsn_ingest #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (dut_clk),
      .rst_n                (rst_n),
      .time_i               (in_time),
      .cfg_wr_valid_i   (cfg_wr_valid),
      .cfg_wr_i         (cfg_wr),
      .s_tvalid_i       (in_tvalid),
      .s_tready_o       (s_tready),
      .s_tdata_i        (in_tdata),
      .s_tkeep_i        (in_tkeep),
      .s_tlast_i        (in_tlast),
      .s_tdest_i        (in_tdest),
      .s_sample_valid_i (sample_valid),
      .s_sample_enabled_i(sample_enabled),
      .s_sample_segment_i(sample_segment),
      .lookup_stream_i  (lookup_stream),
      .lookup_enabled_o (lookup_enabled),
      .lookup_segment_o (lookup_segment),
      .alloc_req_valid_o(alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready),
      .alloc_req_o      (alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .commit_valid_o   (commit_valid),
      .commit_ready_i   (commit_ready),
      .commit_o         (commit),
      .commit_rsp_valid_i(commit_rsp_valid),
      .commit_rsp_i     (commit_rsp),
      .stopped_o        (stopped),
      .aw_valid_o       (aw_valid),
      .aw_ready_i       (aw_ready),
      .aw_o             (aw),
      .w_valid_o        (w_valid),
      .w_ready_i        (w_ready),
      .w_o              (w),
      .b_valid_i        (b_valid),
      .b_ready_o        (b_ready),
      .b_i              (b),
      .count_o              (count),
      .active_o             (active),
      .stat_commit_valid_o  (stat_commit_valid),
      .stat_commit_o        (stat_commit),
      .stat_protocol_valid_o(stat_protocol_valid),
      .stat_protocol_o      (stat_protocol)
  );

  // A second instance on the free clock takes the same inputs. Gating must
  // not be seen at the ports, so every output must match it in every cycle.
  logic                 twin_s_tready;
  logic                 twin_alloc_req_valid;
  alloc_req_t           twin_alloc_req;
  logic                 twin_commit_valid;
  commit_req_t          twin_commit;
  logic [NumStreams-1:0] twin_stopped;
  logic                 twin_aw_valid;
  axi_addr_t            twin_aw;
  logic                 twin_w_valid;
  axi_wdata_t           twin_w;
  logic                 twin_b_ready;
  count_pulse_t         twin_count;
  logic                 twin_active;
  logic                 twin_stat_commit_valid;
  stat_stream_t         twin_stat_commit;
  logic                 twin_stat_protocol_valid;
  stat_stream_t         twin_stat_protocol;
  logic                 twin_lookup_enabled;
  logic [SegUnitsW-1:0] twin_lookup_segment;

  jsn_ingest #(
      .Cfg(Cfg)
  ) u_twin (
      .clk                  (clk),
      .rst_n                (rst_n),
      .time_i               (in_time),
      .cfg_wr_valid_i       (cfg_wr_valid),
      .cfg_wr_i             (cfg_wr),
      .s_tvalid_i           (in_tvalid),
      .s_tready_o           (twin_s_tready),
      .s_tdata_i            (in_tdata),
      .s_tkeep_i            (in_tkeep),
      .s_tlast_i            (in_tlast),
      .s_tdest_i            (in_tdest),
      .s_sample_valid_i     (sample_valid),
      .s_sample_enabled_i   (sample_enabled),
      .s_sample_segment_i   (sample_segment),
      .lookup_stream_i      (lookup_stream),
      .lookup_enabled_o     (twin_lookup_enabled),
      .lookup_segment_o     (twin_lookup_segment),
      .alloc_req_valid_o    (twin_alloc_req_valid),
      .alloc_req_ready_i    (alloc_req_ready),
      .alloc_req_o          (twin_alloc_req),
      .alloc_rsp_valid_i    (alloc_rsp_valid),
      .alloc_rsp_i          (alloc_rsp),
      .commit_valid_o       (twin_commit_valid),
      .commit_ready_i       (commit_ready),
      .commit_o             (twin_commit),
      .commit_rsp_valid_i   (commit_rsp_valid),
      .commit_rsp_i         (commit_rsp),
      .stopped_o            (twin_stopped),
      .aw_valid_o           (twin_aw_valid),
      .aw_ready_i           (aw_ready),
      .aw_o                 (twin_aw),
      .w_valid_o            (twin_w_valid),
      .w_ready_i            (w_ready),
      .w_o                  (twin_w),
      .b_valid_i            (b_valid),
      .b_ready_o            (twin_b_ready),
      .b_i                  (b),
      .count_o              (twin_count),
      .active_o             (twin_active),
      .stat_commit_valid_o  (twin_stat_commit_valid),
      .stat_commit_o        (twin_stat_commit),
      .stat_protocol_valid_o(twin_stat_protocol_valid),
      .stat_protocol_o      (twin_stat_protocol)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ========================================================================
  // Knobs, set by the test sequence only
  // ========================================================================

  int                  p_tvalid;
  int                  p_awready;
  int                  p_wready;
  int                  p_alloc_ready;
  int                  p_commit_ready;
  int                  b_latency_min;
  int                  b_latency_max;
  int                  alloc_latency_min;
  int                  alloc_latency_max;
  int                  p_berror_permille;
  int                  p_discard_permille;
  int                  p_stop_permille;
  bit                  alloc_hold;
  int                  strays_on_reset;
  int                  error_payload_budget;
  int                  error_desc_budget;
  logic         [39:0] ring_base            [NumStreams];
  int                  ring_log2            [NumStreams];
  int                  ring_stride          [NumStreams];

  // Configuration write driven beside a chosen beat of the next transfer
  typedef struct {
    int          beat;
    logic [5:0]  offset;
    logic [31:0] data;
  } beat_cfg_t;

  source_beat_t        source_queue         [         $];
  cfg_write_t          cfg_queue            [         $];
  fault_t              pending_faults       [         $];
  beat_cfg_t           pending_cfgs         [         $];

  // ========================================================================
  // Testbench state, owned by the clocked process
  // ========================================================================

  typedef struct {
    int     id;
    int     stream;
    longint ready_cycle;
  } alloc_entry_t;

  // Commit response of the stand-in. A packet without a write error of its
  // own may be dropped too, as the buffer manager does behind a failed one.
  typedef struct {
    int          stream;
    int          length;
    bit          dropped;
    bit          stopped;
    longint      due;
  } commit_answer_t;

  typedef struct {
    int          packet;
    logic [39:0] addr;
    int          len;
    bit          descriptor;
    int          beat;
    logic [1:0]  resp;
  } burst_entry_t;

  typedef struct {
    longint     due;
    logic [1:0] resp;
    int         packet;
    bit         stray;
  } bresp_entry_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  mask;
  } mem_beat_t;

  typedef logic [39:0] addr_t;

  longint              cycle;
  int                  errors;
  bit                  was_in_reset;
  logic         [63:0] tod;

  // Reference model
  ref_packet_t         packets              [int];
  int                  opened;
  int                  requested;
  int                  committed;
  bit                  ref_in_transfer;
  bit                  ref_discard;
  int                  ref_stream;
  int                  ref_open;
  bit                  ref_enable           [            128];
  int                  ref_segment          [            128];
  int                  ref_numbers          [            128];
  bit                  ref_stopped          [            128];
  int                  counted;
  int                  expected             [NumGlobalCounts];
  int                  observed             [NumGlobalCounts];
  stat_stream_t        stat_commit_queue    [              $];
  stat_stream_t        stat_protocol_queue  [              $];

  // Buffer manager stand-in
  alloc_entry_t        alloc_queue          [              $];
  int                  slot_head            [     NumStreams];
  int                  slot_commit          [     NumStreams];
  commit_answer_t      answer_queue         [              $];
  commit_answer_t      answer_sent          [              $];

  // Write slave
  burst_entry_t        burst_queue          [              $];
  axi_wdata_t          w_pending            [              $];
  bresp_entry_t        bresp_queue          [              $];
  longint              b_last_due;
  mem_beat_t           memory               [         addr_t];
  int                  error_payload_used;
  int                  error_desc_used;
  int                  error_code;
  int                  aw_since_reset;

  // Measurements
  int                  write_beats;
  int                  w_payload_beats;
  longint              accepted_beats;
  int                  tready_low_cycles;
  int                  first_cycle_beats;
  int                  cfg_coincident;
  bit                  first_cycle;

  // Cover counts, each must be reached by the run
  int                  cover_records_full;
  int                  cover_dropped_answers;
  int                  cover_stops;
  int                  cover_w_before_aw;
  int                  cover_boundary_split;
  int                  cover_payload_error;
  int                  cover_desc_error;
  int                  cover_error_close;
  int                  cover_port_enable;
  int                  cover_port_segment;
  int                  cover_port_sampled;

  // Gate activity
  longint              gate_cycles;
  longint              gate_open_cycles;

  // ========================================================================
  // Helpers
  // ========================================================================

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return (high <= low) ? low : int'($urandom_range(high, low));
  endfunction

  function automatic void tb_error(string message);
    errors++;
    $display("ERROR tb_ingest cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL tb_ingest: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic logic [39:0] slot_addr(int stream, int slot);
    longint unsigned index;
    if (stream < 0 || stream >= NumStreams) return '0;
    index = longint'(slot) & ((64'd1 << ring_log2[stream]) - 64'd1);
    return ring_base[stream] + 40'(index * longint'(ring_stride[stream]) * 64);
  endfunction

  // ========================================================================
  // Reference model of the ingest rules
  // ========================================================================

  function automatic void ref_close(int id);
    packets[id].closed = 1;
    packets[id].length = payload_length(packets[id]);
    packets[id].csum   = payload_csum(packets[id]);
  endfunction

  function automatic void ref_beat(logic [511:0] data, logic [63:0] keep, logic last,
                                   logic [6:0] dest, logic [63:0] sample_time);
    bit          first = !ref_in_transfer;
    bit          fault;
    ref_packet_t fresh;

    if (first) begin
      ref_stream  = int'(dest);
      ref_discard = !(int'(dest) < NumStreams && ref_enable[dest] && !ref_stopped[dest]);
      if (ref_discard) expected[CntIngestDisabled]++;
    end

    if (!ref_discard) begin
      fault = !keep_legal(keep) || (!last && keep != '1) || (!first && int'(dest) != ref_stream);
      if (fault) begin
        expected[CntIngestProtocol]++;
        stat_protocol_queue.push_back('{stream: StreamW'(ref_stream), amount: StatAmountW'(1)});
        if (ref_open >= 0) begin
          ref_close(ref_open);
          cover_error_close++;
        end
        ref_open    = -1;
        ref_discard = 1;
      end else begin
        if (ref_open < 0) begin
          fresh.id          = opened;
          fresh.stream      = ref_stream;
          fresh.segment     = ref_segment[ref_stream];
          fresh.sample_time = sample_time;
          fresh.number      = ref_numbers[ref_stream]++;
          packets[opened]   = fresh;
          ref_open          = opened;
          opened++;
        end
        packets[ref_open].data.push_back(data);
        packets[ref_open].keep.push_back(keep);
        write_beats++;
        if (last || packets[ref_open].data.size() == packets[ref_open].segment) begin
          ref_close(ref_open);
          ref_open = -1;
        end
      end
    end

    ref_in_transfer = !last;
  endfunction

  function automatic void ref_cfg(cfg_write_t write);
    logic [6:0] stream = write.addr[12:6];
    if (write.addr[19:13] != 7'd2) return;
    if (write.addr[5:0] == StrCtrl) ref_enable[stream] = write.data[0];
    if (write.addr[5:0] == StrCtrl && !write.data[0]) ref_stopped[stream] = 0;
    if (write.addr[5:0] == StrSegment) ref_segment[stream] = int'(write.data);
  endfunction

  function automatic void reset_models();
    packets.delete();
    opened          = 0;
    requested       = 0;
    committed       = 0;
    counted         = 0;
    answer_queue.delete();
    answer_sent.delete();
    ref_in_transfer = 0;
    ref_discard     = 0;
    ref_open        = -1;
    for (int s = 0; s < 128; s++) begin
      ref_enable[s]  = 0;
      ref_segment[s] = 128;
      ref_numbers[s] = 0;
      ref_stopped[s] = 0;
    end
    for (int c = 0; c < NumGlobalCounts; c++) begin
      expected[c] = 0;
      observed[c] = 0;
    end
    stat_commit_queue.delete();
    stat_protocol_queue.delete();
    alloc_queue.delete();
    for (int s = 0; s < NumStreams; s++) begin
      slot_head[s]   = 0;
      slot_commit[s] = 0;
    end
    burst_queue.delete();
    w_pending.delete();
    bresp_queue.delete();
    b_last_due      = 0;
    aw_since_reset  = 0;
    write_beats     = 0;
    w_payload_beats = 0;

    // Responses of writes cut by the reset, and any a memory sends late
    for (int i = 0; i < strays_on_reset; i++) begin
      bresp_queue.push_back('{due: 0, resp: (i % 2 == 0) ? AxiRespOkay : AxiRespSlvErr,
                            packet: -1, stray: 1});
    end
  endfunction

  // ========================================================================
  // Allocation and commit checks
  // ========================================================================

  function automatic void on_alloc_request();
    if (requested >= opened) begin
      tb_error($sformatf("allocation request for stream %0d with no packet open", alloc_req.stream
               ));
      return;
    end
    if (int'(alloc_req.stream) != packets[requested].stream) begin
      tb_error($sformatf(
               "allocation request for stream %0d, packet %0d is on stream %0d",
               alloc_req.stream,
               requested,
               packets[requested].stream
               ));
    end
    alloc_queue.push_back('{id: requested, stream: packets[requested].stream,
                          ready_cycle: cycle + longint'(pick(alloc_latency_min, alloc_latency_max))
                          });
    requested++;
  endfunction

  function automatic void check_memory(ref_packet_t packet);
    mem_beat_t    beat;
    logic [39:0]  addr;
    logic [511:0] descriptor = descriptor_beat(packet);
    if (!memory.exists(packet.addr)) begin
      tb_error($sformatf("packet %0d: descriptor missing from memory", packet.id));
      return;
    end
    beat = memory[packet.addr];
    if (beat.data !== descriptor || beat.mask !== '1) begin
      tb_error($sformatf(
               "packet %0d: descriptor in memory %h, expected %h",
               packet.id,
               beat.data[143:0],
               descriptor[143:0]
               ));
    end
    for (int j = 0; j < packet.data.size(); j++) begin
      addr = packet.addr + 40'(longint'(j) * 64 + 64);
      if (!memory.exists(addr)) begin
        tb_error($sformatf("packet %0d: payload beat %0d missing", packet.id, j));
        continue;
      end
      beat = memory[addr];
      for (int i = 0; i < 64; i++) begin
        if (!packet.keep[j][i]) continue;
        if (!beat.mask[i] || beat.data[8*i+:8] !== packet.data[j][8*i+:8]) begin
          tb_error($sformatf("packet %0d: payload byte %0d wrong in memory", packet.id, 64 * j + i
                   ));
          break;
        end
      end
    end
  endfunction

  function automatic void on_commit();
    ref_packet_t packet;
    if (committed >= opened) begin
      tb_error("commit with no packet outstanding");
      return;
    end
    packet = packets[committed];
    if (!packet.closed || !packet.has_slot || !packet.desc_written || !packet.desc_aw ||
        packet.b_done != packet.aw_bursts) begin
      tb_error($sformatf(
               "packet %0d committed early: closed %0d slot %0d descriptor %0d",
               packet.id,
               packet.closed,
               packet.has_slot,
               packet.desc_written
               ));
      tb_error($sformatf(
               "packet %0d: %0d responses of %0d bursts at commit",
               packet.id,
               packet.b_done,
               packet.aw_bursts
               ));
    end
    if (int'(commit.stream) != packet.stream || int'(commit.slot) != packet.number ||
        commit.write_error != packet.failed) begin
      tb_error($sformatf(
               "commit stream %0d slot %0d error %0d, expected %0d %0d %0d",
               commit.stream,
               commit.slot,
               commit.write_error,
               packet.stream,
               packet.number,
               packet.failed
               ));
    end
    if (!packet.failed) check_memory(packet);
    begin
      commit_answer_t answer;
      answer.stream  = packet.stream;
      answer.length  = packet.length;
      answer.dropped = packet.failed || (pick(0, 999) < p_discard_permille);
      answer.stopped = answer.dropped && (pick(0, 999) < p_stop_permille);
      answer.due     = cycle + longint'(pick(1, 6));
      if (answer_queue.size() > 0 && answer_queue[$].due > answer.due)
        answer.due = answer_queue[$].due;
      answer_queue.push_back(answer);
    end
    slot_commit[packet.stream]++;
    packets.delete(committed);
    committed++;
  endfunction

  // The record of a packet is freed at its commit response, which decides
  // how it is counted
  function automatic void on_commit_response();
    commit_answer_t answer;
    if (counted >= committed || answer_sent.size() == 0) begin
      tb_error("commit response not expected");
      return;
    end
    answer = answer_sent.pop_front();
    if (answer.dropped) begin
      expected[CntWriteError]++;
      cover_dropped_answers++;
    end else begin
      expected[CntPacketsIngested]++;
      stat_commit_queue.push_back('{stream: StreamW'(answer.stream),
                                  amount: StatAmountW'(answer.length)});
    end
    if (answer.stopped) begin
      ref_stopped[answer.stream] = 1;
      cover_stops++;
    end
    counted++;
  endfunction

  // ========================================================================
  // Write slave
  // ========================================================================

  function automatic int find_owner(logic [39:0] addr);
    for (int id = committed; id < opened; id++) begin
      if (packets[id].has_slot && addr >= packets[id].addr &&
          addr < packets[id].addr + 40'(longint'(packets[id].segment) * 64 + 64))
        return id;
    end
    return -1;
  endfunction

  function automatic logic [1:0] error_response();
    error_code++;
    case (error_code % 3)
      0:       return 2'b10;
      1:       return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  function automatic void on_aw();
    burst_entry_t burst;
    int           id;
    int           first;
    aw_since_reset++;
    if (aw.id != '0) tb_error($sformatf("AWID %0d", aw.id));
    if (aw.len > 8'd15) tb_error($sformatf("AWLEN %0d", aw.len));
    if (aw.addr[5:0] != '0) tb_error($sformatf("AWADDR %h not beat aligned", aw.addr));
    if (int'(aw.addr[9:0]) + (int'(aw.len) + 1) * 64 > 1024) begin
      tb_error($sformatf("burst at %h of %0d beats crosses 1 KB", aw.addr, aw.len + 1));
    end

    id               = find_owner(aw.addr);
    burst.packet     = id;
    burst.addr       = aw.addr;
    burst.len        = int'(aw.len);
    burst.beat       = 0;
    burst.descriptor = 0;
    burst.resp       = AxiRespOkay;
    if (id < 0) begin
      tb_error($sformatf("write burst at %h outside every allocated slot", aw.addr));
    end else begin
      burst.descriptor = (aw.addr == packets[id].addr);
      if (burst.descriptor) begin
        if (aw.len != 0) tb_error($sformatf("descriptor burst of %0d beats", aw.len + 1));
        if (!packets[id].closed || packets[id].aw_beats != packets[id].data.size() ||
            packets[id].desc_aw) begin
          tb_error($sformatf("packet %0d: descriptor burst before its payload bursts", id));
        end
        packets[id].desc_aw = 1;
      end else begin
        first = int'((aw.addr - packets[id].addr) / 64) - 1;
        if (first != packets[id].aw_beats || packets[id].desc_aw) begin
          tb_error(
              $sformatf(
              "packet %0d: burst at payload beat %0d, expected %0d", id, first, packets[id].aw_beats
              ));
        end
        if (first + int'(aw.len) + 1 > packets[id].data.size()) begin
          tb_error($sformatf("packet %0d: burst issued before its beats arrived", id));
        end
        packets[id].aw_beats += int'(aw.len) + 1;
        if (aw.len != 8'd15 && int'(aw.addr[9:0]) + (int'(aw.len) + 1) * 64 == 1024) begin
          cover_boundary_split++;
        end
      end
      packets[id].aw_bursts++;

      if (burst.descriptor && error_desc_used < error_desc_budget) begin
        error_desc_used++;
        burst.resp = error_response();
      end else if (!burst.descriptor && error_payload_used < error_payload_budget) begin
        error_payload_used++;
        burst.resp = error_response();
      end else if (pick(0, 999) < p_berror_permille) begin
        burst.resp = error_response();
      end
      if (burst.resp != AxiRespOkay && burst.descriptor) cover_desc_error++;
      if (burst.resp != AxiRespOkay && !burst.descriptor) cover_payload_error++;
    end
    burst_queue.push_back(burst);
  endfunction

  function automatic void on_w_beat(axi_wdata_t beat);
    logic      [ 39:0] addr = burst_queue[0].addr + 40'(longint'(burst_queue[0].beat) * 64);
    bit                last = burst_queue[0].beat == burst_queue[0].len;
    int                id = burst_queue[0].packet;
    int                j;
    mem_beat_t         stored;
    longint            due;
    logic      [511:0] descriptor;

    if (beat.last != last)
      tb_error(
          $sformatf(
          "WLAST %0d at beat %0d of %0d", beat.last, burst_queue[0].beat, burst_queue[0].len + 1));
    if (id >= 0) begin
      if (burst_queue[0].descriptor) begin
        descriptor = descriptor_beat(packets[id]);
        if (beat.strb != '1) tb_error("descriptor WSTRB not all ones");
        if (packets[id].w_beats != packets[id].data.size()) begin
          tb_error($sformatf("packet %0d: descriptor data before its payload", id));
        end
        if (beat.data !== descriptor) begin
          tb_error($sformatf(
                   "packet %0d: descriptor %h, expected %h", id, beat.data[143:0], descriptor[143:0]
                   ));
        end
        packets[id].desc_written = 1;
      end else begin
        j = int'((addr - packets[id].addr) / 64) - 1;
        w_payload_beats++;
        if (j != packets[id].w_beats || j >= packets[id].data.size()) begin
          tb_error($sformatf("packet %0d: W beat %0d out of order", id, j));
        end else begin
          if (beat.strb !== packets[id].keep[j]) begin
            tb_error(
                $sformatf(
                "packet %0d beat %0d: WSTRB %h, expected %h", id, j, beat.strb, packets[id].keep[j]
                ));
          end
          for (int i = 0; i < 64; i++) begin
            if (packets[id].keep[j][i] && beat.data[8*i+:8] !== packets[id].data[j][8*i+:8]) begin
              tb_error($sformatf(
                       "packet %0d beat %0d: byte %0d written %h, expected %h",
                       id,
                       j,
                       i,
                       beat.data[8*i+:8],
                       packets[id].data[j][8*i+:8]
                       ));
              break;
            end
          end
        end
        packets[id].w_beats++;
      end
    end

    stored = memory.exists(addr) ? memory[addr] : '{data: '0, mask: '0};
    for (int i = 0; i < 64; i++) begin
      if (beat.strb[i]) begin
        stored.data[8*i+:8] = beat.data[8*i+:8];
        stored.mask[i]      = 1'b1;
      end
    end
    memory[addr] = stored;

    burst_queue[0].beat++;
    if (last) begin
      due = cycle + longint'(pick(b_latency_min, b_latency_max));
      if (due > b_last_due) b_last_due = due;
      bresp_queue.push_back('{due: b_last_due, resp: burst_queue[0].resp,
                            packet: burst_queue[0].packet, stray: 0});
      void'(burst_queue.pop_front());
    end
  endfunction

  function automatic void on_b();
    bresp_entry_t entry = bresp_queue.pop_front();
    if (entry.stray) begin
      expected[CntStrayWriteResp]++;
      if (aw_since_reset != 0) tb_error("stray response sent after a write was issued");
    end else if (entry.packet >= 0 && packets.exists(entry.packet)) begin
      packets[entry.packet].b_done++;
      if (entry.resp != AxiRespOkay) packets[entry.packet].failed = 1;
    end
  endfunction

  // ========================================================================
  // Statistics and activity checks
  // ========================================================================

  function automatic void check_stat(string name, logic valid, stat_stream_t seen,
                                     logic count_pulse, ref stat_stream_t queue[$]);
    stat_stream_t want;
    if (valid != count_pulse) begin
      tb_error($sformatf("%s statistics pulse %0d beside counter pulse %0d", name, valid,
                         count_pulse));
    end
    if (!valid) return;
    if (queue.size() == 0) begin
      tb_error($sformatf("%s statistics pulse for stream %0d not expected", name, seen.stream));
      return;
    end
    want = queue.pop_front();
    if (seen !== want) begin
      tb_error($sformatf("%s statistics stream %0d amount %0d, expected %0d %0d", name,
                         seen.stream, seen.amount, want.stream, want.amount));
    end
  endfunction

  function automatic void check_stats();
    check_stat("commit", stat_commit_valid, stat_commit, count[CntPacketsIngested],
               stat_commit_queue);
    check_stat("protocol", stat_protocol_valid, stat_protocol, count[CntIngestProtocol],
               stat_protocol_queue);
  endfunction

  // Sampled on the free clock, so a closed gate is seen
  function automatic void check_activity();
    gate_cycles++;
    if (active) gate_open_cycles++;
    if ((in_tvalid || cfg_wr_valid || alloc_rsp_valid || commit_rsp_valid || b_valid) && !active) begin
      tb_error("input valid while the unit is inactive");
    end
    if (u_dut.u_stage.ram_enable && !active) tb_error("staging RAM enabled while inactive");
    check_twin();
  endfunction

  function automatic void check_twin();
    bit same;
    same = (s_tready === twin_s_tready) && (alloc_req_valid === twin_alloc_req_valid) &&
        (commit_valid === twin_commit_valid) && (aw_valid === twin_aw_valid) &&
        (w_valid === twin_w_valid) && (b_ready === twin_b_ready) && (count === twin_count) &&
        (active === twin_active) && (stopped === twin_stopped) &&
        (stat_commit_valid === twin_stat_commit_valid) &&
        (stat_protocol_valid === twin_stat_protocol_valid) &&
        (lookup_enabled === twin_lookup_enabled) && (lookup_segment === twin_lookup_segment);
    if (same && alloc_req_valid) same = alloc_req === twin_alloc_req;
    if (same && commit_valid) same = commit === twin_commit;
    if (same && aw_valid) same = aw === twin_aw;
    if (same && w_valid) same = w === twin_w;
    if (same && stat_commit_valid) same = stat_commit === twin_stat_commit;
    if (same && stat_protocol_valid) same = stat_protocol === twin_stat_protocol;
    if (!same) tb_error("outputs differ from the instance on the free clock");
  endfunction

  // ========================================================================
  // Clocked models and drivers
  // ========================================================================

  initial begin
    cycle                = 0;
    errors               = 0;
    was_in_reset         = 1;
    tod                  = 64'h0123_4567_89AB_C000;
    error_code           = 0;
    accepted_beats       = 0;
    first_cycle          = 0;
    port_mode            = 0;
    s_tvalid             = 1'b0;
    s_tdata              = '0;
    s_tkeep              = '0;
    s_tlast              = 1'b0;
    s_tdest              = '0;
    cfg_wr_valid         = 1'b0;
    cfg_wr               = '0;
    alloc_req_ready      = 1'b0;
    alloc_rsp_valid      = 1'b0;
    alloc_rsp            = '0;
    commit_rsp_valid     = 1'b0;
    commit_rsp           = '0;
    commit_ready         = 1'b0;
    aw_ready             = 1'b0;
    w_ready              = 1'b0;
    b_valid              = 1'b0;
    b                    = '0;
    time_i               = '0;
    error_payload_used   = 0;
    error_desc_used      = 0;
    tready_low_cycles    = 0;
    first_cycle_beats    = 0;
    cfg_coincident       = 0;
    cover_records_full   = 0;
    cover_dropped_answers = 0;
    cover_stops          = 0;
    cover_w_before_aw    = 0;
    cover_boundary_split = 0;
    cover_payload_error  = 0;
    cover_desc_error     = 0;
    cover_error_close    = 0;
    cover_port_enable    = 0;
    cover_port_segment   = 0;
    cover_port_sampled   = 0;
    gate_cycles          = 0;
    gate_open_cycles     = 0;
    reset_models();

    forever begin
      bit           beat_taken;
      bit           b_taken;
      bit           cfg_driven;
      source_beat_t beat;
      alloc_entry_t head;
      int           slot;

      @(posedge clk);
      cycle++;
      beat_taken = s_tvalid && src_ready;
      b_taken    = b_valid && b_ready;

      if (!rst_n) begin

        // Models cleared once per reset. A response held on the bus through
        // the reset is taken after it, as a stray.
        if (!was_in_reset) begin
          reset_models();
          if (b_valid) bresp_queue.push_front('{due: 0, resp: b.resp, packet: -1, stray: 1});
        end
        was_in_reset = 1;

        // Every port quiet
        if (s_tready || alloc_req_valid || commit_valid || aw_valid || w_valid || b_ready) begin
          tb_error("ready or valid output high in reset");
        end
        if (beat_taken || b_taken) tb_error("transfer accepted in reset");

      end else begin
        first_cycle  = was_in_reset;
        was_in_reset = 0;

        // Ingest
        if (first_cycle && s_tvalid) begin
          if (src_ready) first_cycle_beats++;
          else tb_error("beat refused in the first cycle after reset");
        end

        // At the port a beat takes the values after a write or a stop of
        // the same cycle. At the unit's own port it takes those before.
        if (port_mode) begin
          if (cfg_wr_valid) ref_cfg(cfg_wr);
          if (commit_rsp_valid && commit_rsp.stopped) ref_stopped[commit_rsp.stream] = 1;
        end
        if (beat_taken) begin
          accepted_beats++;
          if (!ref_in_transfer && cfg_wr_valid && cfg_wr.addr == stream_reg(s_tdest, StrCtrl)) begin
            if (port_mode) cover_port_enable++;
            else cfg_coincident++;
          end
          if (port_mode && cfg_wr_valid && cfg_wr.addr == stream_reg(s_tdest, StrSegment) &&
              ref_in_transfer && !ref_discard && ref_open < 0) begin
            cover_port_segment++;
          end
          ref_beat(s_tdata, s_tkeep, s_tlast, s_tdest, time_i.tod);
        end
        if (!port_mode && cfg_wr_valid) ref_cfg(cfg_wr);
        if (in_tvalid && s_tready && sample_valid) cover_port_sampled++;

        // Staging and record occupancy are the only reasons for TREADY low
        if (!s_tready) begin
          tready_low_cycles++;
          if (write_beats - w_payload_beats < StageBeats && opened - counted < CommitQueue) begin
            tb_error($sformatf(
                     "TREADY low with %0d beats staged and %0d packets open",
                     write_beats - w_payload_beats,
                     opened - counted
                     ));
          end
        end

        // Buffer manager side. A stop takes effect after the beats of the
        // cycle and after a CTRL write in the same cycle.
        if (alloc_req_valid && alloc_req_ready) on_alloc_request();
        if (commit_valid && commit_ready) on_commit();
        if (commit_rsp_valid) on_commit_response();

        // Write channels
        if (aw_valid && aw_ready) on_aw();
        if (w_valid && w_ready) w_pending.push_back(w);
        while (burst_queue.size() > 0 && w_pending.size() > 0) on_w_beat(w_pending.pop_front());
        if (w_pending.size() > 0) cover_w_before_aw++;
        if (opened - counted >= CommitQueue) cover_records_full++;
        if (b_taken) on_b();

        for (int c = 0; c < NumGlobalCounts; c++) observed[c] += int'(count[c]);
        check_stats();
        check_activity();
      end

      // Time of day steps 15.625 ns on average
      tod = tod + ((cycle % 8 < 5) ? 64'd16 : 64'd15);
      time_i <= '{tod: tod, cycle: 32'(cycle), tick: (cycle % 64 == 0), ticks: 32'(cycle / 64)};

      // Source, and configuration writes beside it
      cfg_driven = 0;
      cfg_wr_valid <= 1'b0;
      if (!s_tvalid || beat_taken) begin
        if (source_queue.size() > 0 && chance(p_tvalid)) begin
          beat = source_queue.pop_front();
          s_tvalid <= 1'b1;
          s_tdata  <= beat.data;
          s_tkeep  <= beat.keep;
          s_tlast  <= beat.last;
          s_tdest  <= beat.dest;
          if (beat.cfg_valid) begin
            cfg_driven = 1;
            cfg_wr_valid <= 1'b1;
            cfg_wr       <= '{addr: beat.cfg_addr, data: beat.cfg_data};
          end
        end else begin
          s_tvalid <= 1'b0;
        end
      end
      if (rst_n && !cfg_driven && cfg_queue.size() > 0) begin
        cfg_wr_valid <= 1'b1;
        cfg_wr       <= cfg_queue.pop_front();
      end

      // Buffer manager stand-in, responses in request order
      alloc_req_ready <= chance(p_alloc_ready);
      commit_ready    <= chance(p_commit_ready);
      alloc_rsp_valid <= 1'b0;
      commit_rsp_valid <= 1'b0;
      if (rst_n && answer_queue.size() > 0 && answer_queue[0].due <= cycle) begin
        commit_answer_t answer;
        answer = answer_queue.pop_front();
        answer_sent.push_back(answer);
        commit_rsp_valid <= 1'b1;
        commit_rsp <= '{stream: StreamW'(answer.stream), dropped: answer.dropped,
                        stopped: answer.stopped};
      end
      if (alloc_queue.size() > 0) head = alloc_queue[0];
      if (rst_n && !alloc_hold && alloc_queue.size() > 0 && head.ready_cycle <= cycle) begin
        if (slot_head[head.stream] - slot_commit[head.stream] < (1 << ring_log2[head.stream])) begin
          void'(alloc_queue.pop_front());
          slot = slot_head[head.stream]++;
          if (slot != packets[head.id].number) begin
            tb_error($sformatf(
                     "packet %0d numbered %0d, slot %0d", head.id, packets[head.id].number, slot));
          end
          packets[head.id].addr          = slot_addr(head.stream, slot);
          packets[head.id].has_slot      = 1;
          packets[head.id].packet_number = 32'(slot) + NumberOffset * 32'(head.stream + 1);
          alloc_rsp_valid <= 1'b1;
          alloc_rsp <= '{
              stream: StreamW'(head.stream),
              slot: SlotW'(slot),
              addr: slot_addr(head.stream, slot),
              number: packets[head.id].packet_number
          };
        end
      end

      // Write slave
      aw_ready <= chance(p_awready);
      w_ready  <= chance(p_wready);
      if (b_valid && !b_taken && bresp_queue.size() > 0) begin
        b_valid <= 1'b1;
      end else if (bresp_queue.size() > 0 && bresp_queue[0].due <= cycle) begin
        b_valid <= 1'b1;
        b       <= '{id: '0, resp: bresp_queue[0].resp};
      end else begin
        b_valid <= 1'b0;
      end
    end
  end

  // ========================================================================
  // Test sequence helpers
  // ========================================================================

  task automatic wait_cycles(int count_cycles);
    repeat (count_cycles) @(negedge clk);
  endtask

  task automatic write_cfg(int stream, logic [5:0] offset, logic [31:0] data);
    if (stream < 0 || stream > 127) $fatal(1, "stream %0d out of range", stream);
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), offset), data: data});
  endtask

  task automatic set_stream(int stream, bit enable, int segment, logic [39:0] base, int log2,
                            int stride);
    ring_base[stream]   = base;
    ring_log2[stream]   = log2;
    ring_stride[stream] = stride;
    write_cfg(stream, StrSegment, 32'(segment));
    write_cfg(stream, StrRingBaseLo, {base[31:6], 6'b0});
    write_cfg(stream, StrRingBaseHi, 32'(base[39:32]));
    write_cfg(stream, StrRingSlots, 32'(log2));
    write_cfg(stream, StrRingStride, 32'(stride));
    write_cfg(stream, StrCtrl, {16'h0, 8'h5A, 6'b0, 1'b0, enable});
  endtask

  task automatic knobs_calm();
    p_tvalid          = 100;
    p_awready         = 100;
    p_wready          = 100;
    p_alloc_ready     = 100;
    p_commit_ready    = 100;
    b_latency_min     = 1;
    b_latency_max     = 1;
    alloc_latency_min = 1;
    alloc_latency_max = 1;
    p_berror_permille = 0;
    p_discard_permille = 0;
    p_stop_permille   = 0;
    alloc_hold        = 0;
  endtask

  task automatic knobs_busy();
    p_tvalid          = 75;
    p_awready         = 55;
    p_wready          = 65;
    p_alloc_ready     = 50;
    p_commit_ready    = 55;
    b_latency_min     = 1;
    b_latency_max     = 40;
    alloc_latency_min = 1;
    alloc_latency_max = 25;
  endtask

  // Builds a transfer with the pending faults applied and queues its beats
  task automatic send(int stream, int bytes, bit with_cfg = 0, logic [5:0] cfg_offset = 0,
                      logic [31:0] cfg_data = 0);
    int                 beats = (bytes + 63) / 64;
    source_beat_t       beat;
    logic         [5:0] hole;
    while (cfg_queue.size() > 0) @(negedge clk);
    for (int i = 0; i < beats; i++) begin
      beat.data      = random_beat();
      beat.last      = (i == beats - 1);
      beat.keep      = beat.last ? keep_mask(bytes - 64 * i) : '1;
      beat.dest      = 7'(stream);
      beat.cfg_valid = with_cfg && (i == 0);
      beat.cfg_addr  = stream_reg(StreamW'(stream), cfg_offset);
      beat.cfg_data  = cfg_data;
      foreach (pending_faults[f]) begin
        if (pending_faults[f].beat != i) continue;
        case (pending_faults[f].kind)
          FaultKeepPartial: beat.keep = keep_mask(pick(1, 63));
          FaultKeepHole: begin
            hole = 6'(pick(1, 62));
            beat.keep = '1;
            beat.keep[hole] = 1'b0;
          end
          FaultKeepZero:    beat.keep = '0;
          FaultKeepShifted: beat.keep = beat.keep << pick(1, 8);
          default:          beat.dest = 7'((stream + pick(1, 127)) % 128);
        endcase
      end
      foreach (pending_cfgs[c]) begin
        if (pending_cfgs[c].beat != i) continue;
        beat.cfg_valid = 1;
        beat.cfg_addr  = stream_reg(StreamW'(stream), pending_cfgs[c].offset);
        beat.cfg_data  = pending_cfgs[c].data;
      end
      source_queue.push_back(beat);
    end
    pending_faults.delete();
    pending_cfgs.delete();
  endtask

  task automatic send_fault(int stream, int bytes, int beat, fault_e kind);
    pending_faults.push_back('{beat: beat, kind: kind});
    send(stream, bytes);
  endtask

  function automatic bit idle();
    return source_queue.size() == 0 && cfg_queue.size() == 0 && !s_tvalid && !in_tvalid &&
        committed == opened &&
        counted == committed && !commit_rsp_valid &&
        burst_queue.size() == 0 && bresp_queue.size() == 0 && w_pending.size() == 0 &&
        alloc_queue.size() == 0 && !b_valid;
  endfunction

  // Cycle watchdog: a phase that does not drain fails the test
  task automatic drain(string phase);
    int waited = 0;
    while (!idle()) begin
      @(negedge clk);
      waited++;
      if (waited > DrainLimit) begin
        $display("FAIL tb_ingest: watchdog in %s, %0d packets open, %0d beats queued", phase,
                 opened - committed, source_queue.size());
        $finish;
      end
    end
    wait_cycles(4);
    if (active) tb_error($sformatf("%s: unit still active once drained", phase));
    if (u_dut.u_stage.ram_enable) begin
      tb_error($sformatf("%s: staging RAM enabled once drained", phase));
    end
  endtask

  task automatic check_counts(string phase);
    int owned[5] = '{
        int'(CntIngestDisabled),
        int'(CntIngestProtocol),
        int'(CntWriteError),
        int'(CntStrayWriteResp),
        int'(CntPacketsIngested)
    };
    for (int c = 0; c < NumGlobalCounts; c++) begin
      bit mine = 0;
      foreach (owned[o]) if (owned[o] == c) mine = 1;
      if (mine && observed[c] != expected[c]) begin
        tb_error(
            $sformatf(
            "%s: counter %0d pulsed %0d times, expected %0d", phase, c, observed[c], expected[c]));
      end
      if (!mine && observed[c] != 0)
        tb_error($sformatf("%s: counter %0d not owned but pulsed", phase, c));
    end
    if (stat_commit_queue.size() != 0 || stat_protocol_queue.size() != 0) begin
      tb_error($sformatf("%s: %0d commit and %0d protocol statistics pulses missing", phase,
                         stat_commit_queue.size(), stat_protocol_queue.size()));
    end
    $display("phase %-12s packets %5d disabled %3d protocol %3d write errors %3d stray %2d", phase,
             expected[CntPacketsIngested], expected[CntIngestDisabled],
             expected[CntIngestProtocol], expected[CntWriteError], expected[CntStrayWriteResp]);
  endtask

  task automatic reset_dut(int strays);
    @(negedge clk);
    strays_on_reset = strays;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
  endtask

  task automatic start_phase(int strays);
    knobs_calm();
    source_queue.delete();
    cfg_queue.delete();
    reset_dut(strays);
  endtask

  // Ring bases near 1 KB boundaries, so bursts split there
  task automatic streams_standard();
    set_stream(0, 1, 1, 40'h00_0000_1FC0, 4, 2);
    set_stream(1, 1, 9, 40'h01_0000_0340, 3, 10);
    set_stream(2, 1, 128, 40'h02_0000_0F80, 2, 131);
    set_stream(3, 1, 2, 40'h03_0000_03C0, 2, 3);
  endtask

  // ========================================================================
  // Phases
  // ========================================================================

  task automatic phase_stray();
    start_phase(2);
    wait_cycles(20);
    drain("stray");
    check_counts("stray");
  endtask

  task automatic phase_segments(bit busy);
    int lengths[3][$];
    int segment_bytes[3] = '{64, 576, 8192};
    int order[$];
    start_phase(0);
    streams_standard();
    if (busy) knobs_busy();
    wait_cycles(10);
    for (int s = 0; s < 3; s++) begin
      int seg = segment_bytes[s];
      lengths[s] = '{
          1,
          2,
          33,
          63,
          64,
          65,
          127,
          seg - 1,
          seg,
          seg + 1,
          seg + 64,
          2 * seg,
          2 * seg + 63,
          3 * seg + 17,
          577,
          1151,
          4095
      };
      for (int r = 0; r < 4; r++) lengths[s].push_back(pick(1, 3 * seg + 100));
    end
    for (int s = 0; s < 3; s++) foreach (lengths[s][i]) order.push_back(s);
    order.shuffle();
    foreach (order[i]) send(order[i], lengths[order[i]].pop_front());
    drain(busy ? "segments_bp" : "segments");
    check_counts(busy ? "segments_bp" : "segments");
  endtask

  task automatic phase_disabled();
    start_phase(0);
    streams_standard();
    set_stream(4, 0, 3, 40'h04_0000_0000, 3, 4);
    wait_cycles(20);

    // Disabled and out-of-range streams are discarded whole
    send(4, 300);
    send(4, 1);
    send(9, 200);
    send(127, 64);
    send(0, 130);
    send_fault(4, 500, 2, FaultKeepHole);
    send_fault(4, 64, 0, FaultKeepZero);
    send(1, 700);
    drain("disabled");

    // Enable written in the cycle of a first beat applies after that transfer
    send(1, 200, 1, StrCtrl, 32'h0);
    drain("disabled");
    send(1, 200);
    drain("disabled");
    send(4, 250, 1, StrCtrl, 32'h1);
    drain("disabled");
    send(4, 250);
    drain("disabled");

    // Disable in mid-transfer, then a new segment size for the next packets
    send(4, 1000);
    wait_cycles(4);
    write_cfg(4, StrCtrl, 32'h0);
    write_cfg(4, StrSegment, 32'h2);
    drain("disabled");
    write_cfg(4, StrCtrl, 32'h1);
    send(4, 700);
    drain("disabled");
    if (cfg_coincident < 2)
      tb_error($sformatf("only %0d enable writes met a first beat", cfg_coincident));
    check_counts("disabled");
  endtask

  task automatic phase_protocol();
    start_phase(0);
    streams_standard();
    wait_cycles(20);

    // Stream 3 has 128-byte segments, stream 1 has 576-byte segments
    send_fault(1, 300, 0, FaultKeepPartial);
    send_fault(1, 320, 1, FaultKeepPartial);
    send_fault(1, 190, 2, FaultKeepHole);
    send_fault(1, 1, 0, FaultKeepZero);
    send_fault(1, 100, 1, FaultKeepShifted);
    send_fault(3, 400, 3, FaultDest);
    send_fault(3, 400, 2, FaultDest);
    send_fault(3, 256, 2, FaultKeepPartial);
    send_fault(3, 192, 2, FaultKeepHole);
    send_fault(3, 192, 2, FaultKeepShifted);
    send_fault(0, 64, 0, FaultKeepShifted);
    send_fault(2, 9000, 130, FaultKeepHole);
    send_fault(2, 9000, 128, FaultKeepPartial);
    pending_faults.push_back('{beat: 1, kind: FaultKeepPartial});
    pending_faults.push_back('{beat: 3, kind: FaultDest});
    pending_faults.push_back('{beat: 5, kind: FaultKeepZero});
    send(1, 380);
    send(1, 200);
    send(3, 129);
    drain("protocol");
    check_counts("protocol");
  endtask

  task automatic phase_write_error();
    start_phase(0);
    streams_standard();
    wait_cycles(20);

    error_payload_budget += 1;
    send(1, 1000);
    drain("write_error");
    error_desc_budget += 1;
    send(1, 300);
    drain("write_error");
    error_payload_budget += 1;
    error_desc_budget += 1;
    send(1, 500);
    drain("write_error");
    error_payload_budget += 2;
    send(1, 576);
    drain("write_error");
    error_desc_budget += 1;
    send(0, 5);
    drain("write_error");

    knobs_busy();
    p_berror_permille = 80;
    for (int i = 0; i < 60; i++) send(pick(0, 3), pick(1, 2000));
    drain("write_error");
    check_counts("write_error");

    // Packets dropped behind a failed one, and stops that discard later
    // transfers until a CTRL write with bit 0 clear
    p_discard_permille = 150;
    p_stop_permille    = 150;
    for (int i = 0; i < 60; i++) send(pick(0, 3), pick(1, 2000));
    drain("write_error");
    check_counts("write_error");
    for (int stream = 0; stream < 4; stream++) begin
      write_cfg(stream, StrCtrl, 32'h0000_5A00);
      write_cfg(stream, StrCtrl, 32'h0000_5A01);
    end
    p_discard_permille = 0;
    p_stop_permille    = 0;
    for (int i = 0; i < 8; i++) send(i % 4, pick(1, 300));
    drain("write_error");
    check_counts("write_error");
    if (cover_stops == 0 || cover_dropped_answers == 0) tb_error("no stop or dropped commit seen");
  endtask

  task automatic phase_alloc_hold();
    bit low_seen = 0;
    start_phase(0);
    streams_standard();
    set_stream(5, 1, 1, 40'h05_0000_0000, 1, 2);
    wait_cycles(20);

    // No slot for a while: staging fills and TREADY drops
    alloc_hold = 1;
    send(2, 20000);
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      if (!s_tready) low_seen = 1;
    end
    if (!low_seen) tb_error("TREADY never dropped while allocation was held");
    alloc_hold = 0;
    drain("alloc_hold");

    // Two-slot ring with slow commits and slow allocation answers
    p_commit_ready    = 15;
    alloc_latency_min = 5;
    alloc_latency_max = 60;
    for (int i = 0; i < 40; i++) send(5, pick(1, 300));
    for (int i = 0; i < 10; i++) send(pick(0, 3), pick(1, 3000));
    drain("alloc_hold");
    check_counts("alloc_hold");
  endtask

  task automatic phase_random();
    int segments[6] = '{1, 2, 9, 16, 33, 128};
    int stream;
    int seg;
    int bytes;
    start_phase(0);
    segments.shuffle();
    for (int s = 0; s < 6; s++) begin
      set_stream(s, s != 5, segments[s], 40'h10_0000_0000 + 40'(s) * 40'h1_0000_0000 + 40'(pick(
                 0, 15) * 64), pick(1, 4), 129 + pick(0, 5));
    end
    knobs_busy();
    p_berror_permille = 15;
    wait_cycles(20);

    for (int i = 0; i < 400; i++) begin
      stream = (pick(0, 99) < 3) ? pick(8, 127) : pick(0, 5);
      seg    = (stream < 6) ? 64 * segments[stream] : 64;
      case (pick(
          0, 9
      ))
        0, 1, 2, 3: bytes = pick(1, 130);
        4, 5, 6:    bytes = pick(1, 2 * seg + 64);
        7, 8:       bytes = pick(1, 4 * seg);
        default:    bytes = seg * pick(1, 3) + pick(0, 2) - 1;
      endcase
      if (bytes < 1) bytes = 1;
      if (bytes > 40000) bytes = 40000;
      if (pick(0, 99) < 8) begin
        pending_faults.push_back('{beat: pick(0, (bytes - 1) / 64), kind: fault_e'(pick(0, 4))});
      end
      send(stream, bytes);

      // New segment size for stream 5 while it is disabled
      if (i == 150) begin
        write_cfg(5, StrSegment, 32'(pick(1, 128)));
        write_cfg(5, StrCtrl, 32'h1);
      end
      if (i == 300) begin
        write_cfg(5, StrCtrl, 32'h0);
        write_cfg(5, StrSegment, 32'(pick(1, 128)));
        write_cfg(5, StrCtrl, 32'h1);
      end
      if (i % 50 == 0) wait_cycles(pick(0, 400));
    end
    drain("random");
    check_counts("random");
  endtask

  task automatic phase_reset();
    int waited = 0;
    start_phase(0);
    streams_standard();
    knobs_busy();
    wait_cycles(20);
    for (int i = 0; i < 40; i++) send(pick(0, 3), pick(1, 3000));

    // Reset with writes outstanding and a beat waiting on the port
    while (waited < 20000) begin
      if (waited > 300 && s_tvalid && burst_queue.size() + bresp_queue.size() > 0) break;
      @(negedge clk);
      waited++;
    end
    p_tvalid = 100;
    reset_dut(3);
    streams_standard();
    knobs_busy();
    for (int i = 0; i < 30; i++) send(pick(0, 3), pick(1, 3000));
    drain("reset");
    if (first_cycle_beats < 1) tb_error("no beat offered in the first cycle after reset");
    check_counts("reset");

    // Reset while the staging buffer is full
    alloc_hold = 1;
    send(2, 12000);
    wait_cycles(200);
    if (s_tready) tb_error("staging buffer did not fill while allocation was held");
    reset_dut(0);
    alloc_hold = 0;
    streams_standard();
    send(1, 700);
    drain("reset_full");
    if (first_cycle_beats < 2)
      tb_error("no beat offered in the first cycle after the second reset");
    check_counts("reset_full");
  endtask

  // About 20 Gb/s offered with 8,192-byte segments and a 26-cycle response
  task automatic phase_rate();
    int low_before;
    start_phase(0);
    streams_standard();
    b_latency_min = 26;
    b_latency_max = 26;
    alloc_latency_min = 4;
    alloc_latency_max = 4;
    p_tvalid = 61;
    wait_cycles(20);
    for (int i = 0; i < 10; i++) send(2, 8192 * 4);
    wait_cycles(100);
    low_before = tready_low_cycles;
    drain("rate_20g");
    if (tready_low_cycles != low_before) begin
      tb_error($sformatf("TREADY low for %0d cycles at 20 Gb/s", tready_low_cycles - low_before));
    end
    check_counts("rate_20g");
  endtask

  task automatic phase_throughput();
    longint beats_start;
    real    rate;
    start_phase(0);
    streams_standard();
    b_latency_min = 26;
    b_latency_max = 26;
    alloc_latency_min = 4;
    alloc_latency_max = 4;
    wait_cycles(20);
    for (int i = 0; i < 18; i++) send(2, 8192 * 8);
    wait_cycles(6000);
    beats_start = accepted_beats;
    wait_cycles(10000);
    rate = real'(accepted_beats - beats_start) / 10000.0;
    $display(
        "throughput: %0d beats in 10000 cycles, %.5f beats per cycle (target %.5f, margin %.3f)",
        accepted_beats - beats_start, rate, ThroughputTarget, ThroughputMargin);
    if (rate < ThroughputTarget - ThroughputMargin) begin
      tb_error($sformatf("throughput %.5f below %.5f", rate, ThroughputTarget - ThroughputMargin));
    end
    drain("throughput");
    check_counts("throughput");
  endtask

  // Holds the memory until the port buffer is full behind a full record table
  task automatic fill_port(string phase);
    int waited = 0;
    p_awready = 0;
    p_wready  = 0;
    while (!(u_dut.records_full && !skid_tready)) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        tb_error($sformatf("%s: port buffer never filled", phase));
        break;
      end
    end
    wait_cycles(8);
  endtask

  task automatic phase_port();
    int segment_limit[6] = '{1, 9, 128, 2, 15, 15};
    start_phase(0);
    streams_standard();
    set_stream(4, 1, 1, 40'h04_0000_0000, 6, 16);
    set_stream(5, 1, 1, 40'h05_0000_0000, 6, 16);
    wait_cycles(20);
    port_mode = 1;

    // A SEGMENT write while beats of the stream wait in the port buffer
    send(4, 40 * 64);
    fill_port("port");
    write_cfg(4, StrCtrl, 32'h0);
    write_cfg(4, StrSegment, 32'h3);
    wait_cycles(20);
    knobs_calm();
    drain("port");

    // A disabling write while a first beat waits in the port buffer
    send(5, 17 * 64);
    send(5, 5 * 64);
    fill_port("port");
    write_cfg(5, StrCtrl, 32'h0);
    wait_cycles(20);
    knobs_calm();
    drain("port");
    write_cfg(4, StrCtrl, 32'h1);
    write_cfg(5, StrCtrl, 32'h1);

    // Enable written in the cycle of a first beat applies to that transfer
    send(1, 200, 1, StrCtrl, 32'h0);
    drain("port");
    send(1, 200);
    send(4, 250, 1, StrCtrl, 32'h0);
    drain("port");
    write_cfg(1, StrCtrl, 32'h1);
    send(4, 250, 1, StrCtrl, 32'h1);
    drain("port");

    // Disable and a new segment size, each met by a beat of the transfer
    pending_cfgs.push_back('{beat: 4, offset: StrCtrl, data: 32'h0});
    pending_cfgs.push_back('{beat: 9, offset: StrSegment, data: 32'h1});
    send(4, 30 * 64);
    drain("port");
    write_cfg(4, StrCtrl, 32'h1);

    // Writes and stops at random points under backpressure
    knobs_busy();
    p_discard_permille = 100;
    p_stop_permille    = 300;
    for (int i = 0; i < 300; i++) begin
      int stream = pick(0, 5);
      send(stream, pick(1, 1500));
      if (pick(0, 99) < 25) begin
        stream = pick(0, 5);
        write_cfg(stream, StrCtrl, 32'h0);
        write_cfg(stream, StrSegment, 32'(pick(1, segment_limit[stream])));
        if (pick(0, 99) < 50) wait_cycles(pick(0, 6));
        write_cfg(stream, StrCtrl, 32'h1);
      end
      if (i % 40 == 0) wait_cycles(pick(0, 300));
    end
    drain("port");
    port_mode = 0;
    p_discard_permille = 0;
    p_stop_permille    = 0;
    check_counts("port");
    if (cover_port_sampled == 0 || cover_port_enable == 0 || cover_port_segment == 0) begin
      tb_error("a port cover count was never reached");
    end
  endtask

  // ========================================================================
  // Test sequence
  // ========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n                = 1'b0;
    strays_on_reset      = 0;
    error_payload_budget = 0;
    error_desc_budget    = 0;
    knobs_calm();
    for (int s = 0; s < NumStreams; s++) begin
      ring_base[s]   = 40'(s) << 32;
      ring_log2[s]   = 4;
      ring_stride[s] = 129;
    end
    wait_cycles(4);
    rst_n = 1'b1;

    phase_stray();
    phase_segments(0);
    phase_segments(1);
    phase_disabled();
    phase_port();
    phase_protocol();
    phase_write_error();
    phase_alloc_hold();
    phase_random();
    phase_reset();
    phase_rate();
    phase_throughput();

    $display("cover: records full %0d, W before AW %0d, 1 KB splits %0d, payload errors %0d, ",
             cover_records_full, cover_w_before_aw, cover_boundary_split, cover_payload_error,
             "descriptor errors %0d, error closes %0d, first-cycle beats %0d, enable writes %0d",
             cover_desc_error, cover_error_close, first_cycle_beats, cfg_coincident);
    if (cover_records_full == 0 || cover_w_before_aw == 0 || cover_boundary_split == 0 ||
        cover_payload_error == 0 || cover_desc_error == 0 || cover_error_close == 0) begin
      tb_error("a cover count was never reached");
    end

    $display("cover: commits answered as dropped %0d, streams stopped %0d", cover_dropped_answers,
             cover_stops);
    $display("cover: port beats taken with a sample %0d, enable writes %0d, segment writes %0d",
             cover_port_sampled, cover_port_enable, cover_port_segment);
    $display("gate: open in %0d of %0d cycles", gate_open_cycles, gate_cycles);

    if (errors == 0) $display("PASS tb_ingest");
    else $display("FAIL tb_ingest: %0d errors", errors);
    $finish;
  end

endmodule
