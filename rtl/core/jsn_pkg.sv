// ==========================================================================
// jsn_pkg.sv : configuration, register map and inter-unit structs
// ==========================================================================

package jsn_pkg;

  // ------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_streams;
    int unsigned num_paths;
    int unsigned num_ports;
    int unsigned num_read_ids;
    int unsigned num_parity_ctx;
    int unsigned window_packets;
    int unsigned egress_buf_beats;
    int unsigned retx_area_beats;
    int unsigned num_checkpoints;
    int unsigned num_reads_tracked;
    int unsigned wheel_slots;
    int unsigned num_templates;
    int unsigned stage_beats;
    int unsigned event_depth;
    int unsigned report_fifo_depth;
    int unsigned swq_bytes;
    int unsigned retx_slots;
  } jsn_cfg_t;

  localparam jsn_cfg_t JsnCfgFull = '{
    num_streams:       128,
    num_paths:         32,
    num_ports:         2,
    num_read_ids:      16,
    num_parity_ctx:    32,
    window_packets:    1024,
    egress_buf_beats:  128,
    retx_area_beats:   64,
    num_checkpoints:   5,
    num_reads_tracked: 8,
    wheel_slots:       1024,
    num_templates:     256,
    stage_beats:       128,
    event_depth:       64,
    report_fifo_depth: 16,
    swq_bytes:         4096,
    retx_slots:        12
  };

  localparam jsn_cfg_t JsnCfgSmall = '{
    num_streams:       8,
    num_paths:         4,
    num_ports:         2,
    num_read_ids:      16,
    num_parity_ctx:    4,
    window_packets:    1024,
    egress_buf_beats:  128,
    retx_area_beats:   64,
    num_checkpoints:   5,
    num_reads_tracked: 8,
    wheel_slots:       256,
    num_templates:     256,
    stage_beats:       128,
    event_depth:       64,
    report_fifo_depth: 16,
    swq_bytes:         4096,
    retx_slots:        12
  };

  localparam jsn_cfg_t JsnCfgDefault = JsnCfgFull;

  // ------------------------------------------------------------------------
  // Fixed widths
  // ------------------------------------------------------------------------

  localparam int unsigned StreamW      = 7;
  localparam int unsigned PathW        = 5;
  localparam int unsigned PortW        = 1;
  localparam int unsigned CtxW         = 5;
  localparam int unsigned TemplateW    = 8;
  localparam int unsigned SlotW        = 32;
  localparam int unsigned SeqW         = 32;
  localparam int unsigned LenW         = 14;
  // Path tokens reach past the largest reservation plus a maximum frame
  localparam int unsigned TokenW       = LenW + 3;
  localparam int unsigned TimeW        = 64;
  localparam int unsigned TickW        = 32;
  localparam int unsigned CsumW        = 16;
  localparam int unsigned ReadTagW     = 4;
  localparam int unsigned GroupW       = 16;
  localparam int unsigned GroupIndexW  = 6;
  localparam int unsigned KW           = 6;
  localparam int unsigned RW           = 3;
  localparam int unsigned RateW        = 32;
  localparam int unsigned RetentionW   = 24;
  localparam int unsigned SegUnitsW    = 8;
  localparam int unsigned SlotsLog2W   = 5;
  localparam int unsigned StrideW      = 12;

  localparam int unsigned AxiAddrW     = 40;
  localparam int unsigned AxiDataW     = 512;
  localparam int unsigned AxiStrbW     = AxiDataW / 8;
  localparam int unsigned AxiIdW       = 4;
  localparam int unsigned AxiLenW      = 8;
  localparam int unsigned IngestDataW  = 512;
  localparam int unsigned IngestKeepW  = IngestDataW / 8;
  localparam int unsigned EgressDataW  = 256;
  localparam int unsigned EgressKeepW  = EgressDataW / 8;
  localparam int unsigned ApbAddrW     = 20;
  localparam int unsigned ApbDataW     = 32;

  localparam int unsigned BeatBytes    = AxiDataW / 8;
  localparam int unsigned MaxPayload   = 8192;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstBoundary = 1024;
  localparam int unsigned AppHeaderBytes = 32;
  localparam int unsigned LossMapBits   = 256;
  localparam int unsigned ReportBytes   = 64;
  localparam int unsigned DeadlineW     = 32;

  // ------------------------------------------------------------------------
  // Register map (byte addresses on APB)
  // ------------------------------------------------------------------------

  // Global block
  localparam logic [ApbAddrW-1:0] RegId           = 20'h0_0000;
  localparam logic [ApbAddrW-1:0] RegConfig       = 20'h0_0004;
  localparam logic [ApbAddrW-1:0] RegClockEnable  = 20'h0_000C;
  localparam logic [ApbAddrW-1:0] RegIntStatus    = 20'h0_0010;
  localparam logic [ApbAddrW-1:0] RegIntMask      = 20'h0_0014;
  localparam logic [ApbAddrW-1:0] RegTickDiv      = 20'h0_0018;
  localparam logic [ApbAddrW-1:0] RegPacerLead    = 20'h0_001C;
  localparam logic [ApbAddrW-1:0] RegTodLo        = 20'h0_0020;
  localparam logic [ApbAddrW-1:0] RegTodHi        = 20'h0_0024;
  localparam logic [ApbAddrW-1:0] RegEventLo      = 20'h0_0030;
  localparam logic [ApbAddrW-1:0] RegEventHi      = 20'h0_0034;
  localparam logic [ApbAddrW-1:0] RegEventStatus  = 20'h0_0038;
  localparam logic [ApbAddrW-1:0] RegEventThreshold = 20'h0_003C;
  localparam logic [ApbAddrW-1:0] RegReportPort   = 20'h0_0040;
  localparam logic [ApbAddrW-1:0] RegGroupTimeout = 20'h0_0044;
  localparam logic [ApbAddrW-1:0] RegProbeInterval = 20'h0_0048;
  localparam logic [ApbAddrW-1:0] RegSwqStatus0   = 20'h0_0050;
  localparam logic [ApbAddrW-1:0] RegSwqPop0      = 20'h0_0054;
  localparam logic [ApbAddrW-1:0] RegSwqStatus1   = 20'h0_0058;
  localparam logic [ApbAddrW-1:0] RegSwqPop1      = 20'h0_005C;
  localparam logic [ApbAddrW-1:0] RegCountBase    = 20'h0_0100;

  // Global counters, index from RegCountBase in 32-bit words
  typedef enum logic [4:0] {
    CntIngestDisabled  = 5'd0,
    CntIngestProtocol  = 5'd1,
    CntWriteError      = 5'd2,
    CntDropOldest      = 5'd3,
    CntStrayWriteResp  = 5'd4,
    CntStrayReadResp   = 5'd5,
    CntReadError       = 5'd6,
    CntPacketsIngested = 5'd7,
    CntPacketsGranted  = 5'd8,
    CntEventsLost      = 5'd9,
    CntEarlyReclaim    = 5'd10,
    CntReportsAccepted0 = 5'd11,
    CntReportsAccepted1 = 5'd12,
    CntSwFrames0       = 5'd13,
    CntSwFrames1       = 5'd14,
    CntSwDrops0        = 5'd15,
    CntSwDrops1        = 5'd16,
    CntReportFifoDrops = 5'd17,
    CntAckRejected     = 5'd18,
    CntRetxGranted     = 5'd19,
    CntUnrecoverable   = 5'd20,
    CntProbes          = 5'd21,
    CntParityFrames    = 5'd22,
    CntGroupsPoisoned  = 5'd23,
    CntCommitRefused   = 5'd24,
    CntRateDecrease    = 5'd25,
    CntReportsRejected0 = 5'd26,
    CntReportsRejected1 = 5'd27
  } global_count_e;

  localparam int unsigned NumGlobalCounts = 28;

  // Port guard counters, index from RegGuardCountBase in 32-bit words
  localparam logic [ApbAddrW-1:0] RegGuardCountBase = 20'h0_0200;

  typedef enum logic [3:0] {
    GuardResets       = 4'd0,
    GuardAwHeld       = 4'd1,
    GuardArHeld       = 4'd2,
    GuardWHeld        = 4'd3,
    GuardWZero        = 4'd4,
    GuardBDrained     = 4'd5,
    GuardRDrained     = 4'd6,
    GuardEgressHeld0  = 4'd7,
    GuardEgressHeld1  = 4'd8,
    GuardAbort0       = 4'd9,
    GuardAbort1       = 4'd10,
    GuardIngestDrop   = 4'd11,
    GuardReportDrop0  = 4'd12,
    GuardReportDrop1  = 4'd13
  } guard_count_e;

  localparam int unsigned NumGuardCounts = 14;
  localparam int unsigned GuardCountW    = 32;

  // Per-path block: base + path * PathBlockBytes
  localparam logic [ApbAddrW-1:0] RegPathBase     = 20'h0_1000;
  localparam int unsigned         PathBlockBytes  = 'h80;
  localparam logic [6:0]          PathPort        = 7'h00;
  localparam logic [6:0]          PathRate        = 7'h04;
  localparam logic [6:0]          PathDepth       = 7'h08;
  localparam logic [6:0]          PathRetxFrac    = 7'h0C;
  localparam logic [6:0]          PathFloor       = 7'h10;
  localparam logic [6:0]          PathCeiling     = 7'h14;
  localparam logic [6:0]          PathLossLimit   = 7'h18;
  localparam logic [6:0]          PathRttLimit    = 7'h1C;
  localparam logic [6:0]          PathStep        = 7'h20;
  localparam logic [6:0]          PathLawShift    = 7'h24;
  localparam logic [6:0]          PathRateNow     = 7'h28;
  localparam logic [6:0]          PathSrtt        = 7'h2C;

  // Per-stream block: base + stream * StreamBlockBytes
  localparam logic [ApbAddrW-1:0] RegStreamBase   = 20'h0_4000;
  localparam int unsigned         StreamBlockBytes = 'h40;
  localparam logic [5:0]          StrCtrl         = 6'h00;
  localparam logic [5:0]          StrSegment      = 6'h04;
  localparam logic [5:0]          StrRingBaseLo   = 6'h08;
  localparam logic [5:0]          StrRingBaseHi   = 6'h0C;
  localparam logic [5:0]          StrRingSlots    = 6'h10;
  localparam logic [5:0]          StrRingStride   = 6'h14;
  localparam logic [5:0]          StrRate         = 6'h18;
  localparam logic [5:0]          StrRetention    = 6'h1C;
  localparam logic [5:0]          StrMode         = 6'h20;
  localparam logic [5:0]          StrModeParity   = 6'h24;
  localparam logic [5:0]          StrModeActive   = 6'h28;
  localparam logic [5:0]          StrParityActive = 6'h2C;
  localparam logic [5:0]          StrStatus       = 6'h30;
  localparam logic [5:0]          StrNextSeq      = 6'h34;
  localparam logic [5:0]          StrSendSlot     = 6'h38;
  localparam logic [5:0]          StrTailSlot     = 6'h3C;

  // Template RAM window
  localparam logic [ApbAddrW-1:0] RegTemplateBase = 20'h0_8000;
  localparam int unsigned         TemplateBytes   = 128;

  // Software receive queue windows, head frame of port p at base + p * size
  localparam logic [ApbAddrW-1:0] RegSwqBase      = 20'h1_0000;
  localparam int unsigned         SwqWindowBytes  = 'h1000;

  // Statistics counters, 64 bits each: low word at +0, high word at +4
  localparam logic [ApbAddrW-1:0] RegStatStreamBase = 20'h2_0000;
  localparam int unsigned         StatStreamBlockBytes = 'h80;
  localparam logic [ApbAddrW-1:0] RegStatPathBase   = 20'h2_4000;
  localparam int unsigned         StatPathBlockBytes   = 'h20;
  localparam logic [ApbAddrW-1:0] RegStatPortBase   = 20'h2_4400;
  localparam int unsigned         StatPortBlockBytes   = 'h20;

  localparam logic [31:0]         JsnIdValue      = 32'h4A53_0100;

  // ------------------------------------------------------------------------
  // Statistics, interrupt causes and clock gates
  // ------------------------------------------------------------------------

  // Counter index inside a stream's statistics block (8 bytes each)
  typedef enum logic [3:0] {
    StatPacketsIngested = 4'd0,
    StatBytesIngested   = 4'd1,
    StatPacketsSent     = 4'd2,
    StatRetransmitted   = 4'd3,
    StatParityFrames    = 4'd4,
    StatProbes          = 4'd5,
    StatDrops           = 4'd6,
    StatUnrecoverable   = 4'd7,
    StatEarlyReclaims   = 4'd8,
    StatProtocolErrors  = 4'd9
  } stat_stream_e;

  localparam int unsigned NumStreamStats = 10;

  // Counter index inside a path's statistics block
  typedef enum logic [1:0] {
    StatPathFrames        = 2'd0,
    StatPathBytes         = 2'd1,
    StatPathRateDecreases = 2'd2
  } stat_path_e;

  localparam int unsigned NumPathStats = 3;

  // Counter index inside a port's statistics block
  typedef enum logic [1:0] {
    StatPortFrames = 2'd0,
    StatPortBytes  = 2'd1,
    StatPortAborts = 2'd2
  } stat_port_e;

  localparam int unsigned NumPortStats = 3;

  localparam int unsigned StatW        = 64;
  localparam int unsigned StatAmountW  = 17;

  typedef enum logic [1:0] {
    StatRegionStream = 2'd0,
    StatRegionPath   = 2'd1,
    StatRegionPort   = 2'd2
  } stat_region_e;

  // INT_STATUS bits
  typedef enum int unsigned {
    IntEventLevel    = 0,
    IntEventLost     = 1,
    IntDramError     = 2,
    IntSwq0          = 3,
    IntSwq1          = 4,
    IntCommitRefused = 5,
    IntIngestError   = 6,
    IntStrayResponse = 7,
    IntLossCounted   = 8
  } int_cause_e;

  localparam int unsigned NumIntCauses = 9;

  // CLOCK_ENABLE bits, one clock gate per unit
  typedef enum int unsigned {
    GateIngest     = 0,
    GateBufmgr     = 1,
    GateDramRd     = 2,
    GatePacer      = 3,
    GatePathrate   = 4,
    GateFramer0    = 5,
    GateFramer1    = 6,
    GateReport0    = 7,
    GateReport1    = 8,
    GateReportFifo = 9,
    GateRetx       = 10,
    GateTemplate   = 11,
    GateStats      = 12
  } clock_gate_e;

  localparam int unsigned NumClockGates = 13;

  // ------------------------------------------------------------------------
  // Stream mode
  // ------------------------------------------------------------------------

  typedef enum logic {
    IpV4 = 1'b0,
    IpV6 = 1'b1
  } ip_version_e;

  typedef enum logic {
    OvfDropOldest  = 1'b0,
    OvfBackpressure = 1'b1
  } overflow_e;

  typedef struct packed {
    ip_version_e          ip_version;
    logic                 vlan;
    logic                 two_path;
    overflow_e            overflow;
    logic [TemplateW-1:0] template_index;
    logic [PathW-1:0]     path_a;
    logic [PathW-1:0]     path_b;
    logic [KW-1:0]        k;
    logic [RW-1:0]        r;
    logic [CtxW-1:0]      ctx_a;
    logic [CtxW-1:0]      ctx_b;
  } mode_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    mode_t              mode;
  } mode_commit_t;

  // ------------------------------------------------------------------------
  // Configuration bus (register unit to the units)
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } cfg_write_t;

  // ------------------------------------------------------------------------
  // Time base
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [TimeW-1:0] tod;
    logic [31:0]      cycle;
    logic             tick;
    logic [TickW-1:0] ticks;
  } time_t;

  // ------------------------------------------------------------------------
  // AXI4 channels
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } axi_addr_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_wdata_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } axi_bresp_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } axi_rdata_t;

  localparam logic [1:0] AxiRespOkay   = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // ------------------------------------------------------------------------
  // DRAM slot descriptor (beat 0 of every slot, little-endian bytes)
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [AxiDataW-1:176] reserved;
    logic [7:0]            flags;
    logic [7:0]            stream;
    logic [31:0]           packet_number;
    logic [15:0]           csum;
    logic [15:0]           length;
    logic [63:0]           sample_time;
  } descriptor_t;

  // ------------------------------------------------------------------------
  // Ingest to buffer manager
  // ------------------------------------------------------------------------

  // The segment is the one sampled at the packet's first beat
  typedef struct packed {
    logic [StreamW-1:0]   stream;
    logic [SegUnitsW-1:0] segment;
  } alloc_req_t;

  // The packet number is the stream's ingest count, which a write error
  // never moves back
  typedef struct packed {
    logic [StreamW-1:0]  stream;
    logic [SlotW-1:0]    slot;
    logic [AxiAddrW-1:0] addr;
    logic [31:0]         number;
  } alloc_rsp_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [SlotW-1:0]   slot;
    logic               write_error;
  } commit_req_t;

  // Outcome of one commit, in commit order. A dropped packet was lost to a
  // write error of its own or of an earlier packet of its stream.
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               dropped;
    logic               stopped;
  } commit_rsp_t;

  // ------------------------------------------------------------------------
  // Departure grants
  // ------------------------------------------------------------------------

  typedef enum logic [1:0] {
    KindData   = 2'd0,
    KindRetx   = 2'd1,
    KindParity = 2'd2,
    KindProbe  = 2'd3
  } frame_kind_e;

  // GrantStale answers a data grant picked for a path that a mode commit
  // has since replaced. Nothing is granted.
  // GrantWait answers a data grant for a path slot whose closed group has
  // parity frames owed or not yet read out. Nothing is granted.
  typedef enum logic [2:0] {
    GrantOk        = 3'd0,
    GrantEmpty     = 3'd1,
    GrantBelowAck  = 3'd2,
    GrantLeftRing  = 3'd3,
    GrantStale     = 3'd4,
    GrantWait      = 3'd5
  } grant_status_e;

  // The deadline is the low 32 bits of the cycle counter by which a data
  // frame must start (ideal time plus 260 cycles). Zero for other kinds.
  // The slot names path A (0) or path B (1) of a two-path stream. A parity
  // grant names the slot and path of the closed group it serves.
  typedef struct packed {
    logic [StreamW-1:0]   stream;
    logic [PortW-1:0]     port;
    frame_kind_e          kind;
    logic [PathW-1:0]     path;
    logic                 slot;
    logic [SeqW-1:0]      seq;
    logic [DeadlineW-1:0] deadline;
  } grant_req_t;

  typedef struct packed {
    logic [PortW-1:0]    port;
    frame_kind_e         kind;
    logic [StreamW-1:0]  stream;
    logic [PathW-1:0]    path;
    logic [SeqW-1:0]     seq;
    logic [SeqW-1:0]     release_point;
    logic [DeadlineW-1:0] deadline;
    mode_t               mode;
    logic [SlotW-1:0]    slot;
    logic [AxiAddrW-1:0] addr;
    logic [ReadTagW-1:0] read_tag;
    logic [GroupW-1:0]   group;
    logic [GroupIndexW-1:0] group_index;
    logic                group_last;
    logic                group_slot;
    logic [KW-1:0]       group_k;
    logic [RW-1:0]       group_r;
    logic [CtxW-1:0]     group_ctx;
    logic [GroupIndexW-1:0] group_sent;
  } frame_req_t;

  typedef struct packed {
    grant_status_e status;
    frame_req_t    frame;
  } grant_rsp_t;

  typedef struct packed {
    logic [ReadTagW-1:0] read_tag;
    logic                error;
  } read_done_t;

  // Change of a stream's sendable packet count, to the pacer
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               dropped;
  } sendable_note_t;

  // Parity group closed, from the buffer manager to the pacer. The stream
  // owes count parity frames on the path of the slot. A count of zero closes
  // nothing that needs frames and is never sent.
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               slot;
    logic [PathW-1:0]   path;
    logic [RW-1:0]      count;
  } group_close_t;

  // Last parity frame of a group has left its framer, to the buffer manager
  // and the pacer. The slot may take data grants again. Length is the bytes
  // of each of the group's count parity frames on the wire.
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               slot;
    logic [CtxW-1:0]    ctx;
    logic [RW-1:0]      count;
    logic [LenW-1:0]    length;
  } parity_done_t;

  // ACK point and window base (release point) from the retransmit scheduler
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [SeqW-1:0]    ack_point;
    logic [SeqW-1:0]    base;
  } ack_t;

  // Pointer readback for the stream status registers
  typedef struct packed {
    logic [SlotW-1:0] head;
    logic [SlotW-1:0] commit;
    logic [SlotW-1:0] send;
    logic [SlotW-1:0] tail;
    logic [SeqW-1:0]  next_seq;
  } stream_state_t;

  // ------------------------------------------------------------------------
  // Read engine to pacer, path rate and framer
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [PortW-1:0]   port;
    frame_kind_e        kind;
    logic [StreamW-1:0] stream;
    logic [PathW-1:0]   path;
    logic [LenW-1:0]    length;
  } desc_info_t;

  typedef struct packed {
    frame_req_t         frame;
    logic [TimeW-1:0]   sample_time;
    logic [LenW-1:0]    length;
    logic [CsumW-1:0]   csum;
    logic [SlotW-1:0]   packet_number;
  } frame_desc_t;

  typedef struct packed {
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    logic                   last;
    logic                   aborted;
  } egress_beat_t;

  // ------------------------------------------------------------------------
  // Pacer and path rate
  // ------------------------------------------------------------------------

  // Whole bytes taken from or returned to a path's token bucket
  typedef struct packed {
    logic [PathW-1:0] path;
    logic [LenW-1:0]  bytes;
  } path_debit_t;

  // ------------------------------------------------------------------------
  // Framer
  // ------------------------------------------------------------------------

  // Header layout, {ip_version, vlan} of the stream mode
  typedef enum logic [1:0] {
    LayoutV4     = 2'b00,
    LayoutV4Vlan = 2'b01,
    LayoutV6     = 2'b10,
    LayoutV6Vlan = 2'b11
  } header_layout_e;

  // Longest header with the application header, and the width of a frame's
  // beat count for any 14-bit descriptor length
  localparam int unsigned MaxHeaderBytes  = 98;
  localparam int unsigned FrameBeatCountW = 10;

  // Words of a template entry kept in the template RAM. The longest header
  // (IPv6 with 802.1Q) ends at byte 66, so words 17 to 31 are not stored.
  localparam int unsigned TemplateStoredWords = 17;
  localparam int unsigned TemplateStoredBytes = 4 * TemplateStoredWords;

  // Template read from a framer to the template RAM
  typedef struct packed {
    logic [TemplateW-1:0] index;
  } template_req_t;

  // Template bytes, byte i in bits 8i+7:8i
  typedef struct packed {
    logic [8*TemplateStoredBytes-1:0] bytes;
  } template_rsp_t;

  // ------------------------------------------------------------------------
  // Reports and retransmission
  // ------------------------------------------------------------------------

  // Accepted receiver report, from a report parser to the report FIFO
  typedef struct packed {
    logic [PortW-1:0]       port;
    logic [StreamW-1:0]     stream;
    logic [PathW-1:0]       path;
    logic [SeqW-1:0]        ack_point;
    logic [SeqW-1:0]        base;
    logic [15:0]            loss_fraction;
    logic [31:0]            echo_time;
    logic [LossMapBits-1:0] loss_map;
  } report_t;

  // First beat of a frame accepted by the MAC, from a framer
  // in_group marks a first departure that is a member of a parity group, and
  // slot its path slot. bytes counts the frame from the destination address to
  // the end of the payload, as its headers give it.
  typedef struct packed {
    logic [PortW-1:0]   port;
    frame_kind_e        kind;
    logic [StreamW-1:0] stream;
    logic [PathW-1:0]   path;
    logic               in_group;
    logic               slot;
    logic [SeqW-1:0]    seq;
    logic [31:0]        time_low;
    logic [LenW-1:0]    bytes;
  } depart_t;

  // Path sample of an accepted report, to the path rate law. The take time
  // is the low word of the time of day when the report was taken.
  typedef struct packed {
    logic [PathW-1:0] path;
    logic [15:0]      loss_fraction;
    logic [31:0]      rtt;
    logic [31:0]      take_time;
  } rate_sample_t;

  // Software receive queue of one report port, to the registers
  typedef struct packed {
    logic [7:0]  frames;
    logic        head_error;
    logic [13:0] head_length;
  } swq_status_t;

  // ------------------------------------------------------------------------
  // Events for software
  // ------------------------------------------------------------------------

  typedef enum logic [2:0] {
    EvNone          = 3'd0,
    EvDropOldest    = 3'd1,
    EvDropWrite     = 3'd2,
    EvUnrecoverable = 3'd3,
    EvDropWriteStop = 3'd4
  } event_kind_e;

  // Packets dropped with one write error, saturating; 1 for other kinds
  localparam int unsigned EventCountW = 12;

  typedef struct packed {
    event_kind_e            kind;
    logic [StreamW-1:0]     stream;
    logic [31:0]            number;
    logic [EventCountW-1:0] count;
  } event_t;

  // Global counter increments, one bit per global_count_e entry
  typedef logic [NumGlobalCounts-1:0] count_pulse_t;

  // Per-stream count with an amount, to the statistics unit
  typedef struct packed {
    logic [StreamW-1:0]     stream;
    logic [StatAmountW-1:0] amount;
  } stat_stream_t;

  // Statistics counter read, from the registers
  typedef struct packed {
    stat_region_e       region;
    logic [StreamW-1:0] index;
    logic [3:0]         counter;
  } stat_read_t;

  // ------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------

  function automatic logic [ApbAddrW-1:0] stream_reg(
      input logic [StreamW-1:0] stream,
      input logic [5:0]         offset);
    return RegStreamBase + ApbAddrW'(stream) * ApbAddrW'(StreamBlockBytes) + ApbAddrW'(offset);
  endfunction

  function automatic logic [15:0] csum_add(
      input logic [15:0] a,
      input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + 16'(sum[16]);
  endfunction

endpackage
