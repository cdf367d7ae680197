// ==========================================================================
// jsn_regs_decode.sv : APB setup-phase decode and request register
// ==========================================================================

module jsn_regs_decode
  import jsn_pkg::*;
  import jsn_regs_pkg::*;
#(
    parameter jsn_cfg_t Cfg         = JsnCfgDefault,
    parameter type      stat_read_t = jsn_pkg::stat_read_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             take_i,
    input  logic       [       ApbAddrW-1:0] addr_i,
    input  logic                             pwrite_i,
    input  logic       [       ApbDataW-1:0] pwdata_i,
    input  logic       [                3:0] pstrb_i,
    input  logic       [Cfg.num_streams-1:0] stream_enabled_i,
    output logic                             req_write_o,
    output logic                             req_error_o,
    output kind_e                            req_kind_o,
    output logic       [       ApbAddrW-1:0] req_addr_o,
    output stat_read_t                       stat_read_o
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
  localparam int unsigned StatStreamShift = $clog2(StatStreamBlockBytes);
  localparam int unsigned StatPathShift = $clog2(StatPathBlockBytes);
  localparam int unsigned StatCounterW = $bits(stat_read_o.counter);
  localparam int unsigned StatIndexW = $bits(stat_read_o.index);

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

  logic       [    ApbAddrW-1:0] word_addr;
  kind_e                         decode_kind;
  logic                          decode_error;
  logic       [       WordW-1:0] decode_word;
  logic       [StreamIndexW-1:0] decode_stream;
  stat_read_t                    decode_stat;

  // ========================================================================
  // Decode
  // ========================================================================

  assign word_addr = addr_i;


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
      range_error = (pwdata_i == '0) || (pwdata_i > MaxTickDiv);
    end else if (word_addr == RegEventThreshold) begin
      range_error = (pwdata_i == '0) || (pwdata_i > MaxEventThreshold);
    end else if (path_space && path_register == PathLawShift) begin
      range_error = (int'(pwdata_i[RttGainLsb+:RttGainW]) > MaxRttGain);
    end else if (decode_kind == KindStream) begin
      unique case (decode_word)
        WordSegment:    range_error = (pwdata_i == '0) || (pwdata_i > MaxSegmentUnits);
        WordRingSlots:  range_error = (pwdata_i > MaxSlotsLog2);
        WordRingStride: range_error = (pwdata_i == '0) || (pwdata_i > MaxStride);
        WordMode: begin
          range_error = (int'(pwdata_i[20:16]) >= NumPaths) ||
                        (int'(pwdata_i[28:24]) >= NumPaths) ||
                        (int'(pwdata_i[15:8]) >= NumTemplates);
        end
        WordModeParity: begin
          range_error = (int'(pwdata_i[5:0]) > MaxK) || (int'(pwdata_i[10:8]) > MaxR) ||
                        (int'(pwdata_i[20:16]) >= NumContexts) ||
                        (int'(pwdata_i[28:24]) >= NumContexts);
        end
        default:        range_error = 1'b0;
      endcase
    end

    // Ring geometry and the sequence number are fixed while enabled
    locked = (decode_kind == KindStream) && stream_enabled_i[decode_stream] &&
             (((decode_word >= WordSegment) && (decode_word <= WordRingStride)) ||
              (decode_word == WordNextSeq));

    decode_error = (decode_kind == KindUnmapped) ||
                   (pwrite_i && ((pstrb_i != 4'b1111) || read_only || range_error || locked)) ||
                   (!pwrite_i && (decode_kind == KindTemplate));
  end

  // ========================================================================
  // Request register
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_write_o <= 1'b0;
      req_error_o <= 1'b0;
      req_kind_o  <= KindUnmapped;
      req_addr_o  <= '0;
      stat_read_o <= '0;
    end else if (take_i) begin
      req_write_o <= pwrite_i;
      req_error_o <= decode_error;
      req_kind_o  <= decode_kind;
      req_addr_o  <= word_addr;
      if (decode_kind == KindStat) stat_read_o <= decode_stat;
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_i && pwrite_i && (pstrb_i != 4'b1111) |=> req_error_o)
  else $error("jsn_regs_decode: write with a partial strobe taken");

  a_template_read_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_i && !pwrite_i && (decode_kind == KindTemplate) |=> req_error_o)
  else $error("jsn_regs_decode: template read taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
