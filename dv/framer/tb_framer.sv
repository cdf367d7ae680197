// ==========================================================================
// tb_framer.sv : unit testbench of the framers and template RAM
// ==========================================================================

module tb_framer;
  import jsn_pkg::*;

  localparam jsn_cfg_t Cfg = JsnCfgFull;
  localparam int Ports = Cfg.num_ports;
  localparam int Bytes = EgressDataW / 8;
  localparam int Templates = Cfg.num_templates;
  localparam int Streams = Cfg.num_streams;
  localparam int Paths = Cfg.num_paths;
  localparam longint WatchdogCycles = 4_000_000;
  localparam int DrainLimit = 400_000;
  localparam real ThroughputTarget = 1.0;

  typedef byte unsigned byte_q_t[$];

  // ========================================================================
  // Parity groups
  // ========================================================================

  class group_c;
    int unsigned        gid;
    int unsigned        port;
    int unsigned        ctx;
    int unsigned        slot;
    int unsigned        stream;
    int unsigned        path;
    int unsigned        number;
    int unsigned        k;
    int unsigned        r;
    int unsigned        sent;
    int unsigned        template_index;
    int unsigned        max_length;
    bit          [31:0] first_seq;
    bit                 poisoned;
    string              member_lines   [$];
  endclass

  // ========================================================================
  // Frame records
  // ========================================================================

  class frame_c;
    int unsigned  id;
    int unsigned  port;
    bit           retx;
    bit           probe;
    int unsigned  layout;
    int unsigned  template_index;
    int unsigned  length;
    byte unsigned payload        [];
    frame_desc_t  fd;
    bit           aborted;
    int           abort_at;
    int unsigned  abort_bytes;
    int unsigned  presented;
    longint       release_cycle;
    int unsigned  session;
    int unsigned  path_seq;
    bit           member;
    bit           parity;
    int unsigned  row;
    group_c       group;
  endclass

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } cfg_entry_t;

  // ========================================================================
  // DUT
  // ========================================================================

  logic                                       clk;
  logic                                       rst_n;
  time_t                                      time_now;
  logic                                       cfg_wr_valid;
  cfg_write_t                                 cfg_wr;

  logic          [Ports-1:0]                  data_fd_valid;
  logic          [Ports-1:0]                  data_fd_ready;
  frame_desc_t                                data_fd           [Ports];
  logic          [Ports-1:0]                  data_beat_valid;
  logic          [Ports-1:0]                  data_beat_ready;
  egress_beat_t                               data_beat         [Ports];
  logic          [Ports-1:0]                  retx_fd_valid;
  logic          [Ports-1:0]                  retx_fd_ready;
  frame_desc_t                                retx_fd           [Ports];
  logic          [Ports-1:0]                  retx_beat_valid;
  logic          [Ports-1:0]                  retx_beat_ready;
  egress_beat_t                               retx_beat         [Ports];

  logic          [Ports-1:0]                  tpl_req_valid;
  logic          [Ports-1:0]                  tpl_req_ready;
  template_req_t                              tpl_req           [Ports];
  logic          [Ports-1:0]                  tpl_rsp_valid;
  template_rsp_t                              tpl_rsp           [Ports];

  logic          [Ports-1:0]                  m_tvalid;
  logic          [Ports-1:0]                  m_tready;
  logic          [Ports-1:0][EgressDataW-1:0] m_tdata;
  logic          [Ports-1:0][EgressKeepW-1:0] m_tkeep;
  logic          [Ports-1:0]                  m_tlast;
  logic          [Ports-1:0]                  m_tuser;
  logic          [Ports-1:0]                  frame_start;
  logic          [Ports-1:0]                  depart_valid;
  depart_t                                    departure         [Ports];
  count_pulse_t                               count             [Ports];
  logic          [Ports-1:0]                  parity_done_valid;
  parity_done_t                               parity_done       [Ports];
  logic                                       template_active;

  jsn_template_ram #(
      .Cfg(Cfg)
  ) u_templates (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wr_valid_i(cfg_wr_valid),
      .cfg_wr_i      (cfg_wr),
      .rd_req_valid_i(tpl_req_valid),
      .rd_req_ready_o(tpl_req_ready),
      .rd_req_i      (tpl_req),
      .rd_rsp_valid_o(tpl_rsp_valid),
      .rd_rsp_o      (tpl_rsp),
      .active_o      (template_active)
  );

  // Each framer runs on its own gated clock, enabled by its activity as at
  // the top level. +UNGATED keeps the gates open in every cycle.
  logic [Ports-1:0] framer_clk;
  logic [Ports-1:0] framer_active;
  bit               ungated;

  initial ungated = $test$plusargs("UNGATED");

  for (genvar port = 0; port < Ports; port++) begin : g_port
    jsn_clock_gate u_gate (
        .clk_i    (clk),
        .en_i     (framer_active[port] || ungated),
        .test_en_i(1'b0),
        .clk_o    (framer_clk[port])
    );

    jsn_framer #(
        .Cfg      (Cfg),
        .PortIndex(port)
    ) dut (
        .clk                (framer_clk[port]),
        .rst_n              (rst_n),
        .time_i             (time_now),
        .cfg_wr_valid_i     (cfg_wr_valid),
        .cfg_wr_i           (cfg_wr),
        .data_fd_valid_i    (data_fd_valid[port]),
        .data_fd_ready_o    (data_fd_ready[port]),
        .data_fd_i          (data_fd[port]),
        .data_beat_valid_i  (data_beat_valid[port]),
        .data_beat_ready_o  (data_beat_ready[port]),
        .data_beat_i        (data_beat[port]),
        .retx_fd_valid_i    (retx_fd_valid[port]),
        .retx_fd_ready_o    (retx_fd_ready[port]),
        .retx_fd_i          (retx_fd[port]),
        .retx_beat_valid_i  (retx_beat_valid[port]),
        .retx_beat_ready_o  (retx_beat_ready[port]),
        .retx_beat_i        (retx_beat[port]),
        .tpl_req_valid_o    (tpl_req_valid[port]),
        .tpl_req_ready_i    (tpl_req_ready[port]),
        .tpl_req_o          (tpl_req[port]),
        .tpl_rsp_valid_i    (tpl_rsp_valid[port]),
        .tpl_rsp_i          (tpl_rsp[port]),
        .m_tvalid_o         (m_tvalid[port]),
        .m_tready_i         (m_tready[port]),
        .m_tdata_o          (m_tdata[port]),
        .m_tkeep_o          (m_tkeep[port]),
        .m_tlast_o          (m_tlast[port]),
        .m_tuser_o          (m_tuser[port]),
        .frame_start_o      (frame_start[port]),
        .depart_valid_o     (depart_valid[port]),
        .depart_o           (departure[port]),
        .count_o            (count[port]),
        .parity_done_valid_o(parity_done_valid[port]),
        .parity_done_o      (parity_done[port]),
        .active_o           (framer_active[port])
    );
  end

  // ========================================================================
  // Clock, cycle count and watchdog
  // ========================================================================

  longint cycle;
  int     errors;
  int     messages;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog: run passed %0d cycles", WatchdogCycles);
      $display("tb_framer: 0 passed, 1 failed");
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (messages < 60) $display("[%0d] ERROR %s", cycle, text);
    messages++;
  endfunction

  // ========================================================================
  // Activity on the free-running clock
  // ========================================================================

  // Checked on the testbench clock, because the framers' own assertions see
  // no edge while their gates are closed
  localparam int unsigned ParityBanks = jsn_parity_pkg::ParityRows;

  logic   [Ports-1:0]                  parity_meta_en;
  logic   [Ports-1:0][ParityBanks-1:0] parity_bank_en;
  longint                              active_cycles  [Ports];
  longint                              clocked_cycles;
  string                               gate_mode;

  for (genvar port = 0; port < Ports; port++) begin : g_activity
    assign parity_meta_en[port] = g_port[port].dut.u_parity.u_parity.meta_en;
    for (genvar row = 0; row < ParityBanks; row++) begin : g_row
      assign parity_bank_en[port][row] = g_port[port].dut.u_parity.u_parity.g_store[row].even_en
          || g_port[port].dut.u_parity.u_parity.g_store[row].odd_en;
    end
  end

  initial begin
    clocked_cycles = 0;
    for (int port = 0; port < Ports; port++) active_cycles[port] = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      clocked_cycles++;
      for (int port = 0; port < Ports; port++) begin
        if (framer_active[port]) begin
          active_cycles[port]++;
        end else begin
          if (cfg_wr_valid || data_fd_valid[port] || data_beat_valid[port] || retx_fd_valid[port]
              || retx_beat_valid[port] || tpl_rsp_valid[port]) begin
            fail($sformatf("port %0d: framer inactive with an input valid", port));
          end
          if (parity_meta_en[port] || (|parity_bank_en[port])) begin
            fail($sformatf("port %0d: parity RAM enabled while the framer is inactive", port));
          end
          if (m_tvalid[port] || tpl_req_valid[port] || parity_done_valid[port]) begin
            fail($sformatf("port %0d: framer output valid while the framer is inactive", port));
          end
        end
      end
    end
  end

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ========================================================================
  // Header layouts (0 IPv4, 1 IPv4 with 802.1Q, 2 IPv6, 3 IPv6 with 802.1Q)
  // ========================================================================

  function automatic bit layout_ipv6(int unsigned layout);
    return layout >= 2;
  endfunction

  function automatic bit layout_vlan(int unsigned layout);
    return layout[0];
  endfunction

  // Ethernet to UDP, table 6.1 without the application header
  function automatic int unsigned network_bytes(int unsigned layout);
    case (layout)
      0:       return 42;
      1:       return 46;
      2:       return 62;
      default: return 66;
    endcase
  endfunction

  function automatic int unsigned header_bytes(int unsigned layout);
    return network_bytes(layout) + AppHeaderBytes;
  endfunction

  function automatic int unsigned ip_offset(int unsigned layout);
    return layout_vlan(layout) ? 18 : 14;
  endfunction

  function automatic int unsigned udp_offset(int unsigned layout);
    return network_bytes(layout) - 8;
  endfunction

  // ========================================================================
  // Ones'-complement arithmetic
  // ========================================================================

  function automatic longint unsigned sum_words(const ref byte_q_t data, input int first,
                                                input int count_bytes);
    longint unsigned sum;
    sum = 0;
    for (int i = 0; i < count_bytes; i += 2) begin
      longint unsigned word;
      word = longint'(data[first+i]) << 8;
      if (i + 1 < count_bytes) word |= longint'(data[first+i+1]);
      sum += word;
    end
    return sum;
  endfunction

  function automatic bit [15:0] fold(longint unsigned sum);
    while ((sum >> 16) != 0) sum = (sum & 64'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  function automatic void put16(ref byte_q_t data, input int offset, input bit [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  // Payload checksum partial as in the descriptor (section 3.2)
  function automatic bit [15:0] payload_partial(const ref byte unsigned payload[]);
    longint unsigned sum;
    sum = 0;
    for (int i = 0; i < payload.size(); i += 2) begin
      longint unsigned word;
      word = longint'(payload[i]) << 8;
      if (i + 1 < payload.size()) word |= longint'(payload[i+1]);
      sum += word;
    end
    return fold(sum);
  endfunction

  // ========================================================================
  // Reference model state
  // ========================================================================

  byte unsigned        templates             [Templates] [TemplateBytes];
  int unsigned         template_layout       [Templates];
  int unsigned         session_model         [  Streams];
  int unsigned         path_seq_model        [    Ports] [        Paths];

  frame_c              data_queue            [    Ports] [            $];
  frame_c              retx_queue            [    Ports] [            $];
  egress_beat_t        data_beats            [    Ports] [            $];
  egress_beat_t        retx_beats            [    Ports] [            $];
  longint              data_beat_time        [    Ports] [            $];
  longint              retx_beat_time        [    Ports] [            $];
  frame_c              expected              [    Ports] [            $];
  cfg_entry_t          cfg_queue             [        $];

  byte_q_t             rx_bytes              [    Ports];
  bit                  rx_in_frame           [    Ports];
  bit           [31:0] rx_depart             [    Ports];
  bit                  expect_reset_beat     [    Ports];
  int unsigned         rx_order              [    Ports] [            $];

  int unsigned         frame_serial;
  int unsigned         frames_good;
  int unsigned         frames_aborted;
  int unsigned         frames_retx;
  int unsigned         frames_layout         [        4];
  int unsigned         reset_beats;
  int unsigned         csum_ffff_frames;
  int unsigned         pcap_frames           [    Ports];
  int                  pcap_file             [    Ports];

  // Parity model
  int                  parity_dump;
  int unsigned         group_serial;
  parity_done_t        done_expected         [    Ports] [            $];
  int unsigned         parity_frames_sent;
  int unsigned         parity_frames_counted;
  int unsigned         parity_frames_whole;
  int unsigned         poisoned_sent;
  int unsigned         poisoned_counted;
  int unsigned         groups_closed;
  int unsigned         dones_seen;
  int unsigned         feed_level_max;
  int unsigned         feed_stalls;

  // Stimulus controls
  int                  fd_rate;
  int                  ready_rate;
  int                  cfg_rate;
  bit                  tod_frozen;
  int unsigned         tod_step;
  int                  reset_cycles_left;
  bit                  reset_release_pending;
  frame_c              after_reset           [        $];
  longint              reset_release_cycle;
  bit                  first_take_pending    [    Ports];

  // Handshakes seen in the current cycle
  bit                  cfg_issued;
  cfg_entry_t          cfg_issued_entry;
  int                  cfg_gap;

  // Throughput window
  bit                  measure;
  longint              measure_first         [    Ports];
  longint              measure_last          [    Ports];
  longint              measure_beats         [    Ports];

  // ========================================================================
  // pcap files
  // ========================================================================

  string               pcap_dir;

  function automatic void put_le32(int file, bit [31:0] value);
    for (int i = 0; i < 4; i++) $fwrite(file, "%c", value[8*i+:8]);
  endfunction

  function automatic void put_le16(int file, bit [15:0] value);
    for (int i = 0; i < 2; i++) $fwrite(file, "%c", value[8*i+:8]);
  endfunction

  // The summary is written last, so a run that stops early leaves it empty
  function automatic void pcap_open();
    int summary;
    summary = $fopen($sformatf("%s/framer_pcap.txt", pcap_dir), "w");
    if (summary != 0) $fclose(summary);
    for (int port = 0; port < Ports; port++) begin
      pcap_file[port] = $fopen($sformatf("%s/framer_port%0d.pcap", pcap_dir, port), "wb");
      if (pcap_file[port] == 0) begin
        fail($sformatf("cannot open pcap file in %s", pcap_dir));
        continue;
      end
      put_le32(pcap_file[port], 32'hA1B2C3D4);
      put_le16(pcap_file[port], 16'd2);
      put_le16(pcap_file[port], 16'd4);
      put_le32(pcap_file[port], 32'd0);
      put_le32(pcap_file[port], 32'd0);
      put_le32(pcap_file[port], 32'd65535);
      put_le32(pcap_file[port], 32'd1);
    end
  endfunction

  function automatic void pcap_write(int port, byte_q_t frame, bit [31:0] depart);
    if (pcap_file[port] == 0) return;
    put_le32(pcap_file[port], depart / 1_000_000_000);
    put_le32(pcap_file[port], (depart % 1_000_000_000) / 1000);
    put_le32(pcap_file[port], frame.size());
    put_le32(pcap_file[port], frame.size());
    foreach (frame[i]) $fwrite(pcap_file[port], "%c", frame[i]);
    pcap_frames[port]++;
  endfunction

  function automatic void pcap_close();
    int summary;
    for (int port = 0; port < Ports; port++) begin
      if (pcap_file[port] != 0) $fclose(pcap_file[port]);
    end
    summary = $fopen($sformatf("%s/framer_pcap.txt", pcap_dir), "w");
    if (summary == 0) begin
      fail("cannot write the pcap summary");
      return;
    end
    for (int port = 0; port < Ports; port++) begin
      $fwrite(summary, "framer_port%0d.pcap %0d\n", port, pcap_frames[port]);
    end
    $fclose(summary);
  endfunction

  // ========================================================================
  // Templates
  // ========================================================================

  function automatic void queue_cfg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    cfg_entry_t entry;
    entry.addr = addr;
    entry.data = data;
    cfg_queue.push_back(entry);
  endfunction

  // Constant fields set as software would, every field the framer fills
  // left random
  function automatic void make_template(int unsigned index, int unsigned layout);
    byte unsigned entry[TemplateBytes];
    int unsigned  ip;
    int unsigned  udp;
    bit [15:0]    port_number;

    foreach (entry[i]) entry[i] = 8'($urandom);
    ip  = ip_offset(layout);
    udp = udp_offset(layout);

    if (layout_vlan(layout)) begin
      entry[12] = 8'h81;
      entry[13] = 8'h00;
      entry[16] = layout_ipv6(layout) ? 8'h86 : 8'h08;
      entry[17] = layout_ipv6(layout) ? 8'hDD : 8'h00;
    end else begin
      entry[12] = layout_ipv6(layout) ? 8'h86 : 8'h08;
      entry[13] = layout_ipv6(layout) ? 8'hDD : 8'h00;
    end

    if (layout_ipv6(layout)) begin
      entry[ip]   = 8'h60 | (entry[ip] & 8'h0F);
      entry[ip+6] = 8'd17;
    end else begin
      entry[ip]   = 8'h45;
      entry[ip+6] = chance(50) ? 8'h40 : 8'h00;
      entry[ip+7] = 8'h00;
      entry[ip+9] = 8'd17;
      if (entry[ip+8] == 0) entry[ip+8] = 8'd64;
    end

    port_number = 16'(random_range(49152, 65535));
    entry[udp] = port_number[15:8];
    entry[udp+1] = port_number[7:0];
    port_number = 16'(random_range(49152, 65535));
    entry[udp+2] = port_number[15:8];
    entry[udp+3] = port_number[7:0];

    template_layout[index] = layout;
    for (int word = 0; word < TemplateBytes / 4; word++) begin
      logic [31:0] data;
      data = {entry[4*word+3], entry[4*word+2], entry[4*word+1], entry[4*word]};
      queue_cfg(RegTemplateBase + ApbAddrW'(TemplateBytes * index + 4 * word), data);
    end
  endfunction

  function automatic void apply_cfg(cfg_entry_t entry);
    int unsigned offset;
    if (entry.addr >= RegTemplateBase &&
        entry.addr < RegTemplateBase + ApbAddrW'(Templates * TemplateBytes)) begin
      offset = int'(ApbAddrW'(entry.addr - RegTemplateBase));
      for (int i = 0; i < 4; i++) begin
        templates[offset/TemplateBytes][offset%TemplateBytes+i] = entry.data[8*i+:8];
      end
    end else if (entry.addr >= RegStreamBase &&
                 entry.addr < RegStreamBase + ApbAddrW'(Streams * StreamBlockBytes)) begin
      offset = int'(ApbAddrW'(entry.addr - RegStreamBase));
      if (offset % StreamBlockBytes == int'(StrCtrl)) begin
        session_model[offset/StreamBlockBytes] = 32'(entry.data[15:8]);
      end
    end
  endfunction

  function automatic void write_session(int unsigned stream, int unsigned session);
    queue_cfg(stream_reg(StreamW'(stream), StrCtrl), {16'h0, 8'(session), 8'h01});
  endfunction

  // ========================================================================
  // Frames and payload beats
  // ========================================================================

  // abort_at < 0: a whole frame. Otherwise the number of full beats before
  // the aborted beat, which carries abort_bytes of payload.
  function automatic frame_c make_frame(int unsigned port, bit retx, int unsigned template_index,
                                        int unsigned length, int abort_at = -1,
                                        int unsigned abort_bytes = 0, bit failed_desc = 0);
    frame_c f;
    f                = new();
    f.id             = frame_serial++;
    f.port           = port;
    f.retx           = retx;
    f.template_index = template_index;
    f.layout         = template_layout[template_index];
    f.length         = failed_desc ? 0 : length;
    f.payload        = new[f.length];
    foreach (f.payload[i]) f.payload[i] = 8'($urandom);
    f.aborted                      = (abort_at >= 0) || failed_desc;
    f.release_cycle                = 0;

    f.fd                           = '0;
    f.fd.frame.port                = PortW'(port);
    f.fd.frame.kind                = retx ? KindRetx : KindData;
    f.fd.frame.stream              = StreamW'($urandom);
    f.fd.frame.path                = PathW'($urandom);
    f.fd.frame.seq                 = $urandom;
    f.fd.frame.release_point       = $urandom;
    f.fd.frame.deadline            = 32'(cycle + 1_000_000);
    f.fd.frame.mode.ip_version     = layout_ipv6(f.layout) ? IpV6 : IpV4;
    f.fd.frame.mode.vlan           = layout_vlan(f.layout);
    f.fd.frame.mode.two_path       = 1'($urandom);
    f.fd.frame.mode.overflow       = overflow_e'(1'($urandom));
    f.fd.frame.mode.template_index = TemplateW'(template_index);
    f.fd.frame.mode.path_a         = PathW'($urandom);
    f.fd.frame.mode.path_b         = PathW'($urandom);
    f.fd.frame.mode.k              = KW'($urandom);
    f.fd.frame.mode.r              = RW'($urandom);
    f.fd.frame.mode.ctx_a          = CtxW'($urandom);
    f.fd.frame.mode.ctx_b          = CtxW'($urandom);
    f.fd.frame.slot                = $urandom;
    f.fd.frame.addr                = {8'($urandom), 32'($urandom)};
    f.fd.frame.read_tag            = ReadTagW'($urandom);
    f.fd.frame.group               = 16'($urandom);
    f.fd.frame.group_index         = GroupIndexW'($urandom);
    f.fd.frame.group_last          = 1'($urandom);
    f.fd.sample_time               = {32'($urandom), 32'($urandom)};
    f.fd.length                    = LenW'(f.length);
    f.fd.csum                      = payload_partial(f.payload);
    f.fd.packet_number             = $urandom;

    f.abort_at                     = failed_desc ? 0 : abort_at;
    f.abort_bytes                  = failed_desc ? 0 : abort_bytes;
    return f;
  endfunction

  // Probe on the retransmit input, descriptor fields that the framer must
  // clear left random
  function automatic frame_c make_probe(int unsigned port, int unsigned template_index);
    frame_c f;
    f                = make_frame(port, 1'b1, template_index, 0);
    f.probe          = 1'b1;
    f.fd.frame.kind  = KindProbe;
    f.fd.sample_time = {32'($urandom), 32'($urandom)};
    f.fd.csum        = 16'($urandom);
    return f;
  endfunction

  function automatic void push_beat(frame_c f, egress_beat_t beat);
    if (f.retx) begin
      retx_beats[f.port].push_back(beat);
      retx_beat_time[f.port].push_back(f.release_cycle);
    end else begin
      data_beats[f.port].push_back(beat);
      data_beat_time[f.port].push_back(f.release_cycle);
    end
  endfunction

  // Descriptor and payload beats, with random bytes wherever keep is low.
  // An aborted frame has abort_at full beats and then the aborted beat.
  function automatic void queue_frame(frame_c f);
    egress_beat_t beat;
    int unsigned  beats;
    int unsigned  full;

    if (f.parity) begin
      data_queue[f.port].push_back(f);
      f.presented = 0;
      return;
    end
    if (f.retx) retx_queue[f.port].push_back(f);
    else data_queue[f.port].push_back(f);

    beats = (f.length + Bytes - 1) / Bytes;
    full  = f.aborted ? f.abort_at : beats;
    for (int b = 0; b < full; b++) begin
      beat.data    = {8{32'($urandom)}};
      beat.keep    = '0;
      beat.last    = !f.aborted && (b == beats - 1);
      beat.aborted = 1'b0;
      for (int i = 0; i < Bytes; i++) begin
        if (Bytes * b + i < f.length) begin
          beat.data[8*i+:8] = f.payload[Bytes*b+i];
          beat.keep[i]      = 1'b1;
        end
      end
      push_beat(f, beat);
    end
    f.presented = f.aborted ? Bytes * full : f.length;
    if (f.aborted) begin
      beat.data    = {8{32'($urandom)}};
      beat.keep    = '0;
      beat.last    = 1'b1;
      beat.aborted = 1'b1;
      for (int i = 0; i < int'(f.abort_bytes); i++) begin
        beat.data[8*i+:8] = f.payload[Bytes*full+i];
        beat.keep[i]      = 1'b1;
      end
      f.presented += f.abort_bytes;
      push_beat(f, beat);
    end
  endfunction

  // Random abort shape: nothing presented, some beats, or the last beat
  // failing with or without data
  function automatic frame_c make_aborted(int unsigned port, bit retx, int unsigned template_index,
                                          int unsigned length);
    int unsigned beats;
    int          at;
    int unsigned with_bytes;
    beats = (length + Bytes - 1) / Bytes;
    if (chance(10)) return make_frame(port, retx, template_index, length, -1, 0, 1);
    at = int'(random_range(0, beats - 1));
    with_bytes = 0;
    if (chance(50)) begin
      int unsigned left;
      left       = length - Bytes * at;
      with_bytes = random_range(1, (left < Bytes) ? left : Bytes);
    end
    return make_frame(port, retx, template_index, length, at, with_bytes);
  endfunction

  // ========================================================================
  // Parity groups
  // ========================================================================

  function automatic string hex_bytes(const ref byte unsigned data[]);
    string text;
    text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return (text.len() == 0) ? "-" : text;
  endfunction

  function automatic group_c new_group(int unsigned port, int unsigned ctx, int unsigned k,
                                       int unsigned r, int unsigned layout);
    group_c g;
    g                = new();
    g.gid            = group_serial++;
    g.port           = port;
    g.ctx            = ctx;
    g.slot           = $urandom & 1;
    g.stream         = random_range(0, Streams - 1);
    g.path           = random_range(0, Paths - 1);
    g.number         = random_range(1, 65535);
    g.k              = k;
    g.r              = r;
    g.sent           = 0;
    g.template_index = template_of(layout, 0);
    g.max_length     = 0;
    g.first_seq      = $urandom;
    g.poisoned       = 1'b0;
    return g;
  endfunction

  // Next member of a group. abort_kind 1 gives a random abort shape, 2 a
  // failed descriptor.
  function automatic frame_c make_member(group_c g, int unsigned length, int abort_kind = 0);
    frame_c      f;
    int unsigned index;
    index = g.sent;
    case (abort_kind)
      1:       f = make_aborted(g.port, 1'b0, g.template_index, length);
      2:       f = make_frame(g.port, 1'b0, g.template_index, length, -1, 0, 1);
      default: f = make_frame(g.port, 1'b0, g.template_index, length);
    endcase
    f.member               = 1'b1;
    f.group                = g;
    f.fd.frame.stream      = StreamW'(g.stream);
    f.fd.frame.path        = PathW'(g.path);
    f.fd.frame.seq         = g.first_seq + index;
    f.fd.frame.group       = GroupW'(g.number);
    f.fd.frame.group_index = GroupIndexW'(index);
    f.fd.frame.group_last  = (index == g.k - 1);
    f.fd.frame.group_slot  = 1'(g.slot);
    f.fd.frame.group_k     = KW'(g.k);
    f.fd.frame.group_r     = RW'(g.r);
    f.fd.frame.group_ctx   = CtxW'(g.ctx);
    f.fd.frame.group_sent  = '0;
    g.sent++;
    if (f.aborted) begin
      g.poisoned = 1'b1;
    end else begin
      byte unsigned meta[];
      meta = new[16];
      for (int b = 0; b < 4; b++) meta[b] = f.fd.frame.seq[8*(3-b)+:8];
      for (int b = 0; b < 8; b++) meta[4+b] = f.fd.sample_time[8*(7-b)+:8];
      meta[12] = 8'(f.length >> 8);
      meta[13] = 8'(f.length);
      meta[14] = 8'(index);
      meta[15] = {6'd0, f.fd.frame.group_last, 1'b0};
      g.member_lines.push_back(
          $sformatf("M %0d %0d %s %s", g.gid, index, hex_bytes(meta), hex_bytes(f.payload)));
      if (f.length > g.max_length) g.max_length = f.length;
    end
    return f;
  endfunction

  // Parity frame of row p, after every member has been made
  function automatic frame_c make_parity(group_c g, int unsigned row);
    frame_c f;
    f                      = make_frame(g.port, 1'b0, g.template_index, 0);
    f.parity               = 1'b1;
    f.group                = g;
    f.row                  = row;
    f.fd.frame.kind        = KindParity;
    f.fd.frame.stream      = StreamW'(g.stream);
    f.fd.frame.path        = PathW'(g.path);
    f.fd.frame.seq         = g.first_seq;
    f.fd.frame.group       = GroupW'(g.number);
    f.fd.frame.group_index = GroupIndexW'(g.k + row);
    f.fd.frame.group_last  = (row == g.r - 1);
    f.fd.frame.group_slot  = 1'(g.slot);
    f.fd.frame.group_k     = KW'(g.k);
    f.fd.frame.group_r     = RW'(g.r);
    f.fd.frame.group_ctx   = CtxW'(g.ctx);
    f.fd.frame.group_sent  = GroupIndexW'(g.sent);
    f.fd.frame.read_tag    = '0;
    f.fd.sample_time       = '0;
    f.fd.csum              = '0;
    f.fd.length            = '0;
    f.fd.packet_number     = '0;
    f.aborted              = g.poisoned;
    f.abort_at             = 0;
    f.abort_bytes          = 0;
    // A poisoned frame's headers give the metadata row alone, all zero
    f.length               = 16 + (g.poisoned ? 0 : g.max_length);
    f.payload              = new[f.length];
    foreach (f.payload[i]) f.payload[i] = 8'h00;
    return f;
  endfunction

  // The group's members go to the dump for the reedsolo check, and its
  // parity frames are queued behind them
  task automatic close_group(group_c g);
    if (parity_dump != 0) begin
      $fwrite(parity_dump, "G %0d %0d %0d %0d %0d %0d\n", g.gid, g.k, g.r, g.sent, g.poisoned,
              g.max_length);
      foreach (g.member_lines[i]) $fwrite(parity_dump, "%s\n", g.member_lines[i]);
    end
    groups_closed++;
    for (int row = 0; row < int'(g.r); row++) queue_frame(make_parity(g, row));
  endtask

  function automatic void check_done(int port);
    parity_done_t expect_done;
    dones_seen++;
    if (done_expected[port].size() == 0) begin
      fail($sformatf("port %0d: parity done %p with no group finished", port, parity_done[port]));
      return;
    end
    expect_done = done_expected[port].pop_front();
    if (parity_done[port] != expect_done) begin
      fail($sformatf("port %0d: parity done %p, expected %p", port, parity_done[port], expect_done
           ));
    end
  endfunction

  // ========================================================================
  // Reference frame, built from the interface specification
  // ========================================================================

  function automatic void build_reference(frame_c f, bit [31:0] depart, ref byte_q_t frame);
    int unsigned            network;
    int unsigned            ip;
    int unsigned            udp;
    int unsigned            app;
    bit              [15:0] udp_length;
    longint unsigned        sum;
    bit              [15:0] csum;

    network    = network_bytes(f.layout);
    ip         = ip_offset(f.layout);
    udp        = udp_offset(f.layout);
    app        = network;
    udp_length = 16'(8 + AppHeaderBytes + f.length);

    frame      = {};
    for (int i = 0; i < network; i++) frame.push_back(templates[f.template_index][i]);
    for (int i = 0; i < AppHeaderBytes; i++) frame.push_back(8'h00);
    foreach (f.payload[i]) frame.push_back(f.payload[i]);

    // Lengths
    if (layout_ipv6(f.layout)) begin
      put16(frame, ip + 4, udp_length);
    end else begin
      put16(frame, ip + 2, udp_length + 16'd20);
      put16(frame, ip + 10, 16'h0000);
    end
    put16(frame, udp + 4, udp_length);
    put16(frame, udp + 6, 16'h0000);

    // Application header, table 6.3
    begin
      bit        grouped;
      bit [15:0] ids;
      bit [31:0] word14;
      bit [63:0] sample;
      grouped = f.member || f.parity;
      ids = {f.fd.frame.stream, f.fd.frame.path, grouped ? f.fd.frame.group_r : 3'd0, 1'b0};
      word14 = {
        grouped ? f.fd.frame.group_index : 6'd0,
        grouped ? f.fd.frame.group_k : 6'd0,
        f.parity ? f.fd.frame.group_sent : 6'd0,
        14'(f.length)
      };
      sample = (f.probe || f.parity) ? 64'd0 : f.fd.sample_time;
      frame[app] = {
        f.parity ? 4'd2 : 4'd1,
        1'b0,
        f.probe,
        grouped ? f.fd.frame.group_last : 1'b0,
        f.retx && !f.probe
      };
      frame[app+1] = 8'(f.session);
      put16(frame, app + 2, ids);
      for (int i = 0; i < 4; i++) begin
        frame[app+4+i]  = f.fd.frame.seq[8*(3-i)+:8];
        frame[app+8+i]  = f.fd.frame.release_point[8*(3-i)+:8];
        frame[app+14+i] = word14[8*(3-i)+:8];
      end
      put16(frame, app + 12, grouped ? f.fd.frame.group : 16'd0);
      put16(frame, app + 18, 16'(f.path_seq));
      for (int i = 0; i < 8; i++) frame[app+20+i] = sample[8*(7-i)+:8];
      for (int i = 0; i < 4; i++) frame[app+28+i] = depart[8*(3-i)+:8];
    end

    // IPv4 header checksum over the final header
    if (!layout_ipv6(f.layout)) begin
      put16(frame, ip + 10, ~fold(sum_words(frame, ip, 20)));
    end

    // UDP checksum: pseudo-header, then the UDP header, application header
    // and payload from the frame bytes
    if (layout_ipv6(f.layout)) begin
      sum = sum_words(frame, ip + 8, 32) + longint'(udp_length) + longint'(frame[ip+6]);
    end else begin
      sum = sum_words(frame, ip + 12, 8) + longint'(udp_length) + longint'(frame[ip+9]);
    end
    sum += sum_words(frame, udp, frame.size() - udp);
    csum = ~fold(sum);
    if (csum == 16'h0000) csum = 16'hFFFF;
    put16(frame, udp + 6, csum);
  endfunction

  // Checks on the received bytes alone, independent of the reference
  function automatic void check_checksums(frame_c f, byte_q_t frame);
    int unsigned     ip;
    int unsigned     udp;
    longint unsigned sum;
    ip  = ip_offset(f.layout);
    udp = udp_offset(f.layout);
    if (!layout_ipv6(f.layout) && fold(sum_words(frame, ip, 20)) != 16'hFFFF) begin
      fail($sformatf("frame %0d: IPv4 header checksum does not verify", f.id));
    end
    if (layout_ipv6(f.layout)) begin
      sum = sum_words(frame, ip + 8, 32) + longint'(frame[ip+6]);
    end else begin
      sum = sum_words(frame, ip + 12, 8) + longint'(frame[ip+9]);
    end
    sum += longint'(frame.size()) - longint'(udp);
    sum += sum_words(frame, udp, frame.size() - udp);
    if (fold(sum) != 16'hFFFF) fail($sformatf("frame %0d: UDP checksum does not verify", f.id));
    if (frame[udp+6] == 0 && frame[udp+7] == 0) begin
      fail($sformatf("frame %0d: UDP checksum sent as zero", f.id));
    end
    if (frame[udp+6] == 8'hFF && frame[udp+7] == 8'hFF) csum_ffff_frames++;
  endfunction

  function automatic void finish_frame(int port, bit user);
    frame_c  f;
    byte_q_t reference;
    int      mismatches;

    if (expected[port].size() == 0) begin
      fail($sformatf(
           "port %0d: frame of %0d bytes with no descriptor taken", port, rx_bytes[port].size()));
      return;
    end
    f = expected[port].pop_front();
    rx_order[port].push_back(f.id);

    // The parity payload is checked against reedsolo from the dump, so the
    // reference takes it from the frame and checks headers and checksum
    if (f.parity && !f.aborted) begin
      for (int i = 0; i < int'(f.length); i++) begin
        if (header_bytes(f.layout) + i < rx_bytes[port].size()) begin
          f.payload[i] = rx_bytes[port][header_bytes(f.layout)+i];
        end
      end
    end
    build_reference(f, rx_depart[port], reference);

    if (f.parity) begin
      parity_frames_sent++;
      if (f.row == f.group.r - 1) begin
        parity_done_t done;
        done.stream = StreamW'(f.group.stream);
        done.slot   = 1'(f.group.slot);
        done.ctx    = CtxW'(f.group.ctx);
        done.count  = RW'(f.group.r);
        done.length = LenW'(header_bytes(f.layout) + (f.aborted ? 0 : f.length));
        done_expected[port].push_back(done);
        if (f.group.poisoned) poisoned_sent++;
      end
      if (!f.aborted && parity_dump != 0) begin
        $fwrite(parity_dump, "P %0d %0d %s\n", f.group.gid, f.row, hex_bytes(f.payload));
        parity_frames_whole++;
      end
    end

    if (f.aborted) begin
      frames_aborted++;
      if (!user)
        fail($sformatf("port %0d frame %0d: aborted frame ends without tuser", port, f.id));
      if (rx_bytes[port].size() != header_bytes(f.layout) + f.presented) begin
        fail($sformatf(
             "port %0d frame %0d: aborted frame of %0d bytes, expected %0d",
             port,
             f.id,
             rx_bytes[port].size(),
             header_bytes(
                 f.layout
             ) + f.presented
             ));
      end
    end else begin
      if (user) fail($sformatf("port %0d frame %0d: tuser on a whole frame", port, f.id));
      if (rx_bytes[port].size() != reference.size()) begin
        fail($sformatf(
             "port %0d frame %0d: %0d bytes, expected %0d",
             port,
             f.id,
             rx_bytes[port].size(),
             reference.size()
             ));
      end
    end

    mismatches = 0;
    for (int i = 0; i < rx_bytes[port].size() && i < reference.size(); i++) begin
      if (rx_bytes[port][i] != reference[i]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "port %0d frame %0d (layout %0d, length %0d%s): byte %0d is %02h, expected %02h",
               port,
               f.id,
               f.layout,
               f.length,
               f.retx ? ", retx" : "",
               i,
               rx_bytes[port][i],
               reference[i]
               ));
        end
        mismatches++;
      end
    end
    if (mismatches > 4)
      fail($sformatf("port %0d frame %0d: %0d bytes differ", port, f.id, mismatches));

    if (!f.aborted) begin
      check_checksums(f, rx_bytes[port]);
      frames_good++;
      frames_layout[f.layout]++;
      if (f.retx) frames_retx++;
      pcap_write(port, rx_bytes[port], rx_depart[port]);
    end
  endfunction

  // ========================================================================
  // Monitor: handshakes of the cycle, sampled mid-cycle
  // ========================================================================

  function automatic void take_frame(int port, frame_c f);
    first_take_pending[port] = 1'b0;
    f.session = session_model[f.fd.frame.stream];
    f.path_seq = path_seq_model[port][f.fd.frame.path];
    path_seq_model[port][f.fd.frame.path] = (path_seq_model[port][f.fd.frame.path] + 1) % 65536;
    expected[port].push_back(f);
  endfunction

  function automatic void check_depart(int port);
    frame_c      f;
    frame_kind_e kind;
    if (!depart_valid[port]) begin
      fail($sformatf("port %0d: no departure on a first beat", port));
      return;
    end
    if (expected[port].size() == 0) return;
    f = expected[port][0];
    kind = f.probe ? KindProbe : (f.retx ? KindRetx : (f.parity ? KindParity : KindData));
    if (departure[port].in_group != f.member || departure[port].slot != f.fd.frame.group_slot) begin
      fail($sformatf(
           "port %0d frame %0d: departure in_group %0d slot %0d, expected %0d and %0d",
           port,
           f.id,
           departure[port].in_group,
           departure[port].slot,
           f.member,
           f.fd.frame.group_slot
           ));
    end
    if (departure[port].port != PortW'(port) || departure[port].kind != kind ||
        departure[port].stream != f.fd.frame.stream || departure[port].path != f.fd.frame.path ||
        departure[port].seq != f.fd.frame.seq || departure[port].time_low != time_now.tod[31:0]) begin
      fail($sformatf(
           "port %0d frame %0d: departure %p, expected kind %0d stream %0d path %0d seq %h time %h",
           port,
           f.id,
           departure[port],
           kind,
           f.fd.frame.stream,
           f.fd.frame.path,
           f.fd.frame.seq,
           time_now.tod[31:0]
           ));
    end

    // Frame length that the headers give
    if (departure[port].bytes != LenW'(header_bytes(f.layout) + (f.probe ? 0 : f.length))) begin
      fail($sformatf(
           "port %0d frame %0d: departure of %0d bytes, expected %0d",
           port,
           f.id,
           departure[port].bytes,
           header_bytes(f.layout) + (f.probe ? 0 : f.length)
           ));
    end
    departures[kind]++;
  endfunction

  // Order rule of the port: the retransmission or probe goes first unless the
  // data frame's deadline is still ahead and passes before it would end. A
  // probe goes ahead of a data frame of its own stream in any case.
  function automatic bit retx_wins(int port);
    int unsigned beats;
    bit [31:0] left;
    bit [31:0] margin;
    int unsigned layout;
    if (!retx_fd_valid[port]) return 1'b0;
    if (!data_fd_valid[port]) return 1'b1;
    layout = 32'({retx_fd[port].frame.mode.ip_version, retx_fd[port].frame.mode.vlan});
    beats = (header_bytes(layout) +
             ((retx_fd[port].frame.kind == KindProbe) ? 0 : int'(retx_fd[port].length)) + 31) / 32;
    left = data_fd[port].frame.deadline - time_now.cycle;
    margin = data_fd[port].frame.deadline - (time_now.cycle + 32'(beats));
    if ((retx_fd[port].frame.kind == KindProbe) &&
        (retx_fd[port].frame.stream == data_fd[port].frame.stream))
      return 1'b1;
    return left[31] || !margin[31];
  endfunction

  function automatic void egress_beat(int port);
    bit [EgressKeepW-1:0] keep;
    keep = m_tkeep[port];

    if (expect_reset_beat[port]) begin
      if (rx_in_frame[port] || !m_tlast[port] || !m_tuser[port] || keep != EgressKeepW'(1)) begin
        fail($sformatf(
             "port %0d: first beat after reset is not the abort beat (last %0d user %0d keep %h)",
             port,
             m_tlast[port],
             m_tuser[port],
             keep
             ));
      end
      if (frame_start[port]) fail($sformatf("port %0d: frame start on the reset abort beat", port));
      expect_reset_beat[port] = 1'b0;
      reset_beats++;
      return;
    end

    if (!rx_in_frame[port]) begin
      rx_in_frame[port] = 1'b1;
      rx_bytes[port]    = {};
      rx_depart[port]   = time_now.tod[31:0];
      if (!frame_start[port]) fail($sformatf("port %0d: no frame start on a first beat", port));
      check_depart(port);
    end else if (frame_start[port] || depart_valid[port]) begin
      fail($sformatf("port %0d: frame start inside a frame", port));
    end

    if (m_tlast[port]) begin
      if (keep == '0 || ((keep + 1'b1) & keep) != '0) begin
        fail($sformatf("port %0d: last keep %h not contiguous from byte 0", port, keep));
      end
    end else begin
      if (keep != '1) fail($sformatf("port %0d: keep %h before the last beat", port, keep));
      if (m_tuser[port]) fail($sformatf("port %0d: tuser before the last beat", port));
    end

    for (int i = 0; i < Bytes; i++) begin
      if (keep[i]) rx_bytes[port].push_back(m_tdata[port][8*i+:8]);
    end

    if (measure) begin
      if (measure_beats[port] == 0) measure_first[port] = cycle;
      measure_last[port] = cycle;
      measure_beats[port]++;
    end

    if (m_tlast[port]) begin
      rx_in_frame[port] = 1'b0;
      finish_frame(port, m_tuser[port]);
    end
  endfunction

  bit          [Ports-1:0] data_fd_fire;
  bit          [Ports-1:0] retx_fd_fire;
  bit          [Ports-1:0] data_beat_fire;
  bit          [Ports-1:0] retx_beat_fire;
  bit                      armed;
  bit                      order_both     [Ports] [2];
  bit                      order_retx     [Ports] [2];
  int unsigned             order_faults;
  int unsigned             underruns;
  int unsigned             departures     [    4];

  always @(negedge clk) begin
    data_fd_fire   = '0;
    retx_fd_fire   = '0;
    data_beat_fire = '0;
    retx_beat_fire = '0;

    if (!armed) begin
      // Before the first reset edge
    end else if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        if (m_tvalid[port] || data_fd_ready[port] || retx_fd_ready[port] ||
            data_beat_ready[port] || retx_beat_ready[port] || frame_start[port]) begin
          fail($sformatf("port %0d: valid or ready high in reset", port));
        end
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        data_fd_fire[port]   = data_fd_valid[port] && data_fd_ready[port];
        retx_fd_fire[port]   = retx_fd_valid[port] && retx_fd_ready[port];
        data_beat_fire[port] = data_beat_valid[port] && data_beat_ready[port];
        retx_beat_fire[port] = retx_beat_valid[port] && retx_beat_ready[port];

        // A descriptor is taken in the cycle after its frame starts, and the
        // start follows the choice of the cycle before it
        if (order_both[port][1] && data_fd_fire[port] && order_retx[port][1]) begin
          fail($sformatf("port %0d: data frame started ahead of a retransmission", port));
          order_faults++;
        end
        if (order_both[port][1] && retx_fd_fire[port] && !order_retx[port][1]) begin
          fail($sformatf("port %0d: retransmission started ahead of an urgent data frame", port));
          order_faults++;
        end
        order_both[port][1] = order_both[port][0];
        order_retx[port][1] = order_retx[port][0];
        order_both[port][0] = data_fd_valid[port] && retx_fd_valid[port];
        order_retx[port][0] = retx_wins(port);

        if (rx_in_frame[port] && !m_tvalid[port]) begin
          fail($sformatf("port %0d: tvalid low inside a frame", port));
          underruns++;
        end
        if (data_fd_fire[port] && retx_fd_fire[port]) begin
          fail($sformatf("port %0d: two descriptors taken in one cycle", port));
        end
        if (retx_fd_fire[port]) take_frame(port, retx_queue[port][0]);
        else if (data_fd_fire[port]) take_frame(port, data_queue[port][0]);

        if (m_tvalid[port] && m_tready[port]) egress_beat(port);
        else if (frame_start[port]) fail($sformatf("port %0d: frame start without a beat", port));
        if ((count[port] & ~((count_pulse_t'(1) << CntParityFrames) |
                             (count_pulse_t'(1) << CntGroupsPoisoned))) != '0) begin
          fail($sformatf("port %0d: counter pulse %h", port, count[port]));
        end
        if (count[port][CntParityFrames]) parity_frames_counted++;
        if (count[port][CntGroupsPoisoned]) poisoned_counted++;
        if (parity_done_valid[port]) check_done(port);
      end

      // Configuration applies after this cycle's takes, as in the RAM and flops
      if (cfg_issued) apply_cfg(cfg_issued_entry);
    end
  end

  // Feed FIFO of the parity encoder: deepest level and cycles the encoder
  // refused a beat
  for (genvar port = 0; port < Ports; port++) begin : g_feed
    always @(negedge clk) begin
      if (armed && rst_n) begin
        if (int'(g_port[port].dut.u_parity.acc_level) > feed_level_max) begin
          feed_level_max = int'(g_port[port].dut.u_parity.acc_level);
        end
        if (g_port[port].dut.u_parity.acc_valid && !g_port[port].dut.u_parity.acc_ready) begin
          feed_stalls++;
        end
      end
    end
  end

  // ========================================================================
  // Drivers: inputs change just after the rising edge
  // ========================================================================

  function automatic void flush_for_reset();
    for (int port = 0; port < Ports; port++) begin
      data_queue[port]        = {};
      retx_queue[port]        = {};
      data_beats[port]        = {};
      retx_beats[port]        = {};
      data_beat_time[port]    = {};
      retx_beat_time[port]    = {};
      expected[port]          = {};
      rx_bytes[port]          = {};
      rx_in_frame[port]       = 1'b0;
      expect_reset_beat[port] = 1'b0;
      done_expected[port]     = {};
      for (int path = 0; path < Paths; path++) path_seq_model[port][path] = 0;
      order_both[port] = '{default: 1'b0};
      order_retx[port] = '{default: 1'b0};
    end
    for (int stream = 0; stream < Streams; stream++) session_model[stream] = 0;
    cfg_queue = {};
  endfunction

  always @(posedge clk) begin
    #1;
    // Retire what was taken in the cycle that just ended
    for (int port = 0; port < Ports; port++) begin
      if (data_fd_fire[port]) void'(data_queue[port].pop_front());
      if (retx_fd_fire[port]) void'(retx_queue[port].pop_front());
      if (data_beat_fire[port]) begin
        void'(data_beats[port].pop_front());
        void'(data_beat_time[port].pop_front());
      end
      if (retx_beat_fire[port]) begin
        void'(retx_beats[port].pop_front());
        void'(retx_beat_time[port].pop_front());
      end
    end
    data_fd_fire   = '0;
    retx_fd_fire   = '0;
    data_beat_fire = '0;
    retx_beat_fire = '0;

    // Reset
    if (reset_cycles_left > 0) begin
      rst_n = 1'b0;
      flush_for_reset();
      reset_cycles_left--;
      if (reset_cycles_left == 0) reset_release_pending = 1'b1;
    end else if (reset_release_pending) begin
      rst_n                 = 1'b1;
      reset_release_pending = 1'b0;
      reset_release_cycle   = cycle;
      for (int port = 0; port < Ports; port++) begin
        expect_reset_beat[port]  = 1'b1;
        first_take_pending[port] = 1'b0;
      end
      foreach (after_reset[i]) begin
        queue_frame(after_reset[i]);
        first_take_pending[after_reset[i].port] = 1'b1;
      end
      after_reset = {};
    end

    // Time of day, about 15.6 ns a cycle
    time_now.cycle = 32'(cycle);
    time_now.tick = 1'b0;
    time_now.ticks = 32'(cycle / 64);
    tod_step = 15 + ($urandom & 1);
    if (!tod_frozen) time_now.tod = time_now.tod + 64'(tod_step);

    // Configuration writes, at most every second cycle
    cfg_issued   = 1'b0;
    cfg_wr_valid = 1'b0;
    if (cfg_gap > 0) begin
      cfg_gap--;
    end else if (rst_n && cfg_queue.size() > 0 && chance(cfg_rate)) begin
      cfg_issued_entry = cfg_queue.pop_front();
      cfg_issued       = 1'b1;
      cfg_wr_valid     = 1'b1;
      cfg_wr.addr      = cfg_issued_entry.addr;
      cfg_wr.data      = cfg_issued_entry.data;
      cfg_gap          = 1;
    end

    for (int port = 0; port < Ports; port++) begin
      // Descriptors stay valid until taken
      if (!(data_fd_valid[port] && data_queue[port].size() > 0)) begin
        data_fd_valid[port] = rst_n && data_queue[port].size() > 0 &&
            data_queue[port][0].release_cycle <= cycle && chance(fd_rate);
      end
      if (data_queue[port].size() > 0) data_fd[port] = data_queue[port][0].fd;

      if (!(retx_fd_valid[port] && retx_queue[port].size() > 0)) begin
        retx_fd_valid[port] = rst_n && retx_queue[port].size() > 0 &&
            retx_queue[port][0].release_cycle <= cycle && chance(fd_rate);
      end
      if (retx_queue[port].size() > 0) retx_fd[port] = retx_queue[port][0].fd;

      // Payload beats run ahead of their descriptors
      if (!(data_beat_valid[port] && data_beats[port].size() > 0)) begin
        data_beat_valid[port] = rst_n && data_beats[port].size() > 0 &&
            data_beat_time[port][0] <= cycle;
      end
      if (data_beats[port].size() > 0) data_beat[port] = data_beats[port][0];
      else data_beat[port] = '{data: {8{32'($urandom)}}, keep: '0, last: 1'b0, aborted: 1'b0};

      if (!(retx_beat_valid[port] && retx_beats[port].size() > 0)) begin
        retx_beat_valid[port] = rst_n && retx_beats[port].size() > 0 &&
            retx_beat_time[port][0] <= cycle;
      end
      if (retx_beats[port].size() > 0) retx_beat[port] = retx_beats[port][0];

      m_tready[port] = chance(ready_rate);
    end
  end

  // ========================================================================
  // Test sequencing
  // ========================================================================

  int tests_passed;
  int tests_failed;
  int errors_at_start;

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    reset_cycles_left = cycles;
    wait (rst_n == 1'b0);
    wait (rst_n == 1'b1);
    @(negedge clk);
  endtask

  function automatic bit drained();
    if (cfg_queue.size() > 0) return 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (data_queue[port].size() > 0 || retx_queue[port].size() > 0) return 1'b0;
      if (data_beats[port].size() > 0 || retx_beats[port].size() > 0) return 1'b0;
      if (expected[port].size() > 0 || rx_in_frame[port] || expect_reset_beat[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained(string name);
    int waited;
    waited = 0;
    while (!drained() && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!drained()) begin
      fail($sformatf("%s: not drained after %0d cycles", name, DrainLimit));
      for (int port = 0; port < Ports; port++) begin
        $display(
            "  port %0d: data %0d retx %0d beats %0d/%0d expected %0d in frame %0d reset beat %0d",
            port, data_queue[port].size(), retx_queue[port].size(), data_beats[port].size(),
            retx_beats[port].size(), expected[port].size(), rx_in_frame[port],
            expect_reset_beat[port]);
      end
    end
  endtask

  task automatic begin_test(string name);
    $display("---- %s", name);
    errors_at_start = errors;
    fd_rate         = 100;
    ready_rate      = 100;
    cfg_rate        = 100;
    tod_frozen      = 1'b0;
    for (int port = 0; port < Ports; port++) rx_order[port] = {};
    apply_reset(4);
  endtask

  task automatic end_test(string name);
    wait_drained(name);

    // Counter pulses and the group done follow the last beat by a cycle
    wait_cycles(4);

    // A drained port must close its clock gate
    for (int check = 0; check < 16; check++) begin
      for (int port = 0; port < Ports; port++) begin
        if (framer_active[port]) fail($sformatf("port %0d: framer active after draining", port));
      end
      @(negedge clk);
    end
    for (int port = 0; port < Ports; port++) begin
      if (done_expected[port].size() != 0) begin
        fail($sformatf("port %0d: %0d parity done pulses missing", port, done_expected[port].size()
             ));
        done_expected[port] = {};
      end
    end
    if (parity_frames_counted != parity_frames_sent || poisoned_counted != poisoned_sent) begin
      fail($sformatf(
           "counted %0d parity frames and %0d poisoned groups, sent %0d and %0d",
           parity_frames_counted,
           poisoned_counted,
           parity_frames_sent,
           poisoned_sent
           ));
      parity_frames_counted = parity_frames_sent;
      poisoned_counted      = poisoned_sent;
    end
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", name, errors - errors_at_start);
    end
  endtask

  task automatic setup_sessions(int unsigned first, int unsigned count_streams);
    for (int stream = int'(first); stream < int'(first + count_streams); stream++) begin
      write_session(stream, random_range(1, 255));
    end
    while (cfg_queue.size() > 0) @(negedge clk);
    wait_cycles(2);
  endtask

  function automatic int unsigned template_of(int unsigned layout, int unsigned base);
    return base + 4 * random_range(0, 31) + layout;
  endfunction

  // Payload length with the input beat corners and the corners where the
  // last beat just fills or just spills the output beat weighted up
  function automatic int unsigned random_length(int unsigned layout);
    int unsigned pick;
    int unsigned fill;
    pick = random_range(0, 99);
    fill = Bytes - header_bytes(layout) % Bytes;
    if (pick < 25) return random_range(1, 96);
    if (pick < 35) return Bytes * random_range(1, 40) + random_range(0, 2) - 1;
    if (pick < 45) return Bytes * random_range(1, 40) + fill + random_range(0, 2) - 1;
    if (pick < 55) return random_range(8100, 8192);
    return random_range(1, 8192);
  endfunction

  // ------------------------------------------------------------------------
  // Every layout, lengths at each realignment corner
  // ------------------------------------------------------------------------

  task automatic test_layouts_lengths();
    int unsigned lengths[$];
    begin_test("layouts_lengths");
    setup_sessions(0, Streams);
    lengths = {1, 2, 3, 4, 31, 32, 33, 63, 64, 65, 96, 97, 255, 256, 1000, 1024, 8191, 8192};
    for (int layout = 0; layout < 4; layout++) begin
      int unsigned tail;
      tail = header_bytes(layout) % Bytes;
      // Payload ending exactly at a beat, one byte before and one after
      lengths.push_back(Bytes - tail);
      lengths.push_back(Bytes - tail - 1);
      lengths.push_back(Bytes - tail + 1);
      lengths.push_back(3 * Bytes - tail);
      lengths.push_back(3 * Bytes - tail + 1);
    end
    for (int layout = 0; layout < 4; layout++) begin
      foreach (lengths[i]) begin
        int unsigned port;
        port = (i + layout) % Ports;
        queue_frame(make_frame(port, 1'b0, template_of(layout, 0), lengths[i]));
      end
    end
    end_test("layouts_lengths");
  endtask

  // ------------------------------------------------------------------------
  // Random traffic with backpressure, descriptor gaps, retransmissions and
  // aborts
  // ------------------------------------------------------------------------

  task automatic test_random(string name, int frames_per_port, int ready_percent, int abort_percent,
                             int retx_percent);
    begin_test(name);
    setup_sessions(0, Streams);
    fd_rate    = 60;
    ready_rate = ready_percent;
    for (int n = 0; n < frames_per_port; n++) begin
      for (int port = 0; port < Ports; port++) begin
        int unsigned layout;
        bit          retx;
        frame_c      f;
        layout = random_range(0, 3);
        retx   = chance(retx_percent);
        if (chance(abort_percent)) begin
          f = make_aborted(port, retx, template_of(layout, 0), random_length(layout));
        end else begin
          f = make_frame(port, retx, template_of(layout, 0), random_length(layout));
        end
        queue_frame(f);
      end
      // Keep the queues short so that frames arrive while others are sent
      while (data_queue[0].size() + retx_queue[0].size() > 4) @(negedge clk);
    end
    end_test(name);
  endtask

  // ------------------------------------------------------------------------
  // A retransmission presented during a frame goes ahead of queued data
  // ------------------------------------------------------------------------

  task automatic test_retx_priority();
    frame_c data_frames[Ports][$];
    frame_c retx_frames[Ports][$];
    begin_test("retx_priority");
    setup_sessions(0, Streams);

    // Both inputs presented at once: the retransmission goes first
    for (int port = 0; port < Ports; port++) begin
      data_frames[port].push_back(make_frame(port, 1'b0, template_of(port, 0), 500));
      retx_frames[port].push_back(make_frame(port, 1'b1, template_of(3 - port, 0), 700));
      queue_frame(data_frames[port][0]);
      queue_frame(retx_frames[port][0]);
    end
    wait_drained("retx_priority");
    for (int port = 0; port < Ports; port++) begin
      if (rx_order[port].size() != 2 || rx_order[port][0] != retx_frames[port][0].id) begin
        fail($sformatf("port %0d: retransmission not sent first", port));
      end
      rx_order[port] = {};
    end

    // Data frames queued behind a long frame, retransmission presented while
    // the long frame is being sent
    for (int port = 0; port < Ports; port++) begin
      data_frames[port] = {};
      for (int n = 0; n < 3; n++) begin
        data_frames[port].push_back(make_frame(port, 1'b0, template_of(n, 0), (n == 0) ? 8192 : 300
                                    ));
        queue_frame(data_frames[port][n]);
      end
    end
    while (!(rx_in_frame[0] && rx_in_frame[1])) @(negedge clk);
    wait_cycles(40);
    for (int port = 0; port < Ports; port++) begin
      retx_frames[port][0] = make_frame(port, 1'b1, template_of(2, 0), 200);
      queue_frame(retx_frames[port][0]);
    end
    wait_drained("retx_priority");
    for (int port = 0; port < Ports; port++) begin
      if (rx_order[port].size() != 4 || rx_order[port][0] != data_frames[port][0].id ||
          rx_order[port][1] != retx_frames[port][0].id) begin
        fail($sformatf("port %0d: retransmission did not follow the frame on the wire", port));
      end
      rx_order[port] = {};
    end
    end_test("retx_priority");
  endtask

  // ------------------------------------------------------------------------
  // Aborted frames of every shape in every layout
  // ------------------------------------------------------------------------

  task automatic test_aborts();
    begin_test("aborts");
    setup_sessions(0, Streams);
    ready_rate = 70;
    for (int layout = 0; layout < 4; layout++) begin
      for (int port = 0; port < Ports; port++) begin
        int unsigned t;
        t = template_of(layout, 0);
        // Nothing presented
        queue_frame(make_frame(port, 1'b0, t, 100, 0, 0));
        // Failed descriptor
        queue_frame(make_frame(port, 1'b1, t, 100, -1, 0, 1));
        // After two beats, empty abort beat
        queue_frame(make_frame(port, 1'b0, t, 1000, 2, 0));
        // Last beat failing with all its data, which spills into a flush beat
        queue_frame(make_frame(port, 1'b0, t, 95, 2, 31));
        // Last beat failing with all its data, no flush beat
        queue_frame(make_frame(port, 1'b1, t, 65, 2, 1));
        // A whole frame between aborts
        queue_frame(make_frame(port, 1'b0, t, 777));
        for (int n = 0; n < 6; n++) begin
          queue_frame(make_aborted(port, chance(30), t, random_length(layout)));
        end
      end
    end
    end_test("aborts");
  endtask

  // ------------------------------------------------------------------------
  // Templates and sessions rewritten during traffic, then used
  // ------------------------------------------------------------------------

  task automatic test_template_update();
    begin_test("template_update");
    setup_sessions(0, Streams / 2);
    ready_rate = 80;
    cfg_rate   = 70;

    // Traffic on the lower templates and streams while the upper ones change
    for (int t = Templates / 2; t < Templates; t++) make_template(t, t % 4);
    for (int stream = Streams / 2; stream < Streams; stream++) begin
      write_session(stream, random_range(0, 255));
      // Neighbouring registers, which the framer ignores
      queue_cfg(stream_reg(StreamW'(random_range(0, Streams - 1)), StrSegment), $urandom);
      queue_cfg(stream_reg(StreamW'(random_range(0, Streams - 1)), StrMode), $urandom);
      queue_cfg(RegPathBase + ApbAddrW'(PathBlockBytes * random_range(0, Paths - 1)), $urandom);
    end
    for (int n = 0; n < 60; n++) begin
      for (int port = 0; port < Ports; port++) begin
        frame_c f;
        f = make_frame(port, chance(20), template_of(random_range(0, 3), 0), random_range(1, 600));
        f.fd.frame.stream = StreamW'(random_range(0, Streams / 2 - 1));
        queue_frame(f);
      end
    end
    wait_drained("template_update");

    // The new entries and sessions
    for (int n = 0; n < 40; n++) begin
      for (int port = 0; port < Ports; port++) begin
        frame_c f;
        f = make_frame(port, chance(20), template_of(random_range(0, 3), Templates / 2),
                       random_range(1, 2000));
        f.fd.frame.stream = StreamW'(random_range(Streams / 2, Streams - 1));
        queue_frame(f);
      end
    end
    end_test("template_update");
  endtask

  // ------------------------------------------------------------------------
  // UDP checksum that computes to zero is sent as 0xFFFF
  // ------------------------------------------------------------------------

  task automatic test_checksum_zero();
    int unsigned ffff_at_start;
    begin_test("checksum_zero");
    ffff_at_start = csum_ffff_frames;
    setup_sessions(0, Streams);
    tod_frozen = 1'b1;
    for (int layout = 0; layout < 4; layout++) begin
      for (int port = 0; port < Ports; port++) begin
        frame_c                 f;
        byte_q_t                reference;
        longint unsigned        sum;
        bit              [15:0] fix;
        int unsigned            udp;

        // Build with the last two payload bytes zero, then set them so that
        // the sum comes to 0xFFFF
        f = make_frame(port, 1'b0, template_of(layout, 0), 2 * random_range(20, 300));
        f.payload[f.length-2] = 0;
        f.payload[f.length-1] = 0;
        f.session = session_model[f.fd.frame.stream];
        f.path_seq = path_seq_model[port][f.fd.frame.path];
        build_reference(f, time_now.tod[31:0], reference);
        udp = udp_offset(f.layout);
        put16(reference, udp + 6, 16'h0000);
        if (layout_ipv6(f.layout)) begin
          sum = sum_words(reference, ip_offset(f.layout) + 8, 32) +
              longint'(reference[ip_offset(f.layout)+6]);
        end else begin
          sum = sum_words(reference, ip_offset(f.layout) + 12, 8) +
              longint'(reference[ip_offset(f.layout)+9]);
        end
        sum += longint'(reference.size()) - longint'(udp) + sum_words(
            reference, udp, reference.size() - udp
        );
        fix = ~fold(sum);
        f.payload[f.length-2] = fix[15:8];
        f.payload[f.length-1] = fix[7:0];

        f.fd.csum = payload_partial(f.payload);
        queue_frame(f);
        wait_drained("checksum_zero");
      end
    end
    if (csum_ffff_frames - ffff_at_start != 4 * Ports) begin
      fail($sformatf(
           "%0d of %0d frames sent the zero checksum as 0xFFFF",
           csum_ffff_frames - ffff_at_start,
           4 * Ports
           ));
    end
    end_test("checksum_zero");
  endtask

  // ------------------------------------------------------------------------
  // Reset in mid-frame, then a descriptor in the first cycle after reset
  // ------------------------------------------------------------------------

  task automatic test_reset_mid_frame();
    begin_test("reset_mid_frame");
    for (int round = 0; round < 8; round++) begin
      int beats_before;
      int seen;
      setup_sessions(0, Streams);
      ready_rate   = 75;
      beats_before = (round < 2) ? round + 1 : int'(random_range(3, 45));
      for (int port = 0; port < Ports; port++) begin
        queue_frame(make_frame(port, port == 1, template_of(round % 4, 0), random_range(1500, 2000)
                    ));
        queue_frame(make_frame(port, 1'b0, template_of((round + 1) % 4, 0), 300));
      end

      // Count beats of port 0 until the chosen point inside its first frame
      seen = 0;
      while (seen < beats_before) begin
        @(negedge clk);
        if (m_tvalid[0] && m_tready[0]) seen++;
      end

      for (int port = 0; port < Ports; port++) begin
        after_reset.push_back(make_frame(
                              port, port == 0, template_of(round % 4, 0), random_range(1, 700)));
        after_reset.push_back(make_frame(
                              port, 1'b0, template_of((round + 2) % 4, 0), random_range(1, 300)));
      end
      reset_cycles_left = 3;
      wait (rst_n == 1'b0);
      wait (rst_n == 1'b1);
      wait_drained("reset_mid_frame");
    end
    end_test("reset_mid_frame");
  endtask

  // ------------------------------------------------------------------------
  // Egress throughput with 8,192-byte payloads
  // ------------------------------------------------------------------------

  task automatic test_throughput();
    real rate[Ports];
    begin_test("throughput");
    setup_sessions(0, Streams);
    for (int n = 0; n < 12; n++) begin
      for (int port = 0; port < Ports; port++) begin
        queue_frame(make_frame(port, 1'b0, template_of(n % 4, 0), 8192));
      end
    end
    for (int port = 0; port < Ports; port++) measure_beats[port] = 0;
    measure = 1'b1;
    wait_drained("throughput");
    measure = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      rate[port] = real'(measure_beats[port]) / real'(measure_last[port] - measure_first[port] + 1);
      $display(
          "  throughput port %0d, 8192-byte payloads: %0d beats in %0d cycles, %0.4f beats per cycle (target %0.1f)",
          port, measure_beats[port], measure_last[port] - measure_first[port] + 1, rate[port],
          ThroughputTarget);
      if (rate[port] < ThroughputTarget) begin
        fail($sformatf(
             "port %0d: throughput %0.4f below %0.1f beats per cycle",
             port,
             rate[port],
             ThroughputTarget
             ));
      end
    end
    end_test("throughput");
  endtask

  // Back-to-back rate of one port with short frames
  task automatic measure_short(string name, int unsigned beats, output real rate);
    for (int n = 0; n < 40; n++) begin
      int unsigned layout;
      int unsigned length;
      layout = n % 4;
      length = (beats == 0) ? 1 : Bytes * (beats + (layout == 3 ? 1 : 0)) - header_bytes(layout);
      queue_frame(make_frame(0, 1'b0, template_of(layout, 0), length));
    end
    measure_beats[0] = 0;
    measure = 1'b1;
    wait_drained(name);
    measure = 1'b0;
    rate = real'(measure_beats[0]) / real'(measure_last[0] - measure_first[0] + 1);
  endtask

  // Frames of eight beats (nine with IPv6 and 802.1Q) follow each other with
  // no idle cycle, shorter ones leave gaps
  task automatic test_short_frames();
    real rate;
    begin_test("short_frames");
    setup_sessions(0, Streams);
    measure_short("short_frames", 0, rate);
    $display("  1-byte payloads back to back: %0.3f beats per cycle", rate);
    measure_short("short_frames", 7, rate);
    $display("  7-beat frames (8 with IPv6 and 802.1Q) back to back: %0.3f beats per cycle", rate);
    measure_short("short_frames", 8, rate);
    $display("  8-beat frames (9 with IPv6 and 802.1Q) back to back: %0.3f beats per cycle", rate);
    if (rate < 1.0) fail($sformatf("8-beat frames leave idle cycles, %0.3f beats per cycle", rate));
    end_test("short_frames");
  endtask


  // ------------------------------------------------------------------------
  // Probes: header-only frames on the retransmit input
  // ------------------------------------------------------------------------

  task automatic test_probes();
    int unsigned probes_before;
    begin_test("probes");
    setup_sessions(0, Streams);
    probes_before = departures[KindProbe];
    for (int layout = 0; layout < 4; layout++) begin
      for (int port = 0; port < Ports; port++) begin
        queue_frame(make_probe(port, template_of(layout, 0)));
      end
    end
    wait_drained("probes");

    // Mixed with data and retransmissions, with backpressure
    ready_rate = 75;
    fd_rate    = 70;
    for (int n = 0; n < 40; n++) begin
      for (int port = 0; port < Ports; port++) begin
        int unsigned layout;
        layout = random_range(0, 3);
        case (random_range(
            0, 2
        ))
          0: queue_frame(make_probe(port, template_of(layout, 0)));
          1: queue_frame(make_frame(port, 1'b1, template_of(layout, 0), random_length(layout)));
          default:
          queue_frame(make_frame(port, 1'b0, template_of(layout, 0), random_length(layout)));
        endcase
      end
      while (data_queue[0].size() + retx_queue[0].size() > 4) @(negedge clk);
    end
    wait_drained("probes");
    $display("  probes sent: %0d", departures[KindProbe] - probes_before);
    end_test("probes");
  endtask

  // ------------------------------------------------------------------------
  // Order at a frame boundary: retransmission first unless the data frame
  // would pass its deadline behind it
  // ------------------------------------------------------------------------

  task automatic test_order_deadline();
    frame_c data_frame[Ports];
    frame_c retx_frame[Ports];
    begin_test("order_deadline");
    setup_sessions(0, Streams);
    ready_rate = 100;
    fd_rate    = 100;
    for (int round = 0; round < 8; round++) begin
      bit urgent;
      urgent = round[0];
      for (int port = 0; port < Ports; port++) begin
        int unsigned retx_span;  // half the retransmission, in beats
        data_frame[port] = make_frame(port, 1'b0, template_of(round % 4, 0), 400);
        retx_frame[port] = (round >= 4 && !urgent) ?
            make_probe(port, template_of(3 - round % 4, 0)) :
            make_frame(port, 1'b1, template_of(3 - round % 4, 0), 2000);
        retx_span = (header_bytes(retx_frame[port].layout) + retx_frame[port].length + 31) / 64;
        retx_frame[port].fd.frame.stream = data_frame[port].fd.frame.stream + 1'b1;
        // Urgent: the deadline falls inside the retransmission. Otherwise it
        // lies well beyond the end of both frames.
        data_frame[port].fd.frame.deadline = 32'(cycle + (urgent ? longint'(retx_span) : 64'd400));
        queue_frame(data_frame[port]);
        queue_frame(retx_frame[port]);
      end
      wait_drained("order_deadline");
      for (int port = 0; port < Ports; port++) begin
        int unsigned first;
        first = urgent ? data_frame[port].id : retx_frame[port].id;
        if (rx_order[port].size() != 2 || rx_order[port][0] != first) begin
          fail($sformatf(
               "port %0d round %0d: %s frame not sent first",
               port,
               round,
               urgent ? "urgent data" : "retransmit"
               ));
        end
        rx_order[port] = {};
      end
    end
    end_test("order_deadline");
  endtask

  // ------------------------------------------------------------------------
  // A data frame past its deadline does not go first, and a probe goes
  // ahead of an urgent data frame of its own stream
  // ------------------------------------------------------------------------

  task automatic test_order_late();
    frame_c data_frame[Ports];
    frame_c retx_frame[Ports];
    begin_test("order_late");
    setup_sessions(0, Streams);
    ready_rate = 100;
    fd_rate    = 100;
    for (int round = 0; round < 8; round++) begin
      bit own;
      own = round[0];
      for (int port = 0; port < Ports; port++) begin
        data_frame[port] = make_frame(port, 1'b0, template_of(round % 4, 0), 400);
        retx_frame[port] = (own || round >= 4) ? make_probe(port, template_of(3 - round % 4, 0)) :
            make_frame(port, 1'b1, template_of(3 - round % 4, 0), 2000);
        if (own) begin
          retx_frame[port].fd.frame.stream = data_frame[port].fd.frame.stream;
          data_frame[port].fd.frame.deadline = 32'(cycle + 3);
        end else begin
          retx_frame[port].fd.frame.stream = data_frame[port].fd.frame.stream + 1'b1;
          data_frame[port].fd.frame.deadline = 32'(cycle - 64'd1 - 64'd1000 * round);
        end
        queue_frame(data_frame[port]);
        queue_frame(retx_frame[port]);
      end
      wait_drained("order_late");
      for (int port = 0; port < Ports; port++) begin
        if (rx_order[port].size() != 2 || rx_order[port][0] != retx_frame[port].id) begin
          fail($sformatf(
               "port %0d round %0d: %s not sent first",
               port,
               round,
               own ? "probe ahead of its own stream's urgent data" :
                     "retransmission ahead of late data"
               ));
        end
        rx_order[port] = {};
      end
    end
    end_test("order_late");
  endtask

  // ------------------------------------------------------------------------
  // Retransmission presented two to four beats before the end of a frame,
  // after the next data header has been built
  // ------------------------------------------------------------------------

  task automatic test_late_retx();
    int unsigned held;
    int unsigned built;
    begin_test("late_retx");
    setup_sessions(0, Streams);
    ready_rate = 100;
    fd_rate    = 100;
    held  = 0;
    built = 0;
    for (int round = 0; round < 12; round++) begin
      frame_c current;
      frame_c next;
      frame_c retx;
      bit     urgent;
      int     left;
      urgent = (round % 3 == 2);
      left = 2 + round % 3;
      current = make_frame(0, 1'b0, template_of(round % 4, 0), 1000);
      next = make_frame(0, 1'b0, template_of((round + 1) % 4, 0), 300);
      retx = (round % 2 == 0 || urgent) ?
          make_frame(0, 1'b1, template_of((round + 2) % 4, 0), 500) :
          make_probe(0, template_of((round + 2) % 4, 0));
      retx.fd.frame.stream = next.fd.frame.stream + 1'b1;
      queue_frame(current);

      // The next data frame arrives 12 beats before the end, and an urgent
      // one is due a few cycles after the retransmission arrives
      while (!(rx_in_frame[0] && rx_bytes[0].size() + Bytes * (left + 12) >= header_bytes(
          current.layout
      ) + 1000))
      @(negedge clk);
      if (urgent) next.fd.frame.deadline = 32'(cycle + 16);
      queue_frame(next);

      // Wait for the last beats of the current frame
      while (!(rx_in_frame[0] && rx_bytes[0].size() + Bytes * (left + 1) >= header_bytes(
          current.layout
      ) + 1000))
      @(negedge clk);
      if (g_port[0].dut.hdr_held && g_port[0].dut.hdr_kind == KindData) begin
        held++;
        if (g_port[0].dut.hdr_ready) built++;
      end
      queue_frame(retx);
      wait_drained("late_retx");
      if (rx_order[0].size() != 3 || rx_order[0][0] != current.id ||
          rx_order[0][1] != (urgent ? next.id : retx.id)) begin
        fail($sformatf(
             "round %0d: order %p, expected %0d then %0d",
             round,
             rx_order[0],
             current.id,
             urgent ? next.id : retx.id
             ));
      end
      rx_order[0] = {};
    end
    $display("  next data header held when the retransmission arrived: %0d of 12 (%0d built)",
             held, built);
    if (held < 12 || built == 0) fail($sformatf("%0d rounds with a data header held", held));
    end_test("late_retx");
  endtask

  // ------------------------------------------------------------------------
  // Parity groups
  // ------------------------------------------------------------------------

  // Groups one after another, every member whole
  task automatic test_parity_full();
    begin_test("parity_full");
    setup_sessions(0, Streams);
    ready_rate = 90;
    for (int port = 0; port < Ports; port++) begin
      int unsigned ks[5] = '{6, 1, 32, 12, 3};
      int unsigned rs[5] = '{2, 1, 4, 3, 4};
      for (int n = 0; n < 5; n++) begin
        group_c      g;
        int unsigned layout;
        layout = (n + port) % 4;
        g = new_group(port, 4 * n + port, ks[n], rs[n], layout);
        for (int i = 0; i < int'(ks[n]); i++) begin
          queue_frame(make_member(g, (ks[n] == 32) ? random_range(1, 200) : random_length(layout)));
        end
        close_group(g);
      end
    end
    end_test("parity_full");
  endtask

  // Groups closed before their k-th member
  task automatic test_parity_short();
    begin_test("parity_short");
    setup_sessions(0, Streams);
    for (int port = 0; port < Ports; port++) begin
      int unsigned ks   [4] = '{8, 32, 4, 2};
      int unsigned sents[4] = '{5, 1, 3, 1};
      int unsigned rs   [4] = '{3, 2, 4, 1};
      for (int n = 0; n < 4; n++) begin
        group_c g;
        g = new_group(port, 8 + n, ks[n], rs[n], (n + 2 * port) % 4);
        for (int i = 0; i < int'(sents[n]); i++) begin
          queue_frame(make_member(g, random_length(n % 4)));
        end
        close_group(g);
      end
    end
    end_test("parity_short");
  endtask

  // Two r = 4 groups of 8,192-byte members in the two highest contexts,
  // members alternating
  task automatic test_parity_adjacent();
    begin_test("parity_adjacent");
    setup_sessions(0, Streams);
    for (int port = 0; port < Ports; port++) begin
      group_c first;
      group_c second;
      first  = new_group(port, Cfg.num_parity_ctx - 2, 5, 4, port);
      second = new_group(port, Cfg.num_parity_ctx - 1, 5, 4, 3 - port);
      for (int i = 0; i < 5; i++) begin
        queue_frame(make_member(first, 8192));
        queue_frame(make_member(second, 8192));
      end
      close_group(first);
      close_group(second);
    end
    end_test("parity_adjacent");
  endtask

  // A read error in a member sends the group's parity frames aborted. The
  // next group on the same context is whole.
  task automatic test_parity_poisoned();
    begin_test("parity_poisoned");
    setup_sessions(0, Streams);
    ready_rate = 80;
    for (int port = 0; port < Ports; port++) begin
      group_c g;
      g = new_group(port, 5, 5, 3, port);
      for (int i = 0; i < 5; i++)
      queue_frame(make_member(g, random_range(100, 3000), (i == 2) ? 1 : 0));
      close_group(g);
      g = new_group(port, 5, 4, 2, port + 1);
      for (int i = 0; i < 4; i++) queue_frame(make_member(g, random_length(1)));
      close_group(g);
      g = new_group(port, 6, 3, 4, 2);
      queue_frame(make_member(g, 500, 2));
      queue_frame(make_member(g, 700));
      close_group(g);
      g = new_group(port, 6, 2, 1, 3);
      queue_frame(make_member(g, 64));
      queue_frame(make_member(g, 8192, 1));
      close_group(g);
      g = new_group(port, 6, 2, 2, 0);
      queue_frame(make_member(g, 33));
      queue_frame(make_member(g, 31));
      close_group(g);
    end
    end_test("parity_poisoned");
  endtask

  // Groups open on several contexts of each port, with other data,
  // retransmissions and aborts between members and MAC backpressure
  task automatic test_parity_traffic(string name, int groups_per_port, int ready_percent);
    group_c      open   [Ports] [ $];
    int unsigned planned[Ports] [ $];
    int unsigned made   [Ports];
    bit          busy   [Ports] [];
    begin_test(name);
    setup_sessions(0, Streams);
    ready_rate = ready_percent;
    fd_rate    = 70;
    for (int port = 0; port < Ports; port++) begin
      made[port] = 0;
      busy[port] = new[Cfg.num_parity_ctx];
    end
    forever begin
      bit work;
      work = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        if (made[port] < groups_per_port && open[port].size() < 3 && chance(40)) begin
          int unsigned ctx;
          int unsigned k;
          group_c      g;
          do ctx = random_range(0, Cfg.num_parity_ctx - 1); while (busy[port][ctx]);
          busy[port][ctx] = 1'b1;
          k = chance(20) ? random_range(13, 32) : random_range(1, 12);
          g = new_group(port, ctx, k, random_range(1, 4), random_range(0, 3));
          open[port].push_back(g);
          planned[port].push_back((k > 1 && chance(30)) ? random_range(1, k - 1) : k);
          made[port]++;
        end
        if (open[port].size() > 0) begin
          int          pick;
          group_c      g;
          int unsigned layout;
          pick   = int'(random_range(0, open[port].size() - 1));
          g      = open[port][pick];
          layout = template_layout[g.template_index];
          queue_frame(
              make_member(
              g, (g.k > 12) ? random_range(1, 600) : random_length(layout), chance(4) ? 1 : 0));
          if (g.sent == planned[port][pick]) begin
            close_group(g);
            busy[port][g.ctx] = 1'b0;
            open[port].delete(pick);
            planned[port].delete(pick);
          end
        end
        if (chance(30)) begin
          int unsigned layout;
          layout = random_range(0, 3);
          queue_frame(make_frame(port, chance(50), template_of(layout, 0), random_length(layout)));
        end
        if (made[port] < groups_per_port || open[port].size() > 0) work = 1'b1;
      end
      if (!work) break;
      while (data_queue[0].size() + retx_queue[0].size() > 6) @(negedge clk);
    end
    end_test(name);
  endtask

  // ========================================================================
  // Main
  // ========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("PCAP_DIR=%s", pcap_dir)) pcap_dir = ".";
    void'($urandom(seed));

    // A falling reset edge, so that the flops reset from any initial state
    armed = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n           = 1'b0;
    armed           = 1'b1;
    time_now        = '0;
    time_now.tod    = {32'($urandom), 32'($urandom)};
    cfg_wr_valid    = 1'b0;
    cfg_wr          = '0;
    data_fd_valid   = '0;
    retx_fd_valid   = '0;
    data_beat_valid = '0;
    retx_beat_valid = '0;
    m_tready        = '0;
    for (int port = 0; port < Ports; port++) begin
      data_fd[port]   = '0;
      retx_fd[port]   = '0;
      data_beat[port] = '0;
      retx_beat[port] = '0;
    end
    reset_cycles_left   = 0;
    reset_release_cycle = 0;
    for (int port = 0; port < Ports; port++) first_take_pending[port] = 1'b0;
    reset_release_pending = 1'b0;
    errors                = 0;
    order_faults          = 0;
    underruns             = 0;
    departures            = '{default: 0};
    for (int port = 0; port < Ports; port++) begin
      order_both[port] = '{default: 1'b0};
      order_retx[port] = '{default: 1'b0};
    end
    messages   = 0;
    measure    = 1'b0;
    cfg_rate   = 100;
    fd_rate    = 100;
    ready_rate = 100;
    tod_frozen = 1'b0;
    cfg_gap    = 0;
    pcap_open();
    parity_dump = $fopen($sformatf("%s/parity_frames.txt", pcap_dir), "w");
    if (parity_dump == 0) fail($sformatf("cannot open the parity dump in %s", pcap_dir));
    group_serial          = 0;
    parity_frames_sent    = 0;
    parity_frames_counted = 0;
    parity_frames_whole   = 0;
    poisoned_sent         = 0;
    poisoned_counted      = 0;
    groups_closed         = 0;
    dones_seen            = 0;
    feed_level_max        = 0;
    feed_stalls           = 0;

    // Templates of the lower half, written once. Reset keeps them.
    apply_reset(4);
    for (int t = 0; t < Templates / 2; t++) make_template(t, t % 4);
    while (cfg_queue.size() > 0) @(negedge clk);
    wait_cycles(4);

    test_layouts_lengths();
    test_random("random_traffic", 150, 70, 8, 20);
    test_random("random_no_backpressure", 80, 100, 5, 30);
    test_retx_priority();
    test_aborts();
    test_template_update();
    test_checksum_zero();
    test_reset_mid_frame();
    test_throughput();
    test_short_frames();
    test_probes();
    test_order_deadline();
    test_order_late();
    test_late_retx();
    test_parity_full();
    test_parity_short();
    test_parity_adjacent();
    test_parity_poisoned();
    test_parity_traffic("parity_traffic", 14, 100);
    test_parity_traffic("parity_backpressure", 10, 55);

    pcap_close();
    if (parity_dump != 0) begin
      $fwrite(parity_dump, "END %0d %0d\n", groups_closed, parity_frames_whole);
      $fclose(parity_dump);
    end
    $display(
        "  parity: %0d groups, %0d parity frames (%0d whole), %0d poisoned groups, %0d done pulses",
        groups_closed, parity_frames_sent, parity_frames_whole, poisoned_sent, dones_seen);
    $display("  parity feed: deepest FIFO level %0d of 4, %0d cycles with a beat refused",
             feed_level_max, feed_stalls);
    $display(
        "  departures: %0d data, %0d retransmissions, %0d probes, %0d parity; %0d underruns, %0d order faults",
        departures[KindData], departures[KindRetx], departures[KindProbe], departures[KindParity],
        underruns, order_faults);
    $display(
        "  frames %0d whole (%0d retransmissions, layouts %0d/%0d/%0d/%0d), %0d aborted, %0d reset beats",
        frames_good, frames_retx, frames_layout[0], frames_layout[1], frames_layout[2],
        frames_layout[3], frames_aborted, reset_beats);
    gate_mode = ungated ? "held open" : "gated";
    for (int port = 0; port < Ports; port++) begin
      $display("  port %0d clock %s, enabled in %0d of %0d cycles (%.1f %%)", port, gate_mode,
               active_cycles[port], clocked_cycles,
               100.0 * real'(active_cycles[port]) / real'((clocked_cycles > 0) ? clocked_cycles : 1));
    end
    $display("tb_framer: %0d passed, %0d failed, seed %0d", tests_passed, tests_failed, seed);
    $finish;
  end

endmodule
