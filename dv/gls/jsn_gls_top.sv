// ==========================================================================
// jsn_gls_top.sv : netlist under the ports of jsn_top
// ==========================================================================

// The top module of the netlist is jsn_synth_small for the reduced
// configuration and jsn_top for the full size, without the Cfg parameter.
`ifndef JSN_GLS_NETLIST
`define JSN_GLS_NETLIST jsn_synth_small
`endif

module jsn_gls_top
  import jsn_pkg::*;
(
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

  `JSN_GLS_NETLIST u_netlist (
      .clk             (clk),
      .por_n           (por_n),
      .rst_n           (rst_n),
      .s_ingest_tvalid (s_ingest_tvalid),
      .s_ingest_tready (s_ingest_tready),
      .s_ingest_tdata  (s_ingest_tdata),
      .s_ingest_tkeep  (s_ingest_tkeep),
      .s_ingest_tlast  (s_ingest_tlast),
      .s_ingest_tdest  (s_ingest_tdest),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_egress_tvalid (m_egress_tvalid),
      .m_egress_tready (m_egress_tready),
      .m_egress_tdata  (m_egress_tdata),
      .m_egress_tkeep  (m_egress_tkeep),
      .m_egress_tlast  (m_egress_tlast),
      .m_egress_tuser  (m_egress_tuser),
      .s_report_tvalid (s_report_tvalid),
      .s_report_tready (s_report_tready),
      .s_report_tdata  (s_report_tdata),
      .s_report_tkeep  (s_report_tkeep),
      .s_report_tlast  (s_report_tlast),
      .s_report_tuser  (s_report_tuser),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .tod_ns          (tod_ns)
  );

endmodule
