// ==========================================================================
// jsn_report_rx.sv : receiver report parser of one ingress port
// ==========================================================================

module jsn_report_rx
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t    Cfg          = JsnCfgDefault,
    parameter int unsigned PortIndex    = 0,
    parameter type         report_t     = jsn_pkg::report_t,
    parameter type         swq_status_t = jsn_pkg::swq_status_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cfg_wr_valid_i,
    input  cfg_write_t                     cfg_wr_i,
    input  logic                           s_tvalid_i,
    output logic                           s_tready_o,
    input  logic         [EgressDataW-1:0] s_tdata_i,
    input  logic         [EgressKeepW-1:0] s_tkeep_i,
    input  logic                           s_tlast_i,
    input  logic                           s_tuser_i,
    output logic                           report_valid_o,
    output report_t                        report_o,
    output swq_status_t                    swq_status_o,
    input  logic                           swq_read_i,
    input  logic         [            9:0] swq_word_i,
    output logic                           swq_data_valid_o,
    output logic         [           31:0] swq_data_o,
    input  logic                           swq_pop_i,
    output count_pulse_t                   count_o,
    output logic                           active_o
);

  // ========================================================================
  // Sizes and constants
  // ========================================================================

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned StreamIdxW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned LaneCount = EgressKeepW;
  localparam int unsigned WordsPerBeat = EgressDataW / CsumW;
  localparam int unsigned NumLayouts = 4;
  localparam int unsigned BeatIndexW = 8;
  localparam int unsigned MaskBeats = 6;
  localparam int unsigned MaskIndexW = $clog2(MaskBeats);
  localparam int unsigned UdpHeaderBytes = 8;
  localparam int unsigned UdpLength = UdpHeaderBytes + ReportBytes;
  localparam int unsigned Ipv4HeaderBytes = 20;
  localparam int unsigned Ipv6HeaderBytes = 40;
  localparam int unsigned PortPositionW = 7;
  localparam int unsigned LaneW = $clog2(LaneCount);

  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeIpv6 = 16'h86DD;
  localparam logic [7:0] Ipv4VersionIhl = 8'h45;
  localparam logic [3:0] Ipv4Version = 4'h4;
  localparam logic [3:0] Ipv4MinIhl = 4'd5;
  localparam logic [15:0] OffsetMask = 16'h1FFF;
  localparam logic [3:0] Ipv6Version = 4'h6;
  localparam logic [15:0] FragmentMask = 16'h3FFF;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [7:0] ReportType = 8'h30;
  localparam logic [15:0] ReportPortReset = 16'h4A53;
  localparam logic [15:0] SumGood = 16'hFFFF;

  // Protocol and length words of the UDP pseudo-header, which lie outside
  // the frame bytes that are summed
  localparam logic [15:0] PseudoSeed = 16'(ProtocolUdp) + 16'(UdpLength);

  // Report bytes kept for report_t and the checks. The zero fields at 14
  // and 20 to 31 are not stored.
  localparam int unsigned BodySlots = 50;

  typedef logic [WordsPerBeat-1:0] word_mask_t;

  // ========================================================================
  // Header layouts
  // ========================================================================

  // Layout index is {IPv6, 802.1Q}, as in header_layout_e
  function automatic int unsigned ip_offset(input int unsigned layout);
    return ((layout % 2) != 0) ? 18 : 14;
  endfunction

  function automatic bit layout_ipv6(input int unsigned layout);
    return layout >= 2;
  endfunction

  function automatic int unsigned udp_offset(input int unsigned layout);
    return ip_offset(layout) + (layout_ipv6(layout) ? Ipv6HeaderBytes : Ipv4HeaderBytes);
  endfunction

  function automatic int unsigned report_offset(input int unsigned layout);
    return udp_offset(layout) + UdpHeaderBytes;
  endfunction

  function automatic int unsigned frame_end(input int unsigned layout);
    return report_offset(layout) + ReportBytes;
  endfunction

  // The UDP sum starts at the source address, which is followed directly
  // by the destination address and the UDP header in both IP versions.
  function automatic int unsigned udp_sum_start(input int unsigned layout);
    return ip_offset(layout) + (layout_ipv6(layout) ? 8 : 12);
  endfunction

  function automatic word_mask_t word_range(input int unsigned start, input int unsigned stop,
                                            input int unsigned beat);
    word_mask_t mask;
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      int unsigned position;
      position   = beat * LaneCount + 2 * word;
      mask[word] = (position >= start) && (position < stop);
    end
    return mask;
  endfunction

  function automatic word_mask_t udp_mask(input int unsigned layout, input int unsigned beat);
    return word_range(udp_sum_start(layout), frame_end(layout), beat);
  endfunction

  function automatic word_mask_t ip_mask(input int unsigned layout, input int unsigned beat);
    if (layout_ipv6(layout)) return '0;
    return word_range(ip_offset(layout), ip_offset(layout) + Ipv4HeaderBytes, beat);
  endfunction

  function automatic int unsigned last_beat(input int unsigned layout);
    return (frame_end(layout) - 1) / LaneCount;
  endfunction

  function automatic logic [EgressKeepW-1:0] last_keep(input int unsigned layout);
    return EgressKeepW'((64'(1) << (frame_end(layout) - last_beat(layout) * LaneCount)) - 1);
  endfunction

  // Report byte of each body slot
  function automatic int unsigned slot_byte(input int unsigned slot);
    if (slot < 14) return slot;
    if (slot < 18) return slot + 2;
    return slot + 14;
  endfunction

  function automatic int unsigned byte_slot(input int unsigned report_byte);
    if (report_byte < 14) return report_byte;
    if (report_byte < 20) return report_byte - 2;
    return report_byte - 14;
  endfunction

  function automatic logic [7:0] beat_byte(input logic [EgressDataW-1:0] data,
                                           input int unsigned position);
    return data[8*position+:8];
  endfunction

  function automatic logic [15:0] beat_be16(input logic [EgressDataW-1:0] data,
                                            input int unsigned position);
    return {data[8*position+:8], data[8*(position+1)+:8]};
  endfunction

  // ========================================================================
  // Configuration copy
  // ========================================================================

  logic                  stream_enable_q [NumStreams];
  logic [           7:0] stream_session_q[NumStreams];
  logic [          15:0] report_port_q;
  logic                  cfg_stream_hit;
  logic [StreamIdxW-1:0] cfg_stream;

  assign cfg_stream = StreamIdxW'(cfg_wr_i.addr[6+:StreamW]);
  assign cfg_stream_hit = cfg_wr_valid_i && (cfg_wr_i.addr[5:0] == StrCtrl) &&
      (cfg_wr_i.addr[ApbAddrW-1:6+StreamW] == RegStreamBase[ApbAddrW-1:6+StreamW]) &&
      (32'(cfg_wr_i.addr[6+:StreamW]) < NumStreams);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        stream_enable_q[s]  <= 1'b0;
        stream_session_q[s] <= '0;
      end
      report_port_q <= ReportPortReset;
    end else if (cfg_wr_valid_i) begin
      if (cfg_stream_hit) begin
        stream_enable_q[cfg_stream]  <= cfg_wr_i.data[0];
        stream_session_q[cfg_stream] <= cfg_wr_i.data[15:8];
      end
      if (cfg_wr_i.addr == RegReportPort) report_port_q <= cfg_wr_i.data[15:0];
    end
  end

  // ========================================================================
  // Beat position and layout
  // ========================================================================

  logic                            accept;
  logic                            first_beat;
  logic           [BeatIndexW-1:0] beat_index_q;
  header_layout_e                  layout_q;
  header_layout_e                  layout_now;
  header_layout_e                  beat_layout;
  logic           [          15:0] outer_type;
  logic           [          15:0] ether_type;
  logic                            vlan_now;
  logic                            ipv6_now;
  logic                            ip_now;

  assign s_tready_o  = rst_n;
  assign accept      = s_tvalid_i && s_tready_o;
  assign first_beat  = (beat_index_q == '0);

  assign outer_type  = beat_be16(s_tdata_i, 12);
  assign vlan_now    = (outer_type == EtherTypeVlan);
  assign ether_type  = vlan_now ? beat_be16(s_tdata_i, 16) : outer_type;
  assign ipv6_now    = (ether_type == EtherTypeIpv6);
  assign ip_now      = ipv6_now || (ether_type == EtherTypeIpv4);
  assign layout_now  = header_layout_e'({ipv6_now, vlan_now});
  assign beat_layout = first_beat ? layout_now : layout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      layout_q     <= LayoutV4;
    end else if (accept) begin
      if (s_tlast_i) beat_index_q <= '0;
      else if (beat_index_q != '1) beat_index_q <= beat_index_q + 1'b1;
      if (first_beat) layout_q <= layout_now;
    end
  end

  // ========================================================================
  // Header fields by layout
  // ========================================================================

  logic       [ NumLayouts-1:0] ip_ok_by_layout;
  logic       [           15:0] port_by_layout     [NumLayouts];
  logic       [           15:0] length_by_layout   [NumLayouts];
  logic       [           15:0] checksum_by_layout [NumLayouts];
  logic       [ BeatIndexW-1:0] checksum_beat      [NumLayouts];
  logic       [ BeatIndexW-1:0] last_beat_by_layout[NumLayouts];
  logic       [EgressKeepW-1:0] last_keep_by_layout[NumLayouts];
  word_mask_t                   ip_mask_table      [NumLayouts] [MaskBeats];
  word_mask_t                   udp_mask_table     [NumLayouts] [MaskBeats];

  for (genvar layout = 0; layout < NumLayouts; layout++) begin : g_layout
    localparam int unsigned Ip = ip_offset(layout);
    localparam int unsigned Udp = udp_offset(layout);

    // IP header, always inside beat 0
    if (layout_ipv6(layout)) begin : g_ipv6
      assign ip_ok_by_layout[layout] = (s_tdata_i[8*Ip+4+:4] == Ipv6Version) && (beat_be16(
          s_tdata_i, Ip + 4
      ) == 16'(UdpLength)) && (beat_byte(
          s_tdata_i, Ip + 6
      ) == ProtocolUdp);
    end else begin : g_ipv4
      assign ip_ok_by_layout[layout] = (beat_byte(
          s_tdata_i, Ip
      ) == Ipv4VersionIhl) && (beat_be16(
          s_tdata_i, Ip + 2
      ) == 16'(Ipv4HeaderBytes + UdpLength)) && ((beat_be16(
          s_tdata_i, Ip + 6
      ) & FragmentMask) == '0) && (beat_byte(
          s_tdata_i, Ip + 9
      ) == ProtocolUdp);
    end

    // UDP header fields, port and length in beat 1
    assign port_by_layout[layout] = beat_be16(s_tdata_i, (Udp + 2) % LaneCount);
    assign length_by_layout[layout] = beat_be16(s_tdata_i, (Udp + 4) % LaneCount);
    assign checksum_by_layout[layout] = beat_be16(s_tdata_i, (Udp + 6) % LaneCount);
    assign checksum_beat[layout] = BeatIndexW'((Udp + 6) / LaneCount);

    assign last_beat_by_layout[layout] = BeatIndexW'(last_beat(layout));
    assign last_keep_by_layout[layout] = last_keep(layout);

    for (genvar beat = 0; beat < MaskBeats; beat++) begin : g_beat
      assign ip_mask_table[layout][beat]  = ip_mask(layout, beat);
      assign udp_mask_table[layout][beat] = udp_mask(layout, beat);
    end
  end

  // ========================================================================
  // Frame checks
  // ========================================================================

  logic                  ip_ok_now;
  logic                  udp_ok_now;
  logic                  keep_ok_now;
  logic                  frame_ok_q;
  logic                  frame_ok_next;
  logic                  checksum_zero_q;
  logic                  checksum_zero_next;
  logic                  candidate;
  logic [MaskIndexW-1:0] mask_index;

  assign ip_ok_now = ip_now && ip_ok_by_layout[layout_now];
  assign udp_ok_now = (port_by_layout[layout_q] == report_port_q) &&
      (length_by_layout[layout_q] == 16'(UdpLength));

  // Every beat but the last is full, and the last ends the report exactly
  always_comb begin
    if (!s_tlast_i) keep_ok_now = &s_tkeep_i;
    else begin
      keep_ok_now = (beat_index_q == last_beat_by_layout[beat_layout]) &&
          (s_tkeep_i == last_keep_by_layout[beat_layout]);
    end
  end

  always_comb begin
    frame_ok_next = (first_beat || frame_ok_q) && keep_ok_now;
    if (first_beat) frame_ok_next = frame_ok_next && ip_ok_now;
    if (beat_index_q == BeatIndexW'(1)) frame_ok_next = frame_ok_next && udp_ok_now;
  end

  assign checksum_zero_next = (!first_beat && (beat_index_q == checksum_beat[layout_q])) ?
      (checksum_by_layout[layout_q] == '0) : checksum_zero_q;

  // Frames that fail early leave the body and the adders idle
  assign candidate = first_beat ? ip_ok_now : frame_ok_q;
  // Beat 5 and later hold no summed word
  assign mask_index = (beat_index_q < BeatIndexW'(MaskBeats)) ? MaskIndexW'(beat_index_q) :
      MaskIndexW'(MaskBeats - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ok_q      <= 1'b0;
      checksum_zero_q <= 1'b0;
    end else if (accept) begin
      frame_ok_q      <= frame_ok_next;
      checksum_zero_q <= checksum_zero_next;
    end
  end

  // ========================================================================
  // UDP destination port of any frame
  // ========================================================================

  // A UDP frame sent to REPORT_PORT that is not accepted is counted as a
  // rejected report. The port is found after an IPv4 header of any length
  // (options included) or a fixed IPv6 header, and only in an unfragmented
  // or first-fragment packet, which are the frames that carry a UDP header.
  logic                     udp_now;
  logic [PortPositionW-1:0] port_position_now;
  logic                     udp_q;
  logic [PortPositionW-1:0] port_position_q;
  logic [             15:0] port_field;
  logic                     port_in_beat;
  logic                     port_match_q;
  logic                     port_match_next;

  always_comb begin
    logic [15:0] ipv4_fragment;
    logic [ 3:0] ihl;
    logic [ 7:0] ipv4_protocol;
    logic [ 3:0] ip_version;
    logic [ 7:0] next_header;

    ip_version = vlan_now ? s_tdata_i[8*ip_offset(1)+4+:4] : s_tdata_i[8*ip_offset(0)+4+:4];
    ihl = vlan_now ? s_tdata_i[8*ip_offset(1)+:4] : s_tdata_i[8*ip_offset(0)+:4];
    ipv4_fragment = vlan_now ? beat_be16(s_tdata_i, ip_offset(1) + 6) :
        beat_be16(s_tdata_i, ip_offset(0) + 6);
    ipv4_protocol = vlan_now ? beat_byte(s_tdata_i, ip_offset(1) + 9) :
        beat_byte(s_tdata_i, ip_offset(0) + 9);
    next_header = vlan_now ? beat_byte(s_tdata_i, ip_offset(1) + 6) :
        beat_byte(s_tdata_i, ip_offset(0) + 6);

    if (ipv6_now) begin
      udp_now = (ip_version == Ipv6Version) && (next_header == ProtocolUdp);
      port_position_now = PortPositionW'(ip_offset(int'(vlan_now)) + Ipv6HeaderBytes + 2);
    end else begin
      udp_now = ip_now && (ip_version == Ipv4Version) && (ihl >= Ipv4MinIhl) &&
          ((ipv4_fragment & OffsetMask) == '0) && (ipv4_protocol == ProtocolUdp);
      port_position_now = PortPositionW'(ip_offset(int'(vlan_now)) + 2) +
          PortPositionW'({ihl, 2'b00});
    end
  end

  // The port lies in beat 1 or 2 and starts at an even byte
  always_comb begin
    logic [LaneW-1:0] lane;
    lane       = port_position_q[LaneW-1:0];
    port_field = '0;
    for (int even = 0; even < LaneCount; even += 2) begin
      if (lane == LaneW'(even)) port_field = beat_be16(s_tdata_i, even);
    end
    port_in_beat = udp_q && !first_beat &&
        (beat_index_q == BeatIndexW'(port_position_q >> LaneW)) &&
        s_tkeep_i[lane] && s_tkeep_i[lane+1'b1];
  end

  assign port_match_next = !first_beat &&
      (port_match_q || (port_in_beat && (port_field == report_port_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_q           <= 1'b0;
      port_position_q <= '0;
      port_match_q    <= 1'b0;
    end else if (accept) begin
      port_match_q <= port_match_next;
      if (first_beat) begin
        udp_q           <= udp_now;
        port_position_q <= port_position_now;
      end
    end
  end

  // ========================================================================
  // Report body
  // ========================================================================

  logic [7:0] body_q   [BodySlots];
  logic [7:0] body_byte[BodySlots];
  logic       body_load[BodySlots];

  for (genvar slot = 0; slot < BodySlots; slot++) begin : g_slot
    logic [           7:0] byte_by_layout[NumLayouts];
    logic [BeatIndexW-1:0] beat_by_layout[NumLayouts];

    for (genvar layout = 0; layout < NumLayouts; layout++) begin : g_layout
      localparam int unsigned Offset = report_offset(layout) + slot_byte(slot);
      assign byte_by_layout[layout] = beat_byte(s_tdata_i, Offset % LaneCount);
      assign beat_by_layout[layout] = BeatIndexW'(Offset / LaneCount);
    end

    // No report byte lies in beat 0, so the registered layout applies
    assign body_byte[slot] = byte_by_layout[layout_q];
    assign body_load[slot] = accept && !first_beat && frame_ok_q &&
        (beat_index_q == beat_by_layout[layout_q]);
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BodySlots; slot++) begin
      if (body_load[slot]) body_q[slot] <= body_byte[slot];
    end
  end

  // ========================================================================
  // Checksums
  // ========================================================================

  logic       [WordsPerBeat-1:0][CsumW-1:0] beat_words;
  logic       [WordsPerBeat-1:0][CsumW-1:0] ip_words;
  logic       [WordsPerBeat-1:0][CsumW-1:0] udp_words;
  word_mask_t                               ip_mask_now;
  word_mask_t                               udp_mask_now;
  logic                                     ip_tree_valid;
  logic                                     udp_tree_valid;
  logic       [       CsumW-1:0]            ip_tree_sum;
  logic       [       CsumW-1:0]            udp_tree_sum;
  logic       [       CsumW-1:0]            ip_acc_q;
  logic       [       CsumW-1:0]            udp_acc_q;
  logic                                     tree_last_q;
  logic       [       CsumW-1:0]            ip_sum;
  logic       [       CsumW-1:0]            udp_sum;

  assign ip_mask_now  = candidate ? ip_mask_table[beat_layout][mask_index] : '0;
  assign udp_mask_now = candidate ? udp_mask_table[beat_layout][mask_index] : '0;

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_word
    assign beat_words[word] = beat_be16(s_tdata_i, 2 * word);
    assign ip_words[word]   = ip_mask_now[word] ? beat_words[word] : '0;
    assign udp_words[word]  = udp_mask_now[word] ? beat_words[word] : '0;
  end

  jsn_csum_tree #(
      .NUM_WORDS(WordsPerBeat),
      .PIPELINE (0)
  ) u_ip_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_words (ip_words),
      .out_valid(ip_tree_valid),
      .out_sum  (ip_tree_sum)
  );

  jsn_csum_tree #(
      .NUM_WORDS(WordsPerBeat),
      .PIPELINE (0)
  ) u_udp_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_words (udp_words),
      .out_valid(udp_tree_valid),
      .out_sum  (udp_tree_sum)
  );

  // The accumulators hold the beats before the one leaving the trees and
  // restart after a frame's last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_last_q <= 1'b0;
      ip_acc_q    <= '0;
      udp_acc_q   <= PseudoSeed;
    end else begin
      if (accept) tree_last_q <= s_tlast_i;
      if (ip_tree_valid) ip_acc_q <= tree_last_q ? '0 : ip_sum;
      if (udp_tree_valid) udp_acc_q <= tree_last_q ? PseudoSeed : udp_sum;
    end
  end

  assign ip_sum  = csum_add(ip_acc_q, ip_tree_sum);
  assign udp_sum = csum_add(udp_acc_q, udp_tree_sum);

  // ========================================================================
  // Frame end
  // ========================================================================

  logic end_q;
  logic end_ok_q;
  logic end_ipv6_q;
  logic end_zero_q;
  logic end_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q      <= 1'b0;
      end_ok_q   <= 1'b0;
      end_ipv6_q <= 1'b0;
      end_zero_q <= 1'b0;
      end_port_q <= 1'b0;
    end else begin
      end_q <= accept && s_tlast_i;
      if (accept && s_tlast_i) begin
        end_ok_q   <= frame_ok_next && !s_tuser_i;
        end_ipv6_q <= beat_layout inside {LayoutV6, LayoutV6Vlan};
        end_zero_q <= checksum_zero_next;
        end_port_q <= port_match_next;
      end
    end
  end

  // ========================================================================
  // Acceptance
  // ========================================================================

  logic    [           7:0] body_type;
  logic    [           7:0] body_session;
  logic    [           7:0] body_stream;
  logic    [StreamIdxW-1:0] stream_index;
  logic                     stream_ok;
  logic                     ip_sum_ok;
  logic                     udp_sum_ok;
  logic                     accept_report;
  report_t                  report_next;

  assign body_type = body_q[byte_slot(0)];
  assign body_session = body_q[byte_slot(1)];
  assign body_stream = body_q[byte_slot(2)];
  assign stream_index = StreamIdxW'(body_stream);
  assign stream_ok = (32'(body_stream) < NumStreams) && stream_enable_q[stream_index] &&
      (stream_session_q[stream_index] == body_session);

  // A zero UDP checksum means none over IPv4 and is invalid over IPv6
  assign ip_sum_ok = end_ipv6_q || (ip_sum == SumGood);
  assign udp_sum_ok = end_ipv6_q ? (!end_zero_q && (udp_sum == SumGood)) :
      (end_zero_q || (udp_sum == SumGood));

  assign accept_report = end_q && end_ok_q && (body_type == ReportType) && stream_ok &&
      ip_sum_ok && udp_sum_ok;

  always_comb begin
    report_next = '0;
    report_next.port = PortW'(PortIndex);
    report_next.stream = StreamW'(body_stream);
    report_next.path = PathW'(body_q[byte_slot(3)]);
    for (int i = 0; i < 4; i++) begin
      report_next.ack_point[8*(3-i)+:8] = body_q[byte_slot(4+i)];
      report_next.base[8*(3-i)+:8]      = body_q[byte_slot(8+i)];
      report_next.echo_time[8*(3-i)+:8] = body_q[byte_slot(16+i)];
    end
    report_next.loss_fraction = {body_q[byte_slot(12)], body_q[byte_slot(13)]};
    for (int i = 0; i < LossMapBits / 8; i++) begin
      report_next.loss_map[8*i+:8] = body_q[byte_slot(32+i)];
    end
  end

  always_ff @(posedge clk) begin
    if (accept_report) report_o <= report_next;
  end

  // ========================================================================
  // Software receive queue
  // ========================================================================

  logic swq_stored;
  logic swq_dropped;
  logic swq_active;

  jsn_report_rx_swq #(
      .Cfg         (Cfg),
      .swq_status_t(swq_status_t)
  ) u_swq (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid_i(accept),
      .beat_last_i (s_tlast_i),
      .beat_user_i (s_tuser_i),
      .beat_keep_i (s_tkeep_i),
      .beat_data_i (s_tdata_i),
      .discard_i   (accept_report),
      .stored_o    (swq_stored),
      .dropped_o   (swq_dropped),
      .status_o    (swq_status_o),
      .read_i      (swq_read_i),
      .word_i      (swq_word_i),
      .data_valid_o(swq_data_valid_o),
      .data_o      (swq_data_o),
      .pop_i       (swq_pop_i),
      .active_o    (swq_active)
  );

  // ========================================================================
  // Outputs and counters
  // ========================================================================

  localparam global_count_e CountAccepted = (PortIndex == 0) ? CntReportsAccepted0 :
      CntReportsAccepted1;
  localparam global_count_e CountSwFrames = (PortIndex == 0) ? CntSwFrames0 : CntSwFrames1;
  localparam global_count_e CountSwDrops = (PortIndex == 0) ? CntSwDrops0 : CntSwDrops1;
  localparam global_count_e CountRejected = (PortIndex == 0) ? CntReportsRejected0 :
      CntReportsRejected1;

  logic reject_report;

  assign reject_report = end_q && end_port_q && !accept_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_o <= 1'b0;
      count_o        <= '0;
    end else begin
      report_valid_o         <= accept_report;
      count_o                <= '0;
      count_o[CountAccepted] <= accept_report;
      count_o[CountSwFrames] <= swq_stored;
      count_o[CountSwDrops]  <= swq_dropped;
      count_o[CountRejected] <= reject_report;
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // Beats, bus writes and window accesses open the gate in their own cycle.
  // The checksum trees, the frame end and the registered pulses keep it
  // open until they have drained.
  assign active_o = s_tvalid_i || cfg_wr_valid_i || swq_read_i || swq_pop_i || ip_tree_valid ||
      udp_tree_valid || end_q || report_valid_o || (count_o != '0) || swq_active;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (PortIndex < 2)
    else $fatal(1, "jsn_report_rx: PortIndex %0d has no counters", PortIndex);
    for (int layout = 0; layout < NumLayouts; layout++) begin
      assert ((udp_offset(
          layout
      ) + 2) / LaneCount == 1 && (udp_offset(
          layout
      ) + 5) / LaneCount == 1)
      else $fatal(1, "jsn_report_rx: UDP port and length of layout %0d leave beat 1", layout);
      assert (last_beat(layout) < 5 && report_offset(layout) >= LaneCount)
      else $fatal(1, "jsn_report_rx: report of layout %0d outside beats 1 to 4", layout);
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> s_tready_o)
  else $error("jsn_report_rx: tready low out of reset");

  a_tree_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ip_tree_valid == udp_tree_valid) && (end_q == (udp_tree_valid && tree_last_q)))
  else $error("jsn_report_rx: checksum trees out of step with the frame end");

  a_report_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid_o |=> !report_valid_o [* 3])
  else $error("jsn_report_rx: two reports closer than four cycles");

  a_report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report_valid_o |-> (report_o.port == PortW'(PortIndex)) &&
                       (32'(report_o.stream) < NumStreams))
  else $error("jsn_report_rx: report with a wrong port or stream");

  a_report_or_queue :
  assert property (@(posedge clk) disable iff (!rst_n) end_q |-> $onehot(
      {accept_report, swq_stored, swq_dropped}
  ))
  else $error("jsn_report_rx: frame end with no single outcome");

  a_count_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {count_o[CountAccepted], count_o[CountSwFrames], count_o[CountSwDrops]}
  ))
  else $error("jsn_report_rx: two outcomes counted for one frame");

  a_rejected_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_o[CountRejected] |-> count_o[CountSwFrames] || count_o[CountSwDrops])
  else $error("jsn_report_rx: rejected report neither queued nor dropped");

  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_tvalid_i || cfg_wr_valid_i || swq_read_i || swq_pop_i |-> active_o)
  else $error("jsn_report_rx: input taken with the clock gate closed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
