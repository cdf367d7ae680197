// ==========================================================================
// jsn_tlm_pkg.sv : transaction-level model of the transmit engine
// ==========================================================================

package jsn_tlm_pkg;

  // ========================================================================
  // Sizes
  // ========================================================================

  localparam int IngestBytes = 64;
  localparam int EgressBytes = 32;
  localparam int MaxBurstBeats = 16;
  localparam int BoundaryBytes = 1024;
  localparam int EventDepth = 64;
  localparam int AppHeaderBytes = 32;
  localparam int TemplateEntries = 256;
  localparam int TemplateBytes = 128;
  // Tests of other features check the global counters below NumCounters
  localparam int NumCounters = 26;
  localparam int NumGlobalCounters = 28;
  localparam int NumPorts = 2;
  localparam int ReportBytes = 64;
  localparam int LossMapBits = 256;
  localparam int WindowPackets = 1024;
  localparam int SwqBytes = 4096;
  localparam int SwqFrames = 128;
  localparam int SwqUnitBytes = 32;

  localparam longint unsigned CyclePs = 64'd15625;

  // ========================================================================
  // Register map
  // ========================================================================

  localparam int unsigned RegId = 32'h00000;
  localparam int unsigned RegConfig = 32'h00004;
  localparam int unsigned RegClockEnable = 32'h0000C;
  localparam int unsigned RegIntStatus = 32'h00010;
  localparam int unsigned RegIntMask = 32'h00014;
  localparam int unsigned RegTickDiv = 32'h00018;
  localparam int unsigned RegPacerLead = 32'h0001C;
  localparam int unsigned RegTodLo = 32'h00020;
  localparam int unsigned RegTodHi = 32'h00024;
  localparam int unsigned RegEventLo = 32'h00030;
  localparam int unsigned RegEventHi = 32'h00034;
  localparam int unsigned RegEventStatus = 32'h00038;
  localparam int unsigned RegReportPort = 32'h00040;
  localparam int unsigned RegGroupTimeout = 32'h00044;
  localparam int unsigned RegProbeInterval = 32'h00048;
  localparam int unsigned RegSwqStatus0 = 32'h00050;
  localparam int unsigned RegSwqPop0 = 32'h00054;
  localparam int unsigned RegSwqStatus1 = 32'h00058;
  localparam int unsigned RegSwqPop1 = 32'h0005C;
  localparam int unsigned RegCountBase = 32'h00100;
  localparam int unsigned RegGuardBase = 32'h00200;
  localparam int unsigned SwqDataBase = 32'h10000;
  localparam int unsigned SwqWindowBytes = 32'h01000;

  localparam int unsigned PathBase = 32'h01000;
  localparam int unsigned PathSpacing = 32'h00080;
  localparam int unsigned StreamBase = 32'h04000;
  localparam int unsigned StreamSpacing = 32'h00040;
  localparam int unsigned TemplateBase = 32'h08000;
  localparam int unsigned TemplateEnd = 32'h10000;

  localparam int unsigned StreamCtrl = 32'h00;
  localparam int unsigned StreamSegment = 32'h04;
  localparam int unsigned StreamRingBaseLo = 32'h08;
  localparam int unsigned StreamRingBaseHi = 32'h0C;
  localparam int unsigned StreamRingSlots = 32'h10;
  localparam int unsigned StreamRingStride = 32'h14;
  localparam int unsigned StreamRate = 32'h18;
  localparam int unsigned StreamRetention = 32'h1C;
  localparam int unsigned StreamMode = 32'h20;
  localparam int unsigned StreamModeParity = 32'h24;
  localparam int unsigned StreamModeActive = 32'h28;
  localparam int unsigned StreamParityActive = 32'h2C;
  localparam int unsigned StreamStatus = 32'h30;
  localparam int unsigned StreamNextSeq = 32'h34;
  localparam int unsigned StreamSendSlot = 32'h38;
  localparam int unsigned StreamTailSlot = 32'h3C;

  localparam int unsigned PathPort = 32'h00;
  localparam int unsigned PathRate = 32'h04;
  localparam int unsigned PathDepth = 32'h08;
  localparam int unsigned PathRetxFraction = 32'h0C;
  localparam int unsigned PathLossLimit = 32'h18;
  localparam int unsigned PathShift = 32'h24;
  localparam int unsigned PathRateNow = 32'h28;
  localparam int unsigned PathSrtt = 32'h2C;
  localparam int unsigned PathWords = 12;

  // reset values and field masks
  localparam int unsigned IdValue = 32'h4A53_0100;
  localparam int unsigned TickDivReset = 32'd64;
  localparam int unsigned PacerLeadReset = 32'd240;
  localparam int unsigned ReportPortReset = 32'h4A53;
  localparam int unsigned SegmentReset = 32'd128;
  localparam int unsigned RingStrideReset = 32'd129;

  localparam int unsigned CtrlEnable = 32'h0000_0001;
  localparam int unsigned CtrlCommit = 32'h0000_0002;
  localparam int unsigned RingBaseLoMask = 32'hFFFF_FFC0;
  localparam int unsigned RingBaseHiMask = 32'h0000_00FF;
  localparam int unsigned RingSlotsMask = 32'h0000_001F;
  localparam int unsigned RingStrideMask = 32'h0000_0FFF;
  localparam int unsigned RetentionMask = 32'h00FF_FFFF;
  localparam int unsigned ModeMask = 32'h1F1F_FF0F;
  localparam int unsigned ModeParityMask = 32'h1F1F_073F;
  localparam int unsigned TickDivMask = 32'h0000_FFFF;
  localparam int unsigned ReportPortMask = 32'h0000_FFFF;
  localparam int unsigned ProbeIntervalReset = 32'd1024;
  localparam int unsigned ProbeIntervalMask = 32'h00FF_FFFF;
  localparam int unsigned EventOverflowBit = 32'h8000_0000;
  localparam int unsigned EventValidBit = 32'h8000_0000;

  localparam int unsigned SegmentMax = 32'd128;
  localparam int unsigned RingSlotsMax = 32'd16;
  localparam int unsigned RingStrideMax = 32'd4095;
  localparam int unsigned TickDivMax = 32'd65535;
  localparam int unsigned ParityKMax = 32'd32;
  localparam int unsigned ParityRMax = 32'd4;

  localparam int unsigned ModeIpv6 = 32'h0000_0001;
  localparam int unsigned ModeVlan = 32'h0000_0002;
  localparam int unsigned ModeTwoPath = 32'h0000_0004;
  localparam int unsigned ModeBackpressure = 32'h0000_0008;

  // ========================================================================
  // Counters, events and responses
  // ========================================================================

  typedef enum int {
    CountIngestDisabled  = 0,
    CountIngestProtocol  = 1,
    CountWriteError      = 2,
    CountDropOldest      = 3,
    CountStrayWriteResp  = 4,
    CountStrayReadResp   = 5,
    CountReadError       = 6,
    CountPacketsIngested = 7,
    CountPacketsGranted  = 8,
    CountEventsLost      = 9,
    CountEarlyReclaim    = 10,
    CountReportsAccepted0 = 11,
    CountReportsAccepted1 = 12,
    CountSwFrames0       = 13,
    CountSwFrames1       = 14,
    CountSwDrops0        = 15,
    CountSwDrops1        = 16,
    CountReportFifoDrops = 17,
    CountAckRejected     = 18,
    CountRetxGranted     = 19,
    CountUnrecoverable   = 20,
    CountProbes          = 21,
    CountParityFrames    = 22,
    CountGroupsPoisoned  = 23,
    CountCommitRefused   = 24,
    CountRateDecrease    = 25,
    CountReportsRejected0 = 26,
    CountReportsRejected1 = 27
  } count_e;

  // Port guard counters, GUARD_COUNT[n]
  localparam int NumGuardCounters = 14;

  typedef enum int {
    GuardResets        = 0,
    GuardAwHeld        = 1,
    GuardArHeld        = 2,
    GuardWHeld         = 3,
    GuardWZero         = 4,
    GuardBDrained      = 5,
    GuardRDrained      = 6,
    GuardEgressHeld0   = 7,
    GuardEgressHeld1   = 8,
    GuardAbort0        = 9,
    GuardAbort1        = 10,
    GuardIngestDrop    = 11,
    GuardReportDrop0   = 12,
    GuardReportDrop1   = 13
  } guard_count_e;

  // Handshake pins of one clock edge, with the testbench's view of whether
  // the engine is still held in reset
  typedef struct {
    bit                por_n;
    bit                rst_n;
    bit                engine_held;
    bit                aw_valid;
    bit                aw_ready;
    bit                w_valid;
    bit                w_ready;
    bit                b_valid;
    bit                b_ready;
    bit                ar_valid;
    bit                ar_ready;
    bit                r_valid;
    bit                r_ready;
    bit [NumPorts-1:0] egress_valid;
    bit [NumPorts-1:0] egress_ready;
    bit                ingest_valid;
    bit                ingest_ready;
    bit                ingest_last;
    bit [NumPorts-1:0] report_valid;
    bit [NumPorts-1:0] report_ready;
    bit [NumPorts-1:0] report_last;
  } guard_pins_t;

  // Statistics counters, 64 bits at 8-byte spacing
  localparam int unsigned StatStreamBase = 32'h20000;
  localparam int unsigned StatStreamSpacing = 32'h00080;
  localparam int unsigned StatPathBase = 32'h24000;
  localparam int unsigned StatPathSpacing = 32'h00020;
  localparam int unsigned StatPortBase = 32'h24400;
  localparam int unsigned StatPortSpacing = 32'h00020;
  localparam int NumStreamStats = 10;
  localparam int NumPathStats = 3;
  localparam int NumPortStats = 3;

  typedef enum int {
    StreamStatIngested      = 0,
    StreamStatBytes         = 1,
    StreamStatSent          = 2,
    StreamStatRetransmitted = 3,
    StreamStatParity        = 4,
    StreamStatProbes        = 5,
    StreamStatDrops         = 6,
    StreamStatUnrecoverable = 7,
    StreamStatReclaims      = 8,
    StreamStatProtocol      = 9
  } stream_stat_e;

  typedef enum int {
    PathStatFrames    = 0,
    PathStatBytes     = 1,
    PathStatDecreases = 2
  } path_stat_e;

  typedef enum int {
    PortStatFrames = 0,
    PortStatBytes  = 1,
    PortStatAborts = 2
  } port_stat_e;

  localparam int EventDropOldest = 1;
  localparam int EventDropWrite = 2;
  localparam int EventUnrecoverable = 3;
  localparam int EventWriteStop = 4;
  localparam int EventCountMax = 4095;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam int TypeData = 1;
  localparam int TypeParity = 2;
  localparam int TypeReport = 3;

  localparam int FlagRetx = 1;
  localparam int FlagLastOfGroup = 2;
  localparam int FlagProbe = 4;

  localparam int MetadataBytes = 16;
  localparam int ParityMaxR = 4;

  // Kinds of frame seen at an egress port
  typedef enum int {
    FrameData  = 0,
    FrameRetx  = 1,
    FrameProbe = 2,
    FrameOther = 3,
    FrameParity = 4
  } frame_kind_e;

  typedef byte unsigned byte_queue_t[$];

  typedef enum int {
    ReadyAlways   = 0,
    ReadyRandom   = 1,
    ReadyPeriodic = 2,
    ReadyStalls   = 3
  } ready_mode_e;

  // Order in which the DRAM model returns bursts that are due
  typedef enum int {
    ReadOldest     = 0,
    ReadNewest     = 1,
    ReadHoldOldest = 2
  } read_order_e;

  typedef enum int {
    DropNone     = 0,
    DropRandom   = 1,
    DropBurst    = 2,
    DropSequence = 3
  } drop_mode_e;

  typedef enum int {
    FaultNone        = 0,
    FaultKeepPartial = 1,
    FaultKeepHole    = 2,
    FaultDestChange  = 3,
    FaultKeepEmpty   = 4
  } ingest_fault_e;

  typedef struct {
    int          kind;
    int          stream;
    int unsigned number;
    int unsigned count;
    int          rewind;
  } event_t;

  typedef struct {
    byte unsigned bytes[$];
    bit           error;
  } swq_frame_t;

  // Frame on a report ingress port
  typedef struct {
    byte unsigned    bytes[$];
    bit              error;
    bit              report;
    int              tag;
    longint unsigned last_cycle;
  } report_src_frame_t;

  // ========================================================================
  // Bus records
  // ========================================================================

  typedef struct {
    logic [6:0]      dest;
    logic [511:0]    data;
    logic [63:0]     keep;
    logic            last;
    longint unsigned sample_time;
    longint unsigned cycle;
  } ingest_beat_t;

  typedef struct {
    longint unsigned burst;
    int unsigned     beat;
    logic [39:0]     burst_addr;
    logic [39:0]     addr;
    logic [7:0]      len;
    logic [3:0]      id;
    logic [2:0]      size;
    logic [1:0]      burst_type;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [511:0]    data;
    logic [63:0]     strb;
    logic            last;
    logic [1:0]      resp;
    longint unsigned cycle;
  } axi_write_beat_t;

  // Write response handshake of a burst, by its ordinal on AW
  typedef struct {
    longint unsigned ordinal;
    longint unsigned cycle;
  } handshake_t;

  typedef struct {
    logic [39:0]     addr;
    logic [7:0]      len;
    longint unsigned cycle;
  } read_log_t;

  // The model's classes live in this package with it. Verilator lint does
  // not follow class members used through handles, so it reports them as
  // unused or undriven.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class egress_frame;
    byte unsigned    bytes         [$];
    bit              aborted;
    bit              reset_abort;
    bit              dropped;
    int              port;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned departure_tod;
  endclass

  // ========================================================================
  // Test status
  // ========================================================================

  string current_test = "unnamed";
  bit test_done = 1'b0;

  // Prints the verdict once. Code may run on in the same time step after
  // $finish, so later verdicts are suppressed.
  function automatic void tb_verdict(string verdict, string reason = "");
    if (test_done) return;
    test_done = 1'b1;
    if (reason == "") $display("%s %s", verdict, current_test);
    else $display("%s %s: %s", verdict, current_test, reason);
    $finish;
  endfunction

  function automatic void tb_fail(string reason);
    tb_verdict("FAIL", reason);
  endfunction

  // Output levels in reset are checked on every cycle of every test. A
  // violation is kept and fails the test at its end, so that the checks
  // of the test itself still run and report first.
  string deferred_failure = "";

  function automatic void tb_defer(string reason);
    if (deferred_failure == "") deferred_failure = reason;
  endfunction

  // ========================================================================
  // Checksum helpers
  // ========================================================================

  function automatic int unsigned csum_add(int unsigned sum, int unsigned word);
    int unsigned total;
    total = sum + word;
    return (total & 32'hFFFF) + (total >> 16);
  endfunction

  // Ones'-complement sum of big-endian 16-bit words, odd byte padded low
  function automatic int unsigned csum_bytes(const ref byte_queue_t bytes, input int unsigned first,
                                             input int unsigned count, input int unsigned sum);
    int unsigned total;
    total = sum;
    for (int unsigned i = 0; i < count; i += 2) begin
      int unsigned word;
      word = int'(bytes[first+i]) << 8;
      if (i + 1 < count) word = word | int'(bytes[first+i+1]);
      total = csum_add(total, word);
    end
    return total;
  endfunction

  // CRC-32 of IEEE 802.3 (reflected, as zlib.crc32)
  function automatic int unsigned crc32_bytes(const ref byte_queue_t bytes,
                                              input int unsigned first, input int unsigned count);
    int unsigned crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < count; i++) begin
      crc = crc ^ 32'(bytes[first+i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic bit keep_contiguous(logic [63:0] keep);
    bit seen_zero;
    seen_zero = 1'b0;
    for (int i = 0; i < IngestBytes; i++) begin
      if (!keep[i]) seen_zero = 1'b1;
      else if (seen_zero) return 1'b0;
    end
    return keep[0];
  endfunction

  function automatic int keep_count(logic [63:0] keep);
    int count;
    count = 0;
    for (int i = 0; i < IngestBytes; i++) if (keep[i]) count++;
    return count;
  endfunction

  function automatic logic [63:0] keep_mask(int count);
    logic [63:0] mask;
    mask = '0;
    for (int i = 0; i < IngestBytes; i++) if (i < count) mask[i] = 1'b1;
    return mask;
  endfunction

  // ========================================================================
  // GF(2^8) and Reed-Solomon
  // ========================================================================

  localparam int GfPrimitive = 'h11D;

  byte unsigned gf_exp[512];
  int           gf_log[256];
  bit           gf_ready = 1'b0;

  function automatic void gf_init();
    int value;
    if (gf_ready) return;
    value = 1;
    for (int e = 0; e < 255; e++) begin
      gf_exp[e]     = 8'(value);
      gf_log[value] = e;
      value         = value << 1;
      if (value >= 256) value = value ^ GfPrimitive;
    end
    for (int e = 255; e < 512; e++) gf_exp[e] = gf_exp[e-255];
    gf_log[0] = 0;
    gf_ready  = 1'b1;
  endfunction

  function automatic byte unsigned gf_mul(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) return 8'h00;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic byte unsigned gf_inv(byte unsigned a);
    return gf_exp[255-gf_log[a]];
  endfunction

  // alpha^e for any e of zero or more
  function automatic byte unsigned gf_alpha(int e);
    return gf_exp[e%255];
  endfunction

  // Generator with roots alpha^0 to alpha^(r-1), highest degree first
  function automatic void rs_generator(input int r, output byte unsigned gen[$]);
    byte unsigned next[$];
    gf_init();
    gen = '{8'h01};
    for (int j = 0; j < r; j++) begin
      next = '{};
      for (int i = 0; i <= gen.size(); i++) next.push_back(8'h00);
      foreach (gen[i]) begin
        next[i]   = next[i] ^ gen[i];
        next[i+1] = next[i+1] ^ gf_mul(gen[i], gf_alpha(j));
      end
      gen = next;
    end
  endfunction

  // Inverse of a square matrix over GF(2^8), rows of width size. Returns 0
  // when the matrix is singular.
  function automatic bit gf_invert(input int size, ref byte unsigned matrix[ParityMaxR*ParityMaxR],
                                   ref byte unsigned inverse[ParityMaxR*ParityMaxR]);
    byte unsigned work[ParityMaxR*ParityMaxR];
    work = matrix;
    foreach (inverse[i]) inverse[i] = 8'h00;
    for (int i = 0; i < size; i++) inverse[i*size+i] = 8'h01;
    for (int col = 0; col < size; col++) begin
      int           pivot;
      byte unsigned scale;
      pivot = -1;
      for (int row = col; row < size; row++) if (work[row*size+col] != 0 && pivot < 0) pivot = row;
      if (pivot < 0) return 1'b0;
      for (int i = 0; i < size; i++) begin
        byte unsigned swap;
        swap                   = work[col*size+i];
        work[col*size+i]       = work[pivot*size+i];
        work[pivot*size+i]     = swap;
        swap                   = inverse[col*size+i];
        inverse[col*size+i]    = inverse[pivot*size+i];
        inverse[pivot*size+i]  = swap;
      end
      scale = gf_inv(work[col*size+col]);
      for (int i = 0; i < size; i++) begin
        work[col*size+i]    = gf_mul(work[col*size+i], scale);
        inverse[col*size+i] = gf_mul(inverse[col*size+i], scale);
      end
      for (int row = 0; row < size; row++) begin
        byte unsigned factor;
        if (row == col || work[row*size+col] == 0) continue;
        factor = work[row*size+col];
        for (int i = 0; i < size; i++) begin
          work[row*size+i]    = work[row*size+i] ^ gf_mul(factor, work[col*size+i]);
          inverse[row*size+i] = inverse[row*size+i] ^ gf_mul(factor, inverse[col*size+i]);
        end
      end
    end
    return 1'b1;
  endfunction

  // Metadata block of a group member, big-endian fields
  function automatic void metadata_block(input int unsigned seq, input longint unsigned sample_time,
                                         input int unsigned length, input int unsigned index,
                                         input int unsigned flags, ref byte_queue_t block);
    block.delete();
    for (int i = 3; i >= 0; i--) block.push_back(8'(seq >> (8 * i)));
    for (int i = 7; i >= 0; i--) block.push_back(8'(sample_time >> (8 * i)));
    block.push_back(8'(length >> 8));
    block.push_back(8'(length));
    block.push_back(8'(index));
    block.push_back(8'(flags));
  endfunction

  // A member's column bytes: its metadata block, then its payload
  class parity_block;
    byte unsigned bytes[$];
  endclass

  // Systematic encoding down every byte column of up to k blocks. Missing
  // members and bytes past a block's end are zero. Row p gets parity
  // symbol p of each column, as reedsolo places it after the message.
  function automatic void rs_encode_columns(input int k, input int r, input int width,
                                            input parity_block blocks[$],
                                            output parity_block rows[$]);
    byte unsigned gen[$];
    byte unsigned product[ParityMaxR][256];
    rs_generator(r, gen);
    for (int j = 0; j < r; j++)
    for (int x = 0; x < 256; x++) product[j][x] = gf_mul(gen[j+1], 8'(x));
    rows.delete();
    for (int p = 0; p < r; p++) begin
      parity_block row;
      row = new();
      rows.push_back(row);
    end
    for (int c = 0; c < width; c++) begin
      byte unsigned remainder[ParityMaxR];
      foreach (remainder[j]) remainder[j] = 8'h00;
      for (int i = 0; i < k; i++) begin
        byte unsigned symbol;
        byte unsigned feedback;
        symbol = 8'h00;
        if (i < blocks.size() && c < blocks[i].bytes.size()) symbol = blocks[i].bytes[c];
        feedback = symbol ^ remainder[0];
        for (int j = 0; j < r - 1; j++) remainder[j] = remainder[j+1] ^ product[j][feedback];
        remainder[r-1] = product[r-1][feedback];
      end
      for (int p = 0; p < r; p++) rows[p].bytes.push_back(remainder[p]);
    end
  endfunction

  // Key of a parity frame in a MAC sink's drop list
  function automatic int unsigned parity_drop_key(int stream, int unsigned group, int unsigned index);
    return (32'(stream) << 22) | ((group & 32'hFFFF) << 6) | (index & 32'h3F);
  endfunction

  // ========================================================================
  // Register addresses
  // ========================================================================

  function automatic int unsigned stream_reg(int stream, int unsigned offset);
    return StreamBase + StreamSpacing * stream + offset;
  endfunction

  function automatic int unsigned path_reg(int path, int unsigned offset);
    return PathBase + PathSpacing * path + offset;
  endfunction

  function automatic int unsigned guard_reg(guard_count_e index);
    return RegGuardBase + 4 * int'(index);
  endfunction

  function automatic int unsigned count_reg(count_e index);
    return RegCountBase + 4 * index;
  endfunction

  function automatic int unsigned stream_stat_reg(int stream, int counter);
    return StatStreamBase + StatStreamSpacing * stream + 8 * counter;
  endfunction

  function automatic int unsigned path_stat_reg(int path, int counter);
    return StatPathBase + StatPathSpacing * path + 8 * counter;
  endfunction

  function automatic int unsigned port_stat_reg(int port, int counter);
    return StatPortBase + StatPortSpacing * port + 8 * counter;
  endfunction

  function automatic int unsigned template_word(int entry, int word);
    return TemplateBase + TemplateBytes * entry + 4 * word;
  endfunction

  function automatic int header_bytes(bit ipv6, bit vlan);
    return (ipv6 ? 62 : 42) + (vlan ? 4 : 0);
  endfunction

  // Offset of the application header found from the frame's own EtherTypes,
  // or -1 when the frame is too short or of an unknown type
  function automatic int app_offset(const ref byte_queue_t frame);
    int ip;
    int unsigned ether_type;
    if (frame.size() < 18) return -1;
    ip         = 14;
    ether_type = 32'({frame[12], frame[13]});
    if (ether_type == 32'h8100) begin
      ip         = 18;
      ether_type = 32'({frame[16], frame[17]});
    end
    if (ether_type == 32'h0800) return ip + 28;
    if (ether_type == 32'h86DD) return ip + 48;
    return -1;
  endfunction

  function automatic longint unsigned get_bytes(const ref byte_queue_t frame, input int offset,
                                                input int count);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < count; i++) value = (value << 8) | longint'(frame[offset+i]);
    return value;
  endfunction

  // Mode register fields
  function automatic int mode_path_a(int unsigned mode);
    return int'((mode >> 16) & 32'h1F);
  endfunction

  function automatic int mode_path_b(int unsigned mode);
    return int'((mode >> 24) & 32'h1F);
  endfunction

  function automatic int mode_template(int unsigned mode);
    return int'((mode >> 8) & 32'hFF);
  endfunction

  // ========================================================================
  // Packet
  // ========================================================================

  class tlm_packet;
    int              stream;
    int unsigned     number;
    longint unsigned sample_time;
    int unsigned     segment_bytes;
    longint unsigned slot_addr;
    byte unsigned    payload                    [$];
    bit              closed;
    bit              blocked;
    bit              dropped;
    bit              write_error;
    bit              failed;
    bit              discarded;
    bit              placed;
    bit              undecided;
    bit              waiting;
    longint unsigned order;
    bit              written;
    longint unsigned write_cycle;
    longint unsigned slot;
    bit              granted;
    bit              released;
    int unsigned     seq;
    bit              beat_written[int unsigned];
    bit              descriptor_written;
    bit              committed;
    longint unsigned commit_cycle;

    function new(int stream_index, longint unsigned sample, int unsigned segment);
      stream        = stream_index;
      sample_time   = sample;
      segment_bytes = segment;
    endfunction

    function int unsigned length();
      return payload.size();
    endfunction

    function int unsigned beats();
      return (payload.size() + IngestBytes - 1) / IngestBytes;
    endfunction

    function int unsigned checksum();
      return csum_bytes(payload, 0, payload.size(), 0);
    endfunction

    function logic [511:0] descriptor();
      logic [511:0] beat;
      logic [ 15:0] partial;
      partial       = 16'(checksum());
      beat          = '0;
      beat[63:0]    = sample_time;
      beat[79:64]   = 16'(payload.size());
      beat[95:80]   = 16'(partial);
      beat[127:96]  = number;
      beat[135:128] = 8'(stream);
      return beat;
    endfunction

    function bit payload_written();
      for (int unsigned m = 0; m < beats(); m++) if (!beat_written.exists(m)) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // ========================================================================
  // Write error
  // ========================================================================

  // A write error of a live packet and the packets dropped with it. The
  // block decides which later packets were allocated before it set the
  // head back, so a packet allocated while the rewind is open is placed by
  // the slot its first write goes to.
  class tlm_rewind;
    int              stream;
    int              kind;
    int unsigned     number;
    int unsigned     count;
    longint unsigned slot;
    longint unsigned next_slot;
    longint unsigned cycle;
    bit              open;
    int unsigned     discarded_errors;
    longint unsigned last_error_cycle;
    bit              reused;
    bit              took_waiting;
  endclass

  // ========================================================================
  // Stream state
  // ========================================================================

  class tlm_stream;
    // registers
    bit              enabled;
    int unsigned     session;
    int unsigned     segment_units;
    int unsigned     ring_base_lo;
    int unsigned     ring_base_hi;
    int unsigned     ring_slots;
    int unsigned     ring_stride;
    int unsigned     rate;
    int unsigned     retention;
    int unsigned     mode_shadow;
    int unsigned     parity_shadow;
    int unsigned     mode_active;
    int unsigned     parity_active;

    // Enable and segment size as the ingest port samples them. A write
    // reaches the port in the cycle whose pready completes it, so these
    // follow the registers at reg_write_done.
    bit              port_enabled;
    int unsigned     port_segment_units;

    // ring
    longint unsigned head;
    longint unsigned send;
    longint unsigned tail;
    int unsigned     next_seq;
    int unsigned     first_seq;
    int unsigned     last_release;
    tlm_packet       by_seq        [int unsigned];
    tlm_packet       packets       [$];
    tlm_packet       blocked       [$];
    tlm_packet       sendable      [$];
    tlm_packet       released      [$];

    // write errors
    longint unsigned ingested;
    bit              stopped;
    bit              watching;
    longint unsigned watch_slot;
    tlm_packet       slots         [longint unsigned];
    tlm_packet       writing       [$];
    tlm_packet       undecided     [$];
    tlm_packet       waiting       [$];
    tlm_rewind       rewind;

    // parity modes committed, and the cycle each commit completed
    int unsigned     parity_history[$];
    longint unsigned parity_taken  [$];
    int unsigned     commits;
    int unsigned     next_group;
    int unsigned     last_release_parity;

    function new();
      reset();
    endfunction

    function void reset();
      enabled       = 1'b0;
      session       = 0;
      segment_units = SegmentReset;
      port_enabled       = 1'b0;
      port_segment_units = SegmentReset;
      ring_base_lo  = 0;
      ring_base_hi  = 0;
      ring_slots    = 0;
      ring_stride   = RingStrideReset;
      rate          = 0;
      retention     = 0;
      mode_shadow   = 0;
      parity_shadow = 0;
      mode_active   = 0;
      parity_active = 0;
      head          = 0;
      send          = 0;
      tail          = 0;
      next_seq      = 0;
      first_seq     = 0;
      last_release  = 0;
      by_seq.delete();
      packets.delete();
      blocked.delete();
      sendable.delete();
      released.delete();
      ingested      = 0;
      stopped       = 1'b0;
      watching      = 1'b0;
      watch_slot    = 0;
      slots.delete();
      writing.delete();
      undecided.delete();
      waiting.delete();
      rewind        = null;
      parity_history      = '{0};
      parity_taken        = '{0};
      commits             = 0;
      next_group          = 1;
      last_release_parity = 0;
    endfunction

    function longint unsigned ring_base();
      return (longint'(ring_base_hi) << 32) | longint'(ring_base_lo);
    endfunction

    function longint unsigned slot_bytes();
      return longint'(ring_stride) * IngestBytes;
    endfunction

    function longint unsigned slot_count();
      return 64'd1 << ring_slots;
    endfunction

    function longint unsigned slot_address(longint unsigned number);
      return ring_base() + (number % slot_count()) * slot_bytes();
    endfunction

    function bit backpressure();
      return (mode_active & ModeBackpressure) != 0;
    endfunction
  endclass

  // Parity mode fields
  function automatic int parity_k(int unsigned parity);
    return int'(parity & 32'h3F);
  endfunction

  function automatic int parity_r(int unsigned parity);
    return int'((parity >> 8) & 32'h7);
  endfunction

  function automatic int parity_context(int unsigned parity, int slot);
    return int'((parity >> (slot == 0 ? 16 : 24)) & 32'h1F);
  endfunction

  function automatic bit parity_on(int unsigned parity);
    return parity_k(parity) != 0 && parity_r(parity) != 0;
  endfunction

  // ========================================================================
  // Parity group
  // ========================================================================

  class tlm_group;
    int              stream;
    int              path;
    int              port;
    int              context_index;
    int unsigned     number;
    int              k;
    int              r;
    int unsigned     mode;
    tlm_packet       members       [$];
    int unsigned     member_flags  [$];
    longint unsigned member_start  [$];
    bit              full;
    bit              closed;
    bit              poisoned;
    int              parity_sent;
    int unsigned     commits_at_open;
    longint unsigned first_parity_cycle;
    parity_block     rows          [$];

    function bit finished();
      return closed && parity_sent >= r;
    endfunction

    function int unsigned longest();
      int unsigned length;
      length = 0;
      foreach (members[i]) if (members[i].length() > length) length = members[i].length();
      return length;
    endfunction

    function void encode();
      parity_block blocks[$];
      foreach (members[i]) begin
        parity_block block;
        block = new();
        metadata_block(members[i].seq, members[i].sample_time, members[i].length(), i,
                       member_flags[i], block.bytes);
        foreach (members[i].payload[j]) block.bytes.push_back(members[i].payload[j]);
        blocks.push_back(block);
      end
      rs_encode_columns(k, r, MetadataBytes + int'(longest()), blocks, rows);
    endfunction
  endclass

  // ========================================================================
  // Application header fields
  // ========================================================================

  typedef struct {
    int unsigned     frame_type;
    int unsigned     flags;
    int unsigned     session;
    int unsigned     stream;
    int unsigned     path;
    int unsigned     seq;
    int unsigned     release_point;
    int unsigned     group;
    int unsigned     index;
    int unsigned     k;
    int unsigned     r;
    int unsigned     sent;
    int unsigned     length;
    int unsigned     path_seq;
    longint unsigned sample_time;
    longint unsigned departure_time;
  } app_header_t;

  // Fields of an egress frame's application header
  function automatic app_header_t parse_app_header(const ref byte_queue_t frame, input int app);
    app_header_t header;
    int unsigned word;
    header                = '{default: 0};
    header.frame_type     = int'(frame[app]) >> 4;
    header.flags          = int'(frame[app]) & 32'hF;
    header.session        = int'(frame[app+1]);
    word                  = 32'(get_bytes(frame, app + 2, 2));
    header.stream         = word >> 9;
    header.path           = (word >> 4) & 32'h1F;
    header.r              = (word >> 1) & 32'h7;
    header.seq            = 32'(get_bytes(frame, app + 4, 4));
    header.release_point  = 32'(get_bytes(frame, app + 8, 4));
    header.group          = 32'(get_bytes(frame, app + 12, 2));
    word                  = 32'(get_bytes(frame, app + 14, 4));
    header.index          = word >> 26;
    header.k              = (word >> 20) & 32'h3F;
    header.sent           = (word >> 14) & 32'h3F;
    header.length         = word & 32'h3FFF;
    header.path_seq       = 32'(get_bytes(frame, app + 18, 2));
    header.sample_time    = get_bytes(frame, app + 20, 8);
    header.departure_time = get_bytes(frame, app + 28, 4);
    return header;
  endfunction

  // Serial-number order of 32-bit sequence numbers
  function automatic int serial_diff(int unsigned a, int unsigned b);
    return int'(a - b);
  endfunction

  function automatic frame_kind_e header_kind(app_header_t header);
    if (header.frame_type == TypeParity) return FrameParity;
    if (header.frame_type != TypeData) return FrameOther;
    if ((header.flags & FlagProbe) != 0) return FrameProbe;
    if ((header.flags & FlagRetx) != 0) return FrameRetx;
    return FrameData;
  endfunction

  // ========================================================================
  // Frame builder
  // ========================================================================

  function automatic void put16(ref byte_queue_t frame, input int offset, input int unsigned value);
    frame[offset]   = 8'(value >> 8);
    frame[offset+1] = 8'(value);
  endfunction

  function automatic void put32(ref byte_queue_t frame, input int offset, input int unsigned value);
    put16(frame, offset, value >> 16);
    put16(frame, offset + 2, value & 32'hFFFF);
  endfunction

  function automatic void build_frame(input byte unsigned template_bytes[TemplateBytes],
                                      input bit ipv6, input bit vlan, input app_header_t header,
                                      const ref byte_queue_t payload, ref byte_queue_t frame);
    int          ip;
    int          udp;
    int          app;
    int unsigned udp_length;
    int unsigned sum;

    frame.delete();
    for (int i = 0; i < header_bytes(ipv6, vlan); i++) frame.push_back(template_bytes[i]);
    for (int i = 0; i < AppHeaderBytes; i++) frame.push_back(8'h00);
    foreach (payload[i]) frame.push_back(payload[i]);

    ip         = vlan ? 18 : 14;
    udp        = ip + (ipv6 ? 40 : 20);
    app        = udp + 8;
    udp_length = 8 + AppHeaderBytes + payload.size();

    // IP header
    if (ipv6) begin
      put16(frame, ip + 4, udp_length);
    end else begin
      put16(frame, ip + 2, 20 + udp_length);
      put16(frame, ip + 10, 0);
      sum = csum_bytes(frame, ip, 20, 0);
      put16(frame, ip + 10, ~sum & 32'hFFFF);
    end

    // application header
    frame[app]   = 8'((header.frame_type << 4) | (header.flags & 32'hF));
    frame[app+1] = 8'(header.session);
    put16(frame, app + 2, ((header.stream & 32'h7F) << 9) | ((header.path & 32'h1F) << 4) |
                              ((header.r & 32'h7) << 1));
    put32(frame, app + 4, header.seq);
    put32(frame, app + 8, header.release_point);
    put16(frame, app + 12, header.group);
    put32(frame, app + 14, ((header.index & 32'h3F) << 26) | ((header.k & 32'h3F) << 20) |
                              ((header.sent & 32'h3F) << 14) | (header.length & 32'h3FFF));
    put16(frame, app + 18, header.path_seq);
    put32(frame, app + 20, 32'(header.sample_time >> 32));
    put32(frame, app + 24, 32'(header.sample_time));
    put32(frame, app + 28, 32'(header.departure_time));

    // UDP header and checksum over the pseudo-header
    put16(frame, udp + 4, udp_length);
    put16(frame, udp + 6, 0);
    if (ipv6) begin
      sum = csum_bytes(frame, ip + 8, 32, 0);
      sum = csum_add(sum, udp_length >> 16);
      sum = csum_add(sum, udp_length & 32'hFFFF);
      sum = csum_add(sum, int'(frame[ip+6]));
    end else begin
      sum = csum_bytes(frame, ip + 12, 8, 0);
      sum = csum_add(sum, int'(frame[ip+9]));
      sum = csum_add(sum, udp_length);
    end
    sum = csum_bytes(frame, udp, udp_length, sum);
    sum = ~sum & 32'hFFFF;
    if (sum == 0) sum = 32'hFFFF;
    put16(frame, udp + 6, sum);
  endfunction

  // ========================================================================
  // Pacing
  // ========================================================================

  // Ideal start cycles of one stream's frames. Each advances from the one
  // before by the frame length over the rate (bytes per cycle, 8.24), and
  // a packet committed after its ideal time restarts the schedule at its
  // commit.
  function automatic void ideal_times(input longint unsigned commit[$],
                                      input int unsigned length[$], input int unsigned rate,
                                      output real ideal[$]);
    real next;
    real cycles_per_byte;
    ideal.delete();
    next            = 0.0;
    cycles_per_byte = 16777216.0 / real'(rate);
    foreach (length[i]) begin
      if (i == 0 || real'(commit[i]) > next) next = real'(commit[i]);
      ideal.push_back(next);
      next = next + real'(length[i]) * cycles_per_byte;
    end
  endfunction

  // ========================================================================
  // Engine model
  // ========================================================================

  class tlm_model;
    int           num_streams;
    int           num_paths;
    int           num_contexts;
    tlm_stream    streams                            [];

    // global registers
    int unsigned  clock_enable;
    int unsigned  int_mask;
    int unsigned  tick_div;
    int unsigned  pacer_lead;
    int unsigned  report_port;
    int unsigned  group_timeout;
    int unsigned  probe_interval;
    int unsigned  path_regs                          []                [    PathWords];
    byte unsigned templates                          [TemplateEntries] [TemplateBytes];

    // statistics and events
    int unsigned  counts                             [NumGlobalCounters];
    event_t       events                             [$              ];
    bit           event_overflow;

    // Statistics counters that the packets alone do not give. Frame,
    // unrecoverable and rate-law counts are entered by the testbench.
    longint unsigned stream_stats                    []                [NumStreamStats];
    longint unsigned path_stats                      []                [NumPathStats];
    longint unsigned port_stats                      [NumPorts]        [NumPortStats];
    int unsigned  stat_latch;

    // ingest
    bit           in_transfer;
    bit           discarding;
    int           transfer_dest;
    tlm_packet    current;
    tlm_packet    burst_packet[longint unsigned];
    bit           burst_error[longint unsigned];
    tlm_packet    descriptor_burst[longint unsigned];
    tlm_rewind    rewinds                            [$];
    tlm_packet    slot_queue                         [$];
    longint unsigned allocations;

    // departures
    bit           departures;
    int unsigned  path_seq                           [];

    // Release points are known exactly only without reports. With reports
    // a frame may carry any window base between the last one seen and its
    // own sequence number.
    bit           release_loose;

    // software receive queues
    swq_frame_t   swq                                [NumPorts]      [$];

    // parity groups by stream and path, newest of each slot
    tlm_group     slot_groups                        [int];
    tlm_group     all_groups                         [$];

    // port guard, cleared by por_n only
    int unsigned  guard_counts                       [NumGuardCounters];
    bit           guard_window;
    bit           guard_rst_low;
    bit           guard_aw_held;
    bit           guard_ar_held;
    bit           guard_w_held;
    bit           guard_egress_held                  [NumPorts];
    guard_pins_t  guard_last;
    bit           guard_ingest_open;
    bit           guard_ingest_cut;
    bit           guard_report_open                  [NumPorts];
    bit           guard_report_cut                   [NumPorts];

    function new(int streams_count, int paths_count, int contexts_count);
      num_streams  = streams_count;
      num_paths    = paths_count;
      num_contexts = contexts_count;
      streams      = new[num_streams];
      path_regs    = new[num_paths];
      path_seq     = new[num_paths];
      stream_stats = new[num_streams];
      path_stats   = new[num_paths];
      departures   = 1'b0;
      release_loose = 1'b0;
      foreach (streams[s]) streams[s] = new();
      reset();
      guard_power_on();
    endfunction

    // ----------------------------------------------------------------------
    // Reset
    // ----------------------------------------------------------------------

    function void reset();
      foreach (streams[s]) streams[s].reset();
      foreach (path_regs[p]) foreach (path_regs[p][i]) path_regs[p][i] = 0;
      foreach (counts[i]) counts[i] = 0;
      foreach (stream_stats[s]) foreach (stream_stats[s][c]) stream_stats[s][c] = 0;
      foreach (path_stats[p]) foreach (path_stats[p][c]) path_stats[p][c] = 0;
      foreach (port_stats[n]) foreach (port_stats[n][c]) port_stats[n][c] = 0;
      stat_latch     = 0;
      clock_enable   = 0;
      int_mask       = 0;
      tick_div       = TickDivReset;
      pacer_lead     = PacerLeadReset;
      report_port    = ReportPortReset;
      group_timeout  = 0;
      probe_interval = ProbeIntervalReset;
      event_overflow = 1'b0;
      foreach (swq[p]) swq[p].delete();
      events.delete();
      in_transfer   = 1'b0;
      discarding    = 1'b0;
      transfer_dest = 0;
      current       = null;
      burst_packet.delete();
      burst_error.delete();
      descriptor_burst.delete();
      rewinds.delete();
      slot_queue.delete();
      allocations = 0;
      foreach (path_seq[p]) path_seq[p] = 0;
      slot_groups.delete();
      all_groups.delete();
    endfunction

    // ----------------------------------------------------------------------
    // Port guard counters
    // ----------------------------------------------------------------------

    function void guard_power_on();
      foreach (guard_counts[i]) guard_counts[i] = 0;
      guard_window      = 1'b0;
      guard_rst_low     = 1'b0;
      guard_aw_held     = 1'b0;
      guard_ar_held     = 1'b0;
      guard_w_held      = 1'b0;
      guard_ingest_open = 1'b0;
      guard_ingest_cut  = 1'b0;
      guard_last        = '{default: 0};
      foreach (guard_egress_held[p]) begin
        guard_egress_held[p] = 1'b0;
        guard_report_open[p] = 1'b0;
        guard_report_cut[p]  = 1'b0;
      end
    endfunction

    // Takes the pins of every clock edge. The guard's work runs from the
    // first edge that sees rst_n low to the edge at which the engine leaves
    // reset. A request or beat that waited without ready at the edge
    // before is held, and every other beat on W or egress in that time is
    // the guard's own. An ingress transfer in progress at that first edge
    // is discarded up to its TLAST, also after the engine has left reset.
    function void guard_edge(guard_pins_t pins);
      bit entry;
      if (!pins.por_n) begin
        guard_power_on();
        return;
      end
      entry         = !pins.rst_n && !guard_rst_low;
      guard_rst_low = !pins.rst_n;
      if (pins.rst_n && !pins.engine_held) guard_window = 1'b0;
      if (entry) begin
        if (!pins.engine_held) guard_counts[GuardResets]++;
        guard_window     = 1'b1;
        guard_aw_held    = guard_last.aw_valid && !guard_last.aw_ready;
        guard_ar_held    = guard_last.ar_valid && !guard_last.ar_ready;
        guard_w_held     = guard_last.w_valid && !guard_last.w_ready;
        guard_ingest_cut = guard_ingest_open;
        for (int p = 0; p < NumPorts; p++) begin
          guard_egress_held[p] = guard_last.egress_valid[p] && !guard_last.egress_ready[p];
          guard_report_cut[p]  = guard_report_open[p];
        end
      end
      guard_last = pins;

      if (guard_window) begin
        if (pins.aw_valid && pins.aw_ready && guard_aw_held) begin
          guard_counts[GuardAwHeld]++;
          guard_aw_held = 1'b0;
        end
        if (pins.ar_valid && pins.ar_ready && guard_ar_held) begin
          guard_counts[GuardArHeld]++;
          guard_ar_held = 1'b0;
        end
        if (pins.w_valid && pins.w_ready) begin
          if (guard_w_held) guard_counts[GuardWHeld]++;
          else guard_counts[GuardWZero]++;
          guard_w_held = 1'b0;
        end
        if (pins.b_valid && pins.b_ready) guard_counts[GuardBDrained]++;
        if (pins.r_valid && pins.r_ready) guard_counts[GuardRDrained]++;
        for (int p = 0; p < NumPorts; p++) begin
          if (pins.egress_valid[p] && pins.egress_ready[p]) begin
            if (guard_egress_held[p]) guard_counts[GuardEgressHeld0+p]++;
            else guard_counts[GuardAbort0+p]++;
            guard_egress_held[p] = 1'b0;
          end
        end
      end

      if (pins.ingest_valid && pins.ingest_ready) begin
        if (guard_ingest_cut) guard_counts[GuardIngestDrop]++;
        if (pins.ingest_last) guard_ingest_cut = 1'b0;
        guard_ingest_open = !pins.ingest_last;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (pins.report_valid[p] && pins.report_ready[p]) begin
          if (guard_report_cut[p]) guard_counts[GuardReportDrop0+p]++;
          if (pins.report_last[p]) guard_report_cut[p] = 1'b0;
          guard_report_open[p] = !pins.report_last[p];
        end
      end
    endfunction

    // ----------------------------------------------------------------------
    // Events
    // ----------------------------------------------------------------------

    // A write error event takes its count from its rewind, whose later
    // packets may still be decided after the event is queued
    function void push_event(int kind, int stream, int unsigned number, int unsigned count = 1,
                             int rewind = -1);
      event_t entry;
      if (kind == EventDropOldest) stream_stats[stream][StreamStatDrops]++;
      if (events.size() >= EventDepth) begin
        counts[CountEventsLost]++;
        event_overflow = 1'b1;
        return;
      end
      entry.kind   = kind;
      entry.stream = stream;
      entry.number = number;
      entry.count  = count;
      entry.rewind = rewind;
      events.push_back(entry);
    endfunction

    function int unsigned event_count(event_t entry);
      int unsigned count;
      count = entry.rewind >= 0 ? rewinds[entry.rewind].count : entry.count;
      return count > EventCountMax ? EventCountMax : count;
    endfunction

    function bit event_final(event_t entry);
      return entry.rewind < 0 || !rewinds[entry.rewind].open;
    endfunction

    // ----------------------------------------------------------------------
    // Register model
    // ----------------------------------------------------------------------

    // Returns 1 when the access is predicted to end with PSLVERR
    function bit reg_write(int unsigned addr, int unsigned data, logic [3:0] strb);
      int unsigned word;
      word = addr & 32'hF_FFFC;
      if (!reg_mapped(word)) return 1'b1;
      if (reg_read_only(word)) return 1'b1;
      if (strb != 4'hF) return 1'b1;

      if (word >= StreamBase && word < StreamBase + StreamSpacing * num_streams) begin
        int unsigned offset;
        tlm_stream   st;
        st     = streams[(word-StreamBase)/StreamSpacing];
        offset = (word - StreamBase) % StreamSpacing;
        if (st.enabled && offset >= StreamSegment && offset <= StreamRingStride) return 1'b1;
        if (offset == StreamNextSeq && (st.enabled || st.head != st.tail)) return 1'b1;
        case (offset)
          StreamSegment:    if (data == 0 || data > SegmentMax) return 1'b1;
          StreamRingSlots:  if (data > RingSlotsMax) return 1'b1;
          StreamRingStride: if (data == 0 || data > RingStrideMax) return 1'b1;
          StreamMode:       if (!mode_in_range(data)) return 1'b1;
          StreamModeParity: if (!parity_in_range(data)) return 1'b1;
          default:          ;
        endcase
        if (offset == StreamCtrl && data[1] &&
            commit_refusal(int'((word - StreamBase) / StreamSpacing)) != "") begin
          counts[CountCommitRefused]++;
          return 1'b1;
        end
        case (offset)
          StreamCtrl: begin
            st.enabled = data[0];
            if (!data[0]) st.stopped = 1'b0;
            st.session = (data >> 8) & 32'hFF;
            if (data[1]) begin
              st.mode_active   = st.mode_shadow;
              st.parity_active = st.parity_shadow;
              st.parity_history.push_back(st.parity_shadow);
              st.parity_taken.push_back(64'hFFFF_FFFF_FFFF_FFFF);
              st.commits++;
            end
          end
          StreamSegment:    st.segment_units = data;
          StreamRingBaseLo: st.ring_base_lo = data & RingBaseLoMask;
          StreamRingBaseHi: st.ring_base_hi = data & RingBaseHiMask;
          StreamRingSlots:  st.ring_slots = data & RingSlotsMask;
          StreamRingStride: st.ring_stride = data & RingStrideMask;
          StreamRate:       st.rate = data;
          StreamRetention:  st.retention = data & RetentionMask;
          StreamMode:       st.mode_shadow = data & ModeMask;
          StreamModeParity: st.parity_shadow = data & ModeParityMask;
          StreamNextSeq: begin
            st.next_seq            = data;
            st.first_seq           = data;
            st.last_release        = data;
            st.last_release_parity = data;
          end
          default:          ;
        endcase
        return 1'b0;
      end

      if (word >= PathBase && word < PathBase + PathSpacing * num_paths) begin
        int unsigned offset;
        offset = (word - PathBase) % PathSpacing;
        if (offset == PathShift && ((data >> 8) & 32'hF) > 8) return 1'b1;
        case (offset)
          PathPort:         data = data & 32'h1;
          PathRetxFraction: data = data & 32'hFFFF;
          PathLossLimit:    data = data & 32'hFFFF;
          PathShift:        data = data & 32'h0F0F;
          default:          ;
        endcase
        path_regs[(word-PathBase)/PathSpacing][offset/4] = data;
        // A RATE write also sets the current rate
        if (offset == PathRate) path_regs[(word-PathBase)/PathSpacing][PathRateNow/4] = data;
        return 1'b0;
      end

      if (word >= TemplateBase && word < TemplateEnd) begin
        logic [7:0] entry;
        int         offset;
        entry  = 8'((word - TemplateBase) / TemplateBytes);
        offset = int'((word - TemplateBase) % TemplateBytes);
        for (int i = 0; i < 4; i++) templates[entry][offset+i] = 8'(data >> (8 * i));
        return 1'b0;
      end

      if (word == RegTickDiv && (data == 0 || data > TickDivMax)) return 1'b1;
      case (word)
        RegClockEnable:  clock_enable = data;
        RegIntMask:      int_mask = data;
        RegTickDiv:      tick_div = data & TickDivMask;
        RegPacerLead:    pacer_lead = data;
        RegReportPort:   report_port = data & ReportPortMask;
        RegGroupTimeout: group_timeout = data;
        RegProbeInterval: probe_interval = data & ProbeIntervalMask;
        RegSwqPop0:      if (data[0] && swq[0].size() != 0) void'(swq[0].pop_front());
        RegSwqPop1:      if (data[0] && swq[1].size() != 0) void'(swq[1].pop_front());
        RegEventStatus:  if (data[31]) event_overflow = 1'b0;
        default:         ;
      endcase
      return 1'b0;
    endfunction

    // Called in the cycle after the edge at which pready completed a write
    // to addr, before the ingest beats of that edge reach the model
    function void reg_write_done(int unsigned addr);
      int unsigned word;
      tlm_stream   st;
      word = addr & 32'hF_FFFC;
      if (word < StreamBase || word >= StreamBase + StreamSpacing * num_streams) return;
      st                    = streams[(word-StreamBase)/StreamSpacing];
      st.port_enabled       = st.enabled;
      st.port_segment_units = st.segment_units;
    endfunction

    // Path fields of MODE and every field of MODE_PARITY are checked,
    // whether or not the mode uses them
    function bit mode_in_range(int unsigned data);
      return ((data >> 16) & 32'h1F) < num_paths && ((data >> 24) & 32'h1F) < num_paths;
    endfunction

    function bit parity_in_range(int unsigned data);
      return (data & 32'h3F) <= ParityKMax && ((data >> 8) & 32'h7) <= ParityRMax &&
          ((data >> 16) & 32'h1F) < num_contexts && ((data >> 24) & 32'h1F) < num_contexts;
    endfunction

    function bit reg_mapped(int unsigned word);
      if (word >= StreamBase && word < StreamBase + StreamSpacing * num_streams) return 1'b1;
      if (word >= PathBase && word < PathBase + PathSpacing * num_paths)
        return ((word - PathBase) % PathSpacing) <= PathSrtt;
      if (word >= TemplateBase && word < TemplateEnd) return 1'b1;
      if (word >= SwqDataBase && word < SwqDataBase + NumPorts * SwqWindowBytes) return 1'b1;
      if (word >= RegCountBase && word < RegCountBase + 4 * NumGlobalCounters) return 1'b1;
      if (word >= RegGuardBase && word < RegGuardBase + 4 * NumGuardCounters) return 1'b1;
      if (word >= StatStreamBase && word < StatPortBase + StatPortSpacing * NumPorts) begin
        longint unsigned value;
        bit              high;
        return stat_value(word, value, high);
      end
      case (word)
        RegId, RegConfig, RegClockEnable, RegIntStatus, RegIntMask, RegTickDiv, RegPacerLead,
        RegTodLo, RegTodHi, RegEventLo, RegEventHi, RegEventStatus, RegReportPort,
        RegGroupTimeout, RegProbeInterval, RegSwqStatus0, RegSwqPop0, RegSwqStatus1, RegSwqPop1:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    function bit reg_read_only(int unsigned word);
      if (word >= StreamBase && word < StreamBase + StreamSpacing * num_streams)
        return ((word - StreamBase) % StreamSpacing) >= StreamModeActive &&
            ((word - StreamBase) % StreamSpacing) != StreamNextSeq;
      if (word >= PathBase && word < PathBase + PathSpacing * num_paths)
        return ((word - PathBase) % PathSpacing) >= PathRateNow;
      if (word >= RegCountBase && word < RegCountBase + 4 * NumGlobalCounters) return 1'b1;
      if (word >= RegGuardBase && word < RegGuardBase + 4 * NumGuardCounters) return 1'b1;
      if (word >= StatStreamBase && word < StatPortBase + StatPortSpacing * NumPorts) return 1'b1;
      if (word >= SwqDataBase && word < SwqDataBase + NumPorts * SwqWindowBytes) return 1'b1;
      case (word)
        RegId, RegConfig, RegTodLo, RegTodHi, RegEventLo, RegEventHi, RegSwqStatus0, RegSwqStatus1:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // Predicted read value. Bits outside mask are not predicted.
    function bit reg_read(int unsigned addr, output int unsigned data, output int unsigned mask);
      int unsigned word;
      word = addr & 32'hF_FFFC;
      data = 0;
      mask = 32'hFFFF_FFFF;
      if (!reg_mapped(word)) return 1'b1;

      if (word >= StreamBase && word < StreamBase + StreamSpacing * num_streams) begin
        tlm_stream st;
        st = streams[(word-StreamBase)/StreamSpacing];
        case ((word - StreamBase) % StreamSpacing)
          StreamCtrl:         data = (st.session << 8) | 32'(st.enabled);
          StreamSegment:      data = st.segment_units;
          StreamRingBaseLo:   data = st.ring_base_lo;
          StreamRingBaseHi:   data = st.ring_base_hi;
          StreamRingSlots:    data = st.ring_slots;
          StreamRingStride:   data = st.ring_stride;
          StreamRate:         data = st.rate;
          StreamRetention:    data = st.retention;
          StreamMode:         data = st.mode_shadow;
          StreamModeParity:   data = st.parity_shadow;
          StreamModeActive:   data = st.mode_active;
          StreamParityActive: data = st.parity_active;
          StreamStatus:       data = 32'(st.enabled) | (32'(st.stopped) << 1);
          StreamNextSeq:      data = st.next_seq;
          StreamSendSlot:     data = 32'(st.send);
          StreamTailSlot:     data = 32'(st.tail);
          default:            mask = 0;
        endcase
        return 1'b0;
      end

      if (word >= PathBase && word < PathBase + PathSpacing * num_paths) begin
        data = path_regs[(word-PathBase)/PathSpacing][((word-PathBase)%PathSpacing)/4];
        // The rate law moves RATE_NOW and SRTT with every report. The rate
        // tests compare them with the rate model, so they are not predicted here.
        if (((word - PathBase) % PathSpacing) >= PathRateNow) mask = 0;
        return 1'b0;
      end

      // template entries are write-only
      if (word >= TemplateBase && word < TemplateEnd) return 1'b1;

      if (word >= RegCountBase && word < RegCountBase + 4 * NumGlobalCounters) begin
        data = expected_count(count_e'((word - RegCountBase) / 4));
        return 1'b0;
      end

      if (word >= RegGuardBase && word < RegGuardBase + 4 * NumGuardCounters) begin
        data = guard_counts[(word-RegGuardBase)/4];
        return 1'b0;
      end

      // a high word returns what the last low-word read latched
      if (word >= StatStreamBase && word < StatPortBase + StatPortSpacing * NumPorts) begin
        longint unsigned value;
        bit              high;
        void'(stat_value(word, value, high));
        data = high ? stat_latch : 32'(value);
        return 1'b0;
      end

      // oldest frame of a software queue, zero beyond its length
      if (word >= SwqDataBase && word < SwqDataBase + NumPorts * SwqWindowBytes) begin
        int port;
        int first;
        port  = int'((word - SwqDataBase) / SwqWindowBytes);
        first = int'((word - SwqDataBase) % SwqWindowBytes);
        if (swq[port].size() == 0) begin
          mask = 0;
          return 1'b0;
        end
        for (int i = 0; i < 4; i++)
        if (first + i < swq[port][0].bytes.size())
          data = data | (32'(swq[port][0].bytes[first+i]) << (8 * i));
        return 1'b0;
      end

      case (word)
        RegId: data = IdValue;
        RegConfig: data = 32'(num_streams) | (32'(num_paths) << 8) | (32'(num_contexts) << 16);
        RegClockEnable: data = clock_enable;
        RegIntMask: data = int_mask;
        RegTickDiv: data = tick_div;
        RegPacerLead: data = pacer_lead;
        RegReportPort: data = report_port;
        RegGroupTimeout: data = group_timeout;
        RegProbeInterval: data = probe_interval;
        RegSwqStatus0: data = swq_status(0);
        RegSwqStatus1: data = swq_status(1);
        RegEventLo: data = (events.size() != 0) ? events[0].number : 0;
        RegEventHi: begin
          if (events.size() != 0) begin
            data = EventValidBit | (event_count(events[0]) << 19) | (32'(events[0].kind) << 16) |
                   32'(events[0].stream);
          end
        end
        RegEventStatus: data = 32'(events.size()) | (event_overflow ? EventOverflowBit : 0);
        default: mask = 0;
      endcase
      return 1'b0;
    endfunction

    function int unsigned swq_status(int port);
      if (swq[port].size() == 0) return 0;
      return (32'(swq[port].size()) << 16) | (swq[port][0].error ? 32'h8000 : 0) |
          (32'(swq[port][0].bytes.size()) & 32'h3FFF);
    endfunction

    function int unsigned swq_used(int port);
      int unsigned used;
      used = 0;
      foreach (swq[port][i]) used += swq_space(swq[port][i].bytes.size());
      return used;
    endfunction

    function int unsigned swq_space(int unsigned length);
      return (length + SwqUnitBytes - 1) / SwqUnitBytes * SwqUnitBytes;
    endfunction

    // A frame that is not an accepted report goes to its port's queue
    function void swq_offer(int port, const ref byte_queue_t bytes, input bit error);
      swq_frame_t entry;
      if (bytes.size() > SwqBytes || swq_used(port) + swq_space(bytes.size()) > SwqBytes ||
          swq[port].size() >= SwqFrames) begin
        counts[port == 0 ? CountSwDrops0 : CountSwDrops1]++;
        return;
      end
      entry.bytes = bytes;
      entry.error = error;
      swq[port].push_back(entry);
      counts[port == 0 ? CountSwFrames0 : CountSwFrames1]++;
    endfunction

    // EVENT_HI read side effect, and the latch of a statistics low word
    function void reg_read_done(int unsigned addr);
      int unsigned word;
      word = addr & 32'hF_FFFC;
      if (word == RegEventHi && events.size() != 0) void'(events.pop_front());
      if (word >= StatStreamBase && word < StatPortBase + StatPortSpacing * NumPorts) begin
        longint unsigned value;
        bit              high;
        if (stat_value(word, value, high) && !high) stat_latch = 32'(value >> 32);
      end
    endfunction

    // ----------------------------------------------------------------------
    // Statistics counters
    // ----------------------------------------------------------------------

    // Predicted value of the statistics counter at a word address. Returns
    // 0 for an unmapped address. high is set for the counter's upper word.
    function bit stat_value(int unsigned word, output longint unsigned value, output bit high);
      int unsigned offset;
      int          index;
      int          counter;
      value = 0;
      high  = 1'b0;
      if (word >= StatStreamBase && word < StatStreamBase + StatStreamSpacing * num_streams) begin
        index   = int'((word - StatStreamBase) / StatStreamSpacing);
        offset  = (word - StatStreamBase) % StatStreamSpacing;
        counter = int'(offset / 8);
        high    = offset % 8 != 0;
        if (counter >= NumStreamStats) return 1'b0;
        value = stream_stat(index, stream_stat_e'(counter));
        return 1'b1;
      end
      if (word >= StatPathBase && word < StatPathBase + StatPathSpacing * num_paths) begin
        index   = int'((word - StatPathBase) / StatPathSpacing);
        offset  = (word - StatPathBase) % StatPathSpacing;
        counter = int'(offset / 8);
        high    = offset % 8 != 0;
        if (counter >= NumPathStats) return 1'b0;
        value = path_stats[index][counter];
        return 1'b1;
      end
      if (word >= StatPortBase && word < StatPortBase + StatPortSpacing * NumPorts) begin
        index   = int'((word - StatPortBase) / StatPortSpacing);
        offset  = (word - StatPortBase) % StatPortSpacing;
        counter = int'(offset / 8);
        high    = offset % 8 != 0;
        if (counter >= NumPortStats) return 1'b0;
        value = port_stats[index][counter];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function longint unsigned stat_expected(int unsigned word);
      longint unsigned value;
      bit              high;
      void'(stat_value(word, value, high));
      return value;
    endfunction

    // Packets and bytes ingested follow the committed packets, the other
    // stream counters the counts entered
    function longint unsigned stream_stat(int stream, stream_stat_e counter);
      longint unsigned total;
      if (counter != StreamStatIngested && counter != StreamStatBytes)
        return stream_stats[stream][counter];
      total = 0;
      foreach (streams[stream].packets[i]) begin
        tlm_packet packet;
        packet = streams[stream].packets[i];
        if (!packet.closed || packet.blocked || packet.write_error) continue;
        total += counter == StreamStatIngested ? 64'd1 : 64'(packet.length());
      end
      return total;
    endfunction

    // One frame whose last beat the MAC accepted. The stream counts its
    // retransmissions, parity frames and probes here and its first
    // departures at the grant. A path below 0 is not known.
    function void count_frame(int port, int stream, int path, frame_kind_e kind,
                              int unsigned bytes, bit aborted);
      port_stats[port][PortStatFrames]++;
      port_stats[port][PortStatBytes] += 64'(bytes);
      if (aborted) port_stats[port][PortStatAborts]++;
      if (path >= 0 && path < num_paths) begin
        path_stats[path][PathStatFrames]++;
        path_stats[path][PathStatBytes] += 64'(bytes);
      end
      if (stream < 0 || stream >= num_streams) return;
      case (kind)
        FrameRetx:   stream_stats[stream][StreamStatRetransmitted]++;
        FrameProbe:  stream_stats[stream][StreamStatProbes]++;
        FrameParity: stream_stats[stream][StreamStatParity]++;
        default:     ;
      endcase
    endfunction

    // The lone abort beat that a port sends first after every reset counts
    // as an aborted frame of the port alone, with the bytes its TKEEP keeps
    function void count_reset_abort(int port, int unsigned bytes);
      count_frame(port, -1, -1, FrameOther, bytes, 1'b1);
    endfunction

    // ----------------------------------------------------------------------
    // Ingest segmentation
    // ----------------------------------------------------------------------

    function void ingest_beat(ingest_beat_t beat);
      bit        error;
      tlm_stream st;
      int        count;

      if (!in_transfer) begin
        in_transfer   = 1'b1;
        transfer_dest = int'(beat.dest);
        discarding    = 1'b0;
        if (transfer_dest >= num_streams || !streams[transfer_dest].port_enabled ||
            streams[transfer_dest].stopped) begin
          discarding = 1'b1;
          counts[CountIngestDisabled]++;
        end
      end

      if (discarding) begin
        if (beat.last) in_transfer = 1'b0;
        return;
      end

      error = (int'(beat.dest) != transfer_dest) || !keep_contiguous(beat.keep) ||
          (!beat.last && beat.keep != '1);
      if (error) begin
        if (current != null) close_packet();
        counts[CountIngestProtocol]++;
        stream_stats[transfer_dest][StreamStatProtocol]++;
        discarding = 1'b1;
        if (beat.last) in_transfer = 1'b0;
        return;
      end

      st = streams[transfer_dest];
      if (current == null) begin
        current = new(transfer_dest, beat.sample_time, st.port_segment_units * IngestBytes);
        allocate(current);
      end
      count = keep_count(beat.keep);
      for (int i = 0; i < count; i++) current.payload.push_back(beat.data[8*i+:8]);
      if (beat.last || current.length() >= current.segment_bytes) close_packet();
      if (beat.last) in_transfer = 1'b0;
    endfunction

    function void close_packet();
      current.closed = 1'b1;
      if (!current.blocked && !current.write_error)
        streams[current.stream].sendable.push_back(current);
      current = null;
    endfunction

    // ----------------------------------------------------------------------
    // Slot allocation and overflow policy
    // ----------------------------------------------------------------------

    // The packet number is the stream's ingest count, taken when the packet
    // gets a slot or starts to wait for one. Slots go out in ingest order
    // over all streams, so while one packet waits for a commit, every later
    // packet waits behind it whatever its stream.
    function void allocate(tlm_packet packet);
      tlm_stream st;
      st = streams[packet.stream];
      st.packets.push_back(packet);
      packet.order = allocations++;

      if (!departures && st.blocked.size() != 0) begin
        packet.blocked = 1'b1;
        packet.number  = 32'(st.ingested) + st.blocked.size();
        st.blocked.push_back(packet);
        return;
      end

      packet.number = 32'(st.ingested);
      if (!departures && slot_queue.size() != 0) begin
        enqueue_waiting(st, packet);
      end else if (st.rewind != null) begin
        make_undecided(st, packet);
      end else begin
        case (place_new(st, packet))
          0: return;
          2: enqueue_waiting(st, packet);
          default: ;
        endcase
      end
      st.ingested++;
    endfunction

    // Queues a packet for a slot in allocation order over every stream
    function void enqueue_waiting(tlm_stream st, tlm_packet packet);
      int at;
      packet.waiting = 1'b1;
      st.waiting.push_back(packet);
      at = slot_queue.size();
      while (at > 0 && slot_queue[at-1].order > packet.order) at--;
      slot_queue.insert(at, packet);
    endfunction

    function void make_undecided(tlm_stream st, tlm_packet packet);
      packet.waiting   = 1'b0;
      packet.undecided = 1'b1;
      st.undecided.push_back(packet);
      st.writing.push_back(packet);
    endfunction

    function void dequeue_waiting(tlm_packet packet);
      tlm_stream st;
      st = streams[packet.stream];
      foreach (slot_queue[i]) begin
        if (slot_queue[i] == packet) begin
          slot_queue.delete(i);
          break;
        end
      end
      foreach (st.waiting[i]) begin
        if (st.waiting[i] == packet) begin
          st.waiting.delete(i);
          break;
        end
      end
    endfunction

    // Makes room in a full ring and gives the packet the slot at head.
    // Returns 0 when backpressure blocks it, 2 when it must wait for the
    // commit of the oldest unsent packet, else 1.
    //
    // The model does not see when a grant happens, so under departures a
    // full ring only records which packet lost its slot. Whether that was
    // an early reclaim or a drop is decided once the frames are known.
    function int place_new(tlm_stream st, tlm_packet packet);
      if (departures) begin
        if (st.head - st.tail >= st.slot_count()) begin
          st.slots[st.tail].released = 1'b1;
          st.released.push_back(st.slots[st.tail]);
          st.tail++;
        end
        place(st, packet);
        return 1;
      end

      if (st.head - st.tail >= st.slot_count()) begin
        if (st.send > st.tail) begin
          st.tail++;
          counts[CountEarlyReclaim]++;
          stream_stats[packet.stream][StreamStatReclaims]++;
        end else if (!st.backpressure()) begin
          tlm_packet victim;
          victim = st.slots[st.send];
          if (!victim.committed) begin
            packet.waiting = 1'b1;
            return 2;
          end
          victim.dropped = 1'b1;
          remove_sendable(st, victim);
          push_event(EventDropOldest, packet.stream, 32'(victim.slot));
          counts[CountDropOldest]++;
          st.send++;
          st.tail++;
        end else begin
          packet.blocked = 1'b1;
          st.blocked.push_back(packet);
          return 0;
        end
      end
      place(st, packet);
      return 1;
    endfunction

    function void place(tlm_stream st, tlm_packet packet);
      packet.slot      = st.head;
      packet.slot_addr = st.slot_address(st.head);
      packet.placed    = 1'b1;
      packet.undecided = 1'b0;
      packet.waiting   = 1'b0;
      st.slots[st.head] = packet;
      st.head++;
      if (packet.written) return;
      foreach (st.writing[i]) if (st.writing[i] == packet) return;
      st.writing.push_back(packet);
    endfunction

    // Packets queued for slots take them in allocation order once the one
    // at the front no longer waits. A packet of a stream with an open
    // rewind is placed by its first write, as at allocation.
    function void release_waiting();
      while (slot_queue.size() != 0) begin
        tlm_packet packet;
        tlm_stream st;
        int        placed;
        packet = slot_queue[0];
        st     = streams[packet.stream];
        if (st.rewind != null) begin
          dequeue_waiting(packet);
          make_undecided(st, packet);
          continue;
        end
        placed = place_new(st, packet);
        if (placed == 2) return;
        dequeue_waiting(packet);
        if (placed == 0) begin
          while (st.waiting.size() != 0) begin
            tlm_packet behind;
            behind         = st.waiting[0];
            dequeue_waiting(behind);
            behind.waiting = 1'b0;
            behind.blocked = 1'b1;
            st.blocked.push_back(behind);
          end
        end
      end
    endfunction

    function void remove_sendable(tlm_stream st, tlm_packet packet);
      foreach (st.sendable[i]) begin
        if (st.sendable[i] == packet) begin
          st.sendable.delete(i);
          break;
        end
      end
    endfunction

    // ----------------------------------------------------------------------
    // Write errors
    // ----------------------------------------------------------------------

    // One packet dropped by a write error, failed or discarded behind one
    function void drop_written(tlm_stream st, tlm_packet packet, tlm_rewind rewind);
      packet.write_error = 1'b1;
      rewind.count++;
      counts[CountWriteError]++;
      stream_stats[packet.stream][StreamStatDrops]++;
      remove_sendable(st, packet);
    endfunction

    // A later packet of the stream allocated before the head went back. It
    // keeps the slot it was written to.
    function void discard(tlm_stream st, tlm_packet packet, tlm_rewind rewind);
      packet.discarded = 1'b1;
      if (!packet.placed) begin
        packet.placed    = 1'b1;
        packet.undecided = 1'b0;
        packet.slot      = rewind.next_slot;
        packet.slot_addr = st.slot_address(rewind.next_slot);
        st.slots[packet.slot] = packet;
      end
      rewind.next_slot = packet.slot + 1;
      drop_written(st, packet, rewind);
    endfunction

    // A response other than OKAY at the block. Only a live packet sets the
    // head back. Responses return in order, so it is at the commit point.
    function void write_failed(tlm_packet packet, longint unsigned cycle);
      tlm_stream st;
      tlm_rewind rewind;
      int        index;
      int        last_written;
      st = streams[packet.stream];
      if (packet.write_error) begin
        for (int i = rewinds.size() - 1; i >= 0; i--) begin
          if (rewinds[i].stream == packet.stream && rewinds[i].next_slot > packet.slot &&
              rewinds[i].slot < packet.slot) begin
            rewinds[i].discarded_errors++;
            rewinds[i].last_error_cycle = cycle;
            break;
          end
        end
        return;
      end

      close_rewind(st);
      rewind           = new();
      rewind.stream    = packet.stream;
      rewind.number    = packet.number;
      rewind.slot      = packet.slot;
      rewind.next_slot = packet.slot + 1;
      rewind.cycle     = cycle;
      rewind.open      = 1'b1;
      rewind.kind      = st.watching && st.watch_slot == packet.slot ? EventWriteStop : EventDropWrite;
      packet.failed    = 1'b1;
      drop_written(st, packet, rewind);
      if (rewind.kind == EventWriteStop) st.stopped = 1'b1;
      st.watching   = 1'b1;
      st.watch_slot = packet.slot;
      rewinds.push_back(rewind);
      push_event(rewind.kind, packet.stream, packet.number, 1, rewinds.size() - 1);

      // Later packets already written were allocated before the block saw
      // the error, and so was every placed one while an allocation waits.
      // The others are placed by their first write. A packet of the stream
      // that waits at the front of the slot queue comes after them all and
      // takes the failed slot.
      index = -1;
      foreach (st.packets[i]) if (st.packets[i] == packet) index = i;
      last_written = index;
      for (int i = index + 1; i < st.packets.size(); i++)
        if (st.packets[i].placed && !st.packets[i].waiting &&
            (st.packets[i].written || slot_queue.size() != 0))
          last_written = i;
      for (int i = index + 1; i < st.packets.size(); i++) begin
        tlm_packet later;
        later = st.packets[i];
        if (!later.placed || later.write_error) continue;
        if (i <= last_written) begin
          discard(st, later, rewind);
        end else begin
          if (st.slots.exists(later.slot) && st.slots[later.slot] == later)
            st.slots.delete(later.slot);
          later.placed    = 1'b0;
          later.undecided = 1'b1;
          st.undecided.push_back(later);
        end
      end
      st.head   = packet.slot;
      st.rewind = rewind;
      if (slot_queue.size() != 0 && slot_queue[0].stream == packet.stream) begin
        rewind.took_waiting = 1'b1;
        reuse(st, rewind);
        release_waiting();
      end
    endfunction

    // The failed slot is taken again, so the rewind is decided. Packets
    // after the one that took it get slots in order.
    function void reuse(tlm_stream st, tlm_rewind rewind);
      tlm_packet later[$];
      rewind.open   = 1'b0;
      rewind.reused = 1'b1;
      st.rewind     = null;
      later         = st.undecided;
      st.undecided.delete();
      foreach (later[i]) begin
        later[i].undecided = 1'b0;
        case (place_new(st, later[i]))
          2: enqueue_waiting(st, later[i]);
          default: ;
        endcase
      end
    endfunction

    // First write of a packet allocated while a rewind was open: the failed
    // slot means it was allocated after the rewind, the next slot behind the
    // discarded packets that it was allocated before. Where the two are one
    // slot of a full ring, the allocation after the rewind is the one that
    // fits.
    function string decide(tlm_stream st, tlm_packet packet, longint unsigned slot_addr);
      tlm_rewind rewind;
      int        index;
      rewind = st.rewind;
      index  = -1;
      foreach (st.undecided[i]) if (st.undecided[i] == packet) index = i;
      if (rewind == null || index < 0) return "";
      repeat (index) discard(st, st.undecided.pop_front(), rewind);
      if (slot_addr == st.slot_address(rewind.slot)) begin
        void'(st.undecided.pop_front());
        packet.undecided = 1'b0;
        st.head = rewind.slot;
        place(st, packet);
        reuse(st, rewind);
        return "";
      end
      if (slot_addr == st.slot_address(rewind.next_slot)) begin
        void'(st.undecided.pop_front());
        discard(st, packet, rewind);
        return "";
      end
      return $sformatf(
          "packet %0d of stream %0d written to slot 0x%0h, expected the failed slot %0d or slot %0d behind the discarded packets",
          packet.number, packet.stream, slot_addr, rewind.slot, rewind.next_slot);
    endfunction

    // Ends every open rewind once the writes are quiet. A packet still
    // undecided was never written, so it was discarded.
    function void close_rewind(tlm_stream st);
      if (st.rewind == null) return;
      while (st.undecided.size() != 0) discard(st, st.undecided.pop_front(), st.rewind);
      st.rewind.open = 1'b0;
      st.rewind      = null;
    endfunction

    function void close_rewinds();
      foreach (streams[s]) close_rewind(streams[s]);
    endfunction

    // ----------------------------------------------------------------------
    // Departures
    // ----------------------------------------------------------------------

    // Next packet granted on a stream, or null
    function tlm_packet grant(int stream);
      tlm_stream st;
      tlm_packet packet;
      st = streams[stream];
      if (st.sendable.size() == 0) return null;
      packet         = st.sendable.pop_front();
      packet.granted = 1'b1;
      packet.seq     = st.next_seq;
      st.by_seq[packet.seq] = packet;
      st.next_seq++;

      st.send = packet.slot + 1;
      counts[CountPacketsGranted]++;
      stream_stats[stream][StreamStatSent]++;
      return packet;
    endfunction

    // Grants the queued packet with this sample time. Packets queued ahead
    // of it are passed over, which only a drop explains, so that is an
    // error unless allowed.
    function tlm_packet grant_match(int stream, longint unsigned sample_time, bit allow_skip,
                                    output string error);
      tlm_stream st;
      st    = streams[stream];
      error = "";
      foreach (st.sendable[i]) begin
        if (st.sendable[i].sample_time != sample_time) continue;
        if (i != 0 && !allow_skip) begin
          error = $sformatf(
              "stream %0d sent packet %0d before packet %0d",
              stream,
              st.sendable[i].number,
              st.sendable[0].number
          );
          return null;
        end
        repeat (i) void'(st.sendable.pop_front());
        return grant(stream);
      end
      error = $sformatf("stream %0d has no packet with sample time 0x%0h", stream, sample_time);
      return null;
    endfunction

    // Decides the slot releases recorded under departures. A granted packet
    // was reclaimed early and an unsent one dropped by drop-oldest. Any other
    // release is an error.
    function string resolve_releases(int stream);
      tlm_stream st;
      tlm_packet victim;
      st = streams[stream];
      while (st.released.size() != 0) begin
        victim = st.released.pop_front();
        if (victim.write_error) begin
          continue;
        end else if (victim.granted) begin
          counts[CountEarlyReclaim]++;
          stream_stats[stream][StreamStatReclaims]++;
        end else if (!st.backpressure() && !victim.write_error) begin
          victim.dropped = 1'b1;
          remove_sendable(st, victim);
          push_event(EventDropOldest, stream, 32'(victim.slot));
          counts[CountDropOldest]++;
          if (st.send < victim.slot + 1) st.send = victim.slot + 1;
        end else begin
          return $sformatf("packet %0d of stream %0d lost its slot without being sent",
                           victim.number, stream);
        end
      end
      return "";
    endfunction

    // Every committed packet of the stream was sent or dropped, not both
    function string check_accounted(int stream);
      foreach (streams[stream].packets[i]) begin
        tlm_packet packet;
        packet = streams[stream].packets[i];
        if (packet.blocked || packet.write_error || !packet.closed) continue;
        if (packet.granted == packet.dropped)
          return $sformatf(
              "packet %0d of stream %0d: sent %0b, dropped %0b",
              packet.number,
              stream,
              packet.granted,
              packet.dropped
          );
      end
      return "";
    endfunction

    function int unsigned next_path_seq(int path);
      int unsigned value;
      value = path_seq[path];
      path_seq[path]++;
      return value;
    endfunction

    // Expected frame of a granted packet in a given mode. A probe has no
    // packet and carries the sequence number it is given.
    function void data_frame(tlm_packet packet, int unsigned mode, int unsigned path_sequence,
                             longint unsigned departure_time, ref byte_queue_t frame,
                             input frame_kind_e kind = FrameData,
                             input int unsigned release_point = 0, input int stream = -1,
                             input int unsigned probe_seq = 0, input int unsigned group = 0,
                             input int unsigned index = 0, input int unsigned group_k = 0,
                             input int unsigned group_r = 0, input int unsigned group_flags = 0,
                             input int path = -1);
      tlm_stream   st;
      app_header_t header;
      byte_queue_t empty;
      logic [7:0]  template_index;
      if (packet != null) stream = packet.stream;
      st                    = streams[stream];
      template_index        = 8'(mode_template(mode));
      header                = '{default: 0};
      header.frame_type     = TypeData;
      header.session        = st.session;
      header.stream         = stream;
      header.path           = path < 0 ? mode_path_a(mode) : path;
      header.release_point  = release_loose ? release_point : st.first_seq;
      header.path_seq       = path_sequence & 32'hFFFF;
      header.departure_time = departure_time;
      case (kind)
        FrameRetx:  header.flags = FlagRetx;
        FrameProbe: header.flags = FlagProbe;
        default:    header.flags = 0;
      endcase
      if (kind == FrameProbe) begin
        header.seq = probe_seq;
        build_frame(templates[template_index], (mode & ModeIpv6) != 0, (mode & ModeVlan) != 0,
                    header, empty, frame);
        return;
      end
      header.seq         = packet.seq;
      header.length      = packet.length();
      header.sample_time = packet.sample_time;
      if (kind == FrameData) begin
        header.flags = group_flags;
        header.group = group;
        header.index = index;
        header.k     = group_k;
        header.r     = group_r;
      end
      build_frame(templates[template_index], (mode & ModeIpv6) != 0, (mode & ModeVlan) != 0, header,
                  packet.payload, frame);
    endfunction

    // ----------------------------------------------------------------------
    // Parity groups
    // ----------------------------------------------------------------------

    function int path_port(int path);
      return int'(path_regs[path][0] & 1);
    endfunction

    function int slot_key(int stream, int path);
      return stream * 64 + path;
    endfunction

    // A commit's APB write has completed, so the mode holds for every later
    // grant
    function void commit_complete(int stream, longint unsigned cycle);
      tlm_stream st;
      st = streams[stream];
      if (st.parity_taken.size() != 0 && st.parity_taken[$] > cycle) st.parity_taken[$] = cycle;
    endfunction

    // Parity mode a new group of the stream opens with. The model does not
    // see at which grant a commit took effect, so it tries the modes from
    // the newest one complete when the packet committed (its grant came
    // later) up to the newest written, and takes the first that gives the
    // frame's k and r. Without a header the first of them is taken.
    function int unsigned opening_parity(int stream, tlm_packet packet, bit seen,
                                         app_header_t header);
      tlm_stream st;
      int        first;
      st    = streams[stream];
      first = 0;
      foreach (st.parity_taken[i])
        if (packet.committed && st.parity_taken[i] <= packet.commit_cycle) first = i;
      repeat (first) begin
        void'(st.parity_history.pop_front());
        void'(st.parity_taken.pop_front());
      end
      if (!seen) return st.parity_history[0];
      foreach (st.parity_history[i]) begin
        int unsigned parity;
        bit          match;
        parity = st.parity_history[i];
        if (!parity_on(parity)) match = header.group == 0;
        else match = header.group != 0 && int'(header.k) == parity_k(parity) &&
            int'(header.r) == parity_r(parity);
        if (match) begin
          repeat (i) begin
            void'(st.parity_history.pop_front());
            void'(st.parity_taken.pop_front());
          end
          return parity;
        end
      end
      return st.parity_history[0];
    endfunction

    // Makes a first-departure data frame a member of its slot's group and
    // returns its group fields. The frame takes the next index of the open
    // group, or opens a new one. A group closed at k must have sent its
    // parity frames before the slot's next data frame.
    function string join_group(int stream, int path, int slot, tlm_packet packet, bit seen,
                               app_header_t header, longint unsigned start,
                               output app_header_t fields, output tlm_group group);
      tlm_stream   st;
      int          key;
      int unsigned parity;
      int          index;
      st     = streams[stream];
      key    = slot_key(stream, path);
      fields = '{default: 0};
      group  = slot_groups.exists(key) ? slot_groups[key] : null;
      if (group != null && !group.finished() && group.closed)
        return $sformatf(
            "stream %0d seq %0d left on path %0d before the parity frames of group %0d (%0d of %0d sent)",
            stream, packet.seq, path, group.number, group.parity_sent, group.r);
      if (group == null || group.finished()) begin
        parity = opening_parity(stream, packet, seen, header);
        if (!parity_on(parity)) begin
          group = null;
          return "";
        end
        group                 = new();
        group.stream          = stream;
        group.path            = path;
        group.port            = path_port(path);
        group.context_index   = parity_context(parity, slot);
        group.number          = st.next_group;
        group.k               = parity_k(parity);
        group.r               = parity_r(parity);
        group.mode            = st.mode_active;
        group.commits_at_open = st.commits;
        st.next_group         = (st.next_group + 1) & 32'hFFFF;
        if (st.next_group == 0) st.next_group = 1;
        slot_groups[key] = group;
        all_groups.push_back(group);
      end
      index = group.members.size();
      group.members.push_back(packet);
      group.member_start.push_back(start);
      group.member_flags.push_back(index == group.k - 1 ? FlagLastOfGroup : 0);
      if (index == group.k - 1) begin
        group.full   = 1'b1;
        group.closed = 1'b1;
      end
      fields.group = group.number;
      fields.index = index;
      fields.k     = group.k;
      fields.r     = group.r;
      fields.flags = group.member_flags[index];
      return "";
    endfunction

    // Group of a stream that owes a parity frame on a port, path given
    // when the frame's header is known. A group still open is closed
    // short here, which needs the group timeout or a commit since it opened.
    function string parity_owner(int stream, int port, int path, longint unsigned start,
                                 output tlm_group group);
      tlm_group found;
      found = null;
      foreach (slot_groups[key]) begin
        tlm_group candidate;
        candidate = slot_groups[key];
        if (candidate.stream != stream || candidate.port != port || candidate.finished()) continue;
        if (path >= 0 && candidate.path != path) continue;
        if (found == null || (candidate.closed && !found.closed)) found = candidate;
      end
      group = found;
      if (found == null)
        return $sformatf("parity frame of stream %0d on port %0d with no group owing one", stream,
                         port);
      if (!found.closed) begin
        if (group_timeout == 0 && streams[stream].commits == found.commits_at_open)
          return $sformatf(
              "group %0d of stream %0d closed short with %0d of %0d members, with the timeout off and no commit",
              found.number, stream, found.members.size(), found.k);
        found.closed = 1'b1;
      end
      if (found.parity_sent == 0) found.first_parity_cycle = start;
      return "";
    endfunction

    // What an aborted frame of the stream on a port can be: 2 when a closed
    // group owes parity frames there, so no data frame may come first, 1
    // when an open group is poisoned and may close short, else 0
    function int owes_parity(int stream, int port);
      int state;
      state = 0;
      foreach (slot_groups[key]) begin
        tlm_group group;
        group = slot_groups[key];
        if (group.stream != stream || group.port != port || group.finished()) continue;
        if (group.closed) state = 2;
        else if (group.poisoned && state == 0) state = 1;
      end
      return state;
    endfunction

    // Expected parity frame with index k + p of a group
    function void parity_frame(tlm_group group, int p, int unsigned path_sequence,
                               longint unsigned departure_time, int unsigned release_point,
                               ref byte_queue_t frame);
      tlm_stream   st;
      app_header_t header;
      logic [7:0]  template_index;
      if (group.rows.size() == 0) group.encode();
      st                    = streams[group.stream];
      template_index        = 8'(mode_template(group.mode));
      header                = '{default: 0};
      header.frame_type     = TypeParity;
      header.flags          = p == group.r - 1 ? FlagLastOfGroup : 0;
      header.session        = st.session;
      header.stream         = group.stream;
      header.path           = group.path;
      header.r              = group.r;
      header.seq            = group.members[0].seq;
      header.release_point  = release_loose ? release_point : st.first_seq;
      header.group          = group.number;
      header.index          = group.k + p;
      header.k              = group.k;
      header.sent           = group.members.size();
      header.length         = MetadataBytes + group.longest();
      header.path_seq       = path_sequence & 32'hFFFF;
      header.departure_time = departure_time;
      build_frame(templates[template_index], (group.mode & ModeIpv6) != 0,
                  (group.mode & ModeVlan) != 0, header, group.rows[p].bytes, frame);
    endfunction

    // A context is bound to a stream while the stream's active mode names
    // it or one of the stream's groups on it still owes parity frames
    function int context_holder(int port, int context_index, int except);
      foreach (streams[t]) begin
        int unsigned mode;
        int unsigned parity;
        if (t == except) continue;
        mode   = streams[t].mode_active;
        parity = streams[t].parity_active;
        if (parity_r(parity) != 0) begin
          if (path_port(mode_path_a(mode)) == port && parity_context(parity, 0) == context_index)
            return t;
          if ((mode & ModeTwoPath) != 0 && path_port(mode_path_b(mode)) == port &&
              parity_context(parity, 1) == context_index)
            return t;
        end
      end
      foreach (all_groups[i])
        if (all_groups[i].stream != except && all_groups[i].port == port &&
            all_groups[i].context_index == context_index && !all_groups[i].finished())
          return all_groups[i].stream;
      return -1;
    endfunction

    // Reason a commit of the stream's shadow mode is refused, or ""
    function string commit_refusal(int stream);
      int unsigned mode;
      int unsigned parity;
      int          holder;
      bit          two_path;
      mode     = streams[stream].mode_shadow;
      parity   = streams[stream].parity_shadow;
      two_path = (mode & ModeTwoPath) != 0;
      if (two_path && mode_path_a(mode) == mode_path_b(mode)) return "two-path mode with equal paths";
      if (parity_r(parity) == 0) return "";
      if (two_path && path_port(mode_path_a(mode)) == path_port(mode_path_b(mode)) &&
          parity_context(parity, 0) == parity_context(parity, 1))
        return "two-path mode with one context for both paths";
      holder = context_holder(path_port(mode_path_a(mode)), parity_context(parity, 0), stream);
      if (holder >= 0) return $sformatf("context A bound to stream %0d", holder);
      if (two_path) begin
        holder = context_holder(path_port(mode_path_b(mode)), parity_context(parity, 1), stream);
        if (holder >= 0) return $sformatf("context B bound to stream %0d", holder);
      end
      return "";
    endfunction

    // ----------------------------------------------------------------------
    // DRAM write checking
    // ----------------------------------------------------------------------

    // Finds the stream whose ring holds an address
    function int ring_of(longint unsigned addr);
      foreach (streams[s]) begin
        longint unsigned base;
        base = streams[s].ring_base();
        if (addr >= base && addr < base + streams[s].slot_count() * streams[s].slot_bytes())
          return s;
      end
      return -1;
    endfunction

    // Packet that a beat starting a burst belongs to: the oldest one still
    // writing whose slot it is and whose bytes it carries, else the oldest
    // whose slot it is, so that the checks below name the difference. A
    // packet allocated while a rewind is open may be in the failed slot or
    // behind the packets discarded before it.
    function tlm_packet find_writer(tlm_stream st, longint unsigned slot_addr,
                                    longint unsigned offset, axi_write_beat_t beat);
      tlm_packet fallback;
      int        undecided_index;
      fallback        = null;
      undecided_index = 0;
      foreach (st.writing[i]) begin
        tlm_packet candidate;
        bit        here;
        candidate = st.writing[i];
        if (candidate.undecided) begin
          here = st.rewind != null && (slot_addr == st.slot_address(st.rewind.slot) ||
              slot_addr == st.slot_address(st.rewind.next_slot + 64'(undecided_index)));
          undecided_index++;
        end else begin
          here = candidate.placed && candidate.slot_addr == slot_addr;
        end
        if (!here) continue;
        if (fallback == null) fallback = candidate;
        if (beat_matches(candidate, offset, beat)) return candidate;
      end
      return fallback;
    endfunction

    function bit beat_matches(tlm_packet packet, longint unsigned offset, axi_write_beat_t beat);
      int unsigned index;
      int unsigned first;
      int unsigned valid;
      if (offset == 0)
        return packet.closed && beat.data[127:96] == packet.number &&
            int'(beat.data[135:128]) == packet.stream;
      index = int'(offset / 64'(IngestBytes)) - 1;
      first = index * IngestBytes;
      if (packet.beat_written.exists(index) || first >= packet.length()) return 1'b0;
      valid = packet.length() - first;
      if (valid > IngestBytes) valid = IngestBytes;
      for (int i = 0; i < int'(valid); i++)
        if (beat.data[8*i+:8] !== packet.payload[first+i]) return 1'b0;
      return 1'b1;
    endfunction

    // A packet's first write ends the writes of dropped packets of the
    // same slot, whose data it follows
    function void retire_writers(tlm_stream st, tlm_packet packet);
      for (int i = st.writing.size() - 1; i >= 0; i--)
        if (st.writing[i] != packet && st.writing[i].write_error && st.writing[i].placed &&
            st.writing[i].slot_addr == packet.slot_addr && st.writing[i].slot < packet.slot)
          st.writing.delete(i);
    endfunction

    // Checks one written beat against the expected slot contents. Returns
    // an empty string when the beat is as predicted.
    function string check_write_beat(axi_write_beat_t beat);
      int              stream;
      tlm_stream       st;
      longint unsigned offset;
      longint unsigned slot_addr;
      tlm_packet       packet;
      longint unsigned addr;

      addr = longint'(beat.addr);
      if (beat.beat == 0) begin
        if (beat.id != 0) return $sformatf("AWID %0d at 0x%0h", beat.id, beat.burst_addr);
        if (beat.size != 3'd6) return $sformatf("AWSIZE %0d at 0x%0h", beat.size, beat.burst_addr);
        if (beat.burst_type != 2'b01)
          return $sformatf("AWBURST %0d at 0x%0h", beat.burst_type, beat.burst_addr);
        if (beat.cache != 4'b0011)
          return $sformatf("AWCACHE %0h at 0x%0h", beat.cache, beat.burst_addr);
        if (beat.prot != 3'd0) return $sformatf("AWPROT %0h at 0x%0h", beat.prot, beat.burst_addr);
        if (int'(beat.len) >= MaxBurstBeats)
          return $sformatf("AWLEN %0d at 0x%0h", beat.len, beat.burst_addr);
        if (beat.burst_addr[5:0] != 0)
          return $sformatf("unaligned burst at 0x%0h", beat.burst_addr);
        if (int'(beat.burst_addr[9:0]) + (int'(beat.len) + 1) * IngestBytes > BoundaryBytes)
          return $sformatf(
              "burst at 0x%0h of %0d beats crosses 1 KB", beat.burst_addr, beat.len + 1
          );
      end
      if ((beat.beat == int'(beat.len)) != beat.last)
        return $sformatf(
            "WLAST %0b on beat %0d of burst at 0x%0h", beat.last, beat.beat, beat.burst_addr
        );

      stream = ring_of(addr);
      if (stream < 0) return $sformatf("write to 0x%0h outside every ring", addr);
      st        = streams[stream];
      offset    = (addr - st.ring_base()) % st.slot_bytes();
      slot_addr = addr - offset;
      if (beat.beat != 0 && burst_packet.exists(beat.burst)) begin
        packet = burst_packet[beat.burst];
        if (packet.slot_addr != slot_addr)
          return $sformatf("burst at 0x%0h spans two packets", beat.burst_addr);
      end else begin
        string error;
        packet = find_writer(st, slot_addr, offset, beat);
        if (packet == null)
          return $sformatf(
              "write to 0x%0h (stream %0d) with no packet expected in the slot", addr, stream
          );
        if (packet.undecided) begin
          error = decide(st, packet, slot_addr);
          if (error != "") return error;
        end
        burst_packet[beat.burst] = packet;
        if (beat.resp != RespOkay) burst_error[beat.burst] = 1'b1;
      end
      if (!packet.written) begin
        packet.written     = 1'b1;
        packet.write_cycle = beat.cycle;
        retire_writers(st, packet);
      end

      if (offset == 0) begin
        logic [511:0] expected;
        if (beat.len != 0)
          return $sformatf(
              "descriptor of packet %0d (stream %0d) in a %0d-beat burst",
              packet.number,
              stream,
              beat.len + 1
          );
        if (beat.strb != '1)
          return $sformatf(
              "descriptor of packet %0d (stream %0d) with WSTRB %h",
              packet.number,
              stream,
              beat.strb
          );
        if (!packet.closed || !packet.payload_written())
          return $sformatf(
              "descriptor of packet %0d (stream %0d) written before its payload",
              packet.number,
              stream
          );
        expected = packet.descriptor();
        if (beat.data !== expected)
          return $sformatf(
              "descriptor of packet %0d (stream %0d): seen %h expected %h",
              packet.number,
              stream,
              beat.data[143:0],
              expected[143:0]
          );
        packet.descriptor_written = 1'b1;
        descriptor_burst[beat.burst] = packet;
        foreach (st.writing[i]) begin
          if (st.writing[i] == packet) begin
            st.writing.delete(i);
            break;
          end
        end
      end else begin
        int unsigned beat_index;
        int unsigned first;
        int          valid;
        beat_index = int'(offset / 64'(IngestBytes)) - 1;
        first      = beat_index * IngestBytes;
        if (packet.closed && first >= packet.length())
          return $sformatf(
              "payload beat %0d of packet %0d (stream %0d) beyond its length %0d",
              beat_index,
              packet.number,
              stream,
              packet.length()
          );
        if (!packet.closed && first + IngestBytes > packet.length())
          return $sformatf(
              "payload beat %0d of packet %0d (stream %0d) written before it was ingested",
              beat_index,
              packet.number,
              stream
          );
        valid = int'(packet.length() - first);
        if (valid > IngestBytes) valid = IngestBytes;
        if (beat.strb != keep_mask(valid))
          return $sformatf(
              "payload beat %0d of packet %0d (stream %0d): WSTRB %h, expected %0d bytes",
              beat_index,
              packet.number,
              stream,
              beat.strb,
              valid
          );
        for (int i = 0; i < valid; i++) begin
          if (beat.data[8*i+:8] !== packet.payload[first+i])
            return $sformatf(
                "payload byte %0d of packet %0d (stream %0d): seen %02h expected %02h",
                first + i,
                packet.number,
                stream,
                beat.data[8*i+:8],
                packet.payload[first+i]
            );
        end
        if (packet.beat_written.exists(beat_index))
          return $sformatf(
              "payload beat %0d of packet %0d (stream %0d) written twice",
              beat_index,
              packet.number,
              stream
          );
        packet.beat_written[beat_index] = 1'b1;
      end
      return "";
    endfunction

    // Write responses in order. A failed one drops its packet, and the
    // response to a descriptor burst commits a packet not dropped.
    function void write_response(longint unsigned burst, longint unsigned cycle);
      tlm_packet packet;
      tlm_stream st;
      if (burst_packet.exists(burst)) begin
        packet = burst_packet[burst];
        burst_packet.delete(burst);
        if (burst_error.exists(burst)) begin
          burst_error.delete(burst);
          write_failed(packet, cycle);
        end
      end
      if (!descriptor_burst.exists(burst)) return;
      packet = descriptor_burst[burst];
      descriptor_burst.delete(burst);
      if (packet.write_error) return;
      packet.committed    = 1'b1;
      packet.commit_cycle = cycle;
      st = streams[packet.stream];
      if (st.watching && st.watch_slot == packet.slot) st.watching = 1'b0;
      release_waiting();
    endfunction

    // Every allocated packet without a write error has all its bytes written
    function string check_all_written();
      foreach (streams[s]) begin
        foreach (streams[s].packets[i]) begin
          tlm_packet packet;
          packet = streams[s].packets[i];
          if (packet.blocked || packet.write_error || packet.undecided) continue;
          if (!packet.closed)
            return $sformatf("packet %0d of stream %0d never ended", packet.number, s);
          if (packet.waiting)
            return $sformatf("packet %0d of stream %0d still waits for a slot", packet.number, s);
          if (!packet.payload_written())
            return $sformatf(
                "payload of packet %0d (stream %0d) not fully written", packet.number, s
            );
          if (!packet.descriptor_written)
            return $sformatf("descriptor of packet %0d (stream %0d) not written", packet.number, s);
        end
      end
      return "";
    endfunction

    // PACKETS_INGESTED follows the packets, the others the event counts
    function int unsigned expected_count(count_e index);
      int unsigned committed;
      if (index != CountPacketsIngested) return counts[index];
      committed = 0;
      foreach (streams[s]) begin
        foreach (streams[s].packets[i]) begin
          tlm_packet packet;
          packet = streams[s].packets[i];
          if (packet.closed && !packet.blocked && !packet.write_error) committed++;
        end
      end
      return committed;
    endfunction

    // Frames a stream sends when nothing is dropped
    function int unsigned expected_frames(int stream);
      int unsigned count;
      count = 0;
      foreach (streams[stream].packets[i]) begin
        tlm_packet packet;
        packet = streams[stream].packets[i];
        if (packet.closed && !packet.blocked && !packet.write_error) count++;
      end
      return count;
    endfunction

    function int unsigned allocated_packets(int stream);
      return 32'(streams[stream].ingested);
    endfunction
  endclass

  // ========================================================================
  // Receiver reports
  // ========================================================================

  typedef struct {
    int unsigned      session;
    int unsigned      stream;
    int unsigned      path;
    int unsigned      ack;
    int unsigned      base;
    int unsigned      loss_fraction;
    int unsigned      echo;
    logic [LossMapBits-1:0] map;
  } report_t;

  // IPv4 header checksum and UDP checksum of a frame whose IP header starts
  // at ip. A UDP checksum of zero is sent as 0xFFFF.
  function automatic void set_checksums(ref byte_queue_t frame, input int ip, input bit ipv6,
                                        input bit udp_checksum = 1'b1);
    int          udp;
    int unsigned udp_length;
    int unsigned sum;
    udp        = ip + (ipv6 ? 40 : 20);
    udp_length = 32'(get_bytes(frame, udp + 4, 2));
    if (!ipv6) begin
      put16(frame, ip + 10, 0);
      sum = csum_bytes(frame, ip, 20, 0);
      put16(frame, ip + 10, ~sum & 32'hFFFF);
    end
    put16(frame, udp + 6, 0);
    if (!udp_checksum) return;
    if (ipv6) begin
      sum = csum_bytes(frame, ip + 8, 32, 0);
      sum = csum_add(sum, udp_length >> 16);
      sum = csum_add(sum, udp_length & 32'hFFFF);
      sum = csum_add(sum, int'(frame[ip+6]));
    end else begin
      sum = csum_bytes(frame, ip + 12, 8, 0);
      sum = csum_add(sum, int'(frame[ip+9]));
      sum = csum_add(sum, udp_length);
    end
    sum = csum_bytes(frame, udp, udp_length, sum);
    sum = ~sum & 32'hFFFF;
    if (sum == 0) sum = 32'hFFFF;
    put16(frame, udp + 6, sum);
  endfunction

  // Report frame in one of the four header layouts
  function automatic void report_frame(input bit ipv6, input bit vlan, input int unsigned port,
                                       input report_t report, ref byte_queue_t frame,
                                       input bit udp_checksum = 1'b1);
    int ip;
    int udp;
    int body;
    frame = '{8'h02, 8'h4A, 8'h53, 8'h00, 8'h00, 8'h01, 8'h02, 8'h52, 8'h58, 8'h00, 8'h00, 8'h07};
    if (vlan) frame = {frame, 8'h81, 8'h00, 8'h20, 8'h65};
    frame = {frame, ipv6 ? 8'h86 : 8'h08, ipv6 ? 8'hDD : 8'h00};
    ip    = frame.size();
    if (ipv6) begin
      frame = {frame, 8'h60, 8'h00, 8'h00, 8'h00, 8'h00, 8'(8 + ReportBytes), 8'd17, 8'd64};
      for (int i = 0; i < 16; i++) frame.push_back(i == 0 ? 8'hFD : (i == 15 ? 8'h07 : 8'h00));
      for (int i = 0; i < 16; i++) frame.push_back(i == 0 ? 8'hFD : (i == 15 ? 8'h01 : 8'h00));
    end else begin
      frame = {frame, 8'h45, 8'h00, 8'h00, 8'(28 + ReportBytes), 8'h56, 8'h78, 8'h40, 8'h00,
               8'd64, 8'd17, 8'h00, 8'h00, 8'd10, 8'd0, 8'd9, 8'd7, 8'd10, 8'd0, 8'd0, 8'd1};
    end
    udp   = frame.size();
    frame = {frame, 8'h4A, 8'h60, 8'(port >> 8), 8'(port), 8'h00, 8'(8 + ReportBytes), 8'h00,
             8'h00};
    body  = frame.size();
    for (int i = 0; i < ReportBytes; i++) frame.push_back(8'h00);
    frame[body]   = 8'(TypeReport << 4);
    frame[body+1] = 8'(report.session);
    frame[body+2] = 8'(report.stream);
    frame[body+3] = 8'(report.path);
    put32(frame, body + 4, report.ack);
    put32(frame, body + 8, report.base);
    put16(frame, body + 12, report.loss_fraction);
    put32(frame, body + 16, report.echo);
    for (int i = 0; i < LossMapBits / 8; i++) frame[body+32+i] = report.map[8*i+:8];
    set_checksums(frame, ip, ipv6, udp_checksum);
    if (udp != ip + (ipv6 ? 40 : 20)) $fatal(1, "report builder: wrong header length");
  endfunction

  // ========================================================================
  // Receiver model
  // ========================================================================

  // One frame as the receiver sees it
  typedef struct {
    int              port;
    frame_kind_e     kind;
    app_header_t     header;
    longint unsigned cycle;
    byte unsigned    payload[$];
  } rx_frame_t;

  // Member rebuilt from parity
  typedef struct {
    int              stream;
    int unsigned     group;
    int unsigned     seq;
    longint unsigned sample_time;
    int unsigned     index;
    int unsigned     flags;
    byte unsigned    payload[$];
  } rx_recovered_t;

  // Blocks of one parity group as received, by index
  class rx_group;
    int          stream;
    int unsigned number;
    int          k;
    int          r;
    int          sent;
    int          width;
    bit          done;
    parity_block members[int];
    parity_block parity [int];
  endclass

  class rx_stream_state;
    bit              active;
    int unsigned     session;
    int              path;
    int              port;
    int unsigned     ack;
    int unsigned     top;
    bit              received      [int unsigned];
    int unsigned     frames_since_report;
    longint unsigned last_report;
    int unsigned     delivered;
    int unsigned     duplicates;
    int unsigned     released;
    int unsigned     released_seq  [$];
    bit              parity_seen;
    bit              recovered     [int unsigned];
    longint unsigned missing_since [int unsigned];
    int unsigned     late_copies;
  endclass

  class rx_path_state;
    bit          seen;
    int unsigned next_path_seq;
    int unsigned echo;
    int unsigned got;
    int unsigned lost;
  endclass

  // Reassembles each stream from the frames the MAC sinks keep and decides
  // the reports, by the receiver rules of the interface specification.
  class tlm_receiver;
    rx_stream_state  streams       [];
    rx_path_state    paths         [];
    int unsigned     report_every;
    longint unsigned report_timer;
    int unsigned     max_maps;
    bit              alternate_ports;
    int unsigned     sent_reports;
    string           errors        [$];

    // A number lost from a stream with parity is left out of loss maps for
    // parity_hold cycles, so that its group's parity frames can rebuild it
    // before a retransmission is asked for.
    longint unsigned now;
    int unsigned     parity_hold;
    rx_group         groups        [longint unsigned];
    rx_recovered_t   recovered     [$];
    int unsigned     groups_decoded;
    int unsigned     groups_failed;

    function new(int streams_count, int paths_count);
      streams = new[streams_count];
      paths   = new[paths_count];
      foreach (streams[s]) streams[s] = new();
      foreach (paths[p]) paths[p] = new();
      report_every    = 16;
      report_timer    = 2000;
      max_maps        = WindowPackets / LossMapBits;
      alternate_ports = 1'b0;
      sent_reports    = 0;
      now             = 0;
      parity_hold     = 4000;
      groups_decoded  = 0;
      groups_failed   = 0;
    endfunction

    // The first frame of a new session restarts the stream. Its ACK point is
    // taken from the release point.
    function void start_stream(int stream, app_header_t header, int port);
      rx_stream_state st;
      st                     = streams[stream];
      st.active              = 1'b1;
      st.session             = header.session;
      st.path                = int'(header.path);
      st.port                = port;
      st.ack                 = header.release_point;
      st.top                 = header.release_point;
      st.frames_since_report = 0;
      st.parity_seen         = 1'b0;
      st.received.delete();
      st.recovered.delete();
      st.missing_since.delete();
    endfunction

    // Takes one frame. Returns 0 for a parity frame and for a late copy of
    // a member already rebuilt from parity.
    function bit receive(rx_frame_t frame);
      rx_stream_state st;
      rx_path_state   path;
      app_header_t    header;
      int unsigned    stream;
      int unsigned    old_top;
      bit             fresh;
      header = frame.header;
      stream = header.stream;
      fresh  = frame.kind != FrameParity;
      if (frame.kind == FrameOther || stream >= streams.size()) return 1'b0;
      if (!streams[stream].active || streams[stream].session != header.session)
        start_stream(int'(stream), header, frame.port);
      st      = streams[stream];
      st.path = int'(header.path);
      st.port = frame.port;

      // path loss from the path sequence numbers, echo of the newest frame
      path = paths[header.path];
      if (path.seen) path.lost += (header.path_seq - path.next_path_seq) & 32'hFFFF;
      path.seen          = 1'b1;
      path.next_path_seq = (header.path_seq + 1) & 32'hFFFF;
      path.got++;
      path.echo = 32'(header.departure_time);

      // sequence numbers that exist and those received
      old_top = st.top;
      if (frame.kind == FrameProbe) begin
        if (serial_diff(header.seq, st.top) > 0) st.top = header.seq;
      end else if (frame.kind != FrameParity) begin
        if (serial_diff(header.seq + 1, st.top) > 0) st.top = header.seq + 1;
        if (serial_diff(header.seq, st.ack) < 0 || st.received.exists(header.seq)) begin
          if (st.recovered.exists(header.seq)) begin
            st.late_copies++;
            fresh = 1'b0;
          end else begin
            st.duplicates++;
            errors.push_back($sformatf("stream %0d seq %0d received twice", stream, header.seq));
          end
        end else begin
          st.received[header.seq] = 1'b1;
          st.delivered++;
        end
      end
      note_missing(st, old_top);

      // ACK point past the release point and every received number
      while (serial_diff(header.release_point, st.ack) > 0) begin
        if (!st.received.exists(st.ack)) begin
          st.released++;
          st.released_seq.push_back(st.ack);
        end else begin
          st.received.delete(st.ack);
        end
        st.ack++;
      end
      if (serial_diff(st.top, st.ack) < 0) st.top = st.ack;
      advance_ack(st);
      st.frames_since_report++;

      // parity groups
      if (frame.kind == FrameParity) begin
        take_block(int'(stream), header, frame.payload, 1'b1);
      end else if (frame.kind == FrameData && header.group != 0) begin
        st.parity_seen = 1'b1;
        take_block(int'(stream), header, frame.payload, 1'b0);
      end
      return fresh;
    endfunction

    function void advance_ack(rx_stream_state st);
      while (st.received.exists(st.ack)) begin
        st.received.delete(st.ack);
        st.missing_since.delete(st.ack);
        st.ack++;
      end
      if (st.missing_since.size() != 0) begin
        int unsigned passed[$];
        foreach (st.missing_since[seq]) if (serial_diff(seq, st.ack) < 0) passed.push_back(seq);
        foreach (passed[i]) st.missing_since.delete(passed[i]);
      end
    endfunction

    // Numbers the top of the stream passed without receiving them
    function void note_missing(rx_stream_state st, int unsigned old_top);
      int unsigned count;
      count = 0;
      for (int unsigned seq = old_top; serial_diff(seq, st.top) < 0 && count < 4096; seq++) begin
        if (!st.received.exists(seq) && !st.missing_since.exists(seq)) st.missing_since[seq] = now;
        count++;
      end
    endfunction

    function bit withheld(rx_stream_state st, int unsigned seq);
      return st.parity_seen && st.missing_since.exists(seq) &&
          now - st.missing_since[seq] < longint'(parity_hold);
    endfunction

    // Stores a member's metadata block and payload, or a parity row, and
    // tries to rebuild the group's missing members
    function void take_block(int stream, app_header_t header, const ref byte_queue_t payload,
                             input bit parity);
      longint unsigned key;
      rx_group         group;
      parity_block     block;
      key = (longint'(stream) << 32) | (longint'(header.session) << 16) | longint'(header.group);
      if (!groups.exists(key) || (groups[key].done && !parity && header.index == 0)) begin
        group        = new();
        group.stream = stream;
        group.number = header.group;
        group.k      = int'(header.k);
        group.r      = int'(header.r);
        group.sent   = int'(header.k);
        groups[key]  = group;
      end
      group = groups[key];
      if (group.done) return;
      block = new();
      if (parity) begin
        group.sent  = int'(header.sent);
        group.width = int'(header.length);
        foreach (payload[i]) block.bytes.push_back(payload[i]);
        group.parity[int'(header.index)-group.k] = block;
      end else begin
        metadata_block(header.seq, header.sample_time, header.length, header.index,
                       header.flags & FlagLastOfGroup, block.bytes);
        foreach (payload[i]) block.bytes.push_back(payload[i]);
        group.members[int'(header.index)] = block;
      end
      decode(group);
    endfunction

    // Erasure decoding. Every codeword column satisfies c(alpha^j) = 0 for
    // j below r, where member i is the coefficient of x^(k+r-1-i) and
    // parity row p that of x^(r-1-p). Members from the sent count to k are
    // known zeros. The unknown members and parity rows are solved from the
    // first u of those equations.
    function void decode(rx_group group);
      int           unknown [$];
      int           known   [$];
      int           missing [$];
      byte unsigned matrix  [ParityMaxR*ParityMaxR];
      byte unsigned inverse [ParityMaxR*ParityMaxR];
      byte unsigned known_coef[$];
      parity_block  rebuilt [$];
      int           n;
      int           u;
      if (group.done || group.parity.size() == 0 || group.width == 0) return;
      gf_init();
      n = group.k + group.r;
      for (int i = 0; i < group.sent; i++) if (!group.members.exists(i)) missing.push_back(i);
      if (missing.size() == 0) begin
        group.done = 1'b1;
        group.members.delete();
        group.parity.delete();
        return;
      end
      if (missing.size() > group.parity.size()) return;

      // positions by their degree in the codeword
      foreach (missing[i]) unknown.push_back(n - 1 - missing[i]);
      for (int p = 0; p < group.r; p++) begin
        if (group.parity.exists(p)) known.push_back(group.r - 1 - p);
        else unknown.push_back(group.r - 1 - p);
      end
      foreach (group.members[i]) if (i < group.sent) known.push_back(n - 1 - i);
      u = unknown.size();
      foreach (matrix[i]) matrix[i] = 8'h00;
      for (int j = 0; j < u; j++)
      for (int c = 0; c < u; c++) matrix[j*u+c] = gf_alpha(j * unknown[c]);
      if (!gf_invert(u, matrix, inverse)) begin
        groups_failed++;
        group.done = 1'b1;
        return;
      end
      for (int j = 0; j < u; j++) foreach (known[i]) known_coef.push_back(gf_alpha(j * known[i]));
      foreach (missing[i]) begin
        parity_block block;
        block = new();
        rebuilt.push_back(block);
      end

      for (int col = 0; col < group.width; col++) begin
        byte unsigned syndrome[ParityMaxR];
        foreach (syndrome[j]) syndrome[j] = 8'h00;
        foreach (known[i]) begin
          byte unsigned symbol;
          int           degree;
          degree = known[i];
          symbol = 8'h00;
          if (degree < group.r) begin
            if (col < group.parity[group.r-1-degree].bytes.size())
              symbol = group.parity[group.r-1-degree].bytes[col];
          end else if (col < group.members[n-1-degree].bytes.size()) begin
            symbol = group.members[n-1-degree].bytes[col];
          end
          if (symbol == 0) continue;
          for (int j = 0; j < u; j++)
          syndrome[j] = syndrome[j] ^ gf_mul(symbol, known_coef[j*known.size()+i]);
        end
        foreach (missing[m]) begin
          byte unsigned value;
          value = 8'h00;
          for (int j = 0; j < u; j++) value = value ^ gf_mul(inverse[m*u+j], syndrome[j]);
          rebuilt[m].bytes.push_back(value);
        end
      end

      foreach (missing[m]) deliver(group, missing[m], rebuilt[m]);
      groups_decoded++;
      group.done = 1'b1;
      group.members.delete();
      group.parity.delete();
    endfunction

    // Takes a rebuilt member as received, unless a copy came first
    function void deliver(rx_group group, int index, parity_block block);
      rx_stream_state st;
      rx_recovered_t  item;
      int unsigned    length;
      int unsigned    old_top;
      st               = streams[group.stream];
      item.stream      = group.stream;
      item.group       = group.number;
      item.seq         = 32'(get_bytes(block.bytes, 0, 4));
      item.sample_time = get_bytes(block.bytes, 4, 8);
      length           = 32'(get_bytes(block.bytes, 12, 2));
      item.index       = int'(block.bytes[14]);
      item.flags       = int'(block.bytes[15]);
      if (item.index != index || MetadataBytes + length > group.width) begin
        errors.push_back($sformatf(
                         "stream %0d group %0d member %0d rebuilt with index %0d and length %0d",
                         group.stream, group.number, index, item.index, length));
        return;
      end
      for (int i = 0; i < int'(length); i++) item.payload.push_back(block.bytes[MetadataBytes+i]);
      if (serial_diff(item.seq, st.ack) < 0 || st.received.exists(item.seq)) return;
      st.received[item.seq]  = 1'b1;
      st.recovered[item.seq] = 1'b1;
      st.delivered++;
      old_top = st.top;
      if (serial_diff(item.seq + 1, st.top) > 0) st.top = item.seq + 1;
      note_missing(st, old_top);
      advance_ack(st);
      recovered.push_back(item);
    endfunction

    function bit missing(int stream);
      return streams[stream].active && streams[stream].ack != streams[stream].top;
    endfunction

    // Loss maps from the ACK point to the highest number seen, in up to
    // max_maps reports of 256 bits. A report is always sent, with an empty
    // map when nothing is missing.
    function void make_reports(int stream, ref report_t reports[$]);
      rx_stream_state st;
      rx_path_state   path;
      report_t        report;
      int unsigned    fraction;
      st   = streams[stream];
      path = paths[st.path];
      if (path.got + path.lost == 0) fraction = 0;
      else fraction = (path.lost * 32'd65536) / (path.got + path.lost);
      if (fraction > 32'hFFFF) fraction = 32'hFFFF;
      path.got  = 0;
      path.lost = 0;

      report               = '{default: 0};
      report.session       = st.session;
      report.stream        = stream;
      report.path          = st.path;
      report.ack           = st.ack;
      report.loss_fraction = fraction;
      report.echo          = path.echo;
      for (int m = 0; m < int'(max_maps); m++) begin
        int unsigned base;
        bit          any;
        base = st.ack + 32'(m * LossMapBits);
        if (m != 0 && serial_diff(st.top, base) <= 0) break;
        report.base = base;
        report.map  = '0;
        any         = 1'b0;
        for (int i = 0; i < LossMapBits; i++) begin
          int unsigned seq;
          seq = base + 32'(i);
          if (serial_diff(seq, st.top) >= 0) break;
          if (!st.received.exists(seq) && !withheld(st, seq)) begin
            report.map[i] = 1'b1;
            any           = 1'b1;
          end
        end
        if (any || m == 0) reports.push_back(report);
      end
      st.frames_since_report = 0;
    endfunction
  endclass

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
