// ==========================================================================
// jsn_top.sv : Jacksnipe-CC transmit engine top level
// ==========================================================================

module jsn_top
  import jsn_pkg::*;
#(
  parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
  input  logic                              clk,
  input  logic                              por_n,
  input  logic                              rst_n,

  // Ingest
  input  logic                              s_ingest_tvalid,
  output logic                              s_ingest_tready,
  input  logic [IngestDataW-1:0]            s_ingest_tdata,
  input  logic [IngestKeepW-1:0]            s_ingest_tkeep,
  input  logic                              s_ingest_tlast,
  input  logic [StreamW-1:0]                s_ingest_tdest,

  // Retention buffer, AXI4 master
  output logic [AxiIdW-1:0]                 m_axi_awid,
  output logic [AxiAddrW-1:0]               m_axi_awaddr,
  output logic [AxiLenW-1:0]                m_axi_awlen,
  output logic [2:0]                        m_axi_awsize,
  output logic [1:0]                        m_axi_awburst,
  output logic [3:0]                        m_axi_awcache,
  output logic [2:0]                        m_axi_awprot,
  output logic                              m_axi_awvalid,
  input  logic                              m_axi_awready,
  output logic [AxiDataW-1:0]               m_axi_wdata,
  output logic [AxiStrbW-1:0]               m_axi_wstrb,
  output logic                              m_axi_wlast,
  output logic                              m_axi_wvalid,
  input  logic                              m_axi_wready,
  input  logic [AxiIdW-1:0]                 m_axi_bid,
  input  logic [1:0]                        m_axi_bresp,
  input  logic                              m_axi_bvalid,
  output logic                              m_axi_bready,
  output logic [AxiIdW-1:0]                 m_axi_arid,
  output logic [AxiAddrW-1:0]               m_axi_araddr,
  output logic [AxiLenW-1:0]                m_axi_arlen,
  output logic [2:0]                        m_axi_arsize,
  output logic [1:0]                        m_axi_arburst,
  output logic [3:0]                        m_axi_arcache,
  output logic [2:0]                        m_axi_arprot,
  output logic                              m_axi_arvalid,
  input  logic                              m_axi_arready,
  input  logic [AxiIdW-1:0]                 m_axi_rid,
  input  logic [AxiDataW-1:0]               m_axi_rdata,
  input  logic [1:0]                        m_axi_rresp,
  input  logic                              m_axi_rlast,
  input  logic                              m_axi_rvalid,
  output logic                              m_axi_rready,

  // Egress ports
  output logic [1:0]                        m_egress_tvalid,
  input  logic [1:0]                        m_egress_tready,
  output logic [1:0][EgressDataW-1:0]       m_egress_tdata,
  output logic [1:0][EgressKeepW-1:0]       m_egress_tkeep,
  output logic [1:0]                        m_egress_tlast,
  output logic [1:0]                        m_egress_tuser,

  // Report ingress ports
  input  logic [1:0]                        s_report_tvalid,
  output logic [1:0]                        s_report_tready,
  input  logic [1:0][EgressDataW-1:0]       s_report_tdata,
  input  logic [1:0][EgressKeepW-1:0]       s_report_tkeep,
  input  logic [1:0]                        s_report_tlast,
  input  logic [1:0]                        s_report_tuser,

  // APB4
  input  logic                              psel,
  input  logic                              penable,
  input  logic                              pwrite,
  input  logic [ApbAddrW-1:0]               paddr,
  input  logic [ApbDataW-1:0]               pwdata,
  input  logic [3:0]                        pstrb,
  input  logic [2:0]                        pprot,
  output logic                              pready,
  output logic [ApbDataW-1:0]               prdata,
  output logic                              pslverr,

  output logic                              irq,
  input  logic [TimeW-1:0]                  tod_ns
);

  // ------------------------------------------------------------------------
  // Port beats
  // ------------------------------------------------------------------------

  typedef struct packed {
    logic [IngestDataW-1:0] data;
    logic [IngestKeepW-1:0] keep;
    logic                   last;
    logic [StreamW-1:0]     dest;
    logic [TimeW-1:0]       tod;
  } ingest_beat_t;

  typedef struct packed {
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    logic                   last;
    logic                   user;
  } stream_beat_t;

  ingest_beat_t ingest_beat;
  time_t        ingest_time;
  logic                 ingest_sample_valid;
  logic                 ingest_sample_enabled;
  logic [SegUnitsW-1:0] ingest_sample_segment;
  logic [StreamW-1:0]   ingest_lookup_stream;
  logic                 ingest_lookup_enabled;
  logic [SegUnitsW-1:0] ingest_lookup_segment;
  logic         [1:0] report_beat_valid;
  stream_beat_t report_beat [2];

  // ------------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------------

  // The port guard holds the engine in reset until what the ports owe from
  // before an engine reset has been completed or drained.
  logic rst_sync_n;
  logic por_sync_n;
  logic engine_run;

  // ------------------------------------------------------------------------
  // Interconnect
  // ------------------------------------------------------------------------

  time_t          time_now;
  logic           cfg_wr_valid;
  cfg_write_t     cfg_wr;

  logic           alloc_req_valid;
  logic           alloc_req_ready;
  alloc_req_t     alloc_req;
  logic           alloc_rsp_valid;
  alloc_rsp_t     alloc_rsp;
  logic           commit_valid;
  logic           commit_ready;
  commit_req_t    commit_req;
  logic           commit_rsp_valid;
  commit_rsp_t    commit_rsp;
  logic [Cfg.num_streams-1:0] stream_stopped;

  logic           grant_req_valid;
  logic           grant_req_ready;
  grant_req_t     grant_req;
  logic           grant_rsp_valid;
  grant_rsp_t     grant_rsp;
  logic           read_req_valid;
  frame_req_t     read_req;
  logic           read_done_valid;
  read_done_t     read_done;
  logic           desc_valid;
  desc_info_t     desc_info;
  logic           sendable_valid;
  sendable_note_t sendable;

  logic           mode_commit_valid;
  logic           mode_commit_ready;
  logic           mode_commit_refused;
  logic           mode_commit_taken;
  mode_commit_t   mode_commit;
  logic           status_req_valid;
  logic           status_req_ready;
  logic [StreamW-1:0] status_req_stream;
  logic           status_rsp_valid;
  stream_state_t  status_rsp;

  logic           event_valid;
  event_t         event_data;
  count_pulse_t   count_ingest;
  count_pulse_t   count_bufmgr;
  count_pulse_t   count_dram_rd;
  count_pulse_t   count_pacer;
  count_pulse_t   count_pathrate;
  count_pulse_t   count_framer [Cfg.num_ports];
  count_pulse_t   count_framers;
  count_pulse_t   count_report [Cfg.num_ports];
  count_pulse_t   count_report_fifo;
  count_pulse_t   count_retx;
  count_pulse_t   count_all;

  logic           unrec_valid;
  logic           unrec_ready;
  event_t         unrec_event;

  logic           aw_valid;
  logic           aw_ready;
  axi_addr_t      aw;
  logic           w_valid;
  logic           w_ready;
  axi_wdata_t     w;
  logic           b_valid;
  logic           b_ready;
  axi_bresp_t     b;
  logic           ar_valid;
  logic           ar_ready;
  axi_addr_t      ar;
  logic           r_valid;
  logic           r_ready;
  axi_rdata_t     r;

  logic         [Cfg.num_ports-1:0] data_fd_valid;
  logic         [Cfg.num_ports-1:0] data_fd_ready;
  frame_desc_t                      data_fd [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0] data_beat_valid;
  logic         [Cfg.num_ports-1:0] data_beat_ready;
  egress_beat_t                     data_beat [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0] retx_fd_valid;
  logic         [Cfg.num_ports-1:0] retx_fd_ready;
  frame_desc_t                      retx_fd [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0] retx_beat_valid;
  logic         [Cfg.num_ports-1:0] retx_beat_ready;
  egress_beat_t                     retx_beat [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0] frame_start;
  logic         [1:0]                            engine_tvalid;
  logic         [1:0]                            engine_tready;
  logic         [1:0][EgressDataW-1:0]           engine_tdata;
  logic         [1:0][EgressKeepW-1:0]           engine_tkeep;
  logic         [1:0]                            engine_tlast;
  logic         [1:0]                            engine_tuser;
  logic                                          engine_ingest_tvalid;
  logic                                          engine_ingest_tready;
  logic                                          ingest_valid;
  logic                                          ingest_ready;
  logic         [1:0]                            engine_report_tvalid;
  logic         [1:0]                            engine_report_tready;
  logic         [Cfg.num_ports-1:0] depart_valid;
  depart_t                          depart [Cfg.num_ports];

  logic          [Cfg.num_ports-1:0] tpl_req_valid;
  logic          [Cfg.num_ports-1:0] tpl_req_ready;
  template_req_t                     tpl_req [Cfg.num_ports];
  logic          [Cfg.num_ports-1:0] tpl_rsp_valid;
  template_rsp_t                     tpl_rsp [Cfg.num_ports];

  logic                              charge_valid;
  path_debit_t                       charge;
  logic                              retx_charge_valid;
  path_debit_t                       retx_charge;
  logic                              retx_claim_valid;
  path_debit_t                       retx_claim;
  logic [Cfg.num_ports-1:0]          retx_release;
  logic [Cfg.num_paths-1:0][LenW-1:0]  retx_tokens;
  logic                              rate_sample_valid;
  rate_sample_t                      rate_sample;

  logic                              retx_req_valid;
  logic                              retx_req_ready;
  grant_req_t                        retx_req;
  logic                              retx_rsp_valid;
  grant_rsp_t                        retx_rsp;
  logic                              ack_valid;
  logic                              ack_ready;
  ack_t                              ack;

  logic         [Cfg.num_ports-1:0]  report_valid;
  report_t                           report [Cfg.num_ports];
  logic                              report_fifo_valid;
  logic                              report_fifo_ready;
  report_t                           report_fifo;
  swq_status_t                       swq_status [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0]  swq_read;
  logic         [9:0]                swq_word [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0]  swq_data_valid;
  logic         [31:0]               swq_data [Cfg.num_ports];
  logic         [Cfg.num_ports-1:0]  swq_pop;
  logic [Cfg.num_paths-1:0][PortW-1:0] path_port;
  logic [Cfg.num_paths-1:0][TokenW-1:0] path_tokens;
  logic [Cfg.num_paths-1:0][LenW-1:0]  retx_path_tokens;
  logic [Cfg.num_paths-1:0][RateW-1:0] path_rate;
  logic [Cfg.num_paths-1:0][31:0]      path_srtt;

  logic                              group_close_valid;
  group_close_t                      group_close;
  logic         [Cfg.num_ports-1:0]  parity_done_valid;
  parity_done_t                      parity_done [Cfg.num_ports];

  logic [NumClockGates-1:0]          clock_enable;
  logic [NumGuardCounts-1:0][GuardCountW-1:0] guard_count;
  logic [NumClockGates-1:0]          gate_active;
  logic [NumClockGates-1:0]          gate_clk;

  logic                              stat_commit_valid;
  stat_stream_t                      stat_commit;
  logic                              stat_protocol_valid;
  stat_stream_t                      stat_protocol;
  logic                              stat_reclaim_valid;
  stat_stream_t                      stat_reclaim;
  logic                              stat_decrease_valid;
  logic [PathW-1:0]                  stat_decrease_path;
  logic                              stat_read_valid;
  stat_read_t                        stat_read;
  logic                              stat_read_rsp_valid;
  logic [StatW-1:0]                  stat_read_data;

  // A refused commit is not taken by the units that follow the buffer manager
  assign mode_commit_taken = mode_commit_ready && !mode_commit_refused;

  // ------------------------------------------------------------------------
  // Time base and registers
  // ------------------------------------------------------------------------

  jsn_timebase #(
    .Cfg (Cfg)
  ) u_timebase (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .tod_ns_i       (tod_ns),
    .cfg_wr_valid_i (cfg_wr_valid),
    .cfg_wr_i       (cfg_wr),
    .time_o         (time_now)
  );

  // Both framers count parity frames and poisoned groups in one counter each
  jsn_count_merge u_count_merge (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .port0_i  (count_framer[0]),
    .port1_i  (count_framer[1]),
    .merged_o (count_framers)
  );

  always_comb begin
    count_all = count_ingest | count_bufmgr | count_dram_rd | count_pacer | count_pathrate
              | count_report_fifo | count_retx | count_framers;
    for (int port = 0; port < Cfg.num_ports; port++) begin
      count_all = count_all | count_report[port];
    end
  end

  // ------------------------------------------------------------------------
  // Clock gates
  // ------------------------------------------------------------------------

  // Gates stay open in reset. A reset that is low from power-up has no
  // falling edge in simulation, so the flops take it on a clock edge.
  for (genvar gate = 0; gate < NumClockGates; gate++) begin : g_gate
    jsn_clock_gate u_gate (
      .clk_i     (clk),
      .en_i      (gate_active[gate] || clock_enable[gate] || !rst_sync_n),
      .test_en_i (1'b0),
      .clk_o     (gate_clk[gate])
    );
  end

  jsn_regs #(
    .Cfg (Cfg)
  ) u_regs (
    .clk                 (clk),
    .por_n               (por_sync_n),
    .rst_n               (rst_sync_n),
    .engine_run_i        (engine_run),
    .psel_i              (psel),
    .penable_i           (penable),
    .pwrite_i            (pwrite),
    .paddr_i             (paddr),
    .pwdata_i            (pwdata),
    .pstrb_i             (pstrb),
    .pprot_i             (pprot),
    .pready_o            (pready),
    .prdata_o            (prdata),
    .pslverr_o           (pslverr),
    .irq_o               (irq),
    .time_i              (time_now),
    .cfg_wr_valid_o      (cfg_wr_valid),
    .cfg_wr_o            (cfg_wr),
    .mode_commit_valid_o (mode_commit_valid),
    .mode_commit_ready_i (mode_commit_ready),
    .mode_commit_refused_i (mode_commit_refused),
    .mode_commit_o       (mode_commit),
    .status_req_valid_o  (status_req_valid),
    .status_req_ready_i  (status_req_ready),
    .status_req_stream_o (status_req_stream),
    .status_rsp_valid_i  (status_rsp_valid),
    .status_rsp_i        (status_rsp),
    .event_valid_i       (event_valid),
    .event_i             (event_data),
    .stream_stopped_i    (stream_stopped),
    .unrec_valid_i       (unrec_valid),
    .unrec_ready_o       (unrec_ready),
    .unrec_i             (unrec_event),
    .swq_status_i        (swq_status),
    .swq_read_o          (swq_read),
    .swq_word_o          (swq_word),
    .swq_data_valid_i    (swq_data_valid),
    .swq_data_i          (swq_data),
    .swq_pop_o           (swq_pop),
    .path_rate_i         (path_rate),
    .path_srtt_i         (path_srtt),
    .count_i             (count_all),
    .clock_enable_o      (clock_enable),
    .stat_read_valid_o   (stat_read_valid),
    .stat_read_o         (stat_read),
    .stat_read_rsp_valid_i (stat_read_rsp_valid),
    .stat_read_data_i    (stat_read_data),
    .guard_count_i       (guard_count)
  );

  // ------------------------------------------------------------------------
  // Ingest segmenter and buffer manager
  // ------------------------------------------------------------------------

  jsn_ingest #(
    .Cfg (Cfg)
  ) u_ingest (
    .clk               (gate_clk[GateIngest]),
    .rst_n             (rst_sync_n),
    .time_i            (ingest_time),
    .cfg_wr_valid_i    (cfg_wr_valid),
    .cfg_wr_i          (cfg_wr),
    .s_tvalid_i        (ingest_valid),
    .s_tready_o        (ingest_ready),
    .s_tdata_i         (ingest_beat.data),
    .s_tkeep_i         (ingest_beat.keep),
    .s_tlast_i         (ingest_beat.last),
    .s_tdest_i         (ingest_beat.dest),
    .s_sample_valid_i  (ingest_sample_valid),
    .s_sample_enabled_i (ingest_sample_enabled),
    .s_sample_segment_i (ingest_sample_segment),
    .lookup_stream_i   (ingest_lookup_stream),
    .lookup_enabled_o  (ingest_lookup_enabled),
    .lookup_segment_o  (ingest_lookup_segment),
    .alloc_req_valid_o (alloc_req_valid),
    .alloc_req_ready_i (alloc_req_ready),
    .alloc_req_o       (alloc_req),
    .alloc_rsp_valid_i (alloc_rsp_valid),
    .alloc_rsp_i       (alloc_rsp),
    .commit_valid_o    (commit_valid),
    .commit_ready_i    (commit_ready),
    .commit_o          (commit_req),
    .commit_rsp_valid_i (commit_rsp_valid),
    .commit_rsp_i      (commit_rsp),
    .stopped_o         (stream_stopped),
    .aw_valid_o        (aw_valid),
    .aw_ready_i        (aw_ready),
    .aw_o              (aw),
    .w_valid_o         (w_valid),
    .w_ready_i         (w_ready),
    .w_o               (w),
    .b_valid_i         (b_valid),
    .b_ready_o         (b_ready),
    .b_i               (b),
    .count_o           (count_ingest),
    .active_o           (gate_active[GateIngest]),
    .stat_commit_valid_o (stat_commit_valid),
    .stat_commit_o      (stat_commit),
    .stat_protocol_valid_o (stat_protocol_valid),
    .stat_protocol_o    (stat_protocol)
  );

  // Segment bound of every stream, from the buffer manager
  logic [SegUnitsW-1:0] seg_bound [Cfg.num_streams];

  jsn_bufmgr #(
    .Cfg (Cfg)
  ) u_bufmgr (
    .clk                 (gate_clk[GateBufmgr]),
    .rst_n               (rst_sync_n),
    .time_i              (time_now),
    .cfg_wr_valid_i      (cfg_wr_valid),
    .cfg_wr_i            (cfg_wr),
    .alloc_req_valid_i   (alloc_req_valid),
    .alloc_req_ready_o   (alloc_req_ready),
    .alloc_req_i         (alloc_req),
    .alloc_rsp_valid_o   (alloc_rsp_valid),
    .alloc_rsp_o         (alloc_rsp),
    .commit_valid_i      (commit_valid),
    .commit_ready_o      (commit_ready),
    .commit_i            (commit_req),
    .commit_rsp_valid_o  (commit_rsp_valid),
    .commit_rsp_o        (commit_rsp),
    .grant_req_valid_i   (grant_req_valid),
    .grant_req_ready_o   (grant_req_ready),
    .grant_req_i         (grant_req),
    .grant_rsp_valid_o   (grant_rsp_valid),
    .grant_rsp_o         (grant_rsp),
    .retx_req_valid_i    (retx_req_valid),
    .retx_req_ready_o    (retx_req_ready),
    .retx_req_i          (retx_req),
    .retx_rsp_valid_o    (retx_rsp_valid),
    .retx_rsp_o          (retx_rsp),
    .read_req_valid_o    (read_req_valid),
    .read_req_o          (read_req),
    .read_done_valid_i   (read_done_valid),
    .read_done_i         (read_done),
    .ack_valid_i         (ack_valid),
    .ack_ready_o         (ack_ready),
    .ack_i               (ack),
    .mode_commit_valid_i (mode_commit_valid),
    .mode_commit_ready_o (mode_commit_ready),
    .mode_commit_refused_o (mode_commit_refused),
    .mode_commit_i       (mode_commit),
    .status_req_valid_i  (status_req_valid),
    .status_req_ready_o  (status_req_ready),
    .status_req_stream_i (status_req_stream),
    .status_rsp_valid_o  (status_rsp_valid),
    .status_rsp_o        (status_rsp),
    .sendable_valid_o    (sendable_valid),
    .sendable_o          (sendable),
    .group_close_valid_o (group_close_valid),
    .group_close_o       (group_close),
    .parity_done_valid_i (parity_done_valid),
    .parity_done_i       (parity_done),
    .depart_valid_i      (depart_valid),
    .depart_i            (depart),
    .path_port_i         (path_port),
    .event_valid_o       (event_valid),
    .event_o             (event_data),
    .count_o             (count_bufmgr),
    .active_o           (gate_active[GateBufmgr]),
    .stat_reclaim_valid_o (stat_reclaim_valid),
    .stat_reclaim_o     (stat_reclaim),
    .seg_bound_o        (seg_bound)
  );

  // ------------------------------------------------------------------------
  // DRAM read engine and egress buffers
  // ------------------------------------------------------------------------

  jsn_dram_rd #(
    .Cfg (Cfg)
  ) u_dram_rd (
    .clk               (gate_clk[GateDramRd]),
    .rst_n             (rst_sync_n),
    .seg_bound_i       (seg_bound),
    .read_req_valid_i  (read_req_valid),
    .read_req_i        (read_req),
    .ar_valid_o        (ar_valid),
    .ar_ready_i        (ar_ready),
    .ar_o              (ar),
    .r_valid_i         (r_valid),
    .r_ready_o         (r_ready),
    .r_i               (r),
    .read_done_valid_o (read_done_valid),
    .read_done_o       (read_done),
    .desc_valid_o      (desc_valid),
    .desc_o            (desc_info),
    .data_fd_valid_o   (data_fd_valid),
    .data_fd_ready_i   (data_fd_ready),
    .data_fd_o         (data_fd),
    .data_beat_valid_o (data_beat_valid),
    .data_beat_ready_i (data_beat_ready),
    .data_beat_o       (data_beat),
    .retx_fd_valid_o   (retx_fd_valid),
    .retx_fd_ready_i   (retx_fd_ready),
    .retx_fd_o         (retx_fd),
    .retx_beat_valid_o (retx_beat_valid),
    .retx_beat_ready_i (retx_beat_ready),
    .retx_beat_o       (retx_beat),
    .count_o           (count_dram_rd),
    .active_o           (gate_active[GateDramRd])
  );

  // ------------------------------------------------------------------------
  // Pacing scheduler and path token buckets
  // ------------------------------------------------------------------------

  jsn_pacer #(
    .Cfg (Cfg)
  ) u_pacer (
    .clk                 (gate_clk[GatePacer]),
    .rst_n               (rst_sync_n),
    .time_i              (time_now),
    .cfg_wr_valid_i      (cfg_wr_valid),
    .cfg_wr_i            (cfg_wr),
    .seg_bound_i         (seg_bound),
    .sendable_valid_i    (sendable_valid),
    .sendable_i          (sendable),
    .mode_commit_valid_i (mode_commit_valid),
    .mode_commit_ready_i (mode_commit_taken),
    .mode_commit_i       (mode_commit),
    .grant_req_valid_o   (grant_req_valid),
    .grant_req_ready_i   (grant_req_ready),
    .grant_req_o         (grant_req),
    .grant_rsp_valid_i   (grant_rsp_valid),
    .grant_rsp_i         (grant_rsp),
    .desc_valid_i        (desc_valid),
    .desc_i              (desc_info),
    .depart_valid_i      (depart_valid),
    .depart_i            (depart),
    .charge_valid_o      (charge_valid),
    .charge_o            (charge),
    .path_port_i         (path_port),
    .path_tokens_i       (path_tokens),
    .path_rate_i         (path_rate),
    .retx_path_tokens_o  (retx_path_tokens),
    .group_close_valid_i (group_close_valid),
    .group_close_i       (group_close),
    .parity_done_valid_i (parity_done_valid),
    .parity_done_i       (parity_done),
    .count_o             (count_pacer),
    .active_o           (gate_active[GatePacer])
  );

  jsn_pathrate #(
    .Cfg (Cfg)
  ) u_pathrate (
    .clk                 (gate_clk[GatePathrate]),
    .rst_n               (rst_sync_n),
    .time_i              (time_now),
    .cfg_wr_valid_i      (cfg_wr_valid),
    .cfg_wr_i            (cfg_wr),
    .charge_valid_i      (charge_valid),
    .charge_i            (charge),
    .retx_charge_valid_i (retx_charge_valid),
    .retx_charge_i       (retx_charge),
    .retx_claim_valid_i  (retx_claim_valid),
    .retx_claim_i        (retx_claim),
    .retx_release_i      (retx_release),
    .depart_valid_i      (depart_valid),
    .depart_i            (depart),
    .rate_sample_valid_i (rate_sample_valid),
    .rate_sample_i       (rate_sample),
    .path_port_o         (path_port),
    .path_tokens_o       (path_tokens),
    .retx_tokens_o       (retx_tokens),
    .path_rate_o         (path_rate),
    .path_srtt_o         (path_srtt),
    .count_o             (count_pathrate),
    .active_o           (gate_active[GatePathrate]),
    .stat_decrease_valid_o (stat_decrease_valid),
    .stat_decrease_path_o (stat_decrease_path)
  );

  // ------------------------------------------------------------------------
  // Framers and template RAM
  // ------------------------------------------------------------------------

  jsn_template_ram #(
    .Cfg (Cfg)
  ) u_template_ram (
    .clk            (gate_clk[GateTemplate]),
    .rst_n          (rst_sync_n),
    .cfg_wr_valid_i (cfg_wr_valid),
    .cfg_wr_i       (cfg_wr),
    .rd_req_valid_i (tpl_req_valid),
    .rd_req_ready_o (tpl_req_ready),
    .rd_req_i       (tpl_req),
    .rd_rsp_valid_o (tpl_rsp_valid),
    .rd_rsp_o       (tpl_rsp),
    .active_o       (gate_active[GateTemplate])
  );

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_port
    jsn_framer #(
      .Cfg       (Cfg),
      .PortIndex (port)
    ) u_framer (
      .clk               (gate_clk[GateFramer0 + port]),
      .rst_n             (rst_sync_n),
      .time_i            (time_now),
      .cfg_wr_valid_i    (cfg_wr_valid),
      .cfg_wr_i          (cfg_wr),
      .data_fd_valid_i   (data_fd_valid[port]),
      .data_fd_ready_o   (data_fd_ready[port]),
      .data_fd_i         (data_fd[port]),
      .data_beat_valid_i (data_beat_valid[port]),
      .data_beat_ready_o (data_beat_ready[port]),
      .data_beat_i       (data_beat[port]),
      .retx_fd_valid_i   (retx_fd_valid[port]),
      .retx_fd_ready_o   (retx_fd_ready[port]),
      .retx_fd_i         (retx_fd[port]),
      .retx_beat_valid_i (retx_beat_valid[port]),
      .retx_beat_ready_o (retx_beat_ready[port]),
      .retx_beat_i       (retx_beat[port]),
      .tpl_req_valid_o   (tpl_req_valid[port]),
      .tpl_req_ready_i   (tpl_req_ready[port]),
      .tpl_req_o         (tpl_req[port]),
      .tpl_rsp_valid_i   (tpl_rsp_valid[port]),
      .tpl_rsp_i         (tpl_rsp[port]),
      .m_tvalid_o        (engine_tvalid[port]),
      .m_tready_i        (engine_tready[port]),
      .m_tdata_o         (engine_tdata[port]),
      .m_tkeep_o         (engine_tkeep[port]),
      .m_tlast_o         (engine_tlast[port]),
      .m_tuser_o         (engine_tuser[port]),
      .frame_start_o     (frame_start[port]),
      .depart_valid_o    (depart_valid[port]),
      .depart_o          (depart[port]),
      .parity_done_valid_o (parity_done_valid[port]),
      .parity_done_o     (parity_done[port]),
      .count_o           (count_framer[port]),
      .active_o           (gate_active[GateFramer0 + port])
    );
  end

  // ------------------------------------------------------------------------
  // Report parsers and report FIFO
  // ------------------------------------------------------------------------

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_report
    jsn_report_rx #(
      .Cfg       (Cfg),
      .PortIndex (port)
    ) u_report_rx (
      .clk              (gate_clk[GateReport0 + port]),
      .rst_n            (rst_sync_n),
      .cfg_wr_valid_i   (cfg_wr_valid),
      .cfg_wr_i         (cfg_wr),
      .s_tvalid_i       (report_beat_valid[port]),
      .s_tready_o       (engine_report_tready[port]),
      .s_tdata_i        (report_beat[port].data),
      .s_tkeep_i        (report_beat[port].keep),
      .s_tlast_i        (report_beat[port].last),
      .s_tuser_i        (report_beat[port].user),
      .report_valid_o   (report_valid[port]),
      .report_o         (report[port]),
      .swq_status_o     (swq_status[port]),
      .swq_read_i       (swq_read[port]),
      .swq_word_i       (swq_word[port]),
      .swq_data_valid_o (swq_data_valid[port]),
      .swq_data_o       (swq_data[port]),
      .swq_pop_i        (swq_pop[port]),
      .count_o          (count_report[port]),
      .active_o           (gate_active[GateReport0 + port])
    );
  end

  jsn_report_fifo #(
    .Cfg (Cfg)
  ) u_report_fifo (
    .clk         (gate_clk[GateReportFifo]),
    .rst_n       (rst_sync_n),
    .in_valid_i  (report_valid),
    .in_i        (report),
    .out_valid_o (report_fifo_valid),
    .out_ready_i (report_fifo_ready),
    .out_o       (report_fifo),
    .count_o     (count_report_fifo),
    .active_o           (gate_active[GateReportFifo])
  );

  // ------------------------------------------------------------------------
  // Retransmit scheduler
  // ------------------------------------------------------------------------

  jsn_retx #(
    .Cfg (Cfg)
  ) u_retx (
    .clk                 (gate_clk[GateRetx]),
    .rst_n               (rst_sync_n),
    .time_i              (time_now),
    .cfg_wr_valid_i      (cfg_wr_valid),
    .cfg_wr_i            (cfg_wr),
    .seg_bound_i         (seg_bound),
    .mode_commit_valid_i (mode_commit_valid),
    .mode_commit_ready_i (mode_commit_taken),
    .mode_commit_i       (mode_commit),
    .report_valid_i      (report_fifo_valid),
    .report_ready_o      (report_fifo_ready),
    .report_i            (report_fifo),
    .grant_rsp_valid_i   (grant_rsp_valid),
    .grant_rsp_i         (grant_rsp),
    .retx_req_valid_o    (retx_req_valid),
    .retx_req_ready_i    (retx_req_ready),
    .retx_req_o          (retx_req),
    .retx_rsp_valid_i    (retx_rsp_valid),
    .retx_rsp_i          (retx_rsp),
    .ack_valid_o         (ack_valid),
    .ack_ready_i         (ack_ready),
    .ack_o               (ack),
    .depart_valid_i      (depart_valid),
    .depart_i            (depart),
    .path_port_i         (path_port),
    .path_tokens_i       (retx_path_tokens),
    .retx_tokens_i       (retx_tokens),
    .retx_charge_valid_o (retx_charge_valid),
    .retx_charge_o       (retx_charge),
    .retx_claim_valid_o  (retx_claim_valid),
    .retx_claim_o        (retx_claim),
    .retx_release_o      (retx_release),
    .rate_sample_valid_o (rate_sample_valid),
    .rate_sample_o       (rate_sample),
    .unrec_valid_o       (unrec_valid),
    .unrec_ready_i       (unrec_ready),
    .unrec_o             (unrec_event),
    .count_o             (count_retx),
    .active_o           (gate_active[GateRetx])
  );

  // ------------------------------------------------------------------------
  // Statistics counters
  // ------------------------------------------------------------------------

  jsn_stats #(
    .Cfg (Cfg)
  ) u_stats (
    .clk              (gate_clk[GateStats]),
    .rst_n            (rst_sync_n),
    .commit_valid_i   (stat_commit_valid),
    .commit_i         (stat_commit),
    .protocol_valid_i (stat_protocol_valid),
    .protocol_i       (stat_protocol),
    .reclaim_valid_i  (stat_reclaim_valid),
    .reclaim_i        (stat_reclaim),
    .drop_valid_i     (event_valid),
    .drop_i           (event_data),
    .unrec_valid_i    (unrec_valid && unrec_ready),
    .unrec_i          (unrec_event),
    .decrease_valid_i (stat_decrease_valid),
    .decrease_path_i  (stat_decrease_path),
    .depart_valid_i   (depart_valid),
    .depart_i         (depart),
    .egress_beat_i    (engine_tvalid & engine_tready),
    .egress_keep_i    (engine_tkeep),
    .egress_last_i    (engine_tlast),
    .egress_user_i    (engine_tuser),
    .read_valid_i     (stat_read_valid),
    .read_i           (stat_read),
    .read_rsp_valid_o (stat_read_rsp_valid),
    .read_data_o      (stat_read_data),
    .active_o         (gate_active[GateStats])
  );

  // ------------------------------------------------------------------------
  // Port guard and pins
  // ------------------------------------------------------------------------

  axi_addr_t  pin_aw;
  axi_wdata_t pin_w;
  axi_bresp_t pin_b;
  axi_addr_t  pin_ar;
  axi_rdata_t pin_r;

  logic                   guard_aw_valid;
  logic                   guard_aw_ready;
  axi_addr_t              guard_aw;
  logic                   guard_w_valid;
  logic                   guard_w_ready;
  axi_wdata_t             guard_w;
  logic                   guard_b_valid;
  axi_bresp_t             guard_b;
  logic                   guard_ar_valid;
  logic                   guard_ar_ready;
  axi_addr_t              guard_ar;
  logic                   guard_r_valid;
  axi_rdata_t             guard_r;
  logic [1:0]                  guard_tvalid;
  logic [1:0]                  guard_tready;
  logic [1:0][EgressDataW-1:0] guard_tdata;
  logic [1:0][EgressKeepW-1:0] guard_tkeep;
  logic [1:0]                  guard_tlast;
  logic [1:0]                  guard_tuser;

  jsn_port_guard #(
    .Cfg (Cfg)
  ) u_port_guard (
    .clk               (clk),
    .por_n             (por_n),
    .rst_n             (rst_n),
    .engine_rst_n_o    (rst_sync_n),
    .engine_run_o      (engine_run),
    .por_sync_n_o      (por_sync_n),
    .e_aw_valid_i      (guard_aw_valid),
    .e_aw_ready_o      (guard_aw_ready),
    .e_aw_i            (guard_aw),
    .m_aw_valid_o      (m_axi_awvalid),
    .m_aw_ready_i      (m_axi_awready),
    .m_aw_o            (pin_aw),
    .e_w_valid_i       (guard_w_valid),
    .e_w_ready_o       (guard_w_ready),
    .e_w_i             (guard_w),
    .m_w_valid_o       (m_axi_wvalid),
    .m_w_ready_i       (m_axi_wready),
    .m_w_o             (pin_w),
    .m_b_valid_i       (m_axi_bvalid),
    .m_b_ready_o       (m_axi_bready),
    .m_b_i             (pin_b),
    .e_b_valid_o       (guard_b_valid),
    .e_b_ready_i       (b_ready),
    .e_b_o             (guard_b),
    .e_ar_valid_i      (guard_ar_valid),
    .e_ar_ready_o      (guard_ar_ready),
    .e_ar_i            (guard_ar),
    .m_ar_valid_o      (m_axi_arvalid),
    .m_ar_ready_i      (m_axi_arready),
    .m_ar_o            (pin_ar),
    .m_r_valid_i       (m_axi_rvalid),
    .m_r_ready_o       (m_axi_rready),
    .m_r_i             (pin_r),
    .e_r_valid_o       (guard_r_valid),
    .e_r_ready_i       (r_ready),
    .e_r_o             (guard_r),
    .e_tvalid_i        (guard_tvalid),
    .e_tready_o        (guard_tready),
    .e_tdata_i         (guard_tdata),
    .e_tkeep_i         (guard_tkeep),
    .e_tlast_i         (guard_tlast),
    .e_tuser_i         (guard_tuser),
    .m_tvalid_o        (m_egress_tvalid),
    .m_tready_i        (m_egress_tready),
    .m_tdata_o         (m_egress_tdata),
    .m_tkeep_o         (m_egress_tkeep),
    .m_tlast_o         (m_egress_tlast),
    .m_tuser_o         (m_egress_tuser),
    .s_ingest_tvalid_i (s_ingest_tvalid),
    .s_ingest_tready_o (s_ingest_tready),
    .s_ingest_tlast_i  (s_ingest_tlast),
    .e_ingest_tvalid_o (engine_ingest_tvalid),
    .e_ingest_tready_i (engine_ingest_tready),
    .s_report_tvalid_i (s_report_tvalid),
    .s_report_tready_o (s_report_tready),
    .s_report_tlast_i  (s_report_tlast),
    .e_report_tvalid_o (engine_report_tvalid),
    .e_report_tready_i (engine_report_tready),
    .count_o           (guard_count)
  );

  // ------------------------------------------------------------------------
  // Port registers
  // ------------------------------------------------------------------------

  // AW, W and AR pass a fall-through skid buffer between the engine and the
  // guard, so the ready inputs load only its pointers and the guard's
  // handshake state, and the engine sees a registered ready. An empty buffer
  // adds no cycle. The buffers are on the engine reset. A beat of theirs
  // that waits at the pins is copied by the guard, and the rest has never
  // been presented, so the guard owes nothing for it.
  jsn_skid #(
    .T           (axi_addr_t),
    .FallThrough (1'b1)
  ) u_aw_skid (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .s_valid_i (aw_valid),
    .s_ready_o (aw_ready),
    .s_data_i  (aw),
    .m_valid_o (guard_aw_valid),
    .m_ready_i (guard_aw_ready),
    .m_data_o  (guard_aw)
  );

  jsn_skid #(
    .T           (axi_wdata_t),
    .FallThrough (1'b1)
  ) u_w_skid (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .s_valid_i (w_valid),
    .s_ready_o (w_ready),
    .s_data_i  (w),
    .m_valid_o (guard_w_valid),
    .m_ready_i (guard_w_ready),
    .m_data_o  (guard_w)
  );

  jsn_skid #(
    .T           (axi_addr_t),
    .FallThrough (1'b1)
  ) u_ar_skid (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .s_valid_i (ar_valid),
    .s_ready_o (ar_ready),
    .s_data_i  (ar),
    .m_valid_o (guard_ar_valid),
    .m_ready_i (guard_ar_ready),
    .m_data_o  (guard_ar)
  );

  // Egress ports have no buffer. The departure time is that of the MAC's
  // handshake of the first beat, which the framer must see.
  assign guard_tvalid  = engine_tvalid;
  assign engine_tready = guard_tready;
  assign guard_tdata   = engine_tdata;
  assign guard_tkeep   = engine_tkeep;
  assign guard_tlast   = engine_tlast;
  assign guard_tuser   = engine_tuser;

  // Input channels are registered behind the guard, on the engine reset, so
  // a beat taken at the pins reaches the engine one cycle later. The ingest
  // port has backpressure and passes a skid buffer. The engine is always
  // ready for B, R and reports out of reset, so one register each is enough.
  // Their data registers load in every cycle, to keep the valid inputs off
  // the enables.
  // Each ingest beat also takes the enable and segment size of its stream
  // as they were at its handshake at the port.
  jsn_ingest_skid u_ingest_skid (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .s_tvalid_i         (engine_ingest_tvalid),
    .s_tready_o         (engine_ingest_tready),
    .s_tdata_i          (s_ingest_tdata),
    .s_tkeep_i          (s_ingest_tkeep),
    .s_tlast_i          (s_ingest_tlast),
    .s_tdest_i          (s_ingest_tdest),
    .s_tod_i            (time_now.tod),
    .m_tvalid_o         (ingest_valid),
    .m_tready_i         (ingest_ready),
    .m_tdata_o          (ingest_beat.data),
    .m_tkeep_o          (ingest_beat.keep),
    .m_tlast_o          (ingest_beat.last),
    .m_tdest_o          (ingest_beat.dest),
    .m_tod_o            (ingest_beat.tod),
    .m_sample_valid_o   (ingest_sample_valid),
    .m_sample_enabled_o (ingest_sample_enabled),
    .m_sample_segment_o (ingest_sample_segment),
    .lookup_stream_o    (ingest_lookup_stream),
    .lookup_enabled_i   (ingest_lookup_enabled),
    .lookup_segment_i   (ingest_lookup_segment)
  );

  // A beat carries the time of day of its handshake at the port, so the
  // sample time does not depend on how long the beat waits in the buffer
  always_comb begin
    ingest_time     = time_now;
    ingest_time.tod = ingest_beat.tod;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      b_valid           <= 1'b0;
      r_valid           <= 1'b0;
      report_beat_valid <= '0;
    end else begin
      b_valid           <= guard_b_valid && b_ready;
      r_valid           <= guard_r_valid && r_ready;
      report_beat_valid <= engine_report_tvalid & engine_report_tready;
    end
  end

  always_ff @(posedge clk) begin
    b <= guard_b;
    r <= guard_r;
    for (int port = 0; port < 2; port++) begin
      report_beat[port] <= '{data: s_report_tdata[port], keep: s_report_tkeep[port],
                             last: s_report_tlast[port], user: s_report_tuser[port]};
    end
  end

  assign m_axi_awid    = pin_aw.id;
  assign m_axi_awaddr  = pin_aw.addr;
  assign m_axi_awlen   = pin_aw.len;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  assign m_axi_wdata   = pin_w.data;
  assign m_axi_wstrb   = pin_w.strb;
  assign m_axi_wlast   = pin_w.last;

  assign pin_b.id      = m_axi_bid;
  assign pin_b.resp    = m_axi_bresp;

  assign m_axi_arid    = pin_ar.id;
  assign m_axi_araddr  = pin_ar.addr;
  assign m_axi_arlen   = pin_ar.len;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  assign pin_r.id      = m_axi_rid;
  assign pin_r.data    = m_axi_rdata;
  assign pin_r.resp    = m_axi_rresp;
  assign pin_r.last    = m_axi_rlast;

  // ------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample the reset, which Verilator reports as a
  // synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Cfg.num_ports == 2)
      else $fatal(1, "jsn_top: the port list has two egress and two report ports");
  end

  assert property (@(posedge clk) disable iff (!por_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr))
    else $error("jsn_top: AW changed before AWREADY");

  assert property (@(posedge clk) disable iff (!por_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr))
    else $error("jsn_top: AR changed before ARREADY");

  assert property (@(posedge clk) !por_n |-> !s_ingest_tready && !m_axi_awvalid
      && !m_axi_arvalid && !m_axi_wvalid && (s_report_tready == '0) && (m_egress_tvalid == '0))
    else $error("jsn_top: a port is active in reset");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (b_valid -> b_ready) && (r_valid -> r_ready) &&
      ((report_beat_valid & ~engine_report_tready) == '0))
    else $error("jsn_top: registered B, R or report beat not taken");

  for (genvar port = 0; port < 2; port++) begin : g_egress_checks
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        m_egress_tvalid[port] && !m_egress_tready[port] |=> m_egress_tvalid[port]
        && $stable(m_egress_tdata[port]) && $stable(m_egress_tlast[port]))
      else $error("jsn_top: egress %0d changed before TREADY", port);

    assert property (@(posedge clk) disable iff (!rst_sync_n)
        frame_start[port] == depart_valid[port])
      else $error("jsn_top: frame start and departure of port %0d differ", port);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
