// ==========================================================================
// jsn_framer_hdr.sv : frame header build and checksums
// ==========================================================================

module jsn_framer_hdr
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg            = JsnCfgDefault,
    parameter type      frame_desc_t   = jsn_pkg::frame_desc_t,
    parameter type      template_req_t = jsn_pkg::template_req_t,
    parameter type      template_rsp_t = jsn_pkg::template_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic               take_i,
    /* verilator lint_off UNUSEDSIGNAL */  // packet number, slot and read fields are not sent
    input  frame_desc_t        fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ 7:0] session_i,
    input  logic        [15:0] path_seq_i,
    input  logic               discard_i,
    output logic               busy_o,

    output logic          tpl_req_valid_o,
    input  logic          tpl_req_ready_i,
    output template_req_t tpl_req_o,
    input  logic          tpl_rsp_valid_i,
    input  template_rsp_t tpl_rsp_i,

    output logic                                      ready_o,
    output logic           [ MaxHeaderBytes-1:0][7:0] header_o,
    output header_layout_e                            layout_o,
    output frame_kind_e                               kind_o,
    output logic           [        StreamW-1:0]      stream_o,
    output logic           [          PathW-1:0]      path_o,
    output logic           [           SeqW-1:0]      seq_o,
    output logic           [FrameBeatCountW-1:0]      beats_o,
    output logic           [           LenW-1:0]      bytes_o,
    input  logic                                      release_i,

    input  logic        depart_i,
    input  logic [31:0] depart_time_i,
    output logic [15:0] udp_csum_o
);

  localparam int unsigned UdpWords = 36;
  localparam int unsigned Ipv4Words = 9;
  localparam logic [3:0] TypeData = 4'd1;
  localparam logic [3:0] TypeParity = 4'd2;

  // ========================================================================
  // Layout constants
  // ========================================================================

  function automatic int unsigned header_bytes(input header_layout_e layout);
    case (layout)
      LayoutV4:     return 74;
      LayoutV4Vlan: return 78;
      LayoutV6:     return 94;
      default:      return 98;
    endcase
  endfunction

  // ========================================================================
  // Build sequence
  // ========================================================================

  typedef enum logic [1:0] {
    HdrIdle,
    HdrRequest,
    HdrTemplate,
    HdrSum
  } hdr_state_e;

  hdr_state_e state_q;
  logic       ready_q;
  logic       udp_sum_valid;
  logic       template_take;
  logic       sum_done;

  assign template_take = (state_q == HdrTemplate) && tpl_rsp_valid_i;
  assign sum_done      = (state_q == HdrSum) && udp_sum_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HdrIdle;
    end else begin
      unique case (state_q)
        HdrIdle:     if (take_i) state_q <= HdrRequest;
        HdrRequest:  if (tpl_req_ready_i) state_q <= HdrTemplate;
        HdrTemplate: if (tpl_rsp_valid_i) state_q <= HdrSum;
        HdrSum:      if (udp_sum_valid) state_q <= HdrIdle;
        default:     state_q <= HdrIdle;
      endcase
    end
  end

  // The header stays ready until its last byte has been loaded for output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (sum_done) begin
      ready_q <= 1'b1;
    end else if (release_i || discard_i) begin
      ready_q <= 1'b0;
    end
  end

  assign busy_o  = (state_q != HdrIdle);
  assign ready_o = ready_q;

  // ========================================================================
  // Descriptor fields
  // ========================================================================

  header_layout_e                       layout_q;
  logic           [      TemplateW-1:0] template_q;
  frame_kind_e                          kind_q;
  logic           [        StreamW-1:0] stream_q;
  logic           [          PathW-1:0] path_q;
  logic           [           SeqW-1:0] seq_q;
  logic           [           SeqW-1:0] release_q;
  logic           [         GroupW-1:0] group_q;
  logic           [    GroupIndexW-1:0] index_q;
  logic                                 group_last_q;
  logic           [             KW-1:0] k_q;
  logic           [             RW-1:0] r_q;
  logic           [    GroupIndexW-1:0] sent_q;
  logic           [           LenW-1:0] length_q;
  logic           [          CsumW-1:0] payload_csum_q;
  logic           [          TimeW-1:0] sample_time_q;
  logic           [                7:0] session_q;
  logic           [               15:0] path_seq_q;
  logic           [FrameBeatCountW-1:0] beats_q;
  logic           [           LenW-1:0] bytes_q;
  header_layout_e                       take_layout;
  logic                                 take_grouped;
  logic                                 take_parity;
  logic                                 take_probe;
  logic           [           LenW-1:0] take_length;

  assign take_layout  = header_layout_e'({fd_i.frame.mode.ip_version, fd_i.frame.mode.vlan});
  assign take_parity  = (fd_i.frame.kind == KindParity);
  assign take_grouped = take_parity || (fd_i.frame.kind == KindData && fd_i.frame.group_r != '0);
  assign take_probe   = (fd_i.frame.kind == KindProbe);
  assign take_length  = take_probe ? '0 : fd_i.length;

  // Only group members and parity frames carry group fields, and neither a
  // probe nor a parity frame carries a sample time
  always_ff @(posedge clk) begin
    if (take_i) begin
      layout_q       <= take_layout;
      template_q     <= fd_i.frame.mode.template_index;
      kind_q         <= fd_i.frame.kind;
      stream_q       <= fd_i.frame.stream;
      path_q         <= fd_i.frame.path;
      seq_q          <= fd_i.frame.seq;
      release_q      <= fd_i.frame.release_point;
      group_q        <= take_grouped ? fd_i.frame.group : '0;
      index_q        <= take_grouped ? fd_i.frame.group_index : '0;
      group_last_q   <= take_grouped ? fd_i.frame.group_last : '0;
      k_q            <= take_grouped ? fd_i.frame.group_k : '0;
      r_q            <= take_grouped ? fd_i.frame.group_r : '0;
      sent_q         <= take_parity ? fd_i.frame.group_sent : '0;
      length_q       <= take_length;
      payload_csum_q <= take_probe ? '0 : fd_i.csum;
      sample_time_q  <= (take_probe || take_parity) ? '0 : fd_i.sample_time;
      session_q      <= session_i;
      path_seq_q     <= path_seq_i;
      beats_q        <= FrameBeatCountW'((header_bytes(take_layout) + int'(take_length) + 31) / 32);
      bytes_q        <= LenW'(header_bytes(take_layout)) + take_length;
    end
  end

  assign layout_o = layout_q;
  assign kind_o   = kind_q;
  assign stream_o = stream_q;
  assign path_o   = path_q;
  assign seq_o    = seq_q;
  assign beats_o  = beats_q;
  assign bytes_o  = bytes_q;

  // ========================================================================
  // Template read
  // ========================================================================

  assign tpl_req_valid_o = (state_q == HdrRequest);
  assign tpl_req_o.index = template_q;

  // ========================================================================
  // Header fields
  // ========================================================================

  logic [TemplateStoredBytes-1:0][7:0] template_bytes;
  logic [                   47:0][7:0] ip;
  logic [                   15:0]      udp_length;
  logic [                   15:0]      ip_total_length;
  logic [                   31:0][7:0] app;
  logic [     MaxHeaderBytes-1:0][7:0] header_next;
  logic                                ipv6;
  logic                                vlan;

  assign template_bytes  = tpl_rsp_i.bytes;
  assign ipv6            = (layout_q == LayoutV6) || (layout_q == LayoutV6Vlan);
  assign vlan            = (layout_q == LayoutV4Vlan) || (layout_q == LayoutV6Vlan);
  assign ip              = vlan ? template_bytes[18+:48] : template_bytes[14+:48];
  assign udp_length      = 16'(length_q) + 16'd40;
  assign ip_total_length = udp_length + 16'd20;

  // Application header, big-endian, departure time filled at departure
  logic [15:0] app_ids;
  logic [31:0] app_group;

  assign app_ids   = {stream_q, path_q, r_q, 1'b0};
  assign app_group = {index_q, k_q, sent_q, length_q};

  always_comb begin
    app = '0;
    app[0] = {
      (kind_q == KindParity) ? TypeParity : TypeData,
      1'b0,
      kind_q == KindProbe,
      group_last_q,
      kind_q == KindRetx
    };
    app[1] = session_q;
    app[2] = app_ids[15:8];
    app[3] = app_ids[7:0];
    for (int i = 0; i < 4; i++) begin
      app[4+i]  = seq_q[8*(3-i)+:8];
      app[8+i]  = release_q[8*(3-i)+:8];
      app[14+i] = app_group[8*(3-i)+:8];
    end
    app[12] = group_q[15:8];
    app[13] = group_q[7:0];
    app[18] = path_seq_q[15:8];
    app[19] = path_seq_q[7:0];
    for (int i = 0; i < 8; i++) begin
      app[20+i] = sample_time_q[8*(7-i)+:8];
    end
  end

  // Template bytes with the lengths filled and the checksums cleared, then
  // the application header behind the UDP header
  always_comb begin
    header_next = '0;
    for (int i = 0; i < 66; i++) header_next[i] = template_bytes[i];

    unique case (layout_q)
      LayoutV4: begin
        header_next[16] = ip_total_length[15:8];
        header_next[17] = ip_total_length[7:0];
        header_next[24] = '0;
        header_next[25] = '0;
      end
      LayoutV4Vlan: begin
        header_next[20] = ip_total_length[15:8];
        header_next[21] = ip_total_length[7:0];
        header_next[28] = '0;
        header_next[29] = '0;
      end
      LayoutV6: begin
        header_next[18] = udp_length[15:8];
        header_next[19] = udp_length[7:0];
      end
      default: begin
        header_next[22] = udp_length[15:8];
        header_next[23] = udp_length[7:0];
      end
    endcase

    unique case (layout_q)
      LayoutV4: begin
        header_next[38] = udp_length[15:8];
        header_next[39] = udp_length[7:0];
        header_next[40] = '0;
        header_next[41] = '0;
        for (int i = 0; i < 32; i++) header_next[42+i] = app[i];
      end
      LayoutV4Vlan: begin
        header_next[42] = udp_length[15:8];
        header_next[43] = udp_length[7:0];
        header_next[44] = '0;
        header_next[45] = '0;
        for (int i = 0; i < 32; i++) header_next[46+i] = app[i];
      end
      LayoutV6: begin
        header_next[58] = udp_length[15:8];
        header_next[59] = udp_length[7:0];
        header_next[60] = '0;
        header_next[61] = '0;
        for (int i = 0; i < 32; i++) header_next[62+i] = app[i];
      end
      default: begin
        header_next[62] = udp_length[15:8];
        header_next[63] = udp_length[7:0];
        header_next[64] = '0;
        header_next[65] = '0;
        for (int i = 0; i < 32; i++) header_next[66+i] = app[i];
      end
    endcase
  end

  // ========================================================================
  // Checksum sums
  // ========================================================================

  logic [ UdpWords-1:0][15:0] udp_words;
  logic [Ipv4Words-1:0][15:0] ipv4_words;
  logic [         15:0]       udp_sum;
  logic [         15:0]       ipv4_sum;
  logic                       ipv4_sum_valid;

  // UDP: pseudo-header, UDP header, application header without the
  // departure time, and the payload partial
  always_comb begin
    udp_words = '0;
    if (ipv6) begin
      for (int i = 0; i < 16; i++) udp_words[i] = {ip[8+2*i], ip[9+2*i]};
      udp_words[16] = {8'h00, ip[6]};
      udp_words[19] = {ip[40], ip[41]};
      udp_words[20] = {ip[42], ip[43]};
    end else begin
      for (int i = 0; i < 4; i++) udp_words[i] = {ip[12+2*i], ip[13+2*i]};
      udp_words[16] = {8'h00, ip[9]};
      udp_words[19] = {ip[20], ip[21]};
      udp_words[20] = {ip[22], ip[23]};
    end
    udp_words[17] = udp_length;
    udp_words[18] = udp_length;
    for (int i = 0; i < 14; i++) udp_words[21+i] = {app[2*i], app[2*i+1]};
    udp_words[35] = payload_csum_q;
  end

  // IPv4 header with the checksum field taken as zero
  always_comb begin
    ipv4_words[0] = {ip[0], ip[1]};
    ipv4_words[1] = ip_total_length;
    ipv4_words[2] = {ip[4], ip[5]};
    ipv4_words[3] = {ip[6], ip[7]};
    ipv4_words[4] = {ip[8], ip[9]};
    for (int i = 0; i < 4; i++) ipv4_words[5+i] = {ip[12+2*i], ip[13+2*i]};
  end

  jsn_csum_tree #(
      .NUM_WORDS(UdpWords),
      .PIPELINE (1)
  ) u_udp_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (template_take),
      .in_words (udp_words),
      .out_valid(udp_sum_valid),
      .out_sum  (udp_sum)
  );

  jsn_csum_tree #(
      .NUM_WORDS(Ipv4Words),
      .PIPELINE (1)
  ) u_ipv4_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (template_take && !ipv6),
      .in_words (ipv4_words),
      .out_valid(ipv4_sum_valid),
      .out_sum  (ipv4_sum)
  );

  // ========================================================================
  // Header register
  // ========================================================================

  logic [MaxHeaderBytes-1:0][7:0] header_q;
  logic [              15:0]      udp_partial_q;
  logic [              15:0]      udp_complement;
  logic [              15:0]      ipv4_csum;

  assign ipv4_csum = ~ipv4_sum;

  // The departure time joins the sum in the cycle the first beat leaves
  assign udp_complement = ~csum_add(
      csum_add(udp_partial_q, depart_time_i[31:16]), depart_time_i[15:0]
  );
  assign udp_csum_o = (udp_complement == 16'h0000) ? 16'hFFFF : udp_complement;

  always_ff @(posedge clk) begin
    if (sum_done) udp_partial_q <= udp_sum;
  end

  always_ff @(posedge clk) begin
    if (template_take) begin
      header_q <= header_next;
    end else if (sum_done) begin
      if (layout_q == LayoutV4) begin
        header_q[24] <= ipv4_csum[15:8];
        header_q[25] <= ipv4_csum[7:0];
      end else if (layout_q == LayoutV4Vlan) begin
        header_q[28] <= ipv4_csum[15:8];
        header_q[29] <= ipv4_csum[7:0];
      end
    end else if (depart_i) begin
      unique case (layout_q)
        LayoutV4: begin
          {header_q[40], header_q[41]} <= udp_csum_o;
          {header_q[70], header_q[71], header_q[72], header_q[73]} <= depart_time_i;
        end
        LayoutV4Vlan: begin
          {header_q[44], header_q[45]} <= udp_csum_o;
          {header_q[74], header_q[75], header_q[76], header_q[77]} <= depart_time_i;
        end
        LayoutV6: begin
          {header_q[60], header_q[61]} <= udp_csum_o;
          {header_q[90], header_q[91], header_q[92], header_q[93]} <= depart_time_i;
        end
        default: begin
          {header_q[64], header_q[65]} <= udp_csum_o;
          {header_q[94], header_q[95], header_q[96], header_q[97]} <= depart_time_i;
        end
      endcase
    end
  end

  assign header_o = header_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> state_q == HdrIdle && !ready_q)
  else $error("jsn_framer_hdr: descriptor taken while a header is held");

  a_discard_ready :
  assert property (@(posedge clk) disable iff (!rst_n) discard_i |-> ready_q && !release_i)
  else $error("jsn_framer_hdr: header discarded while not ready");

  a_template_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_i |-> int'(fd_i.frame.mode.template_index) < Cfg.num_templates)
  else
    $error(
        "jsn_framer_hdr: template %0d beyond %0d entries",
        fd_i.frame.mode.template_index,
        Cfg.num_templates
    );

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_rsp_valid_i |-> state_q == HdrTemplate)
  else $error("jsn_framer_hdr: template response without a read");

  a_sums_together :
  assert property (@(posedge clk) disable iff (!rst_n) ipv4_sum_valid |-> udp_sum_valid)
  else $error("jsn_framer_hdr: checksum trees out of step");

  a_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n) release_i |-> ready_q)
  else $error("jsn_framer_hdr: header released while not ready");

  a_depart_ready :
  assert property (@(posedge clk) disable iff (!rst_n) depart_i |-> ready_q && !release_i)
  else $error("jsn_framer_hdr: departure without a header");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
