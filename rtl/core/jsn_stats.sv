// ==========================================================================
// jsn_stats.sv : statistics counter RAM
// ==========================================================================

module jsn_stats
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      stat_stream_t = jsn_pkg::stat_stream_t,
    parameter type      stat_read_t   = jsn_pkg::stat_read_t,
    parameter type      depart_t      = jsn_pkg::depart_t,
    parameter type      event_t       = jsn_pkg::event_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            commit_valid_i,
    input  stat_stream_t                                    commit_i,
    input  logic                                            protocol_valid_i,
    input  stat_stream_t                                    protocol_i,
    input  logic                                            reclaim_valid_i,
    input  stat_stream_t                                    reclaim_i,
    input  logic                                            drop_valid_i,
    input  event_t                                          drop_i,
    input  logic                                            unrec_valid_i,
    input  event_t                                          unrec_i,
    input  logic                                            decrease_valid_i,
    input  logic         [            PathW-1:0]            decrease_path_i,
    input  logic         [    Cfg.num_ports-1:0]            depart_valid_i,
    input  depart_t                                         depart_i         [Cfg.num_ports],
    input  logic         [    Cfg.num_ports-1:0]            egress_beat_i,
    input  logic         [    Cfg.num_ports-1:0][EgressKeepW-1:0] egress_keep_i,
    input  logic         [    Cfg.num_ports-1:0]            egress_last_i,
    input  logic         [    Cfg.num_ports-1:0]            egress_user_i,
    input  logic                                            read_valid_i,
    input  stat_read_t                                      read_i,
    output logic                                            read_rsp_valid_o,
    output logic         [            StatW-1:0]            read_data_o,
    output logic                                            active_o
);

  localparam int Streams = Cfg.num_streams;
  localparam int Paths = Cfg.num_paths;
  localparam int Ports = Cfg.num_ports;
  localparam int StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int PathIndexW = (Paths > 1) ? $clog2(Paths) : 1;
  localparam int QueueDepth = 4;
  localparam int MaxWait = 12;

  // Words per bank, each a pair of counters (low half, high half)
  localparam int IngestWords = Streams;
  localparam int DepartWords = 2 * Streams;
  localparam int PathWords = Paths;
  localparam int DecreaseWords = (Paths + 1) / 2;
  localparam int EventWords = 2 * Streams + DecreaseWords;

  localparam int DepartAddrW = $clog2(DepartWords);
  localparam int PathAddrW = (PathWords > 1) ? $clog2(PathWords) : 1;
  localparam int EventAddrW = $clog2(EventWords);

  typedef enum logic [2:0] {
    BankIngest,
    BankDepart,
    BankPath,
    BankEvent,
    BankPort
  } bank_e;

  typedef enum logic [2:0] {
    SourceDrop,
    SourceUnrec,
    SourceReclaim,
    SourceProtocol,
    SourceDecrease
  } event_source_e;

  localparam int EventSources = 5;

  typedef logic [1:0][StatAmountW-1:0] amount_pair_t;

  localparam logic [StatAmountW-1:0] One = StatAmountW'(1);

  // ========================================================================
  // Egress ports
  // ========================================================================

  logic        [Ports-1:0]                  end_valid;
  logic        [Ports-1:0]                  end_departed;
  logic        [Ports-1:0]                  end_counted;
  frame_kind_e                              end_kind    [Ports];
  logic        [Ports-1:0][    StreamW-1:0] end_stream;
  logic        [Ports-1:0][      PathW-1:0] end_path;
  logic        [Ports-1:0][StatAmountW-1:0] end_bytes;
  logic        [Ports-1:0][      StatW-1:0] port_frames;
  logic        [Ports-1:0][      StatW-1:0] port_bytes;
  logic        [Ports-1:0][      StatW-1:0] port_aborts;

  assign end_counted = end_valid & end_departed;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    jsn_stats_egress #(
        .depart_t(depart_t)
    ) u_egress (
        .clk           (clk),
        .rst_n         (rst_n),
        .depart_valid_i(depart_valid_i[port]),
        .depart_i      (depart_i[port]),
        .beat_i        (egress_beat_i[port]),
        .keep_i        (egress_keep_i[port]),
        .last_i        (egress_last_i[port]),
        .user_i        (egress_user_i[port]),
        .end_valid_o   (end_valid[port]),
        .end_departed_o(end_departed[port]),
        .end_kind_o    (end_kind[port]),
        .end_stream_o  (end_stream[port]),
        .end_path_o    (end_path[port]),
        .end_bytes_o   (end_bytes[port]),
        .frames_o      (port_frames[port]),
        .bytes_o       (port_bytes[port]),
        .aborts_o      (port_aborts[port])
    );
  end

  // ========================================================================
  // Read decode
  // ========================================================================

  bank_e                         read_bank;
  event_source_e                 read_source;
  logic                          read_half;
  logic       [StreamIndexW-1:0] read_stream;
  logic       [  PathIndexW-1:0] read_path;
  logic                          read_row;
  logic       [  EventAddrW-1:0] read_event_addr;
  logic       [       PortW-1:0] read_port;
  stat_port_e                    read_port_counter;

  assign read_stream = read_i.index[StreamIndexW-1:0];
  assign read_path = read_i.index[PathIndexW-1:0];
  assign read_port = read_i.index[PortW-1:0];
  assign read_port_counter = stat_port_e'(read_i.counter[1:0]);

  // Counters of one word differ in bit 0 of their index
  always_comb begin
    read_bank       = BankPort;
    read_source     = SourceDrop;
    read_half       = read_i.counter[0];
    read_row        = 1'b0;
    read_event_addr = '0;
    unique case (read_i.region)
      StatRegionStream: begin
        unique case (stat_stream_e'(read_i.counter))
          StatPacketsIngested, StatBytesIngested: read_bank = BankIngest;
          StatPacketsSent, StatRetransmitted: read_bank = BankDepart;
          StatParityFrames, StatProbes: begin
            read_bank = BankDepart;
            read_row  = 1'b1;
          end
          StatDrops: read_bank = BankEvent;
          StatUnrecoverable: begin
            read_bank   = BankEvent;
            read_source = SourceUnrec;
          end
          StatEarlyReclaims: begin
            read_bank   = BankEvent;
            read_source = SourceReclaim;
            read_row    = 1'b1;
          end
          default: begin
            read_bank   = BankEvent;
            read_source = SourceProtocol;
            read_row    = 1'b1;
          end
        endcase
        read_event_addr = EventAddrW'({read_stream, read_row});
      end
      StatRegionPath: begin
        if (read_i.counter[1:0] == StatPathRateDecreases) begin
          read_bank       = BankEvent;
          read_source     = SourceDecrease;
          read_half       = read_path[0];
          read_event_addr = EventAddrW'(2 * Streams) + EventAddrW'(read_path >> 1);
        end else begin
          read_bank = BankPath;
        end
      end
      default: read_bank = BankPort;
    endcase
  end

  // ========================================================================
  // Ingest bank: PACKETS_INGESTED, BYTES_INGESTED
  // ========================================================================

  logic [1:0][StatW-1:0] ingest_word;
  logic                  ingest_busy;
  logic                  ingest_ready;

  jsn_stats_bank #(
      .Sources   (1),
      .Words     (IngestWords),
      .QueueDepth(QueueDepth),
      .MaxWait   (MaxWait)
  ) u_ingest_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (commit_valid_i),
      .push_addr_i  (commit_i.stream[StreamIndexW-1:0]),
      .push_ready_o (ingest_ready),
      .push_amount_i(amount_pair_t'({commit_i.amount, One})),
      .read_valid_i (read_valid_i && (read_bank == BankIngest)),
      .read_addr_i  (read_stream),
      .read_word_o  (ingest_word),
      .busy_o       (ingest_busy)
  );

  // ========================================================================
  // Departure bank: PACKETS_SENT, RETRANSMITTED, PARITY_FRAMES, PROBES
  // ========================================================================

  logic         [Ports-1:0][DepartAddrW-1:0] depart_addr;
  amount_pair_t [Ports-1:0]                  depart_amount;
  logic         [Ports-1:0][  PathAddrW-1:0] path_addr;
  amount_pair_t [Ports-1:0]                  path_amount;
  logic         [      1:0][      StatW-1:0] depart_word;
  logic                                      depart_busy;
  logic         [Ports-1:0]                  depart_ready;

  // Kinds in order: data and retransmit in row 0, parity and probe in row 1
  for (genvar port = 0; port < Ports; port++) begin : g_frame_end
    assign depart_addr[port] = {end_stream[port][StreamIndexW-1:0], end_kind[port][1]};
    assign depart_amount[port] = end_kind[port][0] ? amount_pair_t'({One, StatAmountW'(0)}) :
                                                     amount_pair_t'({StatAmountW'(0), One});
    assign path_addr[port] = end_path[port][PathAddrW-1:0];
    assign path_amount[port] = amount_pair_t'({end_bytes[port], One});
  end

  jsn_stats_bank #(
      .Sources   (Ports),
      .Words     (DepartWords),
      .QueueDepth(QueueDepth),
      .MaxWait   (MaxWait)
  ) u_depart_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (end_counted),
      .push_addr_i  (depart_addr),
      .push_ready_o (depart_ready),
      .push_amount_i(depart_amount),
      .read_valid_i (read_valid_i && (read_bank == BankDepart)),
      .read_addr_i  ({read_stream, read_row}),
      .read_word_o  (depart_word),
      .busy_o       (depart_busy)
  );

  // ========================================================================
  // Path bank: path FRAMES, BYTES
  // ========================================================================

  logic [1:0][StatW-1:0] path_word;
  logic                  path_busy;
  logic      [Ports-1:0] path_ready;

  jsn_stats_bank #(
      .Sources   (Ports),
      .Words     (PathWords),
      .QueueDepth(QueueDepth),
      .MaxWait   (MaxWait)
  ) u_path_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (end_counted),
      .push_addr_i  (path_addr),
      .push_ready_o (path_ready),
      .push_amount_i(path_amount),
      .read_valid_i (read_valid_i && (read_bank == BankPath)),
      .read_addr_i  (read_path),
      .read_word_o  (path_word),
      .busy_o       (path_busy)
  );

  // ========================================================================
  // Event counters: DROPS, UNRECOVERABLE, EARLY_RECLAIMS, PROTOCOL_ERRORS
  // and the paths' RATE_DECREASES
  // ========================================================================

  logic                         drop_counted;
  logic                         ev_drop_q;
  logic                         ev_unrec_q;
  logic                         ev_reclaim_q;
  logic                         ev_protocol_q;
  logic                         ev_decrease_q;
  logic [   StreamIndexW-1:0]   ev_drop_stream_q;
  logic [   StreamIndexW-1:0]   ev_unrec_stream_q;
  logic [   StreamIndexW-1:0]   ev_reclaim_stream_q;
  logic [   StreamIndexW-1:0]   ev_protocol_stream_q;
  logic [     PathIndexW-1:0]   ev_decrease_path_q;
  logic [    EventCountW-1:0]   ev_drop_count_q;
  logic [    StatAmountW-1:0]   ev_reclaim_amount_q;
  logic [    StatAmountW-1:0]   ev_protocol_amount_q;

  // Every drop kind counts the packets of its event
  assign drop_counted = drop_valid_i && (drop_i.count != '0) && ((drop_i.kind == EvDropOldest) ||
      (drop_i.kind == EvDropWrite) || (drop_i.kind == EvDropWriteStop));

  // Event inputs registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_drop_q     <= 1'b0;
      ev_unrec_q    <= 1'b0;
      ev_reclaim_q  <= 1'b0;
      ev_protocol_q <= 1'b0;
      ev_decrease_q <= 1'b0;
    end else begin
      ev_drop_q     <= drop_counted;
      ev_unrec_q    <= unrec_valid_i;
      ev_reclaim_q  <= reclaim_valid_i && (reclaim_i.amount != '0);
      ev_protocol_q <= protocol_valid_i && (protocol_i.amount != '0);
      ev_decrease_q <= decrease_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_counted) begin
      ev_drop_stream_q <= drop_i.stream[StreamIndexW-1:0];
      ev_drop_count_q  <= drop_i.count;
    end
    if (unrec_valid_i) ev_unrec_stream_q <= unrec_i.stream[StreamIndexW-1:0];
    if (reclaim_valid_i) begin
      ev_reclaim_stream_q <= reclaim_i.stream[StreamIndexW-1:0];
      ev_reclaim_amount_q <= reclaim_i.amount;
    end
    if (protocol_valid_i) begin
      ev_protocol_stream_q <= protocol_i.stream[StreamIndexW-1:0];
      ev_protocol_amount_q <= protocol_i.amount;
    end
    if (decrease_valid_i) ev_decrease_path_q <= decrease_path_i[PathIndexW-1:0];
  end

  // One counter RAM per source, so every source adds in every cycle
  logic [EventSources-1:0]                       source_read;
  logic [EventSources-1:0][           StatW-1:0] source_count;
  logic [EventSources-1:0]                       source_spill;
  logic [EventSources-1:0][     StatAmountW-1:0] source_spill_amount;
  logic [EventSources-1:0]                       source_busy;
  logic [ StreamIndexW-1:0]                      spill_drop_stream;
  logic [ StreamIndexW-1:0]                      spill_unrec_stream;
  logic [ StreamIndexW-1:0]                      spill_reclaim_stream;
  logic [ StreamIndexW-1:0]                      spill_protocol_stream;
  logic [   PathIndexW-1:0]                      spill_decrease_path;
  logic [  EventCountW-1:0]                      spill_drop_count;
  logic                                          spill_unrec_amount;
  logic                                          spill_decrease_amount;

  for (genvar source = 0; source < EventSources; source++) begin : g_source_read
    assign source_read[source] = read_valid_i && (read_bank == BankEvent) &&
                                 (read_source == event_source_e'(source));
  end

  jsn_stats_count #(
      .Words  (Streams),
      .AmountW(EventCountW)
  ) u_drop_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid_i   (ev_drop_q),
      .add_addr_i    (ev_drop_stream_q),
      .add_amount_i  (ev_drop_count_q),
      .read_valid_i  (source_read[SourceDrop]),
      .read_addr_i   (read_stream),
      .read_count_o  (source_count[SourceDrop]),
      .spill_valid_o (source_spill[SourceDrop]),
      .spill_addr_o  (spill_drop_stream),
      .spill_amount_o(spill_drop_count),
      .busy_o        (source_busy[SourceDrop])
  );

  assign source_spill_amount[SourceDrop] = StatAmountW'(spill_drop_count);

  jsn_stats_count #(
      .Words  (Streams),
      .AmountW(1)
  ) u_unrec_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid_i   (ev_unrec_q),
      .add_addr_i    (ev_unrec_stream_q),
      .add_amount_i  (1'b1),
      .read_valid_i  (source_read[SourceUnrec]),
      .read_addr_i   (read_stream),
      .read_count_o  (source_count[SourceUnrec]),
      .spill_valid_o (source_spill[SourceUnrec]),
      .spill_addr_o  (spill_unrec_stream),
      .spill_amount_o(spill_unrec_amount),
      .busy_o        (source_busy[SourceUnrec])
  );

  assign source_spill_amount[SourceUnrec] = StatAmountW'(spill_unrec_amount);

  jsn_stats_count #(
      .Words  (Streams),
      .AmountW(StatAmountW)
  ) u_reclaim_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid_i   (ev_reclaim_q),
      .add_addr_i    (ev_reclaim_stream_q),
      .add_amount_i  (ev_reclaim_amount_q),
      .read_valid_i  (source_read[SourceReclaim]),
      .read_addr_i   (read_stream),
      .read_count_o  (source_count[SourceReclaim]),
      .spill_valid_o (source_spill[SourceReclaim]),
      .spill_addr_o  (spill_reclaim_stream),
      .spill_amount_o(source_spill_amount[SourceReclaim]),
      .busy_o        (source_busy[SourceReclaim])
  );

  jsn_stats_count #(
      .Words  (Streams),
      .AmountW(StatAmountW)
  ) u_protocol_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid_i   (ev_protocol_q),
      .add_addr_i    (ev_protocol_stream_q),
      .add_amount_i  (ev_protocol_amount_q),
      .read_valid_i  (source_read[SourceProtocol]),
      .read_addr_i   (read_stream),
      .read_count_o  (source_count[SourceProtocol]),
      .spill_valid_o (source_spill[SourceProtocol]),
      .spill_addr_o  (spill_protocol_stream),
      .spill_amount_o(source_spill_amount[SourceProtocol]),
      .busy_o        (source_busy[SourceProtocol])
  );

  jsn_stats_count #(
      .Words  (Paths),
      .AmountW(1)
  ) u_decrease_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid_i   (ev_decrease_q),
      .add_addr_i    (ev_decrease_path_q),
      .add_amount_i  (1'b1),
      .read_valid_i  (source_read[SourceDecrease]),
      .read_addr_i   (read_path),
      .read_count_o  (source_count[SourceDecrease]),
      .spill_valid_o (source_spill[SourceDecrease]),
      .spill_addr_o  (spill_decrease_path),
      .spill_amount_o(spill_decrease_amount),
      .busy_o        (source_busy[SourceDecrease])
  );

  assign source_spill_amount[SourceDecrease] = StatAmountW'(spill_decrease_amount);

  // ========================================================================
  // Spill bank: counts that met a read of their source's RAM
  // ========================================================================

  // A count that meets a read of its own counter RAM is added to a second
  // bank in the next cycle. An event counter is the sum of the two banks.
  // Reads are three cycles apart, so the spill bank is never read and
  // written for a spill in one cycle and never holds a spill back.
  logic                                 spill_valid;
  logic              [  EventAddrW-1:0] spill_addr;
  amount_pair_t                         spill_amount;
  logic                                 spill_valid_q;
  logic              [  EventAddrW-1:0] spill_addr_q;
  amount_pair_t                         spill_amount_q;
  logic                                 spill_ready;
  logic              [       1:0][StatW-1:0] spill_word;
  logic                                 spill_busy;
  logic                                 event_busy;

  always_comb begin
    spill_valid  = |source_spill;
    spill_addr   = '0;
    spill_amount = '0;
    unique case (1'b1)
      source_spill[SourceDrop]: begin
        spill_addr = EventAddrW'({spill_drop_stream, 1'b0});
        spill_amount[0] = source_spill_amount[SourceDrop];
      end
      source_spill[SourceUnrec]: begin
        spill_addr = EventAddrW'({spill_unrec_stream, 1'b0});
        spill_amount[1] = source_spill_amount[SourceUnrec];
      end
      source_spill[SourceReclaim]: begin
        spill_addr = EventAddrW'({spill_reclaim_stream, 1'b1});
        spill_amount[0] = source_spill_amount[SourceReclaim];
      end
      source_spill[SourceProtocol]: begin
        spill_addr = EventAddrW'({spill_protocol_stream, 1'b1});
        spill_amount[1] = source_spill_amount[SourceProtocol];
      end
      source_spill[SourceDecrease]: begin
        spill_addr = EventAddrW'(2 * Streams) + EventAddrW'(spill_decrease_path >> 1);
        spill_amount[spill_decrease_path[0]] = source_spill_amount[SourceDecrease];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid_q <= 1'b0;
    end else begin
      spill_valid_q <= spill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_valid) begin
      spill_addr_q   <= spill_addr;
      spill_amount_q <= spill_amount;
    end
  end

  jsn_stats_bank #(
      .Sources   (1),
      .Words     (EventWords),
      .QueueDepth(0),
      .MaxWait   (MaxWait)
  ) u_spill_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_i (spill_valid_q),
      .push_ready_o (spill_ready),
      .push_addr_i  (spill_addr_q),
      .push_amount_i(spill_amount_q),
      .read_valid_i (read_valid_i && (read_bank == BankEvent)),
      .read_addr_i  (read_event_addr),
      .read_word_o  (spill_word),
      .busy_o       (spill_busy)
  );

  assign event_busy  = ev_drop_q || ev_unrec_q || ev_reclaim_q || ev_protocol_q ||
                       ev_decrease_q || (|source_busy) || spill_valid_q || spill_busy;

  // ========================================================================
  // Read response
  // ========================================================================

  logic                   read_s1_q;
  bank_e                  read_bank_q;
  logic                   read_half_q;
  event_source_e          read_source_q;
  logic       [StatW-1:0] event_count;
  logic       [PortW-1:0] read_port_q;
  stat_port_e             read_port_counter_q;
  logic                   read_s2_q;
  logic                   read_rsp_valid_q;
  logic       [StatW-1:0] read_value;
  logic       [StatW-1:0] read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q        <= 1'b0;
      read_s2_q        <= 1'b0;
      read_rsp_valid_q <= 1'b0;
    end else begin
      read_s1_q        <= read_valid_i;
      read_s2_q        <= read_s1_q;
      read_rsp_valid_q <= read_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_i) begin
      read_bank_q         <= read_bank;
      read_half_q         <= read_half;
      read_source_q       <= read_source;
      read_port_q         <= read_port;
      read_port_counter_q <= read_port_counter;
    end
  end

  assign event_count = source_count[read_source_q] + spill_word[read_half_q];

  always_comb begin
    unique case (read_bank_q)
      BankIngest: read_value = ingest_word[read_half_q];
      BankDepart: read_value = depart_word[read_half_q];
      BankPath:   read_value = path_word[read_half_q];
      BankEvent:  read_value = event_count;
      default: begin
        unique case (read_port_counter_q)
          StatPortFrames: read_value = port_frames[read_port_q];
          StatPortBytes:  read_value = port_bytes[read_port_q];
          default:        read_value = port_aborts[read_port_q];
        endcase
      end
    endcase
  end

  // The value is taken one cycle early and held for the response cycle
  always_ff @(posedge clk) begin
    if (read_s1_q) read_data_q <= read_value;
  end

  assign read_rsp_valid_o = read_rsp_valid_q;
  assign read_data_o      = read_data_q;

  // ========================================================================
  // Activity
  // ========================================================================

  logic input_valid;
  logic bank_busy;

  assign input_valid = commit_valid_i || protocol_valid_i || reclaim_valid_i || drop_valid_i ||
      unrec_valid_i || decrease_valid_i || (|depart_valid_i) || (|egress_beat_i) || read_valid_i;
  assign bank_busy = ingest_busy || depart_busy || path_busy || event_busy;
  assign active_o = input_valid || bank_busy || read_s1_q || read_s2_q || read_rsp_valid_q;

  // Fields the counters do not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{drop_i.number, unrec_i.kind, unrec_i.number, unrec_i.count, read_i.index,
                    ingest_ready, depart_ready, path_ready, spill_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_active_inputs :
  assert property (@(posedge clk) input_valid |-> active_o)
  else $error("jsn_stats: input valid while inactive");

  a_active_ram :
  assert property (@(posedge clk) bank_busy |-> active_o)
  else $error("jsn_stats: bank busy while inactive");

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_i |-> !read_s1_q && !read_s2_q)
  else $error("jsn_stats: read before the previous response");

  a_read_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid_i |-> (read_i.region == StatRegionStream &&
                                     int'(read_i.index) < Streams &&
                                     int'(read_i.counter) < NumStreamStats) ||
                                    (read_i.region == StatRegionPath &&
                                     int'(read_i.index) < Paths &&
                                     int'(read_i.counter) < NumPathStats) ||
                                    (read_i.region == StatRegionPort &&
                                     int'(read_i.index) < Ports &&
                                     int'(read_i.counter) < NumPortStats))
  else $error("jsn_stats: read of an unmapped counter");

  a_commit_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid_i |-> int'(commit_i.stream) < Streams)
  else $error("jsn_stats: commit stream %0d out of range", commit_i.stream);

  a_event_streams :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!drop_valid_i || int'(drop_i.stream) < Streams) &&
                   (!unrec_valid_i || int'(unrec_i.stream) < Streams) &&
                   (!reclaim_valid_i || int'(reclaim_i.stream) < Streams) &&
                   (!protocol_valid_i || int'(protocol_i.stream) < Streams))
  else $error("jsn_stats: event stream out of range");

  a_decrease_path :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decrease_valid_i |-> int'(decrease_path_i) < Paths)
  else $error("jsn_stats: decrease path %0d out of range", decrease_path_i);

  a_one_spill :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_spill))
  else $error("jsn_stats: two counts spilled in one cycle");

  a_spill_taken :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid_q |-> spill_ready)
  else $error("jsn_stats: spilled count held back by a read");

  for (genvar port = 0; port < Ports; port++) begin : g_end_checks
    a_end_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     end_counted[port] |-> int'(end_stream[port]) < Streams &&
                                         int'(end_path[port]) < Paths)
    else
      $error(
          "jsn_stats: port %0d frame of stream %0d path %0d out of range",
          port,
          end_stream[port],
          end_path[port]
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
