// ==========================================================================
// tb_dram_rd.sv : unit testbench of the DRAM read engine
// ==========================================================================

module tb_dram_rd;
  import jsn_pkg::*;

  localparam jsn_cfg_t Cfg = JsnCfgFull;
  localparam int Ports = Cfg.num_ports;
  localparam int Ids = 1 << AxiIdW;
  localparam int Tags = 1 << ReadTagW;
  localparam int Regions = 32;
  localparam longint unsigned RegionBase = 64'hA5_4000_0000;
  localparam longint unsigned RegionBytes = 16384;
  localparam int PageBeats = BurstBoundary / BeatBytes;
  localparam longint unsigned BeatBytesLong = 64;
  localparam longint unsigned PageBeatsLong = 16;
  localparam longint LatencyBound = 90;  // 64 cycles plus the read latency
  localparam int RetxLeadWords = 32;
  localparam int EgressBytes = EgressDataW / 8;
  localparam int Latency400ns = 26;
  localparam int ReleaseSlack = 4;
  localparam longint WatchdogCycles = 3000000;
  localparam int NeedBytesPerCycle = 39;
  // Parity frames carry addresses here, where no slot lies
  localparam longint unsigned ParityTrapBase = RegionBase + 64'h10_0000;
  localparam int unsigned ParityTrapBeats = 4096;
  // The shortest parity frame (74 header bytes and 16 of metadata parity)
  // keeps the framer busy for three 32-byte beats
  localparam int ParityWireBeats = 3;

  // ========================================================================
  // Reference frame and burst records
  // ========================================================================

  class frame_c;
    int unsigned            serial;
    int unsigned            port;
    bit                     retx;
    frame_req_t             req;
    int unsigned            region;
    longint unsigned        slot;
    int unsigned            length;
    bit              [63:0] sample_time;
    bit              [15:0] csum;
    bit              [31:0] packet_number;
    byte unsigned           payload            [];
    longint unsigned        burst_addr         [$ ];
    int unsigned            burst_beats        [$ ];
    int unsigned            error_beats        [$ ];
    int unsigned            bursts_issued;
    int unsigned            bursts_outstanding;
    bit                     desc_returned;
    longint                 desc_cycle;
    int unsigned            segment_beats;
    int unsigned            payload_beats;
    int unsigned            next_beat;
    bit                     desc_failed;
    bit                     error_returned;
    longint                 error_cycle;
    bit                     issued;
    bit                     fd_seen;
    bit                     desc_seen;
    bit                     done_seen;
    bit                     beats_done;
    bit                     aborted;
    bit                     bad_length;
    int unsigned            beat_index;
    longint                 request_cycle;
    longint                 first_valid_cycle;
    longint                 first_beat_cycle;
    longint                 last_beat_cycle;
    longint                 complete_cycle;
    longint                 fd_valid_cycle;
    longint                 first_ar_cycle;
    longint                 payload_back_cycle;
    longint                 lead_back_cycle;
    bit                     probe;
    bit                     parity;
  endclass

  class burst_c;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint          ready_cycle;
    frame_c          owner;
    bit              stale;
  endclass

  // ========================================================================
  // DUT
  // ========================================================================

  logic                     clk;
  logic                     rst_n;
  logic     [SegUnitsW-1:0] seg_bound       [Cfg.num_streams];
  logic                     read_req_valid;
  frame_req_t               read_req;
  logic                     ar_valid;
  logic                     ar_ready;
  axi_addr_t                ar;
  logic                     r_valid;
  logic                     r_ready;
  axi_rdata_t               r;
  logic                     read_done_valid;
  read_done_t               read_done;
  logic                     desc_valid;
  desc_info_t               desc_info;
  logic         [Ports-1:0] data_fd_valid;
  logic         [Ports-1:0] data_fd_ready;
  frame_desc_t              data_fd         [Ports];
  logic         [Ports-1:0] data_beat_valid;
  logic         [Ports-1:0] data_beat_ready;
  egress_beat_t             data_beat       [Ports];
  logic         [Ports-1:0] retx_fd_valid;
  logic         [Ports-1:0] retx_fd_ready;
  frame_desc_t              retx_fd         [Ports];
  logic         [Ports-1:0] retx_beat_valid;
  logic         [Ports-1:0] retx_beat_ready;
  egress_beat_t             retx_beat       [Ports];
  count_pulse_t             count;
  logic                     dut_active;
  logic                     dut_clk;

  // The unit runs on a clock gated by its own activity. TB_UNGATED gives
  // it the free clock.
`ifdef TB_UNGATED
  assign dut_clk = clk;
`else
  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (dut_active),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );
