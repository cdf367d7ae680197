// ==========================================================================
// jsn_framer.sv : egress framer of one port
// ==========================================================================

module jsn_framer
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t    Cfg            = JsnCfgDefault,
    parameter int unsigned PortIndex      = 0,
    parameter type         frame_desc_t   = jsn_pkg::frame_desc_t,
    parameter type         egress_beat_t  = jsn_pkg::egress_beat_t,
    parameter type         template_req_t = jsn_pkg::template_req_t,
    parameter type         template_rsp_t = jsn_pkg::template_rsp_t,
    parameter type         parity_done_t  = jsn_pkg::parity_done_t
) (
    input logic  clk,
    input logic  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the low words of the time of day and cycle count
    input time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       cfg_wr_valid_i,
    input cfg_write_t cfg_wr_i,

    input  logic         data_fd_valid_i,
    output logic         data_fd_ready_o,
    input  frame_desc_t  data_fd_i,
    input  logic         data_beat_valid_i,
    output logic         data_beat_ready_o,
    input  egress_beat_t data_beat_i,
    input  logic         retx_fd_valid_i,
    output logic         retx_fd_ready_o,
    input  frame_desc_t  retx_fd_i,
    input  logic         retx_beat_valid_i,
    output logic         retx_beat_ready_o,
    input  egress_beat_t retx_beat_i,

    output logic          tpl_req_valid_o,
    input  logic          tpl_req_ready_i,
    output template_req_t tpl_req_o,
    input  logic          tpl_rsp_valid_i,
    input  template_rsp_t tpl_rsp_i,

    output logic                   m_tvalid_o,
    input  logic                   m_tready_i,
    output logic [EgressDataW-1:0] m_tdata_o,
    output logic [EgressKeepW-1:0] m_tkeep_o,
    output logic                   m_tlast_o,
    output logic                   m_tuser_o,

    output logic         frame_start_o,
    output logic         depart_valid_o,
    output depart_t      depart_o,
    output count_pulse_t count_o,

    output logic         parity_done_valid_o,
    output parity_done_t parity_done_o,
    output logic active_o
);

  // Cycles from taking a descriptor to its header being ready, plus one lost
  // round of template arbitration to the other framer and one to a write
  localparam int unsigned TakeLead = 7;

  localparam int unsigned StreamBytes = Cfg.num_streams * StreamBlockBytes;
  localparam int unsigned BlockLsb = $clog2(StreamBlockBytes);
  localparam int unsigned StreamIndexW = (Cfg.num_streams > 1) ? $clog2(Cfg.num_streams) : 1;
  localparam int unsigned PathIndexW = (Cfg.num_paths > 1) ? $clog2(Cfg.num_paths) : 1;

  // ========================================================================
  // Session numbers
  // ========================================================================

  logic [             7:0] session_q     [Cfg.num_streams];
  logic [    ApbAddrW-1:0] stream_offset;
  logic                    ctrl_write;
  logic [StreamIndexW-1:0] ctrl_stream;

  assign stream_offset = cfg_wr_i.addr - RegStreamBase;
  assign ctrl_write = cfg_wr_valid_i && (cfg_wr_i.addr >= RegStreamBase) &&
      (stream_offset < ApbAddrW'(StreamBytes)) && (cfg_wr_i.addr[BlockLsb-1:0] == StrCtrl);
  assign ctrl_stream = StreamIndexW'(stream_offset >> BlockLsb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Cfg.num_streams; stream++) session_q[stream] <= '0;
    end else if (ctrl_write) begin
      session_q[ctrl_stream] <= cfg_wr_i.data[15:8];
    end
  end

  // ========================================================================
  // Descriptor choice
  // ========================================================================

  logic                              hdr_busy;
  logic                              hdr_ready;
  logic                              hdr_discard;
  frame_kind_e                       hdr_kind;
  logic        [        StreamW-1:0] hdr_stream;
  logic        [          PathW-1:0] hdr_path;
  logic        [           SeqW-1:0] hdr_seq;
  logic                              hdr_held;
  logic                              hdr_retx;
  logic                              align_active;
  logic                              align_busy;
  logic                              align_header_busy;
  logic        [FrameBeatCountW-1:0] align_remaining;
  logic                              start;
  logic                              depart;
  logic                              take_open;
  logic                              take;
  logic                              take_retx;
  frame_desc_t                       take_fd;
  frame_desc_t                       data_fd;
  logic                              data_usable;
  logic        [           LenW-1:0] parity_length;
  logic        [          CsumW-1:0] parity_csum;
  logic                              parity_start_ok;

  // Retransmit duration in beats, header and payload
  function automatic logic [FrameBeatCountW-1:0] frame_beats(
      input logic probe, input header_layout_e layout, input logic [LenW-1:0] length);
    logic [LenW:0] bytes;
    bytes = {1'b0, probe ? LenW'(0) : length} + (LenW + 1)'(31);
    unique case (layout)
      LayoutV4:     bytes += (LenW + 1)'(74);
      LayoutV4Vlan: bytes += (LenW + 1)'(78);
      LayoutV6:     bytes += (LenW + 1)'(94);
      default:      bytes += (LenW + 1)'(98);
    endcase
    return FrameBeatCountW'(bytes >> 5);
  endfunction

  // The waiting retransmission or probe goes first unless the fetched data
  // frame would miss its deadline behind it (serial compare on the cycle
  // counter). A frame whose deadline has passed is late either way, so it
  // never holds the retransmit area back. A probe goes ahead of a data
  // frame of its own stream in any case, because that frame was granted
  // after the probe's check and carries the probe's sequence number.
  logic [DeadlineW-1:0] compare_cycle;
  logic [DeadlineW-1:0] retx_end;
  logic [DeadlineW-1:0] deadline_left;
  logic [DeadlineW-1:0] deadline_margin;
  logic                 probe_own;
  logic                 data_urgent;
  logic                 choose_retx;

  // The cycle counter enters the compare only while both inputs wait, so
  // the adders hold still on an idle port
  assign compare_cycle = (data_fd_valid_i && retx_fd_valid_i) ? time_i.cycle : '0;

  assign retx_end = compare_cycle + DeadlineW'(frame_beats(
      retx_fd_i.frame.kind == KindProbe,
      header_layout_e'({retx_fd_i.frame.mode.ip_version, retx_fd_i.frame.mode.vlan}),
      retx_fd_i.length
  ));
  assign deadline_left = data_fd_i.frame.deadline - compare_cycle;
  assign deadline_margin = data_fd_i.frame.deadline - retx_end;
  assign probe_own = (retx_fd_i.frame.kind == KindProbe) &&
      (retx_fd_i.frame.stream == data_fd_i.frame.stream);
  assign data_urgent = data_fd_valid_i && !deadline_left[DeadlineW-1] &&
      deadline_margin[DeadlineW-1] && !probe_own;
  assign choose_retx = retx_fd_valid_i && !data_urgent;

  // The next header is built late, when the current frame is a few beats
  // from its end. Descriptors are only read here, and are taken from the
  // read engine when the frame starts.
  assign take_open = rst_n && !hdr_busy && !hdr_ready &&
      (!align_active || (align_remaining <= FrameBeatCountW'(TakeLead)));
  // A parity frame is taken only once its row length and checksum are known
  always_comb begin
    data_fd = data_fd_i;
    if (data_fd_i.frame.kind == KindParity) begin
      data_fd.length      = parity_length;
      data_fd.csum        = parity_csum;
      data_fd.sample_time = '0;
    end
  end

  assign take_retx = choose_retx;
  assign take = take_open && (choose_retx || (data_fd_valid_i && data_usable));
  assign take_fd = take_retx ? retx_fd_i : data_fd;

  // A header built for one input that has not started is dropped when the
  // order now favours the other input. Start waits one cycle for the check,
  // so a retransmission presented up to the cycle before the start still
  // goes first.
  logic mismatch_q;
  logic consume_data_q;
  logic consume_retx_q;

  assign hdr_retx    = (hdr_kind == KindRetx) || (hdr_kind == KindProbe);
  assign hdr_held    = hdr_busy || (hdr_ready && !align_header_busy);
  assign hdr_discard = mismatch_q && hdr_ready && !align_header_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q     <= 1'b0;
      consume_data_q <= 1'b0;
      consume_retx_q <= 1'b0;
    end else begin
      mismatch_q     <= hdr_held && !hdr_discard && (hdr_retx != choose_retx)
          && (retx_fd_valid_i || data_fd_valid_i);
      consume_data_q <= start && !hdr_retx;
      consume_retx_q <= start && hdr_retx;
    end
  end

  assign data_fd_ready_o = consume_data_q;
  assign retx_fd_ready_o = consume_retx_q;

  // ========================================================================
  // Path sequence numbers
  // ========================================================================

  logic [          15:0] path_seq_q  [Cfg.num_paths];
  logic [PathIndexW-1:0] take_path;
  logic [PathIndexW-1:0] depart_path;

  assign take_path   = PathIndexW'(take_fd.frame.path);
  assign depart_path = PathIndexW'(hdr_path);

  // Counted at departure, so a dropped header uses no number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int path = 0; path < Cfg.num_paths; path++) path_seq_q[path] <= '0;
    end else if (depart) begin
      path_seq_q[depart_path] <= path_seq_q[depart_path] + 1'b1;
    end
  end

  // ========================================================================
  // Header build
  // ========================================================================

  header_layout_e                            hdr_layout;
  logic           [FrameBeatCountW-1:0]      hdr_beats;
  logic           [           LenW-1:0]      hdr_frame_bytes;
  logic           [ MaxHeaderBytes-1:0][7:0] hdr_bytes;
  logic           [               15:0]      udp_csum;
  logic                                      hdr_release;

  jsn_framer_hdr #(
      .Cfg           (Cfg),
      .frame_desc_t  (frame_desc_t),
      .template_req_t(template_req_t),
      .template_rsp_t(template_rsp_t)
  ) u_hdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .take_i         (take),
      .fd_i           (take_fd),
      .session_i      (session_q[StreamIndexW'(take_fd.frame.stream)]),
      .path_seq_i     (path_seq_q[take_path]),
      .discard_i      (hdr_discard),
      .busy_o         (hdr_busy),
      .tpl_req_valid_o(tpl_req_valid_o),
      .tpl_req_ready_i(tpl_req_ready_i),
      .tpl_req_o      (tpl_req_o),
      .tpl_rsp_valid_i(tpl_rsp_valid_i),
      .tpl_rsp_i      (tpl_rsp_i),
      .ready_o        (hdr_ready),
      .header_o       (hdr_bytes),
      .layout_o       (hdr_layout),
      .kind_o         (hdr_kind),
      .stream_o       (hdr_stream),
      .path_o         (hdr_path),
      .seq_o          (hdr_seq),
      .beats_o        (hdr_beats),
      .bytes_o        (hdr_frame_bytes),
      .release_i      (hdr_release),
      .depart_i       (depart),
      .depart_time_i  (time_i.tod[31:0]),
      .udp_csum_o     (udp_csum)
  );

  // ========================================================================
  // Parity
  // ========================================================================

  logic         align_beat_valid;
  logic         align_beat_ready;
  egress_beat_t align_beat;
  logic         parity_valid;
  logic         parity_ready;
  egress_beat_t parity_beat;
  logic         sending_parity;
  logic         depart_in_group;
  logic         depart_slot;
  logic         parity_busy;

  // The payload input of a parity frame is the row readout
  assign align_beat_valid  = sending_parity ? parity_valid : data_beat_valid_i;
  assign align_beat        = sending_parity ? parity_beat : data_beat_i;
  assign data_beat_ready_o = align_beat_ready && !sending_parity;
  assign parity_ready      = align_beat_ready && sending_parity;

  jsn_framer_parity #(
      .Cfg          (Cfg),
      .frame_desc_t (frame_desc_t),
      .egress_beat_t(egress_beat_t),
      .parity_done_t(parity_done_t)
  ) u_parity (
      .clk                (clk),
      .rst_n              (rst_n),
      .fd_valid_i         (data_fd_valid_i),
      .fd_i               (data_fd_i),
      .fd_taken_i         (data_fd_ready_o),
      .fd_usable_o        (data_usable),
      .fd_length_o        (parity_length),
      .fd_csum_o          (parity_csum),
      .take_i             (take),
      .take_data_i        (take && !take_retx),
      .take_slot_i        (take_fd.frame.group_slot),
      .start_i            (start),
      .start_ok_o         (parity_start_ok),
      .beat_fire_i        (data_beat_valid_i && data_beat_ready_o),
      .beat_i             (data_beat_i),
      .src_valid_o        (parity_valid),
      .src_ready_i        (parity_ready),
      .src_beat_o         (parity_beat),
      .sending_o          (sending_parity),
      .tlast_fire_i       (m_tvalid_o && m_tready_i && m_tlast_o),
      .in_group_o         (depart_in_group),
      .slot_o             (depart_slot),
      .parity_done_valid_o(parity_done_valid_o),
      .parity_done_o      (parity_done_o),
      .count_o            (count_o),
      .busy_o             (parity_busy)
  );

  // ========================================================================
  // Output
  // ========================================================================

  jsn_framer_align #(
      .egress_beat_t(egress_beat_t)
  ) u_align (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_ready_i      (hdr_ready && !align_header_busy && !mismatch_q && parity_start_ok),
      .header_i         (hdr_bytes),
      .layout_i         (hdr_layout),
      .retx_i           (hdr_retx),
      .probe_i          (hdr_kind == KindProbe),
      .beats_i          (hdr_beats),
      .udp_csum_i       (udp_csum),
      .release_o        (hdr_release),
      .start_o          (start),
      .depart_o         (depart),
      .active_o         (align_active),
      .header_busy_o    (align_header_busy),
      .remaining_o      (align_remaining),
      .busy_o           (align_busy),
      .data_beat_valid_i(align_beat_valid),
      .data_beat_ready_o(align_beat_ready),
      .data_beat_i      (align_beat),
      .retx_beat_valid_i(retx_beat_valid_i),
      .retx_beat_ready_o(retx_beat_ready_o),
      .retx_beat_i      (retx_beat_i),
      .m_tvalid_o       (m_tvalid_o),
      .m_tready_i       (m_tready_i),
      .m_tdata_o        (m_tdata_o),
      .m_tkeep_o        (m_tkeep_o),
      .m_tlast_o        (m_tlast_o),
      .m_tuser_o        (m_tuser_o)
  );

  // ========================================================================
  // Departure
  // ========================================================================

  assign frame_start_o     = depart;
  assign depart_valid_o    = depart;
  assign depart_o.port     = PortW'(PortIndex);
  assign depart_o.kind     = hdr_kind;
  assign depart_o.stream   = hdr_stream;
  assign depart_o.path     = hdr_path;
  assign depart_o.in_group = depart_in_group;
  assign depart_o.slot     = depart_slot;
  assign depart_o.seq      = hdr_seq;
  assign depart_o.time_low = time_i.tod[31:0];
  assign depart_o.bytes    = hdr_frame_bytes;

  // ========================================================================
  // Activity
  // ========================================================================

  // A frame on the wire keeps the clock running until its last beat is
  // taken, whatever tready does
  logic input_valid;

  assign input_valid = cfg_wr_valid_i || data_fd_valid_i || data_beat_valid_i || retx_fd_valid_i
                    || retx_beat_valid_i || tpl_rsp_valid_i;

  assign active_o = input_valid || hdr_busy || hdr_ready || mismatch_q || consume_data_q
                 || consume_retx_q || align_busy || parity_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_data_fd_held :
  assert property (@(posedge clk) disable iff (!rst_n) data_fd_valid_i && !data_fd_ready_o |=>
      data_fd_valid_i && $stable(
      data_fd_i
  ))
  else $error("jsn_framer: data descriptor dropped or changed while waiting");

  a_retx_fd_held :
  assert property (@(posedge clk) disable iff (!rst_n) retx_fd_valid_i && !retx_fd_ready_o |=>
      retx_fd_valid_i && $stable(
      retx_fd_i
  ))
  else $error("jsn_framer: retransmit descriptor dropped or changed while waiting");

  a_data_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) data_beat_valid_i && !data_beat_ready_o |=>
      data_beat_valid_i && $stable(
      data_beat_i
  ))
  else $error("jsn_framer: data beat dropped or changed while waiting");

  a_retx_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) retx_beat_valid_i && !retx_beat_ready_o |=>
      retx_beat_valid_i && $stable(
      retx_beat_i
  ))
  else $error("jsn_framer: retransmit beat dropped or changed while waiting");

  a_consume_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_fd_ready_o |-> data_fd_valid_i) and (retx_fd_ready_o |-> retx_fd_valid_i))
  else $error("jsn_framer: started frame has no descriptor to take");

  a_fd_kind :
  assert property (@(posedge clk) disable iff (!rst_n) take |->
      (take_retx ? (take_fd.frame.kind inside {KindRetx, KindProbe}) :
                   (take_fd.frame.kind inside {KindData, KindParity})))
  else
    $error(
        "jsn_framer: descriptor of kind %0d on the %s input",
        take_fd.frame.kind,
        take_retx ? "retransmit" : "data"
    );

  a_fd_port :
  assert property (@(posedge clk) disable iff (!rst_n) take |->
      int'(take_fd.frame.port) == int'(PortIndex))
  else $error("jsn_framer: descriptor for port %0d on port %0d", take_fd.frame.port, PortIndex);

  a_fd_ranges :
  assert property (@(posedge clk) disable iff (!rst_n) take |->
      int'(take_fd.frame.stream) < Cfg.num_streams && int'(take_fd.frame.path) < Cfg.num_paths)
  else
    $error(
        "jsn_framer: stream %0d or path %0d out of range", take_fd.frame.stream, take_fd.frame.path
    );

  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) input_valid |-> active_o)
  else $error("jsn_framer: input valid while the unit is inactive");

  a_active_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpl_req_valid_o || m_tvalid_o || parity_done_valid_o || (|count_o) |-> active_o)
  else $error("jsn_framer: output valid while the unit is inactive");

  a_frame_start_single :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start_o |=> !frame_start_o)
  else $error("jsn_framer: frame start on two consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
