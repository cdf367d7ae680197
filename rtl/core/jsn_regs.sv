// ==========================================================================
// jsn_regs.sv : APB4 register unit and configuration bus
// ==========================================================================

module jsn_regs
  import jsn_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg            = JsnCfgDefault,
    parameter  type         cfg_write_t    = jsn_pkg::cfg_write_t,
    parameter  type         time_t         = jsn_pkg::time_t,
    parameter  type         mode_commit_t  = jsn_pkg::mode_commit_t,
    parameter  type         stream_state_t = jsn_pkg::stream_state_t,
    parameter  type         event_t        = jsn_pkg::event_t,
    parameter  type         swq_status_t   = jsn_pkg::swq_status_t,
    parameter  type         count_pulse_t  = jsn_pkg::count_pulse_t,
    parameter  type         stat_read_t    = jsn_pkg::stat_read_t,
    localparam int unsigned SwqWordW       = $clog2(SwqWindowBytes / 4)
) (
    input  logic                                         clk,
    input  logic                                         por_n,
    input  logic                                         rst_n,
    input  logic                                         engine_run_i,
    input  logic                                         psel_i,
    input  logic                                         penable_i,
    input  logic                                         pwrite_i,
    input  logic          [     ApbAddrW-1:0]            paddr_i,
    input  logic          [     ApbDataW-1:0]            pwdata_i,
    input  logic          [              3:0]            pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */  // PPROT is ignored by the block
    input  logic          [              2:0]            pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         pready_o,
    output logic          [     ApbDataW-1:0]            prdata_o,
    output logic                                         pslverr_o,
    output logic                                         irq_o,
    input  time_t                                        time_i,
    output logic                                         cfg_wr_valid_o,
    output cfg_write_t                                   cfg_wr_o,
    output logic                                         mode_commit_valid_o,
    input  logic                                         mode_commit_ready_i,
    input  logic                                         mode_commit_refused_i,
    output mode_commit_t                                 mode_commit_o,
    output logic                                         status_req_valid_o,
    input  logic                                         status_req_ready_i,
    output logic          [      StreamW-1:0]            status_req_stream_o,
    input  logic                                         status_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // commit has no register
    input  stream_state_t                                status_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         event_valid_i,
    input  event_t                                       event_i,
    input  logic          [Cfg.num_streams-1:0]          stream_stopped_i,
    input  logic                                         unrec_valid_i,
    output logic                                         unrec_ready_o,
    input  event_t                                       unrec_i,
    input  swq_status_t                                  swq_status_i         [Cfg.num_ports],
    output logic          [Cfg.num_ports-1:0]            swq_read_o,
    output logic          [     SwqWordW-1:0]            swq_word_o           [Cfg.num_ports],
    input  logic          [Cfg.num_ports-1:0]            swq_data_valid_i,
    input  logic          [     ApbDataW-1:0]            swq_data_i           [Cfg.num_ports],
    output logic          [Cfg.num_ports-1:0]            swq_pop_o,
    input  count_pulse_t                                 count_i,
    input  logic          [Cfg.num_paths-1:0][RateW-1:0] path_rate_i,
    input  logic          [Cfg.num_paths-1:0][     31:0] path_srtt_i,
    output logic          [NumClockGates-1:0]            clock_enable_o,
    output logic                                         stat_read_valid_o,
    output stat_read_t                                   stat_read_o,
    input  logic                                         stat_read_rsp_valid_i,
    input  logic          [        StatW-1:0]            stat_read_data_i,
    input  logic          [NumGuardCounts-1:0][GuardCountW-1:0] guard_count_i
);

  // ========================================================================
  // Address map
  // ========================================================================

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned NumContexts = Cfg.num_parity_ctx;
  localparam int unsigned NumTemplates = Cfg.num_templates;
  localparam int unsigned NumPorts = Cfg.num_ports;

  localparam int unsigned CountEnd = int'(RegCountBase) + 4 * NumGlobalCounts;
  localparam int unsigned GuardCountEnd = int'(RegGuardCountBase) + 4 * NumGuardCounts;
  localparam int unsigned PathEnd = int'(RegPathBase) + NumPaths * PathBlockBytes;
  localparam int unsigned StreamEnd = int'(RegStreamBase) + NumStreams * StreamBlockBytes;
  localparam int unsigned TemplateEnd = int'(RegTemplateBase) + NumTemplates * TemplateBytes;
  localparam int unsigned SwqEnd = int'(RegSwqBase) + NumPorts * SwqWindowBytes;
  localparam int unsigned StatStreamEnd = int'(RegStatStreamBase) +
      NumStreams * StatStreamBlockBytes;
  localparam int unsigned StatPathEnd = int'(RegStatPathBase) + NumPaths * StatPathBlockBytes;
  localparam int unsigned StatPortEnd = int'(RegStatPortBase) + NumPorts * StatPortBlockBytes;

  localparam int unsigned PathBlockShift = $clog2(PathBlockBytes);
  localparam int unsigned StreamShift = $clog2(StreamBlockBytes);
  localparam int unsigned StreamIndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned SwqShift = $clog2(SwqWindowBytes);
  localparam int unsigned PortIndexW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned StatStreamShift = $clog2(StatStreamBlockBytes);
  localparam int unsigned StatPathShift = $clog2(StatPathBlockBytes);
  localparam int unsigned StatCounterW = $bits(stat_read_o.counter);
  localparam int unsigned StatIndexW = $bits(stat_read_o.index);
  localparam int unsigned StatHighBit = 2;

  typedef enum logic [2:0] {
    KindUnmapped,
    KindGlobal,
    KindStream,
    KindTemplate,
    KindSwq,
    KindStat
  } kind_e;

  // ========================================================================
  // Answer latencies and the PREADY bound
  // ========================================================================

  // The buffer manager raises mode_commit_ready_i and status_req_ready_i at
  // most HandshakeWaitMax cycles after the request, and answers a status
  // read StatusDelayMax cycles after its handshake. The software queue
  // answers SwqDelay cycles after swq_read_o, the statistics unit StatDelay
  // cycles after stat_read_valid_o.
  localparam int unsigned HandshakeWaitMax = 32;
  localparam int unsigned StatusDelayMax = 4;
  localparam int unsigned SwqDelay = 2;
  localparam int unsigned StatDelay = 3;
  localparam int unsigned FillCycles = 12;

  // Cycles of each access with PREADY low, worst case
  localparam int unsigned CommitLow = 1 + FillCycles + 7 + HandshakeWaitMax;
  localparam int unsigned StatusLow = 2 + HandshakeWaitMax + StatusDelayMax;
  localparam int unsigned SwqLow = 1 + SwqDelay;
  localparam int unsigned StatLow = 1 + StatDelay;
  localparam int unsigned AnswerLow = (SwqLow > StatLow) ? SwqLow : StatLow;
  localparam int unsigned PreadyLowMax = (CommitLow > StatusLow) ?
      ((CommitLow > AnswerLow) ? CommitLow : AnswerLow) :
      ((StatusLow > AnswerLow) ? StatusLow : AnswerLow);

  // The input register adds one wait state to every access
  localparam int unsigned WaitStatesMax = PreadyLowMax + 1;

  // ========================================================================
  // Stream register words
  // ========================================================================

  localparam int unsigned WordW = 4;

  localparam logic [WordW-1:0] WordCtrl = StrCtrl[5:2];
  localparam logic [WordW-1:0] WordSegment = StrSegment[5:2];
  localparam logic [WordW-1:0] WordRingBaseLo = StrRingBaseLo[5:2];
  localparam logic [WordW-1:0] WordRingBaseHi = StrRingBaseHi[5:2];
  localparam logic [WordW-1:0] WordRingSlots = StrRingSlots[5:2];
  localparam logic [WordW-1:0] WordRingStride = StrRingStride[5:2];
  localparam logic [WordW-1:0] WordRate = StrRate[5:2];
  localparam logic [WordW-1:0] WordRetention = StrRetention[5:2];
  localparam logic [WordW-1:0] WordMode = StrMode[5:2];
  localparam logic [WordW-1:0] WordModeParity = StrModeParity[5:2];
  localparam logic [WordW-1:0] WordModeActive = StrModeActive[5:2];
  localparam logic [WordW-1:0] WordParityActive = StrParityActive[5:2];
  localparam logic [WordW-1:0] WordStatus = StrStatus[5:2];
  localparam logic [WordW-1:0] WordNextSeq = StrNextSeq[5:2];
  localparam logic [WordW-1:0] WordSendSlot = StrSendSlot[5:2];

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCommitBit = 1;

  // Writable fields of each stored word, so reserved bits read as zero
  function automatic logic [ApbDataW-1:0] stream_field_mask(input logic [WordW-1:0] word);
    unique case (word)
      WordCtrl:                         return 32'h0000_FF01;
      WordSegment:                      return 32'h0000_00FF;
      WordRingBaseLo:                   return 32'hFFFF_FFC0;
      WordRingBaseHi:                   return 32'h0000_00FF;
      WordRingSlots:                    return 32'h0000_001F;
      WordRingStride:                   return 32'h0000_0FFF;
      WordRate:                         return 32'hFFFF_FFFF;
      WordRetention:                    return 32'h00FF_FFFF;
      WordMode, WordModeActive:         return 32'h1F1F_FF0F;
      WordModeParity, WordParityActive: return 32'h1F1F_073F;
      default:                          return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] stream_reset_value(input logic [WordW-1:0] word);
    unique case (word)
      WordSegment:    return 32'd128;
      WordRingStride: return 32'd129;
      default:        return 32'd0;
    endcase
  endfunction

  // Value limits
  localparam int unsigned MaxSegmentUnits = 128;
  localparam int unsigned MaxSlotsLog2 = 16;
  localparam int unsigned MaxStride = 4095;
  localparam int unsigned MaxTickDiv = 65535;
  localparam int unsigned MaxEventThreshold = 64;
  localparam int unsigned MaxK = 32;
  localparam int unsigned MaxR = 4;
  localparam int unsigned MaxRttGain = 8;
  localparam int unsigned RttGainLsb = 8;
  localparam int unsigned RttGainW = 4;

  // ========================================================================
  // Declarations
  // ========================================================================

  typedef enum logic [3:0] {
    StIdle,
    StExec,
    StFill,
    StRamRead,
    StCommitMode,
    StCommitParity,
    StCommitWait,
    StCommitActive,
    StCommitParityActive,
    StCommitCtrl,
    StStatusReq,
    StStatusRsp,
    StSwqWait,
    StStatWait
  } state_e;

  state_e                        state_q;
  state_e                        state_d;

  logic                          setup;
  logic       [    ApbAddrW-1:0] word_addr;
  kind_e                         decode_kind;
  logic                          decode_error;
  logic       [       WordW-1:0] decode_word;
  logic       [StreamIndexW-1:0] decode_stream;

  logic                          req_write_q;
  logic                          req_error_q;
  kind_e                         req_kind_q;
  logic       [    ApbAddrW-1:0] req_addr_q;
  logic       [       WordW-1:0] req_word;
  logic       [     StreamW-1:0] req_stream;
  logic       [StreamIndexW-1:0] req_stream_index;
  logic       [  PortIndexW-1:0] req_port;
  logic                          ring_empty;
  logic                          req_stat_high;
  logic       [    ApbDataW-1:0] stat_high_q;
  stat_read_t                    stat_read_q;
  stat_read_t                    decode_stat;

  logic       [  NumStreams-1:0] stream_enabled_q;
  logic       [  NumStreams-1:0] stream_written_q;
  logic       [       WordW-1:0] fill_word_q;
  logic       [    ApbDataW-1:0] mode_word_q;
  logic       [    ApbDataW-1:0] parity_word_q;

  logic                          respond;
  logic                          respond_error;
  logic                          load_rdata;
  logic       [    ApbDataW-1:0] rdata_d;
  logic                          apply_write;
  logic                          global_access;
  logic                          cfg_emit;
  logic                          status_capture;
  logic       [    ApbDataW-1:0] global_rdata;
  logic       [    ApbDataW-1:0] path_rdata;
  logic       [    ApbDataW-1:0] events_rdata;
  logic       [    ApbDataW-1:0] guard_rdata;

  logic                          pready_q;
  logic                          pslverr_q;
  logic       [    ApbDataW-1:0] prdata_q;
  logic                          cfg_wr_valid_q;
  cfg_write_t                    cfg_wr_q;

  localparam int unsigned RamDepth = NumStreams * (1 << WordW);
  localparam int unsigned RamAddrW = (RamDepth > 1) ? $clog2(RamDepth) : 1;

  logic                ram_en;
  logic                ram_we;
  logic [   WordW-1:0] ram_word;
  logic [RamAddrW-1:0] ram_addr;
  logic [ApbDataW-1:0] ram_wdata;
  logic [ApbDataW-1:0] ram_rdata;

  // ========================================================================
  // APB input register
  // ========================================================================

  // The unit sees the bus one cycle late, so PREADY rests low and every
  // access has at least two wait states. The address and data registers
  // load in every cycle, to keep psel_i off their enables. PSEL and PENABLE
  // are registered through the engine reset too, so a setup phase in the
  // last cycle of the reset is seen in the first cycle after it.
  logic                apb_sel_q;
  logic                apb_enable_q;
  logic                apb_write_q;
  logic [ApbAddrW-1:2] apb_addr_q;
  logic [ApbDataW-1:0] apb_wdata_q;
  logic [         3:0] apb_strb_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      apb_sel_q    <= 1'b0;
      apb_enable_q <= 1'b0;
    end else begin
      apb_sel_q    <= psel_i;
      apb_enable_q <= penable_i;
    end
  end

  always_ff @(posedge clk) begin
    apb_write_q <= pwrite_i;
    apb_addr_q  <= paddr_i[ApbAddrW-1:2];
    apb_wdata_q <= pwdata_i;
    apb_strb_q  <= pstrb_i;
  end

  // ========================================================================
  // Decode in the setup phase
  // ========================================================================

  assign setup     = apb_sel_q && !apb_enable_q;
  assign word_addr = {apb_addr_q, 2'b00};

  always_comb begin
    logic [      ApbAddrW-1:0] stream_offset;
    logic [PathBlockShift-1:0] path_register;
    logic                      path_space;
    logic                      read_only;
    logic                      range_error;
    logic                      locked;
    logic [      ApbAddrW-1:0] stat_offset;

    stream_offset      = word_addr - RegStreamBase;
    path_register      = PathBlockShift'(word_addr - RegPathBase);
    path_space         = 1'b0;
    decode_word        = stream_offset[StreamShift-1:2];
    decode_stream      = StreamIndexW'(stream_offset >> StreamShift);

    // Statistics counter, block index and counter from the address
    decode_stat        = '0;
    decode_stat.region = StatRegionStream;
    if (int'(word_addr) < int'(RegStatPathBase)) begin
      stat_offset         = word_addr - RegStatStreamBase;
      decode_stat.index   = StatIndexW'(stat_offset >> StatStreamShift);
      decode_stat.counter = StatCounterW'(stat_offset[StatStreamShift-1:3]);
    end else begin
      stat_offset         = word_addr - ((int'(word_addr) < int'(RegStatPortBase)) ?
          RegStatPathBase : RegStatPortBase);
      decode_stat.index = StatIndexW'(stat_offset >> StatPathShift);
      decode_stat.counter = StatCounterW'(stat_offset[StatPathShift-1:3]);
    end

    decode_kind = KindUnmapped;
    read_only   = 1'b0;
    unique case (word_addr)
      RegClockEnable, RegIntStatus, RegIntMask, RegTickDiv, RegPacerLead, RegEventStatus,
      RegEventThreshold, RegReportPort, RegGroupTimeout, RegProbeInterval, RegSwqPop0,
      RegSwqPop1: begin
        decode_kind = KindGlobal;
      end
      RegId, RegConfig, RegTodLo, RegTodHi, RegEventLo, RegEventHi, RegSwqStatus0,
      RegSwqStatus1: begin
        decode_kind = KindGlobal;
        read_only   = 1'b1;
      end
      default: begin
        if (int'(word_addr) >= int'(RegCountBase) && int'(word_addr) < CountEnd) begin
          decode_kind = KindGlobal;
          read_only   = 1'b1;
        end else if (int'(word_addr) >= int'(RegGuardCountBase) &&
                     int'(word_addr) < GuardCountEnd) begin
          decode_kind = KindGlobal;
          read_only   = 1'b1;
        end else if (int'(word_addr) >= int'(RegPathBase) && int'(word_addr) < PathEnd) begin
          path_space = 1'b1;
          if (path_register <= PathSrtt) begin
            decode_kind = KindGlobal;
            read_only   = (path_register >= PathRateNow);
          end
        end else if (int'(word_addr) >= int'(RegStreamBase) && int'(word_addr) < StreamEnd) begin
          decode_kind = KindStream;
          read_only   = (decode_word >= WordModeActive) && (decode_word != WordNextSeq);
        end else if (int'(word_addr) >= int'(RegTemplateBase) && int'(word_addr) < TemplateEnd)
        begin
          decode_kind = KindTemplate;
        end else if (int'(word_addr) >= int'(RegSwqBase) && int'(word_addr) < SwqEnd) begin
          decode_kind = KindSwq;
          read_only   = 1'b1;
        end else if (int'(word_addr) >= int'(RegStatStreamBase) &&
                     int'(word_addr) < StatStreamEnd) begin
          decode_stat.region = StatRegionStream;
          if (int'(decode_stat.counter) < NumStreamStats) decode_kind = KindStat;
        end else if (int'(word_addr) >= int'(RegStatPathBase) && int'(word_addr) < StatPathEnd)
        begin
          decode_stat.region = StatRegionPath;
          if (int'(decode_stat.counter) < NumPathStats) decode_kind = KindStat;
        end else if (int'(word_addr) >= int'(RegStatPortBase) && int'(word_addr) < StatPortEnd)
        begin
          decode_stat.region = StatRegionPort;
          if (int'(decode_stat.counter) < NumPortStats) decode_kind = KindStat;
        end
        if (decode_kind == KindStat) read_only = 1'b1;
      end
    endcase

    // Range checks compare the whole word, so bits above a field count
    range_error = 1'b0;
    if (word_addr == RegTickDiv) begin
      range_error = (apb_wdata_q == '0) || (apb_wdata_q > MaxTickDiv);
    end else if (word_addr == RegEventThreshold) begin
      range_error = (apb_wdata_q == '0) || (apb_wdata_q > MaxEventThreshold);
    end else if (path_space && path_register == PathLawShift) begin
      range_error = (int'(apb_wdata_q[RttGainLsb+:RttGainW]) > MaxRttGain);
    end else if (decode_kind == KindStream) begin
      unique case (decode_word)
        WordSegment:    range_error = (apb_wdata_q == '0) || (apb_wdata_q > MaxSegmentUnits);
        WordRingSlots:  range_error = (apb_wdata_q > MaxSlotsLog2);
        WordRingStride: range_error = (apb_wdata_q == '0) || (apb_wdata_q > MaxStride);
        WordMode: begin
          range_error = (int'(apb_wdata_q[20:16]) >= NumPaths) ||
                        (int'(apb_wdata_q[28:24]) >= NumPaths) ||
                        (int'(apb_wdata_q[15:8]) >= NumTemplates);
        end
        WordModeParity: begin
          range_error = (int'(apb_wdata_q[5:0]) > MaxK) || (int'(apb_wdata_q[10:8]) > MaxR) ||
                        (int'(apb_wdata_q[20:16]) >= NumContexts) ||
                        (int'(apb_wdata_q[28:24]) >= NumContexts);
        end
        default:        range_error = 1'b0;
      endcase
    end

    // Ring geometry and the sequence number are fixed while enabled
    locked = (decode_kind == KindStream) && stream_enabled_q[decode_stream] &&
             (((decode_word >= WordSegment) && (decode_word <= WordRingStride)) ||
              (decode_word == WordNextSeq));

    decode_error = (decode_kind == KindUnmapped) ||
                   (apb_write_q && ((apb_strb_q != 4'b1111) || read_only || range_error || locked)) ||
                   (!apb_write_q && (decode_kind == KindTemplate));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_write_q <= 1'b0;
      req_error_q <= 1'b0;
      req_kind_q  <= KindUnmapped;
      req_addr_q  <= '0;
      stat_read_q <= '0;
    end else if (state_q == StIdle && setup) begin
      req_write_q <= apb_write_q;
      req_error_q <= decode_error;
      req_kind_q  <= decode_kind;
      req_addr_q  <= word_addr;
      if (decode_kind == KindStat) stat_read_q <= decode_stat;
    end
  end

  always_comb begin
    logic [ApbAddrW-1:0] stream_offset;
    stream_offset    = req_addr_q - RegStreamBase;
    req_word         = stream_offset[StreamShift-1:2];
    req_stream       = StreamW'(stream_offset >> StreamShift);
    req_stream_index = StreamIndexW'(stream_offset >> StreamShift);
  end

  assign req_port = PortIndexW'(req_addr_q[SwqShift+:PortIndexW]);
  assign req_stat_high = req_addr_q[StatHighBit];
  assign ring_empty = status_rsp_i.head == status_rsp_i.tail;

  // ========================================================================
  // Access sequencer
  // ========================================================================

  // A response in the cycle of the request handshake is taken as well
  assign status_capture = status_rsp_valid_i &&
                          ((state_q == StStatusRsp) ||
                           (state_q == StStatusReq && status_req_ready_i));

  always_comb begin
    state_d       = state_q;
    respond       = 1'b0;
    respond_error = 1'b0;
    load_rdata    = 1'b0;
    rdata_d       = '0;
    apply_write   = 1'b0;
    global_access = 1'b0;
    cfg_emit      = 1'b0;
    ram_en        = 1'b0;
    ram_we        = 1'b0;
    ram_word      = req_word;
    ram_wdata     = apb_wdata_q & stream_field_mask(req_word);

    unique case (state_q)
      StIdle: begin
        if (setup) state_d = StExec;
      end

      StExec: begin
        if (req_error_q) begin
          respond       = 1'b1;
          respond_error = 1'b1;
          load_rdata    = !req_write_q;
          state_d       = StIdle;
        end else if (req_kind_q == KindSwq) begin
          state_d = StSwqWait;
        end else if (req_kind_q == KindStat && !req_stat_high) begin
          state_d = StStatWait;
        end else if (req_kind_q == KindStat) begin
          rdata_d    = stat_high_q;
          load_rdata = 1'b1;
          respond    = 1'b1;
          state_d    = StIdle;
        end else if (req_kind_q != KindStream) begin
          global_access = 1'b1;
          cfg_emit      = req_write_q;
          rdata_d       = global_rdata | path_rdata | events_rdata | guard_rdata;
          load_rdata    = !req_write_q;
          respond       = 1'b1;
          state_d       = StIdle;
        end else if (req_write_q) begin
          if (req_word == WordNextSeq) begin
            state_d = StStatusReq;
          end else if (!stream_written_q[req_stream_index]) begin
            state_d = StFill;
          end else if (req_word == WordCtrl && apb_wdata_q[CtrlCommitBit]) begin
            ram_en   = 1'b1;
            ram_word = WordMode;
            state_d  = StCommitMode;
          end else begin
            ram_en      = 1'b1;
            ram_we      = 1'b1;
            apply_write = 1'b1;
            cfg_emit    = 1'b1;
            respond     = 1'b1;
            state_d     = StIdle;
          end
        end else if (req_word <= WordParityActive) begin
          if (stream_written_q[req_stream_index]) begin
            ram_en  = 1'b1;
            state_d = StRamRead;
          end else begin
            rdata_d    = stream_reset_value(req_word);
            load_rdata = 1'b1;
            respond    = 1'b1;
            state_d    = StIdle;
          end
        end else if (req_word == WordStatus) begin
          rdata_d[0] = stream_enabled_q[req_stream_index];
          rdata_d[1] = stream_stopped_i[req_stream_index];
          load_rdata = 1'b1;
          respond    = 1'b1;
          state_d    = StIdle;
        end else begin
          state_d = StStatusReq;
        end
      end

      // Reset values into every stored word before the first write
      StFill: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_word  = fill_word_q;
        ram_wdata = stream_reset_value(fill_word_q);
        if (fill_word_q == WordParityActive) state_d = StExec;
      end

      StRamRead: begin
        rdata_d    = ram_rdata;
        load_rdata = 1'b1;
        respond    = 1'b1;
        state_d    = StIdle;
      end

      StCommitMode: begin
        ram_en   = 1'b1;
        ram_word = WordModeParity;
        state_d  = StCommitParity;
      end

      StCommitParity: begin
        state_d = StCommitWait;
      end

      // A refused commit ends the access here, so no word of the stream
      // changes and nothing goes on the configuration bus
      StCommitWait: begin
        if (mode_commit_ready_i && mode_commit_refused_i) begin
          respond       = 1'b1;
          respond_error = 1'b1;
          state_d       = StIdle;
        end else if (mode_commit_ready_i) begin
          state_d = StCommitActive;
        end
      end

      StCommitActive: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_word  = WordModeActive;
        ram_wdata = mode_word_q;
        state_d   = StCommitParityActive;
      end

      StCommitParityActive: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_word  = WordParityActive;
        ram_wdata = parity_word_q;
        state_d   = StCommitCtrl;
      end

      StCommitCtrl: begin
        ram_en      = 1'b1;
        ram_we      = 1'b1;
        ram_word    = WordCtrl;
        apply_write = 1'b1;
        cfg_emit    = 1'b1;
        respond     = 1'b1;
        state_d     = StIdle;
      end

      StStatusReq, StStatusRsp: begin
        if (state_q == StStatusReq && status_req_ready_i) state_d = StStatusRsp;
        if (status_capture) begin
          unique case (req_word)
            WordNextSeq:  rdata_d = status_rsp_i.next_seq;
            WordSendSlot: rdata_d = status_rsp_i.send;
            default:      rdata_d = status_rsp_i.tail;
          endcase
          load_rdata    = !req_write_q;
          cfg_emit      = req_write_q && ring_empty;
          respond       = 1'b1;
          respond_error = req_write_q && !ring_empty;
          state_d       = StIdle;
        end
      end

      StSwqWait: begin
        if (swq_data_valid_i[req_port]) begin
          rdata_d    = swq_data_i[req_port];
          load_rdata = 1'b1;
          respond    = 1'b1;
          state_d    = StIdle;
        end
      end

      StStatWait: begin
        if (stat_read_rsp_valid_i) begin
          rdata_d    = stat_read_data_i[ApbDataW-1:0];
          load_rdata = 1'b1;
          respond    = 1'b1;
          state_d    = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      fill_word_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StFill) begin
        fill_word_q <= (fill_word_q == WordParityActive) ? '0 : fill_word_q + 1'b1;
      end
    end
  end

  // ========================================================================
  // APB response
  // ========================================================================

  // PREADY is high for the one cycle of the response. While the engine is
  // in reset, every access phase is refused at once with PSLVERR, so a reset
  // that does not end cannot hang the master. engine_run_i is a register in
  // the port guard that changes with the engine reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= respond;
      pslverr_q <= respond && respond_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (load_rdata) begin
      prdata_q <= rdata_d;
    end
  end

  assign pready_o  = pready_q || !engine_run_i;
  assign pslverr_o = pslverr_q || !engine_run_i;
  assign prdata_o  = prdata_q;

  // ========================================================================
  // Configuration bus
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wr_valid_q <= 1'b0;
      cfg_wr_q       <= '0;
    end else begin
      cfg_wr_valid_q <= cfg_emit;
      if (cfg_emit) begin
        cfg_wr_q.addr <= req_addr_q;
        cfg_wr_q.data <= apb_wdata_q;
      end
    end
  end

  assign cfg_wr_valid_o = cfg_wr_valid_q;
  assign cfg_wr_o       = cfg_wr_q;

  // ========================================================================
  // Global registers, events and counters
  // ========================================================================

  jsn_regs_global #(
      .Cfg   (Cfg),
      .time_t(time_t)
  ) u_global (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_i),
      .access_i      (global_access),
      .write_i       (req_write_q),
      .addr_i        (req_addr_q),
      .wdata_i       (apb_wdata_q),
      .rdata_o       (global_rdata),
      .clock_enable_o(clock_enable_o)
  );

  jsn_regs_path #(
      .Cfg(Cfg)
  ) u_path (
      .clk        (clk),
      .rst_n      (rst_n),
      .access_i   (global_access),
      .write_i    (req_write_q),
      .addr_i     (req_addr_q),
      .wdata_i    (apb_wdata_q),
      .path_rate_i(path_rate_i),
      .path_srtt_i(path_srtt_i),
      .rdata_o    (path_rdata)
  );

  jsn_regs_events #(
      .Cfg          (Cfg),
      .event_t      (event_t),
      .count_pulse_t(count_pulse_t),
      .swq_status_t (swq_status_t)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid_i(event_valid_i),
      .event_i      (event_i),
      .unrec_valid_i(unrec_valid_i),
      .unrec_ready_o(unrec_ready_o),
      .unrec_i      (unrec_i),
      .swq_status_i (swq_status_i),
      .swq_pop_o    (swq_pop_o),
      .count_i      (count_i),
      .access_i     (global_access),
      .write_i      (req_write_q),
      .addr_i       (req_addr_q),
      .wdata_i      (apb_wdata_q),
      .rdata_o      (events_rdata),
      .irq_o        (irq_o)
  );

  // Port guard counters, kept in the guard on the power-on reset
  localparam int unsigned GuardIndexW = $clog2(NumGuardCounts);

  logic [GuardIndexW-1:0] guard_index;

  assign guard_index = GuardIndexW'((req_addr_q - RegGuardCountBase) >> 2);

  always_comb begin
    guard_rdata = '0;
    if (int'(req_addr_q) >= int'(RegGuardCountBase) && int'(req_addr_q) < GuardCountEnd) begin
      guard_rdata = guard_count_i[guard_index];
    end
  end

  // ========================================================================
  // Stream flags and stream copy RAM
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_enabled_q <= '0;
      stream_written_q <= '0;
    end else begin
      if (state_q == StFill && fill_word_q == WordParityActive) begin
        stream_written_q[req_stream_index] <= 1'b1;
      end
      if (apply_write && req_word == WordCtrl) begin
        stream_enabled_q[req_stream_index] <= apb_wdata_q[CtrlEnableBit];
      end
    end
  end

  assign ram_addr = RamAddrW'({req_stream_index, ram_word});

  jsn_ram_sp #(
      .WIDTH(ApbDataW),
      .DEPTH(RamDepth)
  ) u_stream_copy (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask('1),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ========================================================================
  // Mode commit and stream status
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_word_q   <= '0;
      parity_word_q <= '0;
    end else begin
      if (state_q == StCommitMode) mode_word_q <= ram_rdata;
      if (state_q == StCommitParity) parity_word_q <= ram_rdata;
    end
  end

  always_comb begin
    mode_commit_o                     = '0;
    mode_commit_o.stream              = req_stream;
    mode_commit_o.mode.ip_version     = ip_version_e'(mode_word_q[0]);
    mode_commit_o.mode.vlan           = mode_word_q[1];
    mode_commit_o.mode.two_path       = mode_word_q[2];
    mode_commit_o.mode.overflow       = overflow_e'(mode_word_q[3]);
    mode_commit_o.mode.template_index = mode_word_q[15:8];
    mode_commit_o.mode.path_a         = mode_word_q[20:16];
    mode_commit_o.mode.path_b         = mode_word_q[28:24];
    mode_commit_o.mode.k              = parity_word_q[5:0];
    mode_commit_o.mode.r              = parity_word_q[10:8];
    mode_commit_o.mode.ctx_a          = parity_word_q[20:16];
    mode_commit_o.mode.ctx_b          = parity_word_q[28:24];
  end

  assign mode_commit_valid_o = (state_q == StCommitWait);
  assign status_req_valid_o  = (state_q == StStatusReq);
  assign status_req_stream_o = req_stream;

  // ========================================================================
  // Software queue windows
  // ========================================================================

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      swq_read_o[port] = (state_q == StExec) && (req_kind_q == KindSwq) && !req_error_q &&
                         (req_port == PortIndexW'(port));
      swq_word_o[port] = req_addr_q[2+:SwqWordW];
    end
  end

  // ========================================================================
  // Statistics counter reads
  // ========================================================================

  // A low-word read latches the high word for the next high-word read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_high_q <= '0;
    end else if (state_q == StStatWait && stat_read_rsp_valid_i) begin
      stat_high_q <= stat_read_data_i[StatW-1:ApbDataW];
    end
  end

  assign stat_read_valid_o = (state_q == StExec) && (req_kind_q == KindStat) && !req_error_q &&
      !req_write_q && !req_stat_high;
  assign stat_read_o = stat_read_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mode_commit_valid_o && !mode_commit_ready_i |=>
                   mode_commit_valid_o && $stable(
      mode_commit_o
  ))
  else $error("jsn_regs: mode commit changed before it was taken");

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status_req_valid_o && !status_req_ready_i |=>
                   status_req_valid_o && $stable(
      status_req_stream_o
  ))
  else $error("jsn_regs: status request changed before it was taken");

  a_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n) status_rsp_valid_i |-> status_capture)
  else $error("jsn_regs: status response without a request");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel_i && penable_i && !pready_o |=>
                   psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ))
  else $error("jsn_regs: APB request changed before PREADY");

  a_apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StExec |-> psel_i && penable_i)
  else $error("jsn_regs: no access phase after the setup phase");

  a_pready_low_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != StIdle |-> !pready_o)
  else $error("jsn_regs: PREADY high while an access is in progress");

  a_refused_commit_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StCommitWait && mode_commit_ready_i && mode_commit_refused_i |=>
                   pready_o && pslverr_o && !cfg_wr_valid_o)
  else $error("jsn_regs: refused mode commit did not complete with an error");

  a_cfg_on_success :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_wr_valid_o |-> pready_o && !pslverr_o)
  else $error("jsn_regs: configuration write without a successful response");

  // Wait-state bound, with the other units answering within their latencies
  int unsigned wait_states;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_states <= 0;
    else if (!(psel_i && penable_i) || pready_o) wait_states <= 0;
    else wait_states <= wait_states + 1;
  end

  a_pready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_states <= WaitStatesMax)
  else $error("jsn_regs: access with more than %0d wait states", WaitStatesMax);

  for (genvar port = 0; port < NumPorts; port++) begin : g_swq_assertions
    a_swq_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
                     swq_read_o[port] |-> ##SwqDelay swq_data_valid_i[port])
    else $error("jsn_regs: software queue %0d did not answer in %0d cycles", port, SwqDelay);

    a_swq_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
                     swq_data_valid_i[port] |-> state_q == StSwqWait && req_port == port)
    else $error("jsn_regs: software queue %0d answered without a read", port);
  end

  a_stat_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stat_read_valid_o |-> ##StatDelay stat_read_rsp_valid_i)
  else $error("jsn_regs: statistics read not answered in %0d cycles", StatDelay);

  a_stat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stat_read_rsp_valid_i |-> state_q == StStatWait)
  else $error("jsn_regs: statistics answer without a read");

  a_okay_out_of_reset :
  assert property (@(posedge clk) disable iff (!por_n)
                   pready_o && !pslverr_o |-> engine_run_i && rst_n)
  else $error("jsn_regs: access completed with OKAY while the engine is in reset");

  a_stat_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StExec && req_kind_q == KindStat && req_write_q |-> req_error_q)
  else $error("jsn_regs: write to a statistics counter taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