`endif

  jsn_dram_rd #(
      .Cfg(Cfg)
  ) dut (
      .clk              (dut_clk),
      .rst_n            (rst_n),
      .seg_bound_i      (seg_bound),
      .read_req_valid_i (read_req_valid),
      .read_req_i       (read_req),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r),
      .read_done_valid_o(read_done_valid),
      .read_done_o      (read_done),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc_info),
      .data_fd_valid_o  (data_fd_valid),
      .data_fd_ready_i  (data_fd_ready),
      .data_fd_o        (data_fd),
      .data_beat_valid_o(data_beat_valid),
      .data_beat_ready_i(data_beat_ready),
      .data_beat_o      (data_beat),
      .retx_fd_valid_o  (retx_fd_valid),
      .retx_fd_ready_i  (retx_fd_ready),
      .retx_fd_o        (retx_fd),
      .retx_beat_valid_o(retx_beat_valid),
      .retx_beat_ready_i(retx_beat_ready),
      .retx_beat_o      (retx_beat),
      .count_o          (count),
      .active_o         (dut_active)
  );

  // A second instance on the free clock takes the same inputs. Gating must
  // not be seen at the ports, so every output must match it in every cycle.
  logic                     twin_ar_valid;
  axi_addr_t                twin_ar;
  logic                     twin_r_ready;
  logic                     twin_read_done_valid;
  read_done_t               twin_read_done;
  logic                     twin_desc_valid;
  desc_info_t               twin_desc_info;
  logic         [Ports-1:0] twin_data_fd_valid;
  frame_desc_t              twin_data_fd         [Ports];
  logic         [Ports-1:0] twin_data_beat_valid;
  egress_beat_t             twin_data_beat       [Ports];
  logic         [Ports-1:0] twin_retx_fd_valid;
  frame_desc_t              twin_retx_fd         [Ports];
  logic         [Ports-1:0] twin_retx_beat_valid;
  egress_beat_t             twin_retx_beat       [Ports];
  count_pulse_t             twin_count;
  logic                     twin_active;

  jsn_dram_rd #(
      .Cfg(Cfg)
  ) twin (
      .clk              (clk),
      .rst_n            (rst_n),
      .seg_bound_i      (seg_bound),
      .read_req_valid_i (read_req_valid),
      .read_req_i       (read_req),
      .ar_valid_o       (twin_ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (twin_ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (twin_r_ready),
      .r_i              (r),
      .read_done_valid_o(twin_read_done_valid),
      .read_done_o      (twin_read_done),
      .desc_valid_o     (twin_desc_valid),
      .desc_o           (twin_desc_info),
      .data_fd_valid_o  (twin_data_fd_valid),
      .data_fd_ready_i  (data_fd_ready),
      .data_fd_o        (twin_data_fd),
      .data_beat_valid_o(twin_data_beat_valid),
      .data_beat_ready_i(data_beat_ready),
      .data_beat_o      (twin_data_beat),
      .retx_fd_valid_o  (twin_retx_fd_valid),
      .retx_fd_ready_i  (retx_fd_ready),
      .retx_fd_o        (twin_retx_fd),
      .retx_beat_valid_o(twin_retx_beat_valid),
      .retx_beat_ready_i(retx_beat_ready),
      .retx_beat_o      (twin_retx_beat),
      .count_o          (twin_count),
      .active_o         (twin_active)
  );

  function automatic bit twin_matches();
    bit same;
    same = (ar_valid === twin_ar_valid) && (r_ready === twin_r_ready) &&
        (read_done_valid === twin_read_done_valid) && (desc_valid === twin_desc_valid) &&
        (data_fd_valid === twin_data_fd_valid) && (data_beat_valid === twin_data_beat_valid) &&
        (retx_fd_valid === twin_retx_fd_valid) && (retx_beat_valid === twin_retx_beat_valid) &&
        (count === twin_count) && (dut_active === twin_active);
    if (same && ar_valid) same = ar === twin_ar;
    if (same && read_done_valid) same = read_done === twin_read_done;
    if (same && desc_valid) same = desc_info === twin_desc_info;
    for (int port = 0; port < Ports; port++) begin
      if (same && data_fd_valid[port]) same = data_fd[port] === twin_data_fd[port];
      if (same && data_beat_valid[port]) same = data_beat[port] === twin_data_beat[port];
      if (same && retx_fd_valid[port]) same = retx_fd[port] === twin_retx_fd[port];
      if (same && retx_beat_valid[port]) same = retx_beat[port] === twin_retx_beat[port];
    end
    return same;
  endfunction

  // Payload RAM enables of every egress buffer
  logic [2*Ports-1:0] ram_enable;

  for (genvar port = 0; port < Ports; port++) begin : g_ram_enable
    assign ram_enable[2*port] = dut.g_port[port].u_data.payload_write
        || dut.g_port[port].u_data.read_word;
    assign ram_enable[2*port+1] = dut.g_port[port].u_retx.payload_write
        || dut.g_port[port].u_retx.read_word;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ========================================================================
  // Test state
  // ========================================================================

  // Knobs
  int                         latency_min;
  int                         latency_max;
  bit                         reorder;
  bit                         interleave;
  bit                         newest;
  int                         ar_ready_percent;
  int                         fd_ready_percent;
  int                         beat_ready_percent;
  bit                         sequential_framer;
  bit                         data_blocked         [          Ports];
  int                         stray_percent;
  int                         data_cap;
  int                         retx_cap;
  bit                         refill               [          Ports];
  bit                         wire_framer;
  bit                         wire_active          [          Ports];
  int                         wire_kind            [          Ports];
  longint                     wire_need            [          Ports];
  frame_c                     wire_frame           [          Ports];
  frame_c                     taken_fd             [          Ports]  [2];
  longint                     wire_free            [          Ports];
  int                         r_gap_period;
  int                         r_gap_phase;
  int                         gaps_seen;
  longint                     wire_beats           [          Ports];
  int unsigned                last_started         [          Ports];
  frame_c                     data_started         [          Ports];

  // Memory image
  bit          [AxiDataW-1:0] memory               [longint unsigned];
  bit                         error_map            [longint unsigned];
  frame_c                     owner                [longint unsigned];
  int unsigned                segment_units        [Cfg.num_streams];

  // Frames
  frame_c                     request_queue        [              $];
  frame_c                     live                 [              $];
  frame_c                     expect_fd            [          Ports]  [2] [$];
  frame_c                     expect_beats         [          Ports]  [2] [$];
  frame_c                     expect_desc          [          Ports]  [2] [$];
  frame_c                     by_tag               [           Tags];
  frame_c                     in_progress          [          Ports]  [2];
  int                         in_dut               [          Ports]  [2];
  frame_c                     entry_order          [          Ports]  [2] [$];
  longint                     last_release         [          Ports]  [2];
  longint                     release_cycle        [              $];
  int                         release_port         [              $];
  int                         release_kind         [              $];
  bit                         region_busy          [        Regions];
  int unsigned                serial;
  bit                         bad_length_next;
  int unsigned                bad_length_value;

  // Slave
  burst_c                     pending              [              $];
  burst_c                     current;
  bit                         current_stray;
  bit                         id_outstanding       [            Ids];
  longint                     last_data_ar_cycle;
  int                         last_data_ar_beats;
  // Beats asked of the read channel and not yet returned at 9 beats in 10
  // cycles, in tenths of a beat
  int                         channel_backlog;
  longint                     ar_valid_since;

  // Configuration writes
  cfg_write_t                 cfg_queue            [              $];

  // Reset
  int                         reset_cycles;
  frame_c                     reset_request;
  bit                         in_reset;

  // Counts and results
  longint                     cycle;
  int                         errors;
  int                         messages;
  int                         stray_sent;
  int                         stray_counted;
  int                         read_errors_expected;
  int                         read_errors_counted;
  int                         tests_passed;
  int                         tests_failed;
  longint                     payload_bytes;
  longint                     data_ar_after_retx;
  int                         frames_checked;
  int                         frames_aborted;
  int                         desc_failures;
  int                         stale_errors;
  int                         ignored_errors;
  int                         reordered_beats;
  int                         short_first_bursts;
  frame_c                     watch_retx;
  int                         reads_requested;
  int                         dones_seen;
  int                         infos_seen;
  int                         parity_frames;
  bit                         reset_in_test;
  longint                     gate_cycles;
  longint                     gate_open_cycles;

  function automatic void fail(string text);
    errors++;
    if (messages < 40) $display("[%0d] ERROR %s", cycle, text);
    messages++;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned min2(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // ========================================================================
  // Reference: slot image and bursts
  // ========================================================================

  function automatic int take_region();
    for (int region = 0; region < Regions; region++) begin
      if (!region_busy[region]) begin
        region_busy[region] = 1'b1;
        return region;
      end
    end
    return -1;
  endfunction

  function automatic frame_req_t random_request();
    bit [$bits(frame_req_t)-1:0] bits;
    for (int index = 0; index < $bits(frame_req_t); index += 32) begin
      bits[index+:32] = $urandom;
    end
    return frame_req_t'(bits);
  endfunction

  // Beats of a burst from slot beat start towards end, cut at 16 and at 1 KB
  function automatic int unsigned burst_span(longint unsigned slot, int unsigned start,
                                             int unsigned stop);
    int unsigned span;
    if (start >= stop) return 0;
    span = min2(MaxBurstBeats, stop - start);
    return min2(span, PageBeats - int'((slot / BeatBytesLong + longint'(start)) % PageBeatsLong));
  endfunction

  // First burst: the descriptor and up to one segment, cut at 1 KB. The
  // rest of the payload follows in bursts of up to 16 beats cut at 1 KB.
  // A retransmission reads up to one segment before its descriptor returns,
  // so its later bursts are checked as they come (check_retx_burst).
  function automatic frame_c make_frame(int unsigned port, bit retx, int unsigned stream,
                                        int unsigned length, int offset_beats,
                                        int unsigned error_beats[$]);
    frame_c                         f;
    int                             region;
    int unsigned                    first;
    int unsigned                    payload_beats;
    int unsigned                    beat;
    int unsigned                    span;
    longint unsigned                slot_beat;
    bit              [AxiDataW-1:0] word;
    descriptor_t                    descriptor;

    f      = new();
    region = take_region();
    if (region < 0) begin
      fail("testbench ran out of slot regions");
      region = 0;
    end
    serial++;
    f.serial = serial;
    f.port   = port;
    f.retx   = retx;
    f.region = region;
    if (offset_beats < 0) offset_beats = int'(random_range(0, 2 * PageBeats - 1));
    f.slot = RegionBase + longint'(region) * RegionBytes + longint'(offset_beats) * BeatBytes;
    f.length = length;
    f.sample_time = {$urandom, $urandom};
    f.csum = 16'($urandom);
    f.packet_number = $urandom;
    f.payload = new[length];
    for (int index = 0; index < int'(length); index++) f.payload[index] = 8'($urandom);

    f.req         = random_request();
    f.req.port    = PortW'(port);
    f.req.kind    = retx ? KindRetx : KindData;
    f.req.stream  = StreamW'(stream);
    f.req.addr    = AxiAddrW'(f.slot);

    payload_beats = (length + BeatBytes - 1) / BeatBytes;
    slot_beat     = f.slot / BeatBytesLong;
    first         = min2(MaxBurstBeats, 1 + segment_units[stream]);
    first         = min2(first, PageBeats - int'(slot_beat % PageBeatsLong));
    f.burst_addr.push_back(f.slot);
    f.burst_beats.push_back(first);
    f.segment_beats = min2(segment_units[stream], MaxPayload / BeatBytes);
    f.payload_beats = payload_beats;
    beat = first;
    while (beat <= payload_beats) begin
      span = min2(MaxBurstBeats, payload_beats - beat + 1);
      span = min2(span, PageBeats - int'((slot_beat + longint'(beat)) % PageBeatsLong));
      f.burst_addr.push_back(f.slot + longint'(beat) * BeatBytes);
      f.burst_beats.push_back(span);
      beat += span;
    end

    // Descriptor, payload and the stale beats after it
    descriptor               = '0;
    descriptor.sample_time   = f.sample_time;
    descriptor.length        = bad_length_next ? 16'(bad_length_value) : 16'(length);
    f.bad_length             = bad_length_next;
    bad_length_next          = 1'b0;
    descriptor.csum          = f.csum;
    descriptor.packet_number = f.packet_number;
    descriptor.stream        = 8'(stream);
    memory[slot_beat]        = AxiDataW'(descriptor);
    owner[slot_beat]         = f;
    span                     = MaxBurstBeats + payload_beats;
    if (span < f.segment_beats + 2) span = f.segment_beats + 2;
    for (longint unsigned index = 1; index < longint'(span); index++) begin
      for (int lane = 0; lane < BeatBytes; lane++) begin
        int unsigned position;
        position = int'(index - 1) * BeatBytes + lane;
        word[8*lane+:8] = (position < length) ? f.payload[position] : 8'($urandom);
      end
      memory[slot_beat+index] = word;
      if (index <= longint'(payload_beats) || index < longint'(first)
          || (retx && index <= longint'(f.segment_beats)))
        owner[slot_beat+index] = f;
    end

    foreach (error_beats[index]) begin
      error_map[slot_beat+longint'(error_beats[index])] = 1'b1;
      f.error_beats.push_back(error_beats[index]);
    end

    f.first_valid_cycle = -1;
    f.first_beat_cycle  = -1;
    f.fd_valid_cycle    = -1;
    f.first_ar_cycle    = -1;
    f.payload_back_cycle = -1;
    f.lead_back_cycle    = -1;
    return f;
  endfunction

  // A probe reads nothing: only its frame descriptor is expected
  function automatic frame_c make_probe(int unsigned port);
    frame_c f;
    f = new();
    serial++;
    f.serial            = serial;
    f.port              = port;
    f.retx              = 1'b1;
    f.probe             = 1'b1;
    f.req               = random_request();
    f.req.port          = PortW'(port);
    f.req.kind          = KindProbe;
    f.length            = 0;
    f.payload           = new[0];
    f.beats_done        = 1'b1;
    f.done_seen         = 1'b1;
    f.desc_seen         = 1'b1;
    f.first_valid_cycle = -1;
    f.first_beat_cycle  = -1;
    f.fd_valid_cycle    = -1;
    f.first_ar_cycle    = -1;
    return f;
  endfunction

  // A parity frame reads nothing either. It is expected in order among the
  // data frames of its port.
  function automatic frame_c make_parity(int unsigned port);
    frame_c      f;
    int unsigned beat;
    beat = $urandom % ParityTrapBeats;
    f    = new();
    serial++;
    f.serial            = serial;
    f.port              = port;
    f.retx              = 1'b0;
    f.parity            = 1'b1;
    f.req               = random_request();
    f.req.port          = PortW'(port);
    f.req.kind          = KindParity;
    f.req.addr          = AxiAddrW'(ParityTrapBase + BeatBytesLong * longint'(beat));
    f.length            = 0;
    f.payload           = new[0];
    f.beats_done        = 1'b1;
    f.done_seen         = 1'b1;
    f.desc_seen         = 1'b1;
    f.first_valid_cycle = -1;
    f.first_beat_cycle  = -1;
    f.fd_valid_cycle    = -1;
    f.first_ar_cycle    = -1;
    parity_frames++;
    return f;
  endfunction

  function automatic bit reads_nothing(frame_c f);
    return f.probe || f.parity;
  endfunction

  function automatic void retire_frame(frame_c f);
    longint unsigned slot_beat;
    int unsigned     span;
    if (reads_nothing(f)) return;
    slot_beat = f.slot / BeatBytesLong;
    span = MaxBurstBeats * (1 + f.burst_beats.size());
    for (longint unsigned index = 0; index < longint'(span); index++) begin
      if (owner.exists(slot_beat + index) && owner[slot_beat+index] == f)
        owner.delete(slot_beat + index);
    end
    foreach (f.error_beats[index]) error_map.delete(slot_beat + longint'(f.error_beats[index]));
    region_busy[f.region] = 1'b0;
  endfunction

  function automatic int unsigned payload_beats_of(frame_c f);
    return (f.length + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic int egress_beats(frame_c f);
    return (int'(f.length) + EgressBytes - 1) / EgressBytes;
  endfunction

  // ========================================================================
  // Checks on the outputs
  // ========================================================================

  function automatic void check_fd(int port, int kind, frame_desc_t fd);
    frame_c f;
    if (expect_fd[port][kind].size() == 0) begin
      fail($sformatf("port %0d kind %0d: frame descriptor with no frame expected", port, kind));
      return;
    end
    f = expect_fd[port][kind].pop_front();
    f.fd_seen = 1'b1;
    if (f.fd_valid_cycle < 0) f.fd_valid_cycle = cycle;
    if (fd.frame != f.req)
      fail($sformatf("frame %0d: request fields differ in the descriptor", f.serial));
    if (f.desc_failed) begin
      if (fd.length != '0)
        fail($sformatf("frame %0d: failed descriptor with length %0d", f.serial, fd.length));
    end else begin
      if (fd.length != LenW'(f.length))
        fail($sformatf("frame %0d: length %0d, expected %0d", f.serial, fd.length, f.length));
      if (fd.sample_time != f.sample_time)
        fail($sformatf("frame %0d: sample time differs", f.serial));
      if (fd.csum != f.csum) fail($sformatf("frame %0d: checksum partial differs", f.serial));
      if (fd.packet_number != f.packet_number)
        fail($sformatf("frame %0d: packet number differs", f.serial));
    end
    if (sequential_framer && !reads_nothing(f)) in_progress[port][kind] = f;
    if (kind == 0 && !reads_nothing(f)) data_started[port] = f;
    taken_fd[port][kind] = f;
  endfunction

  function automatic void check_beat(int port, int kind, egress_beat_t beat);
    frame_c f;
    int     total;
    int     bytes;
    if (expect_beats[port][kind].size() == 0) begin
      fail($sformatf("port %0d kind %0d: egress beat with no frame expected", port, kind));
      return;
    end
    f = expect_beats[port][kind][0];
    if (f.first_beat_cycle < 0) f.first_beat_cycle = cycle;
    total = egress_beats(f);
    if (beat.aborted) begin
      if (!beat.last) fail($sformatf("frame %0d: aborted beat without last", f.serial));
      if (!f.error_returned) fail($sformatf("frame %0d: aborted with no read error", f.serial));
      f.aborted = 1'b1;
    end else begin
      if (f.desc_failed)
        fail($sformatf("frame %0d: data beat after a failed descriptor", f.serial));
      if (int'(f.beat_index) >= total) begin
        fail($sformatf("frame %0d: beat beyond the frame", f.serial));
      end else begin
        bytes = min2(EgressBytes, f.length - f.beat_index * EgressBytes);
        for (int lane = 0; lane < EgressBytes; lane++) begin
          if (beat.keep[lane] != (lane < bytes)) begin
            fail($sformatf("frame %0d beat %0d: keep %h", f.serial, f.beat_index, beat.keep));
            break;
          end
        end
        for (int lane = 0; lane < bytes; lane++) begin
          if (beat.data[8*lane+:8] != f.payload[f.beat_index*EgressBytes+lane]) begin
            fail($sformatf(
                 "frame %0d beat %0d: data differs at byte %0d", f.serial, f.beat_index, lane));
            break;
          end
        end
        if (beat.last != (int'(f.beat_index) == total - 1)) begin
          fail($sformatf(
               "frame %0d beat %0d of %0d: last is %0d", f.serial, f.beat_index, total, beat.last));
        end
        payload_bytes += longint'(bytes);
      end
      f.beat_index++;
      if (beat.last && f.error_returned)
        fail($sformatf("frame %0d: completed despite a read error", f.serial));
    end
    if (beat.last) begin
      frames_checked++;
      if (beat.aborted) frames_aborted++;
      void'(expect_beats[port][kind].pop_front());
      f.beats_done      = 1'b1;
      f.last_beat_cycle = cycle;
      if (sequential_framer) in_progress[port][kind] = null;
    end
  endfunction

  function automatic void check_desc(desc_info_t info);
    frame_c f;
    int     kind;
    infos_seen++;
    if (info.kind == KindParity) begin
      fail($sformatf("descriptor information for a parity frame, stream %0d", info.stream));
      return;
    end
    kind = (info.kind == KindRetx) ? 1 : 0;
    if (int'(info.port) >= Ports || expect_desc[info.port][kind].size() == 0) begin
      fail($sformatf("descriptor info for port %0d kind %0d with no frame expected", info.port, kind
           ));
      return;
    end
    // Frames fetched ahead return their descriptors in any order, so the
    // information is matched to the oldest returned frame of its stream
    f = null;
    foreach (expect_desc[info.port][kind][index]) begin
      frame_c candidate;
      candidate = expect_desc[info.port][kind][index];
      if (candidate.desc_returned && candidate.req.stream == info.stream &&
          candidate.req.path == info.path) begin
        f = candidate;
        expect_desc[info.port][kind].delete(index);
        break;
      end
    end
    if (f == null) begin
      fail($sformatf(
           "descriptor info for stream %0d path %0d matches no returned descriptor",
           info.stream,
           info.path
           ));
      return;
    end
    f.desc_seen = 1'b1;
    if (info.stream != f.req.stream || info.path != f.req.path || info.kind != f.req.kind) begin
      fail($sformatf("frame %0d: descriptor info fields differ", f.serial));
    end
    if (info.length != (f.desc_failed ? LenW'(0) : LenW'(f.length))) begin
      fail($sformatf("frame %0d: descriptor info length %0d", f.serial, info.length));
    end
  endfunction

  function automatic void check_done(read_done_t done);
    frame_c f;
    dones_seen++;
    f = by_tag[done.read_tag];
    if (f == null) begin
      fail($sformatf("read done for tag %0d with no read", done.read_tag));
      return;
    end
    by_tag[done.read_tag] = null;
    f.done_seen = 1'b1;
    if (f.bursts_outstanding != 0)
      fail($sformatf(
           "frame %0d: read done with %0d bursts outstanding", f.serial, f.bursts_outstanding));
    if (done.error != f.error_returned)
      fail($sformatf("frame %0d: read done error %0d", f.serial, done.error));
    if (f.retx && !f.error_returned && f.next_beat < f.payload_beats + 1) begin
      fail($sformatf(
           "frame %0d: read done after %0d of %0d beats", f.serial, f.next_beat, f.payload_beats + 1));
    end
    if (!f.retx && !f.error_returned && f.bursts_issued != f.burst_addr.size()) begin
      fail($sformatf(
           "frame %0d: read done after %0d of %0d bursts",
           f.serial,
           f.bursts_issued,
           f.burst_addr.size()
           ));
    end
  endfunction

  // ========================================================================
  // Slave
  // ========================================================================

  // A burst of a retransmission may be cut short while another frame is the
  // lead, to no fewer than CutBeats beats
  localparam int unsigned CutBeats = 8;

  function automatic bit retx_span_ok(int unsigned beats, int unsigned span);
    return (beats == span) || ((beats < span) && (beats >= CutBeats));
  endfunction

  // A later burst of a retransmission continues from the last one. Up to one
  // segment can be asked for before the descriptor has reached the engine,
  // and only the payload after that.
  function automatic void check_retx_burst(frame_c f, axi_addr_t request);
    int unsigned beats;
    int unsigned planned;
    int unsigned needed;
    bit          plan_open;
    beats     = int'(request.len) + 1;
    planned   = burst_span(f.slot, f.next_beat, f.segment_beats + 1);
    needed    = burst_span(f.slot, f.next_beat, f.payload_beats + 1);
    plan_open = !f.desc_returned || ar_valid_since <= f.desc_cycle + 3;
    if (longint'(request.addr) != longint'(f.slot) + longint'(f.next_beat) * BeatBytes) begin
      fail($sformatf(
           "frame %0d: burst at %h, expected beat %0d of its slot", f.serial, request.addr, f.next_beat));
    end else if (!((plan_open && retx_span_ok(beats, planned))
                   || (f.desc_returned && retx_span_ok(beats, needed)))) begin
      fail($sformatf(
           "frame %0d: burst of %0d beats at beat %0d, planned %0d, payload %0d, descriptor %s",
           f.serial,
           beats,
           f.next_beat,
           planned,
           needed,
           f.desc_returned ? "returned" : "outstanding"
           ));
    end
  endfunction

  function automatic void accept_ar(axi_addr_t request);
    longint unsigned beat;
    frame_c          f;
    burst_c          b;
    int unsigned     index;
    beat = longint'(request.addr) / BeatBytesLong;
    if (request.addr[5:0] != '0) fail($sformatf("AR %h not beat aligned", request.addr));
    if (request.len > 8'd15) fail($sformatf("AR %h with len %0d", request.addr, request.len));
    if (int'(beat % PageBeatsLong) + int'(request.len) >= PageBeats)
      fail($sformatf("AR %h len %0d crosses 1 KB", request.addr, request.len));
    if (id_outstanding[request.id])
      fail($sformatf("AR on ID %0d with a burst outstanding", request.id));
    if (beat >= ParityTrapBase / BeatBytesLong &&
        beat < ParityTrapBase / BeatBytesLong + longint'(ParityTrapBeats)) begin
      fail($sformatf("AR %h at the address of a parity frame", request.addr));
      return;
    end

    // Stale bursts from before a reset stop at the reuse of their ID
    for (int position = pending.size() - 1; position >= 0; position--) begin
      if (pending[position].stale && pending[position].id == int'(request.id))
        pending.delete(position);
    end
    if (current != null && current.stale && current.id == int'(request.id)) current = null;

    if (!owner.exists(beat)) begin
      fail($sformatf("AR %h outside every live slot", request.addr));
      return;
    end
    f     = owner[beat];
    index = f.bursts_issued;
    if (f.retx && index > 0) begin
      check_retx_burst(f, request);
    end else if (f.retx && longint'(request.addr) == longint'(f.slot)
                 && retx_span_ok(int'(request.len) + 1, f.burst_beats[0])) begin
      // First burst, possibly cut
    end else if (index >= f.burst_addr.size()) begin
      fail($sformatf("frame %0d: burst %0d beyond the reference", f.serial, index));
    end else if (f.burst_addr[index] != longint'(request.addr) || f.burst_beats[index] != int'(request.len) + 1) begin
      fail($sformatf(
           "frame %0d burst %0d: %h len %0d, expected %h beats %0d",
           f.serial,
           index,
           request.addr,
           request.len,
           f.burst_addr[index],
           f.burst_beats[index]
           ));
    end
    if (!f.retx && index > 0 && !f.desc_returned)
      fail($sformatf("frame %0d: burst before its descriptor returned", f.serial));
    f.next_beat += int'(request.len) + 1;
    if (index == 0 && f.burst_beats[0] < 3) short_first_bursts++;
    if (f.error_returned && ar_valid_since > f.error_cycle + 2) begin
      fail($sformatf("frame %0d: burst issued after its read error", f.serial));
    end
    if (!f.retx) begin
      if (last_data_ar_cycle >= 0 && cycle - last_data_ar_cycle < longint'(last_data_ar_beats)) begin
        fail($sformatf(
             "new-data burst %0d cycles after a %0d-beat burst",
             cycle - last_data_ar_cycle,
             last_data_ar_beats
             ));
      end
      if (channel_backlog > 9) begin
        fail($sformatf(
             "new-data burst with %0d tenths of a beat owed to the read channel", channel_backlog));
      end
      last_data_ar_cycle = cycle;
      last_data_ar_beats = int'(request.len) + 1;
      // The retransmission can be chosen from two cycles after its request
      // shows, so a new-data burst that appears on AR later has passed it
      if (watch_retx != null && watch_retx.issued && watch_retx.bursts_issued == 0
          && cycle >= watch_retx.request_cycle) begin
        data_ar_after_retx++;
        if (ar_valid_since >= watch_retx.request_cycle + 2) begin
          fail($sformatf(
               "new-data burst chosen %0d cycles after a retransmission request",
               ar_valid_since - watch_retx.request_cycle - 1
               ));
        end
      end
    end
    if (f.first_ar_cycle < 0) f.first_ar_cycle = cycle;
    f.bursts_issued++;
    f.bursts_outstanding++;

    b             = new();
    b.id          = int'(request.id);
    b.addr        = longint'(request.addr);
    b.beats       = int'(request.len) + 1;
    b.sent        = 0;
    b.ready_cycle = cycle + longint'(random_range(latency_min, latency_max));
    b.owner       = f;
    b.stale       = 1'b0;
    pending.push_back(b);
    id_outstanding[request.id] = 1'b1;
  endfunction

  function automatic void accept_r(axi_rdata_t beat);
    burst_c b;
    frame_c f;
    bit     beyond;
    longint slot_index;
    if (current_stray) begin
      stray_sent++;
      current_stray = 1'b0;
      return;
    end
    b = current;
    if (b == null) return;
    if (b.stale) begin
      stray_sent++;
    end else begin
      f = b.owner;
      slot_index = longint'(b.addr / BeatBytesLong) + longint'(b.sent)
          - longint'(f.slot / BeatBytesLong);
      beyond = slot_index > longint'(payload_beats_of(f));
      // A retransmission ignores an error beyond its payload once its
      // descriptor has returned
      if (beat.resp != AxiRespOkay && !f.error_returned && f.retx && beyond && f.desc_returned
          && !f.desc_failed) begin
        ignored_errors++;
      end else if (beat.resp != AxiRespOkay && !f.error_returned) begin
        f.error_returned = 1'b1;
        f.error_cycle    = cycle;
        read_errors_expected++;
        if (beyond) stale_errors++;
      end
      if (beat.resp == AxiRespOkay && slot_index == longint'(payload_beats_of(f)))
        f.payload_back_cycle = cycle;
      if (slot_index == longint'(RetxLeadWords)) f.lead_back_cycle = cycle;
      if (b.sent == 0 && b.addr == f.slot) begin
        f.desc_returned = 1'b1;
        f.desc_cycle    = cycle;
        if (beat.resp != AxiRespOkay) begin
          f.desc_failed = 1'b1;
          desc_failures++;
        end else if (f.bad_length) begin
          // A length of 0 or over 8,192 is handled as a failed descriptor read
          f.desc_failed    = 1'b1;
          f.error_returned = 1'b1;
          f.error_cycle    = cycle;
          read_errors_expected++;
          desc_failures++;
        end
      end
    end
    b.sent++;
    if (b.sent == b.beats) begin
      for (int index = 0; index < pending.size(); index++) begin
        if (pending[index] == b) begin
          pending.delete(index);
          break;
        end
      end
      if (!b.stale) begin
        id_outstanding[b.id] = 1'b0;
        b.owner.bursts_outstanding--;
      end
      current = null;
    end
  endfunction

  // Picks the next beat for the coming cycle
  function automatic void choose_r(output bit valid, output axi_rdata_t beat);
    burst_c          ready_list[$];
    int              free_ids  [$];
    longint unsigned address;
    valid = 1'b0;
    beat  = '0;
    if (in_reset) return;
    // One cycle in every r_gap_period carries no beat
    if (r_gap_period > 0 && (cycle % longint'(r_gap_period)) == longint'(r_gap_phase)) begin
      current = interleave ? null : current;
      return;
    end

    if (stray_percent > 0 && chance(stray_percent)) begin
      for (int id = 0; id < Ids; id++)
      if (!id_outstanding[id] && !(ar_valid && int'(ar.id) == id)) free_ids.push_back(id);
      if (free_ids.size() > 0) begin
        beat.id       = AxiIdW'(free_ids[$urandom%free_ids.size()]);
        beat.data     = {16{$urandom}};
        beat.resp     = chance(50) ? AxiRespOkay : AxiRespSlvErr;
        beat.last     = chance(50);
        valid         = 1'b1;
        current_stray = 1'b1;
        return;
      end
    end

    if (current == null || interleave) begin
      foreach (pending[index])
      if (pending[index].ready_cycle <= cycle + 1) ready_list.push_back(pending[index]);
      if (ready_list.size() == 0) begin
        current = null;
        return;
      end
      if (newest) begin
        current = ready_list[0];
        foreach (ready_list[index])
        if (ready_list[index].ready_cycle >= current.ready_cycle) current = ready_list[index];
      end else if (reorder) begin
        current = ready_list[$urandom%ready_list.size()];
      end else begin
        current = ready_list[0];
      end
      if (current != ready_list[0]) reordered_beats++;
    end

    address   = current.addr / BeatBytesLong + longint'(current.sent);
    beat.id   = AxiIdW'(current.id);
    beat.data = memory.exists(address) ? memory[address] : {16{$urandom}};
    beat.resp = (!current.stale && error_map.exists(address)) ? AxiRespSlvErr : AxiRespOkay;
    beat.last = (current.sent + 1 == current.beats);
    valid     = 1'b1;
  endfunction

  // ========================================================================
  // Frame completion and reset
  // ========================================================================

  function automatic bit completed(frame_c f);
    return f.fd_seen && f.beats_done && f.done_seen && f.desc_seen;
  endfunction

  // Entries are freed in request order and at most one per cycle, so a
  // probe or parity frame whose descriptor was taken early waits for the
  // frames ahead of it
  function automatic void retire_completed();
    for (int index = live.size() - 1; index >= 0; index--) begin
      frame_c f;
      f = live[index];
      if (completed(f)) begin
        f.complete_cycle = cycle;
        retire_frame(f);
        live.delete(index);
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int kind = 0; kind < 2; kind++) begin
        while (entry_order[port][kind].size() > 0 && completed(entry_order[port][kind][0])) begin
          longint free_at;
          void'(entry_order[port][kind].pop_front());
          free_at = cycle + longint'(ReleaseSlack);
          if (free_at <= last_release[port][kind]) free_at = last_release[port][kind] + 1;
          last_release[port][kind] = free_at;
          release_cycle.push_back(free_at);
          release_port.push_back(port);
          release_kind.push_back(kind);
        end
      end
    end
    for (int index = release_cycle.size() - 1; index >= 0; index--) begin
      if (release_cycle[index] <= cycle) begin
        in_dut[release_port[index]][release_kind[index]]--;
        release_cycle.delete(index);
        release_port.delete(index);
        release_kind.delete(index);
      end
    end
  endfunction

  // The engine forgets every frame at reset. Bursts still in the memory
  // model are returned afterwards as stray beats while their ID is idle.
  function automatic void flush_for_reset();
    reset_in_test = 1'b1;
    foreach (live[index]) retire_frame(live[index]);
    live.delete();
    request_queue.delete();
    for (int port = 0; port < Ports; port++) begin
      for (int kind = 0; kind < 2; kind++) begin
        expect_fd[port][kind].delete();
        expect_beats[port][kind].delete();
        expect_desc[port][kind].delete();
        in_progress[port][kind] = null;
        in_dut[port][kind]      = 0;
        entry_order[port][kind].delete();
      end
      data_started[port] = null;
    end
    release_cycle.delete();
    release_port.delete();
    release_kind.delete();
    for (int tag = 0; tag < Tags; tag++) by_tag[tag] = null;
    for (int id = 0; id < Ids; id++) id_outstanding[id] = 1'b0;
    foreach (pending[index]) pending[index].stale = 1'b1;
    for (int stream = 0; stream < Cfg.num_streams; stream++) segment_units[stream] = 128;
    last_data_ar_cycle = -1;
    channel_backlog    = 0;
    ar_valid_since     = -1;
  endfunction

  function automatic bit can_issue(frame_c f);
    int kind;
    kind = f.retx ? 1 : 0;
    if (in_dut[f.port][kind] >= (f.retx ? retx_cap : data_cap)) return 1'b0;
    for (int tag = 0; tag < Tags; tag++) if (by_tag[tag] == null) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void issue(frame_c f);
    int kind;
    kind = f.retx ? 1 : 0;
    for (int tag = 0; tag < Tags && !reads_nothing(f); tag++) begin
      if (by_tag[tag] == null) begin
        by_tag[tag]    = f;
        f.req.read_tag = ReadTagW'(tag);
        break;
      end
    end
    f.issued        = 1'b1;
    f.request_cycle = cycle + 1;
    in_dut[f.port][kind]++;
    entry_order[f.port][kind].push_back(f);
    expect_fd[f.port][kind].push_back(f);
    if (!reads_nothing(f)) begin
      reads_requested++;
      expect_beats[f.port][kind].push_back(f);
      expect_desc[f.port][kind].push_back(f);
    end
    live.push_back(f);
  endfunction

  // Framer model of the wire: one frame at a time per port, retransmissions
  // first. As in the framer, a frame starts at the earliest in the cycle
  // after the last beat of the one before, its descriptor is taken in the
  // cycle after its start and its payload is taken every cycle from the
  // cycle after that. A payload beat missing inside a frame is an underrun.
  // A parity frame comes from the framer's own context. It holds the port
  // for at least three beats, and the model takes exactly three.
  function automatic void wire_monitor(int port);
    bit fd_fire[2];
    fd_fire[0] = data_fd_valid[port] && data_fd_ready[port];
    fd_fire[1] = retx_fd_valid[port] && retx_fd_ready[port];
    if (wire_active[port]) begin
      bit valid;
      bit last;
      valid = (wire_kind[port] == 1) ? retx_beat_valid[port] : data_beat_valid[port];
      last  = (wire_kind[port] == 1) ? retx_beat[port].last : data_beat[port].last;
      if (cycle >= wire_need[port] && !valid) begin
        gaps_seen++;
        fail($sformatf("port %0d frame %0d: payload beat missing inside the frame", port,
                       wire_frame[port].serial));
      end
      if (valid) wire_beats[port]++;
      if (valid && last) begin
        wire_active[port] = 1'b0;
        wire_free[port]   = cycle + 2;
      end
    end
    for (int kind = 0; kind < 2; kind++) begin
      if (fd_fire[kind] && taken_fd[port][kind] != null) begin
        frame_c f;
        f = taken_fd[port][kind];
        if (!reads_nothing(f)) begin
          wire_active[port] = 1'b1;
          wire_kind[port]   = kind;
          wire_need[port]   = cycle + 1;
          wire_frame[port]  = f;
        end else if (f.parity) begin
          wire_free[port] = cycle + longint'(ParityWireBeats) + 2;
        end
      end
    end
  endfunction

  // Activity, sampled on the free clock so that a closed gate is seen
  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      gate_cycles++;
      if (dut_active) gate_open_cycles++;
      if ((read_req_valid || r_valid) && !dut_active) begin
        fail("input valid while the unit is inactive");
      end
      if ((ram_enable != '0) && !dut_active) fail("payload RAM enabled while inactive");
      if (!twin_matches()) fail("outputs differ from the instance on the free clock");
    end
  end

  // Cycle watchdog for the whole run
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog: run passed %0d cycles", WatchdogCycles);
      $fatal(1, "tb_dram_rd: cycle watchdog");
    end
  end

  // ========================================================================
  // Bus-functional models
  // ========================================================================

  always @(posedge clk) begin : bfm
    bit         next_r_valid;
    axi_rdata_t next_r;
    bit         issue_now;
    frame_c     next_request;

    if (!in_reset) begin
      // Monitors of the cycle that just ended
      if (ar_valid && (ar_valid_since < 0)) ar_valid_since = cycle;
      if (r_valid && r_ready) accept_r(r);
      if (ar_valid && ar_ready) accept_ar(ar);
      channel_backlog = (channel_backlog > 9) ? channel_backlog - 9 : 0;
      if (ar_valid && ar_ready) channel_backlog += 10 * (int'(ar.len) + 1);
      for (int port = 0; port < Ports; port++) begin
        if (data_fd_valid[port] && data_fd_ready[port]) check_fd(port, 0, data_fd[port]);
        if (retx_fd_valid[port] && retx_fd_ready[port]) check_fd(port, 1, retx_fd[port]);
        if (data_beat_valid[port] && data_beat_ready[port]) check_beat(port, 0, data_beat[port]);
        if (retx_beat_valid[port] && retx_beat_ready[port]) check_beat(port, 1, retx_beat[port]);
        if (data_beat_valid[port] && expect_beats[port][0].size() > 0 && expect_beats[port][0][0].first_valid_cycle < 0) begin
          expect_beats[port][0][0].first_valid_cycle = cycle;
        end
        if (retx_beat_valid[port] && expect_beats[port][1].size() > 0 && expect_beats[port][1][0].first_valid_cycle < 0) begin
          expect_beats[port][1][0].first_valid_cycle = cycle;
        end
      end
      for (int port = 0; port < Ports; port++) begin
        if (data_fd_valid[port] && !data_fd_ready[port] && expect_fd[port][0].size() > 0 &&
            expect_fd[port][0][0].fd_valid_cycle < 0)
          expect_fd[port][0][0].fd_valid_cycle = cycle;
        if (retx_fd_valid[port] && !retx_fd_ready[port] && expect_fd[port][1].size() > 0 &&
            expect_fd[port][1][0].fd_valid_cycle < 0)
          expect_fd[port][1][0].fd_valid_cycle = cycle;
        if (wire_framer) wire_monitor(port);
      end
      if (desc_valid) check_desc(desc_info);
      if (read_done_valid) check_done(read_done);
      if (count[CntStrayReadResp]) stray_counted++;
      if (count[CntReadError]) read_errors_counted++;
      if ((count & ~(count_pulse_t'(1) << CntStrayReadResp) & ~(count_pulse_t'(1) << CntReadError)) != '0) begin
        fail($sformatf("counter bits %h outside the read engine", count));
      end
      retire_completed();

      // Next frame granted when a data frame starts
      for (int port = 0; port < Ports; port++) begin
        if (refill[port] && data_started[port] != null && data_started[port].serial != last_started[port]) begin
          last_started[port] = data_started[port].serial;
          request_queue.push_back(make_frame(port, 1'b0, 0, MaxPayload, -1, '{}));
        end
      end
    end
    if (ar_valid && ar_ready) ar_valid_since = -1;

    // Reset and requests
    issue_now = 1'b0;
    if (reset_cycles > 0) begin
      if (!in_reset) flush_for_reset();
      in_reset = 1'b1;
      reset_cycles--;
      rst_n <= 1'b0;
      if (reset_cycles == 0) begin
        // Released at this edge, so a request now lands in the first cycle after reset
        in_reset = 1'b0;
        rst_n <= 1'b1;
        if (reset_request != null) begin
          next_request  = reset_request;
          reset_request = null;
          issue_now     = 1'b1;
        end
      end
    end else if (request_queue.size() > 0 && can_issue(request_queue[0])) begin
      next_request = request_queue.pop_front();
      issue_now    = 1'b1;
    end
    if (issue_now) begin
      issue(next_request);
      read_req_valid <= 1'b1;
      read_req       <= next_request.req;
    end else begin
      read_req_valid <= 1'b0;
      read_req       <= random_request();
    end

    // Segment bound, as the buffer manager would give it
    if (!in_reset && cfg_queue.size() > 0) begin
      cfg_write_t write;
      write = cfg_queue.pop_front();
      seg_bound[StreamW'((write.addr - RegStreamBase) >> 6)] <= write.data[SegUnitsW-1:0];
    end

    // Read channels
    ar_ready <= !in_reset && chance(ar_ready_percent);
    if (!(r_valid && !r_ready)) begin
      choose_r(next_r_valid, next_r);
      r_valid <= next_r_valid;
      r       <= next_r;
    end

    // Framers
    for (int port = 0; port < Ports; port++) begin
      for (int kind = 0; kind < 2; kind++) begin
        bit fd_ready;
        bit beat_ready;
        fd_ready   = chance(fd_ready_percent);
        beat_ready = chance(beat_ready_percent);
        if (sequential_framer) begin
          fd_ready   = fd_ready && (in_progress[port][kind] == null);
          beat_ready = beat_ready && (in_progress[port][kind] != null);
        end
        if (wire_framer) begin
          fd_ready = !wire_active[port] && (cycle + 1 >= wire_free[port]) &&
              ((kind == 1) ? retx_fd_valid[port] :
                                            (data_fd_valid[port] && !retx_fd_valid[port]));
          beat_ready = wire_active[port] && (wire_kind[port] == kind);
        end
        if (kind == 0 && data_blocked[port]) begin
          fd_ready   = 1'b0;
          beat_ready = 1'b0;
        end
        if (kind == 0) begin
          data_fd_ready[port]   <= fd_ready;
          data_beat_ready[port] <= beat_ready;
        end else begin
          retx_fd_ready[port]   <= fd_ready;
          retx_beat_ready[port] <= beat_ready;
        end
      end
    end

    cycle++;
  end

  // ========================================================================
  // Test helpers
  // ========================================================================

  task automatic set_defaults();
    latency_min        = Latency400ns;
    latency_max        = Latency400ns;
    reorder            = 1'b0;
    interleave         = 1'b0;
    newest             = 1'b0;
    ar_ready_percent   = 100;
    fd_ready_percent   = 100;
    beat_ready_percent = 100;
    sequential_framer  = 1'b0;
    stray_percent      = 0;
    data_cap           = 2;
    retx_cap           = 1;
    wire_framer        = 1'b0;
    r_gap_period       = 0;
    r_gap_phase        = 0;
    for (int port = 0; port < Ports; port++) begin
      wire_active[port] = 1'b0;
      wire_beats[port]  = 0;
      wire_free[port]   = 0;
    end
    for (int port = 0; port < Ports; port++) begin
      data_blocked[port] = 1'b0;
      refill[port]       = 1'b0;
    end
  endtask

  task automatic wait_cycles(int count_cycles);
    repeat (count_cycles) @(posedge clk);
  endtask

  task automatic write_segment(int unsigned stream, int unsigned size_units);
    cfg_write_t write;
    write.addr = stream_reg(StreamW'(stream), StrSegment);
    write.data = size_units;
    cfg_queue.push_back(write);
    segment_units[stream] = size_units;
  endtask

  function automatic frame_c request(int unsigned port, bit retx, int unsigned stream,
                                     int unsigned length, int offset_beats = -1);
    int unsigned no_errors[$];
    frame_c f;
    f = make_frame(port, retx, stream, length, offset_beats, no_errors);
    request_queue.push_back(f);
    return f;
  endfunction

  function automatic frame_c request_with_errors(int unsigned port, bit retx, int unsigned stream,
                                                 int unsigned length, int offset_beats,
                                                 int unsigned error_beats[$]);
    frame_c f;
    f = make_frame(port, retx, stream, length, offset_beats, error_beats);
    request_queue.push_back(f);
    return f;
  endfunction

  function automatic bit drained();
    int active;
    active = 0;
    foreach (pending[index]) if (!pending[index].stale) active++;
    return (live.size() == 0) && (request_queue.size() == 0) && (active == 0) && (cfg_queue.size() == 0);
  endfunction

  task automatic wait_drained(int limit, string name);
    int waited;
    waited = 0;
    while (!drained() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained()) begin
      fail($sformatf(
           "%s: %0d frames still open after %0d cycles (cycle watchdog)", name, live.size(), limit
           ));
      foreach (live[index]) begin
        frame_c f;
        f = live[index];
        if (index < 4) begin
          $display(
              "  frame %0d port %0d retx %0d length %0d: fd %0d beats %0d done %0d desc %0d bursts %0d/%0d",
              f.serial, f.port, f.retx, f.length, f.fd_seen, f.beats_done, f.done_seen,
              f.desc_seen, f.bursts_issued, f.burst_addr.size());
        end
      end
      reset_cycles = 3;
      wait_cycles(6);
    end
  endtask

  task automatic wait_request_space();
    while (request_queue.size() > 4) @(posedge clk);
  endtask

  int errors_at_start;

  task automatic begin_test(string name);
    set_defaults();
    errors_at_start      = errors;
    messages             = 0;
    stray_sent           = 0;
    stray_counted        = 0;
    read_errors_expected = 0;
    read_errors_counted  = 0;
    frames_checked       = 0;
    frames_aborted       = 0;
    desc_failures        = 0;
    stale_errors         = 0;
    ignored_errors       = 0;
    reordered_beats      = 0;
    short_first_bursts   = 0;
    reads_requested      = 0;
    dones_seen           = 0;
    infos_seen           = 0;
    parity_frames        = 0;
    reset_in_test        = 1'b0;
    gate_cycles          = 0;
    gate_open_cycles     = 0;
    $display("---- %s", name);
  endtask

  task automatic end_test(string name, int limit);
    int stale_wait;
    int idle_wait;
    stray_percent = 0;
    wait_drained(limit, name);
    // Bursts from before a reset still return as stray beats, and each is
    // counted two cycles after it is sent
    stale_wait = 0;
    while (pending.size() > 0 && stale_wait < 4000) begin
      @(posedge clk);
      stale_wait++;
    end
    wait_cycles(8);

    // Once drained the gate must close, after the read backlog has decayed
    idle_wait = 0;
    while (dut_active && idle_wait < 1000) begin
      @(posedge clk);
      idle_wait++;
    end
    if (dut_active) fail("unit still active 1000 cycles after the test drained");
    if (ram_enable != '0) fail("payload RAM enabled once drained");
    $display("  gate open in %0d of %0d cycles", gate_open_cycles, gate_cycles);

    $display(
        "  frames %0d, aborted %0d (descriptor %0d, beyond payload %0d), errors ignored %0d, stray %0d, out-of-order picks %0d, first bursts under 3 beats %0d",
        frames_checked, frames_aborted, desc_failures, stale_errors, ignored_errors, stray_sent,
        reordered_beats, short_first_bursts);
    if (stray_counted != stray_sent)
      fail($sformatf("%0d stray beats sent, %0d counted", stray_sent, stray_counted));
    if (read_errors_counted != read_errors_expected) begin
      fail($sformatf(
           "%0d frames with read errors, %0d counted", read_errors_expected, read_errors_counted));
    end
    // One read done and one descriptor information per frame that reads,
    // none for probes and parity frames. A reset drops some of both.
    if (!reset_in_test && (dones_seen != reads_requested || infos_seen != reads_requested)) begin
      fail($sformatf("%0d frames read, %0d read dones and %0d descriptor informations",
                     reads_requested, dones_seen, infos_seen));
    end
    if (parity_frames > 0) $display("  parity frames %0d", parity_frames);
    if (errors == errors_at_start) begin
      $display("PASS %s", name);
      tests_passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors - errors_at_start);
      tests_failed++;
    end
  endtask

  function automatic int unsigned random_length();
    case ($urandom % 6)
      0: return random_range(1, 64);
      1: return random_range(1, 1024);
      2: return MaxPayload;
      3: return random_range(MaxPayload - 200, MaxPayload);
      default: return random_range(1, MaxPayload);
    endcase
  endfunction

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic test_lengths();
    int unsigned lengths[$] = '{1, 63, 64, 65, 127, 128, 129, MaxPayload - 1, MaxPayload};
    frame_c f;
    begin_test("lengths");
    ar_ready_percent   = 80;
    fd_ready_percent   = 70;
    beat_ready_percent = 70;
    for (int port = 0; port < Ports; port++) begin
      foreach (lengths[index]) begin
        wait_request_space();
        f = request(port, 1'b0, 0, lengths[index]);
      end
      foreach (lengths[index]) begin
        wait_request_space();
        f = request(port, 1'b1, 0, lengths[index]);
      end
      for (int count_frames = 0; count_frames < 20; count_frames++) begin
        wait_request_space();
        f = request(port, count_frames % 3 == 0, 0, random_range(1, MaxPayload));
      end
    end
    end_test("lengths", 100000);
  endtask

  // Short segments give short first bursts, and slots near the end of a
  // 1 KB page split the first burst and later bursts at the boundary.
  task automatic test_segments();
    int unsigned segments[6] = '{1, 2, 4, 9, 16, 128};
    frame_c f;
    begin_test("segments_1k_boundaries");
    latency_min      = 4;
    latency_max      = 40;
    ar_ready_percent = 70;
    for (int stream = 1; stream <= 6; stream++) write_segment(stream, segments[stream-1]);
    wait_cycles(10);
    for (int count_frames = 0; count_frames < 160; count_frames++) begin
      int unsigned stream;
      int unsigned limit;
      int unsigned length;
      int          offset;
      stream = random_range(1, 6);
      limit  = segments[stream-1] * BeatBytes;
      case (count_frames % 4)
        0: length = limit;
        1: length = random_range(1, limit);
        2: length = 1;
        default: length = random_range(limit > 64 ? limit - 64 : 1, limit);
      endcase
      case (count_frames % 5)
        0: offset = PageBeats - 1;
        1: offset = PageBeats - 2;
        2: offset = PageBeats - 3;
        3: offset = 0;
        default: offset = -1;
      endcase
      wait_request_space();
      f = request(count_frames % Ports, count_frames % 7 == 3, stream, length, offset);
    end
    end_test("segments_1k_boundaries", 200000);
  endtask

  // With the framers stopped, a second and third frame per port are read
  // completely while the first still waits.
  task automatic test_fetch_ahead();
    frame_c frames   [$];
    bit     all_done;
    begin_test("fetch_ahead_both_ports");
    data_cap = 3;
    for (int port = 0; port < Ports; port++) data_blocked[port] = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      frames.push_back(request(port, 1'b0, 0, 2048));
      frames.push_back(request(port, 1'b0, 0, 2048));
      frames.push_back(request(port, 1'b0, 0, 2000));
    end
    all_done = 1'b0;
    for (int waited = 0; waited < 2000 && !all_done; waited++) begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (frames[index]) all_done &= frames[index].done_seen;
    end
    if (!all_done) fail("fetched-ahead frames were not read while the framers waited");
    foreach (frames[index])
      if (frames[index].beat_index != 0) fail("beats taken while the framers were stopped");
    for (int port = 0; port < Ports; port++) data_blocked[port] = 1'b0;
    end_test("fetch_ahead_both_ports", 20000);
  endtask

  // Seven 256-byte frames whose descriptors sit in the last beat of a 1 KB
  // page are read while the framer waits. Each needs a second burst for its
  // payload, and none may wait for the descriptor of the frame ahead, so all
  // are read within three round trips plus ten cycles a frame.
  localparam int SplitLatency = 40;
  localparam int SplitFrames = 7;
  localparam int SplitLimit = 3 * SplitLatency + 10 * SplitFrames;

  task automatic test_split_fetch_ahead();
    frame_c frames   [$];
    longint start_cycle;
    bit     all_done;
    begin_test("split_fetch_ahead");
    latency_min = SplitLatency;
    latency_max = SplitLatency;
    data_cap    = SplitFrames;
    write_segment(4, 4);
    wait_cycles(4);
    data_blocked[0] = 1'b1;
    start_cycle     = cycle;
    for (int n = 0; n < SplitFrames; n++) frames.push_back(request(0, 1'b0, 4, 256, PageBeats - 1));
    all_done = 1'b0;
    while (!all_done && cycle - start_cycle < 4000) begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (frames[index]) all_done &= frames[index].done_seen;
    end
    $display("  %0d split frames read in %0d cycles, limit %0d", SplitFrames, cycle - start_cycle,
             SplitLimit);
    if (!all_done || cycle - start_cycle > longint'(SplitLimit))
      fail($sformatf("split frames read in %0d cycles, limit %0d", cycle - start_cycle,
                     SplitLimit));
    data_blocked[0] = 1'b0;
    end_test("split_fetch_ahead", 20000);
  endtask

  // A retransmission overtakes a fetched-ahead data frame and any data
  // bursts still waiting for space.
  task automatic test_retx_overtake();
    frame_c first;
    frame_c second;
    frame_c retx;
    bit     done;
    begin_test("retx_overtakes_fetched_data");
    data_blocked[0] = 1'b1;
    first = request(0, 1'b0, 0, MaxPayload);
    second = request(0, 1'b0, 0, MaxPayload);
    while (!first.done_seen) @(posedge clk);
    wait_cycles(20);
    retx = request(0, 1'b1, 0, MaxPayload);
    done = 1'b0;
    for (int waited = 0; waited < 4000 && !done; waited++) begin
      @(posedge clk);
      done = retx.beats_done && retx.done_seen;
    end
    if (!done) fail("retransmission did not pass the waiting data frames");
    if (first.beat_index != 0 || second.beat_index != 0)
      fail("data beats taken while the data framer was stopped");
    $display("  retransmission behind a full data buffer: first beat %0d cycles after the request",
             retx.first_valid_cycle - retx.request_cycle);

    // Data trickling out: at most one new-data burst stands ahead of the retransmission
    data_blocked[0]    = 1'b0;
    beat_ready_percent = 25;
    for (int round = 0; round < 4; round++) begin
      frame_c data;
      data = request(0, 1'b0, 0, MaxPayload);
      while (request_queue.size() > 0) @(posedge clk);
      wait_cycles(int'(random_range(50, 200)));
      data_ar_after_retx = 0;
      retx               = request(0, 1'b1, 0, MaxPayload);
      watch_retx         = retx;
      while (retx.bursts_issued == 0) @(posedge clk);
      watch_retx = null;
      if (data_ar_after_retx > 1)
        fail($sformatf("%0d new-data bursts issued ahead of a retransmission", data_ar_after_retx));
      while (!retx.beats_done) @(posedge clk);
    end
    beat_ready_percent = 100;
    end_test("retx_overtakes_fetched_data", 40000);
  endtask

  task automatic test_reorder(string name, int frames_total, bit with_errors, bit with_stray);
    frame_c f;
    begin_test(name);
    latency_min        = 8;
    latency_max        = 90;
    reorder            = 1'b1;
    interleave         = 1'b1;
    ar_ready_percent   = 50;
    fd_ready_percent   = 50;
    beat_ready_percent = 60;
    data_cap           = 3;
    retx_cap           = 2;
    if (with_stray) stray_percent = 4;
    write_segment(1, 128);
    write_segment(2, 16);
    write_segment(3, 40);
    wait_cycles(4);
    if (with_errors) begin
      // Descriptor, first-burst payload, later burst, last beat, beyond the payload
      f = request_with_errors(0, 1'b0, 0, MaxPayload, 0, '{0});
      f = request_with_errors(1, 1'b0, 0, MaxPayload, 0, '{3});
      f = request_with_errors(0, 1'b0, 0, MaxPayload, 0, '{100});
      f = request_with_errors(1, 1'b0, 0, 5000, 0, '{79});
      f = request_with_errors(0, 1'b0, 0, 100, 0, '{10});
      f = request_with_errors(1, 1'b1, 0, MaxPayload, 0, '{40});
      f = request_with_errors(0, 1'b1, 0, 300, 3, '{0});
      f = request_with_errors(1, 1'b1, 0, 100, 0, '{12});
      wait_request_space();
      bad_length_next = 1'b1;
      bad_length_value = 0;
      f = request(0, 1'b0, 0, 200, 0);
      bad_length_next = 1'b1;
      bad_length_value = MaxPayload + 1;
      f = request(1, 1'b1, 0, 200, 0);
    end
    for (int count_frames = 0; count_frames < frames_total; count_frames++) begin
      int unsigned errors_wanted [$];
      int unsigned stream;
      int unsigned length;
      int unsigned payload_beats;
      int unsigned first;
      stream = random_range(0, 3);
      length = random_length();
      if (stream == 2) length = random_range(1, 16 * BeatBytes);
      if (stream == 3) length = random_range(1, 40 * BeatBytes);
      payload_beats = (length + BeatBytes - 1) / BeatBytes;
      first = min2(16, 1 + segment_units[stream]);
      if (with_errors) begin
        case ($urandom % 8)
          0: errors_wanted.push_back(0);
          1:
          errors_wanted.push_back(
              random_range(
              1, min2(first - 1, payload_beats) > 0 ? min2(first - 1, payload_beats) : 1));
          2: errors_wanted.push_back(payload_beats);
          3: errors_wanted.push_back(random_range(1, payload_beats));
          4: begin
            errors_wanted.push_back(random_range(1, payload_beats));
            errors_wanted.push_back(random_range(1, payload_beats));
          end
          5: if (first - 1 > payload_beats) errors_wanted.push_back(first - 1);
          default: ;
        endcase
      end
      wait_request_space();
      f = request_with_errors(random_range(0, Ports - 1), chance(30), stream, length, -1,
                              errors_wanted);
    end
    end_test(name, 400000);
  endtask

  // A reset while bursts are outstanding, then a request in the first
  // cycle after reset. Pre-reset bursts come back as stray beats.
  task automatic test_reset();
    frame_c f;
    begin_test("reset_mid_traffic");
    latency_min = 40;
    latency_max = 80;
    reorder     = 1'b1;
    data_cap    = 2;
    retx_cap    = 1;
    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < Ports; port++) begin
        f = request(port, 1'b0, 0, MaxPayload);
        f = request(port, 1'b1, 0, random_range(1, MaxPayload));
        f = request(port, 1'b0, 0, random_range(1, MaxPayload));
      end
      wait_cycles(int'(random_range(60, 200)));
      reset_request =
          make_frame(round % Ports, round == 1, 0, random_range(1, MaxPayload), -1, '{});
      reset_cycles = 3;
      while (reset_cycles > 0) @(posedge clk);
      wait_drained(20000, "reset_mid_traffic");
      while (pending.size() > 0) @(posedge clk);
      // The engine counts a stray beat two cycles after it is sent, and a
      // reset in between clears the pulse, so the next reset waits for it
      wait_cycles(4);
    end

    // Reset with nothing outstanding, request in the first cycle after it
    reset_request = make_frame(1, 1'b0, 0, 65, PageBeats - 1, '{});
    reset_cycles  = 2;
    while (reset_cycles > 0) @(posedge clk);
    end_test("reset_mid_traffic", 20000);
  endtask

  task automatic test_stray_after_reset();
    frame_c f;
    begin_test("stray_after_reset");
    stray_percent = 100;
    reset_cycles  = 2;
    while (reset_cycles > 0) @(posedge clk);
    wait_cycles(4);
    stray_percent = 60;
    wait_cycles(40);
    f = request(0, 1'b0, 0, 3000);
    f = request(1, 1'b1, 0, 3000);
    wait_cycles(300);
    stray_percent = 0;
    if (stray_sent == 0) fail("no stray beats were sent");
    end_test("stray_after_reset", 20000);
  endtask

  // Both ports with 8 KB payloads at 400 ns read latency. A port asks for
  // its next frame when the framer takes a frame descriptor, as the pacer
  // grants at frame start.
  task automatic test_throughput();
    longint start_cycle;
    longint start_bytes;
    real    rate;
    begin_test("throughput");
    sequential_framer = 1'b1;
    data_cap          = 3;
    for (int port = 0; port < Ports; port++) begin
      refill[port] = 1'b1;
      void'(request(port, 1'b0, 0, MaxPayload));
    end
    wait_cycles(2000);
    start_cycle = cycle;
    start_bytes = payload_bytes;
    wait_cycles(20000);
    rate = real'(payload_bytes - start_bytes) / real'(cycle - start_cycle);
    for (int port = 0; port < Ports; port++) refill[port] = 1'b0;
    $display(
        "  throughput, 2 ports, 8192-byte payloads, %0d-cycle latency: %0.2f bytes per cycle (need %0d)",
        Latency400ns, rate, NeedBytesPerCycle);
    if (rate < real'(NeedBytesPerCycle))
      fail($sformatf("throughput %0.2f below %0d bytes per cycle", rate, NeedBytesPerCycle));
    end_test("throughput", 20000);
  endtask

  task automatic test_retx_latency();
    frame_c retx;
    longint worst_idle;
    longint worst_aligned;
    longint worst_start;
    longint worst_busy;
    longint worst_busy_aligned;
    longint total_busy;
    longint latency;
    real    retx_rate;
    int     rounds;
    begin_test("retx_latency");
    worst_aligned = 0;
    worst_idle = 0;
    worst_start = 0;
    for (int round = 0; round < 12; round++) begin
      int offset;
      offset = (round % 3 == 0) ? 0 : ((round % 3 == 1) ? -1 : PageBeats - 1);
      retx   = request(round % Ports, 1'b1, 0, MaxPayload, offset);
      while (!(retx.done_seen && retx.beats_done)) @(posedge clk);
      latency = retx.first_valid_cycle - retx.request_cycle;
      if (offset == 0 && latency > worst_aligned) worst_aligned = latency;
      if (latency > worst_idle) worst_idle = latency;
      if (retx.fd_valid_cycle - retx.request_cycle > worst_start)
        worst_start = retx.fd_valid_cycle - retx.request_cycle;
      retx_rate = real'(retx.length) / real'(retx.last_beat_cycle - retx.first_beat_cycle + 1);
      wait_cycles(10);
    end
    $display(
        "  retransmit latency, port idle: %0d cycles from request to first beat with the slot at a 1 KB page start, %0d worst (%0d-cycle read latency)",
        worst_aligned, worst_idle, Latency400ns);
    $display("  8192-byte retransmission through the retransmit area: %0.2f bytes per cycle",
             retx_rate);
    $display(
        "  retransmit start, port idle: descriptor presented %0d cycles after the request, worst",
        worst_start);

    // Port 1 refills its data buffer while port 0 retransmits
    sequential_framer  = 1'b1;
    data_cap           = 3;
    worst_busy         = 0;
    worst_busy_aligned = 0;
    total_busy         = 0;
    rounds             = 0;
    refill[1]          = 1'b1;
    void'(request(1, 1'b0, 0, MaxPayload));
    for (int round = 0; round < 16; round++) begin
      wait_cycles(int'(random_range(50, 300)));
      retx = request(0, 1'b1, 0, MaxPayload, (round % 2 == 0) ? 0 : PageBeats - 1);
      watch_retx = retx;
      while (retx.bursts_issued == 0) @(posedge clk);
      watch_retx = null;
      while (!(retx.done_seen && retx.beats_done)) @(posedge clk);
      latency = retx.first_valid_cycle - retx.request_cycle;
      if (round % 2 == 0) begin
        total_busy += latency;
        rounds++;
        if (latency > worst_busy_aligned) worst_busy_aligned = latency;
      end
      if (latency > worst_busy) worst_busy = latency;
    end
    refill[1] = 1'b0;
    $display(
        "  retransmit latency, other port refilling: %0d worst and %0.1f mean with the slot at a page start, %0d worst",
        worst_busy_aligned, real'(total_busy) / real'(rounds), worst_busy);
    if (worst_idle > LatencyBound)
      fail("retransmit latency with the port idle exceeds 64 cycles plus the read latency");
    if (worst_busy > LatencyBound)
      fail("retransmit latency with refilling exceeds 64 cycles plus the read latency");
    end_test("retx_latency", 40000);
  endtask


  // ------------------------------------------------------------------------
  // Short retransmissions of a stream with a large segment
  // ------------------------------------------------------------------------

  // Up to 64 beats are read ahead for these frames. The descriptor must be
  // presented once the payload is back, not after the bursts beyond it.
  localparam int ShortSegment = 102;
  localparam longint ShortStartSlack = 4;

  task automatic test_short_retx_large_segment();
    int unsigned lengths       [$] = '{24, 1, 64, 65, 914, 1786, 2048};
    int          offsets       [3] = '{0, PageBeats - 1, 5};
    frame_c      retx;
    frame_c      pair          [2];
    longint      wait_start;
    longint      latency;
    longint      worst_wait;
    longint      worst_latency;
    begin_test("short_retx_large_segment");
    write_segment(3, ShortSegment);
    wait_cycles(4);
    worst_wait    = 0;
    worst_latency = 0;

    // One at a time on an idle port
    foreach (offsets[place]) begin
      foreach (lengths[index]) begin
        retx = request(0, 1'b1, 3, lengths[index], offsets[place]);
        wait_frame(retx, "short_retx_large_segment");
        wait_start = retx.fd_valid_cycle - retx.payload_back_cycle;
        latency    = retx.first_beat_cycle - retx.request_cycle;
        if (wait_start > worst_wait) worst_wait = wait_start;
        if (latency > worst_latency) worst_latency = latency;
        if (wait_start > ShortStartSlack) begin
          fail($sformatf(
               "frame %0d, %0d bytes: descriptor presented %0d cycles after its last payload beat returned",
               retx.serial,
               retx.length,
               wait_start
               ));
        end
        wait_cycles(10);
      end
    end

    // Two in a row on each port, the second waiting for room in the area
    retx_cap = 2;
    for (int port = 0; port < Ports; port++) begin
      pair[0] = request(port, 1'b1, 3, 24, 0);
      pair[1] = request(port, 1'b1, 3, 900, -1);
      wait_frame(pair[1], "short_retx_large_segment");
      foreach (pair[index]) begin
        wait_start = pair[index].fd_valid_cycle - pair[index].payload_back_cycle;
        if (wait_start > worst_wait) worst_wait = wait_start;
        if (wait_start > ShortStartSlack) begin
          fail($sformatf(
               "frame %0d, %0d bytes: descriptor presented %0d cycles after its last payload beat returned",
               pair[index].serial,
               pair[index].length,
               wait_start
               ));
        end
      end
      $display("  pair on port %0d: first beats %0d and %0d cycles after the requests", port,
               pair[0].first_beat_cycle - pair[0].request_cycle,
               pair[1].first_beat_cycle - pair[1].request_cycle);
      wait_cycles(10);
    end
    retx_cap = 1;

    // Errors beyond the payload, one in the first burst and one in a later
    // burst, are ignored. An error on the payload beat aborts the frame.
    retx = request_with_errors(0, 1'b1, 3, 24, 0, '{2});
    wait_frame(retx, "short_retx_large_segment");
    retx = request_with_errors(1, 1'b1, 3, 24, 0, '{20});
    wait_frame(retx, "short_retx_large_segment");
    retx = request_with_errors(0, 1'b1, 3, 100, 0, '{25});
    wait_frame(retx, "short_retx_large_segment");
    retx = request_with_errors(1, 1'b1, 3, 24, 0, '{1});
    wait_frame(retx, "short_retx_large_segment");
    if (ignored_errors != 3)
      fail($sformatf("%0d errors beyond the payload returned, expected 3", ignored_errors));

    $display(
        "  segment %0d, port idle: descriptor %0d cycles after the last payload beat returned, first beat %0d cycles after the request, worst",
        ShortSegment, worst_wait, worst_latency);
    if (worst_latency > LatencyBound)
      fail("retransmit latency with the port idle exceeds 64 cycles plus the read latency");
    end_test("short_retx_large_segment", 40000);
  endtask

  // ------------------------------------------------------------------------
  // Probes pass as descriptors only, in order with retransmissions
  // ------------------------------------------------------------------------

  task automatic test_probes();
    frame_c probe;
    begin_test("probes");
    retx_cap          = 4;
    sequential_framer = 1'b1;
    for (int round = 0; round < 24; round++) begin
      int unsigned port;
      port = round % Ports;
      if (round % 3 == 1) void'(request(port, 1'b1, 0, random_length()));
      probe = make_probe(port);
      request_queue.push_back(probe);
      if (round % 4 == 0) void'(request(port, 1'b0, 0, random_range(1, 2000)));
      wait_request_space();
    end
    end_test("probes", 100000);
  endtask

  // ------------------------------------------------------------------------
  // 8 KB frames leave without a gap once started, read channel valid on 90%
  // of cycles, both ports busy
  // ------------------------------------------------------------------------

  // Waits for a frame to finish, with a bound for a stalled engine
  task automatic wait_frame(frame_c f, string name);
    int waited;
    waited = 0;
    while (!(f.done_seen && f.beats_done) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!(f.done_seen && f.beats_done)) begin
      fail($sformatf(
           "%s: frame %0d not finished after 20000 cycles (fd %0d at %0d, bursts %0d/%0d)",
           name,
           f.serial,
           f.fd_seen,
           f.fd_valid_cycle,
           f.bursts_issued,
           f.burst_addr.size()
           ));
      f.done_seen  = 1'b1;
      f.beats_done = 1'b1;
    end
  endtask

  task automatic test_gap_free();
    frame_c retx;
    longint idle_span;
    longint worst_span;
    longint worst_start;
    begin_test("gap_free_90");
    gaps_seen   = 0;

    // An 8 KB retransmission alone, read channel always valid
    wire_framer = 1'b1;
    idle_span   = 0;
    for (int round = 0; round < 4; round++) begin
      retx = request(round % Ports, 1'b1, 0, MaxPayload, 0);
      wait_frame(retx, "gap_free_90");
      if (retx.last_beat_cycle - retx.request_cycle + 1 > idle_span)
        idle_span = retx.last_beat_cycle - retx.request_cycle + 1;
      wait_cycles(10);
    end
    $display(
        "  8192-byte retransmission, port idle, %0d-cycle latency: %0d cycles from request to last beat",
        Latency400ns, idle_span);

    // Both ports refill 8 KB data frames while 8 KB retransmissions arrive
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 2;
    retx_cap     = 1;
    worst_span   = 0;
    worst_start  = 0;
    for (int port = 0; port < Ports; port++) begin
      refill[port] = 1'b1;
      void'(request(port, 1'b0, 0, MaxPayload));
    end
    for (int round = 0; round < 12; round++) begin
      wait_cycles(int'(random_range(100, 600)));
      retx = request(round % Ports, 1'b1, 0, MaxPayload, (round % 2 == 0) ? 0 : -1);
      wait_frame(retx, "gap_free_90");
      if (retx.last_beat_cycle - retx.request_cycle + 1 > worst_span)
        worst_span = retx.last_beat_cycle - retx.request_cycle + 1;
      if (retx.fd_valid_cycle - retx.request_cycle > worst_start)
        worst_start = retx.fd_valid_cycle - retx.request_cycle;
    end
    for (int port = 0; port < Ports; port++) refill[port] = 1'b0;
    $display(
        "  8192-byte retransmission, both ports busy, channel valid 90%%: start %0d cycles after the request, last beat %0d, worst",
        worst_start, worst_span);
    $display("  payload beats missing inside a frame: %0d", gaps_seen);
    end_test("gap_free_90", 60000);
  endtask

  // ------------------------------------------------------------------------
  // Retransmissions on both ports at once, read data out of order
  // ------------------------------------------------------------------------

  task automatic test_gap_free_reorder();
    frame_c retx       [Ports];
    longint worst_start;
    begin_test("gap_free_90_reorder");
    gaps_seen    = 0;
    wire_framer  = 1'b1;
    reorder      = 1'b1;
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 4;
    retx_cap     = 2;
    for (int port = 0; port < Ports; port++) begin
      refill[port] = 1'b1;
      void'(request(port, 1'b0, 0, MaxPayload));
      void'(request(port, 1'b0, 0, MaxPayload));
    end
    worst_start = 0;
    for (int round = 0; round < 12; round++) begin
      wait_cycles(int'(random_range(50, 400)));
      for (int port = 0; port < Ports; port++) retx[port] = request(port, 1'b1, 0, MaxPayload);
      for (int port = 0; port < Ports; port++) begin
        wait_frame(retx[port], "gap_free_90_reorder");
        if (retx[port].fd_valid_cycle - retx[port].request_cycle > worst_start)
          worst_start = retx[port].fd_valid_cycle - retx[port].request_cycle;
      end
    end
    for (int port = 0; port < Ports; port++) refill[port] = 1'b0;
    $display("  8192-byte retransmissions on both ports: start %0d cycles after the request, worst",
             worst_start);
    $display("  payload beats missing inside a frame: %0d", gaps_seen);
    end_test("gap_free_90_reorder", 60000);
  endtask

  // ------------------------------------------------------------------------
  // Retransmissions on both ports, newest read data first
  // ------------------------------------------------------------------------

  // The memory always returns a beat of the burst that became ready last,
  // beats of different IDs interleaved, so the oldest burst waits as long as
  // newer ones keep coming
  task automatic test_gap_free_newest();
    frame_c retx       [Ports];
    int     skew;
    longint worst_start;
    begin_test("gap_free_90_newest");
    gaps_seen    = 0;
    wire_framer  = 1'b1;
    newest       = 1'b1;
    interleave   = 1'b1;
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 4;
    retx_cap     = 2;
    for (int port = 0; port < Ports; port++) begin
      refill[port] = 1'b1;
      void'(request(port, 1'b0, 0, MaxPayload));
      void'(request(port, 1'b0, 0, MaxPayload));
    end
    worst_start = 0;
    for (int round = 0; round < 16; round++) begin
      wait_cycles(int'(random_range(50, 400)));
      skew = int'(random_range(0, 120));
      retx[round%Ports] = request(round % Ports, 1'b1, 0, MaxPayload);
      wait_cycles(skew);
      retx[(round+1)%Ports] = request((round + 1) % Ports, 1'b1, 0, MaxPayload);
      for (int port = 0; port < Ports; port++) begin
        wait_frame(retx[port], "gap_free_90_newest");
        if (retx[port].fd_valid_cycle - retx[port].request_cycle > worst_start)
          worst_start = retx[port].fd_valid_cycle - retx[port].request_cycle;
      end
    end
    for (int port = 0; port < Ports; port++) refill[port] = 1'b0;
    $display("  8192-byte retransmissions on both ports: start %0d cycles after the request, worst",
             worst_start);
    $display("  payload beats missing inside a frame: %0d", gaps_seen);
    end_test("gap_free_90_newest", 60000);
  endtask

  // ------------------------------------------------------------------------
  // Long retransmissions that start on fewer than 32 landed words
  // ------------------------------------------------------------------------

  // Wire framer, port idle, reads in order, channel always valid. With nothing else
  // outstanding the start needs fewer than words 0 to 31, also when the
  // whole payload was read ahead.
  task automatic test_early_start();
    int unsigned lengths[$] = '{2112, 2560, 4096, 4377, 8192};
    int          offsets[3] = '{0, 5, PageBeats - 1};
    frame_c      retx;
    longint      start;
    longint      worst_start;
    longint      worst_latency;
    begin_test("early_start");
    wire_framer   = 1'b1;
    worst_start   = 0;
    worst_latency = 0;
    foreach (offsets[place]) begin
      foreach (lengths[index]) begin
        retx = request(place % Ports, 1'b1, 0, lengths[index], offsets[place]);
        wait_frame(retx, "early_start");
        start = retx.fd_valid_cycle - retx.request_cycle;
        if (start > worst_start) worst_start = start;
        if (retx.first_valid_cycle - retx.request_cycle > worst_latency)
          worst_latency = retx.first_valid_cycle - retx.request_cycle;
        if (retx.lead_back_cycle < 0 || retx.fd_valid_cycle >= retx.lead_back_cycle) begin
          fail($sformatf(
               "frame %0d, %0d bytes, offset %0d: descriptor presented in cycle %0d, payload word 31 returned in cycle %0d",
               retx.serial,
               retx.length,
               offsets[place],
               retx.fd_valid_cycle,
               retx.lead_back_cycle
               ));
        end
        wait_cycles(10);
      end
    end
    $display(
        "  long retransmission, port idle: descriptor %0d cycles and first beat %0d cycles after the request, worst",
        worst_start, worst_latency);
    end_test("early_start", 40000);
  endtask

  // Wire framer, both ports refilling 8 KB data frames, read channel valid on
  // 9 cycles in 10. Retransmissions of 2,049 to 8,192 bytes at any place in
  // a page, at times with a short retransmission ahead of them in the area
  // or one on the other port a few cycles apart. Half of the rounds return
  // the burst that became ready last, beats interleaved, the other half
  // bursts in random order.
  task automatic test_early_start_adversary();
    frame_c retx[$];
    int     port;
    int     length;
    longint worst_start;
    begin_test("early_start_adversary");
    gaps_seen    = 0;
    wire_framer  = 1'b1;
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 4;
    retx_cap     = 2;
    for (int side = 0; side < Ports; side++) begin
      refill[side] = 1'b1;
      void'(request(side, 1'b0, 0, MaxPayload));
      void'(request(side, 1'b0, 0, MaxPayload));
    end
    worst_start = 0;
    for (int round = 0; round < 32; round++) begin
      newest     = (round % 2 == 0);
      interleave = newest;
      reorder    = !newest;
      wait_cycles(int'(random_range(20, 400)));
      retx.delete();
      port = int'(random_range(0, Ports - 1));
      if (chance(30)) retx.push_back(request(port, 1'b1, 0, random_range(64, 1500), -1));
      length = chance(30) ? int'(random_range(2049, 2600)) : int'(random_range(2049, MaxPayload));
      retx.push_back(request(port, 1'b1, 0, length, int'(random_range(0, PageBeats - 1))));
      if (chance(50)) begin
        wait_cycles(int'(random_range(0, 60)));
        retx.push_back(request(1 - port, 1'b1, 0, random_range(2049, MaxPayload), -1));
      end
      foreach (retx[index]) begin
        wait_frame(retx[index], "early_start_adversary");
        if (retx[index].fd_valid_cycle - retx[index].request_cycle > worst_start)
          worst_start = retx[index].fd_valid_cycle - retx[index].request_cycle;
      end
    end
    for (int side = 0; side < Ports; side++) refill[side] = 1'b0;
    $display("  long retransmissions: start %0d cycles after the request, worst", worst_start);
    $display("  payload beats missing inside a frame: %0d", gaps_seen);
    end_test("early_start_adversary", 60000);
  endtask

  // Two 8 KB retransmissions on idle ports, requested in consecutive cycles,
  // reads in order, channel always valid. The earlier one must start as
  // soon as it would alone.
  localparam longint BothStartBound = 60;

  task automatic test_both_ports_long();
    frame_c retx[Ports];
    int     first;
    longint worst_first;
    longint worst_second;
    begin_test("both_ports_long");
    wire_framer  = 1'b1;
    retx_cap     = 2;
    worst_first  = 0;
    worst_second = 0;
    for (int round = 0; round < 8; round++) begin
      first = round % Ports;
      retx[first] = request(first, 1'b1, 0, MaxPayload, (round < 4) ? 0 : PageBeats - 1);
      retx[1-first] = request(1 - first, 1'b1, 0, MaxPayload, -1);
      foreach (retx[port]) wait_frame(retx[port], "both_ports_long");
      if (retx[first].fd_valid_cycle - retx[first].request_cycle > worst_first)
        worst_first = retx[first].fd_valid_cycle - retx[first].request_cycle;
      if (retx[1-first].fd_valid_cycle - retx[1-first].request_cycle > worst_second)
        worst_second = retx[1-first].fd_valid_cycle - retx[1-first].request_cycle;
      wait_cycles(20);
    end
    $display(
        "  8192-byte retransmissions on idle ports at once: starts %0d and %0d cycles after the requests, worst",
        worst_first, worst_second);
    if (worst_first > BothStartBound)
      fail($sformatf("the earlier retransmission started %0d cycles after its request", worst_first));
    end_test("both_ports_long", 40000);
  endtask

  // Short retransmissions of two streams with a large segment, requested on
  // the two ports in consecutive cycles, reads in order, channel always
  // valid. Neither length is known when the first bursts are read.
  localparam int PairRounds = 20;

  task automatic test_short_retx_both_ports();
    frame_c retx          [Ports];
    int     first;
    longint latency;
    longint worst_first;
    longint worst_second;
    int     late;
    begin_test("short_retx_both_ports");
    write_segment(4, 110);
    write_segment(5, 100);
    wait_cycles(4);
    wire_framer  = 1'b1;
    worst_first  = 0;
    worst_second = 0;
    late         = 0;
    for (int round = 0; round < PairRounds; round++) begin
      first = round % Ports;
      retx[first] = request(first, 1'b1, 4 + first, random_range(1, 2048), -1);
      retx[1-first] = request(1 - first, 1'b1, 5 - first, random_range(1, 2048), -1);
      foreach (retx[port]) wait_frame(retx[port], "short_retx_both_ports");
      foreach (retx[port]) begin
        latency = retx[port].first_beat_cycle - retx[port].request_cycle;
        if (port == first && latency > worst_first) worst_first = latency;
        if (port != first && latency > worst_second) worst_second = latency;
        if (latency > LatencyBound) begin
          late++;
          fail($sformatf("frame %0d, %0d bytes, %s of the pair: first beat %0d cycles after the request",
                         retx[port].serial, retx[port].length,
                         (port == first) ? "first" : "second", latency));
        end
      end
      wait_cycles(int'(random_range(20, 60)));
    end
    $display(
        "  short retransmissions on both ports one cycle apart: first beats %0d and %0d cycles after the requests, worst, %0d beyond %0d",
        worst_first, worst_second, late, LatencyBound);
    end_test("short_retx_both_ports", 40000);
  endtask

  // Two 8 KB retransmissions on idle ports, the second requested 74 to 124
  // cycles after the first, while the first is sent. Reads in order, channel
  // always valid.
  localparam int SkewRounds = 8;

  task automatic test_long_retx_skew();
    frame_c retx        [Ports];
    int     first;
    longint latency;
    longint worst_first;
    longint worst_second;
    begin_test("long_retx_skew");
    wire_framer  = 1'b1;
    retx_cap     = 2;
    worst_first  = 0;
    worst_second = 0;
    for (int round = 0; round < SkewRounds; round++) begin
      first = round % Ports;
      retx[first] = request(first, 1'b1, 0, MaxPayload, -1);
      wait_cycles(int'(random_range(74, 124)));
      retx[1-first] = request(1 - first, 1'b1, 0, MaxPayload, -1);
      foreach (retx[port]) wait_frame(retx[port], "long_retx_skew");
      foreach (retx[port]) begin
        latency = retx[port].first_beat_cycle - retx[port].request_cycle;
        if (port == first && latency > worst_first) worst_first = latency;
        if (port != first && latency > worst_second) worst_second = latency;
        if (latency > LatencyBound)
          fail($sformatf("frame %0d, %s of the pair: first beat %0d cycles after the request",
                         retx[port].serial, (port == first) ? "first" : "second", latency));
      end
      wait_cycles(int'(random_range(20, 60)));
    end
    $display(
        "  8192-byte retransmissions, the second 74 to 124 cycles later: first beats %0d and %0d cycles after the requests, worst",
        worst_first, worst_second);
    end_test("long_retx_skew", 40000);
  endtask

  // Two 8 KB retransmissions requested in consecutive cycles, the first on a
  // port that is sending an 8 KB data frame and the second on an idle port.
  // Reads in order, channel always valid. The one of the idle port must take
  // its first beat within LatencyBound of its request, although it is the
  // younger of the two.
  localparam int BusyRounds = 8;

  task automatic test_busy_port_order();
    frame_c data;
    frame_c retx       [Ports];
    int     busy;
    longint latency;
    longint worst_free;
    longint worst_busy;
    begin_test("busy_port_order");
    wire_framer = 1'b1;
    retx_cap    = 2;
    worst_free  = 0;
    worst_busy  = 0;
    for (int round = 0; round < BusyRounds; round++) begin
      busy = round % Ports;
      data = request(busy, 1'b0, 0, MaxPayload, -1);
      while (data.first_beat_cycle < 0) @(posedge clk);
      wait_cycles(int'(random_range(0, 120)));
      retx[busy]   = request(busy, 1'b1, 0, MaxPayload, -1);
      retx[1-busy] = request(1 - busy, 1'b1, 0, MaxPayload, -1);
      wait_frame(data, "busy_port_order");
      foreach (retx[port]) wait_frame(retx[port], "busy_port_order");
      latency = retx[1-busy].first_beat_cycle - retx[1-busy].request_cycle;
      if (latency > worst_free) worst_free = latency;
      if (latency > LatencyBound)
        fail($sformatf("frame %0d on the idle port: first beat %0d cycles after the request",
                       retx[1-busy].serial, latency));
      latency = retx[busy].first_beat_cycle - data.last_beat_cycle;
      if (latency > worst_busy) worst_busy = latency;
      wait_cycles(int'(random_range(20, 60)));
    end
    $display(
        "  8192-byte retransmissions, one port sending a data frame: first beat %0d cycles after the request on the idle port, %0d cycles after the data frame on the other, worst",
        worst_free, worst_busy);
    end_test("busy_port_order", 40000);
  endtask

  // ------------------------------------------------------------------------
  // Both ports need data at once: the earlier deadline is served first
  // ------------------------------------------------------------------------

  task automatic test_port_order();
    frame_c blocker;
    frame_c late;
    frame_c early;
    int     wrong;
    begin_test("port_order");
    wrong    = 0;
    data_cap = 4;
    for (int round = 0; round < 10; round++) begin
      int unsigned early_port;
      early_port = round % Ports;
      // A burst of the blocker starts the rate gap, and both requests land in it
      blocker = request(1 - early_port, 1'b0, 0, MaxPayload, 0);
      blocker.req.deadline = 32'(cycle + 100000);
      late = request(1 - early_port, 1'b0, 0, 3000, 0);
      late.req.deadline = 32'(cycle + 5000);
      early = request(early_port, 1'b0, 0, 3000, 0);
      early.req.deadline = 32'(cycle + 300);
      for (int waited = 0; waited < 5000; waited++) begin
        if (late.first_ar_cycle >= 0 && early.first_ar_cycle >= 0) break;
        @(posedge clk);
      end
      if (early.first_ar_cycle > late.first_ar_cycle) begin
        wrong++;
        fail($sformatf("round %0d: frame with the later deadline read first", round));
      end
      wait_drained(40000, "port_order");
    end
    $display("  rounds with the later deadline served first: %0d of 10", wrong);
    end_test("port_order", 40000);
  endtask

  // ------------------------------------------------------------------------
  // Short frames fetched ahead on one port keep the port busy
  // ------------------------------------------------------------------------

  task automatic test_short_fetch_ahead();
    int unsigned lengths[2] = '{256, 1500};
    begin_test("short_fetch_ahead");
    write_segment(4, 4);
    write_segment(5, 24);
    wait_cycles(4);
    wire_framer = 1'b1;
    data_cap    = 8;
    for (int pass = 0; pass < 2; pass++) begin
      longint start_cycle;
      longint start_beats;
      longint sent_bytes;
      real    fill;
      int     frames_sent;
      // Fill the buffer ahead with the framer stopped, then let it drain
      data_blocked[0] = 1'b1;
      for (int n = 0; n < 8; n++) void'(request(0, 1'b0, 4 + pass, lengths[pass], -1));
      wait_cycles(300);
      data_blocked[0] = 1'b0;
      start_cycle = cycle;
      start_beats = wire_beats[0];
      frames_sent = 8;
      for (int waited = 0; waited < 40000 && frames_sent < 60; waited++) begin
        if (request_queue.size() < 2) begin
          void'(request(0, 1'b0, 4 + pass, lengths[pass], -1));
          frames_sent++;
        end
        @(posedge clk);
      end
      sent_bytes = (wire_beats[0] - start_beats) * EgressBytes;
      fill = real'(wire_beats[0] - start_beats) / real'(cycle - start_cycle);
      $display("  %0d-byte frames fetched ahead on port 0: payload beats on %0.3f of cycles",
               lengths[pass], fill);
      wait_drained(40000, "short_fetch_ahead");
    end
    end_test("short_fetch_ahead", 40000);
  endtask

  // ------------------------------------------------------------------------
  // Parity frames among data frames, retransmissions and probes
  // ------------------------------------------------------------------------

  task automatic test_parity_mixed();
    frame_c held[$];
    bit     all_done;
    begin_test("parity_mixed");

    // Framer of port 0 stopped: parity frames share the eight entries, and
    // the data frames between them are still read ahead
    data_cap        = 8;
    data_blocked[0] = 1'b1;
    for (int index = 0; index < 8; index++) begin
      if (index % 3 == 2) held.push_back(make_parity(0));
      else held.push_back(make_frame(0, 1'b0, 0, random_range(1, 1024), -1, '{}));
      request_queue.push_back(held[$]);
    end
    all_done = 1'b0;
    for (int waited = 0; waited < 3000 && !all_done; waited++) begin
      @(posedge clk);
      all_done = (request_queue.size() == 0);
      foreach (held[index]) all_done &= held[index].done_seen;
    end
    if (!all_done) fail("data frames between parity frames were not read ahead");
    foreach (held[index]) if (held[index].fd_seen) fail("descriptor taken while stopped");
    data_blocked[0] = 1'b0;
    wait_drained(20000, "parity_mixed");

    // Random mix on both ports with reordered read data and read errors
    latency_min        = 8;
    latency_max        = 90;
    reorder            = 1'b1;
    interleave         = 1'b1;
    ar_ready_percent   = 50;
    fd_ready_percent   = 50;
    beat_ready_percent = 60;
    retx_cap           = 4;
    for (int round = 0; round < 240; round++) begin
      int unsigned port;
      int unsigned run;
      port = random_range(0, Ports - 1);
      case ($urandom % 8)
        0, 1: begin
          run = random_range(1, 4);
          for (int index = 0; index < int'(run); index++) request_queue.push_back(make_parity(port));
        end
        2:       request_queue.push_back(make_probe(port));
        3:       void'(request(port, 1'b1, 0, random_length()));
        4:       void'(request_with_errors(port, 1'b0, 0, random_length(), -1, '{random_range(0, 2)}));
        default: void'(request(port, 1'b0, 0, random_length()));
      endcase
      wait_request_space();
    end
    end_test("parity_mixed", 400000);
  endtask

  // ------------------------------------------------------------------------
  // The frame after an aborted data frame leaves without a gap
  // ------------------------------------------------------------------------

  // The aborted frame fails in its first bursts while later ones are still
  // in the memory, and the short frame behind it can return first.
  task automatic test_abort_wire();
    begin_test("abort_wire");
    wire_framer  = 1'b1;
    reorder      = 1'b1;
    latency_min  = 1;
    latency_max  = 60;
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 4;
    for (int round = 0; round < 40; round++) begin
      int unsigned port;
      port = round % Ports;
      void'(request_with_errors(port, 1'b0, 0, 5056, -1, '{random_range(1, 30)}));
      void'(request(port, 1'b0, 0, random_range(64, 1500)));
      wait_request_space();
    end
    end_test("abort_wire", 200000);
  endtask

  // ------------------------------------------------------------------------
  // Groups of data frames and their parity frames leave without a gap
  // ------------------------------------------------------------------------

  task automatic test_parity_wire();
    int unsigned lengths[2] = '{1500, MaxPayload};
    int unsigned members[Ports];
    begin_test("parity_wire");
    gaps_seen = 0;
    write_segment(5, 24);
    wait_cycles(4);
    wire_framer  = 1'b1;
    r_gap_period = 10;
    r_gap_phase  = int'(random_range(0, 9));
    data_cap     = 8;
    for (int port = 0; port < Ports; port++) members[port] = 0;
    for (int round = 0; round < 160; round++) begin
      int unsigned port;
      port = round % Ports;
      if (members[port] == 4) begin
        for (int index = 0; index < 2; index++) request_queue.push_back(make_parity(port));
        members[port] = 0;
      end else begin
        if (port == 0) void'(request(port, 1'b0, 5, lengths[0]));
        else void'(request(port, 1'b0, 0, lengths[1]));
        members[port]++;
      end
      while (request_queue.size() > 2) @(posedge clk);
    end
    $display("  payload beats missing inside a frame: %0d", gaps_seen);
    end_test("parity_wire", 100000);
  endtask

  // ========================================================================
  // Sequence
  // ========================================================================

  // +only=NAME runs one test, for debugging. The unit target runs them all.
  string only_test;

  function automatic bit selected(string name);
    return (only_test == "") || (only_test == name);
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("only=%s", only_test)) only_test = "";
    void'($urandom(seed));
    set_defaults();
    cycle              = 0;
    errors             = 0;
    serial             = 0;
    bad_length_next    = 1'b0;
    bad_length_value   = 0;
    last_data_ar_cycle = -1;
    channel_backlog    = 0;
    ar_valid_since     = -1;
    current            = null;
    current_stray      = 1'b0;
    watch_retx         = null;
    for (int port = 0; port < Ports; port++) begin
      last_started[port] = 0;
      data_started[port] = null;
    end
    in_reset        = 1'b1;
    rst_n           = 1'b0;
    read_req_valid  = 1'b0;
    read_req        = '0;
    for (int stream = 0; stream < Cfg.num_streams; stream++) seg_bound[stream] = SegUnitsW'(128);
    ar_ready        = 1'b0;
    r_valid         = 1'b0;
    r               = '0;
    data_fd_ready   = '0;
    data_beat_ready = '0;
    retx_fd_ready   = '0;
    retx_beat_ready = '0;
    for (int region = 0; region < Regions; region++) region_busy[region] = 1'b0;
    for (int stream = 0; stream < Cfg.num_streams; stream++) segment_units[stream] = 128;
    reset_cycles = 4;
    while (reset_cycles > 0) @(posedge clk);
    wait_cycles(2);

    if (selected("lengths")) test_lengths();
    if (selected("segments_1k_boundaries")) test_segments();
    if (selected("fetch_ahead_both_ports")) test_fetch_ahead();
    if (selected("retx_overtakes_fetched_data")) test_retx_overtake();
    if (selected("reorder_backpressure")) test_reorder("reorder_backpressure", 220, 1'b0, 1'b0);
    if (selected("read_errors")) test_reorder("read_errors", 160, 1'b1, 1'b0);
    if (selected("stray_during_traffic")) test_reorder("stray_during_traffic", 80, 1'b0, 1'b1);
    if (selected("reset_mid_traffic")) test_reset();
    if (selected("stray_after_reset")) test_stray_after_reset();
    if (selected("throughput")) test_throughput();
    if (selected("retx_latency")) test_retx_latency();
    if (selected("probes")) test_probes();
    if (selected("gap_free_90")) test_gap_free();
    if (selected("gap_free_90_reorder")) test_gap_free_reorder();
    if (selected("gap_free_90_newest")) test_gap_free_newest();
    if (selected("port_order")) test_port_order();
    if (selected("short_fetch_ahead")) test_short_fetch_ahead();
    if (selected("split_fetch_ahead")) test_split_fetch_ahead();
    if (selected("parity_mixed")) test_parity_mixed();
    if (selected("parity_wire")) test_parity_wire();
    if (selected("abort_wire")) test_abort_wire();
    if (selected("short_retx_large_segment")) test_short_retx_large_segment();
    if (selected("early_start")) test_early_start();
    if (selected("early_start_adversary")) test_early_start_adversary();
    if (selected("both_ports_long")) test_both_ports_long();
    if (selected("short_retx_both_ports")) test_short_retx_both_ports();
    if (selected("long_retx_skew")) test_long_retx_skew();
    if (selected("busy_port_order")) test_busy_port_order();

    $display("tb_dram_rd: %0d passed, %0d failed, seed %0d", tests_passed, tests_failed, seed);
    $finish;
  end

endmodule
