// ==========================================================================
// jsn_synth_small.sv : synthesis wrapper for the reduced configuration
// ==========================================================================

module jsn_synth_small (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               s_ingest_tvalid,
  output logic                               s_ingest_tready,
  input  logic [jsn_pkg::IngestDataW-1:0]    s_ingest_tdata,
  input  logic [jsn_pkg::IngestKeepW-1:0]    s_ingest_tkeep,
  input  logic                               s_ingest_tlast,
  input  logic [jsn_pkg::StreamW-1:0]        s_ingest_tdest,
  output logic [jsn_pkg::AxiIdW-1:0]         m_axi_awid,
  output logic [jsn_pkg::AxiAddrW-1:0]       m_axi_awaddr,
  output logic [7:0]                         m_axi_awlen,
  output logic [2:0]                         m_axi_awsize,
  output logic [1:0]                         m_axi_awburst,
  output logic [3:0]                         m_axi_awcache,
  output logic [2:0]                         m_axi_awprot,
  output logic                               m_axi_awvalid,
  input  logic                               m_axi_awready,
  output logic [jsn_pkg::AxiDataW-1:0]       m_axi_wdata,
  output logic [jsn_pkg::AxiStrbW-1:0]       m_axi_wstrb,
  output logic                               m_axi_wlast,
  output logic                               m_axi_wvalid,
  input  logic                               m_axi_wready,
  input  logic [jsn_pkg::AxiIdW-1:0]         m_axi_bid,
  input  logic [1:0]                         m_axi_bresp,
  input  logic                               m_axi_bvalid,
  output logic                               m_axi_bready,
  output logic [jsn_pkg::AxiIdW-1:0]         m_axi_arid,
  output logic [jsn_pkg::AxiAddrW-1:0]       m_axi_araddr,
  output logic [7:0]                         m_axi_arlen,
  output logic [2:0]                         m_axi_arsize,
  output logic [1:0]                         m_axi_arburst,
  output logic [3:0]                         m_axi_arcache,
  output logic [2:0]                         m_axi_arprot,
  output logic                               m_axi_arvalid,
  input  logic                               m_axi_arready,
  input  logic [jsn_pkg::AxiIdW-1:0]         m_axi_rid,
  input  logic [jsn_pkg::AxiDataW-1:0]       m_axi_rdata,
  input  logic [1:0]                         m_axi_rresp,
  input  logic                               m_axi_rlast,
  input  logic                               m_axi_rvalid,
  output logic                               m_axi_rready,
  output logic [1:0]                         m_egress_tvalid,
  input  logic [1:0]                         m_egress_tready,
  output logic [1:0][jsn_pkg::EgressDataW-1:0] m_egress_tdata,
  output logic [1:0][jsn_pkg::EgressKeepW-1:0] m_egress_tkeep,
  output logic [1:0]                         m_egress_tlast,
  output logic [1:0]                         m_egress_tuser,
  input  logic [1:0]                         s_report_tvalid,
  output logic [1:0]                         s_report_tready,
  input  logic [1:0][jsn_pkg::EgressDataW-1:0] s_report_tdata,
  input  logic [1:0][jsn_pkg::EgressKeepW-1:0] s_report_tkeep,
  input  logic [1:0]                         s_report_tlast,
  input  logic [1:0]                         s_report_tuser,
  input  logic                               psel,
  input  logic                               penable,
  input  logic                               pwrite,
  input  logic [jsn_pkg::ApbAddrW-1:0]       paddr,
  input  logic [31:0]                        pwdata,
  input  logic [3:0]                         pstrb,
  input  logic [2:0]                         pprot,
  output logic                               pready,
  output logic [31:0]                        prdata,
  output logic                               pslverr,
  output logic                               irq,
  input  logic [63:0]                        tod_ns
);

  jsn_top #(
    .Cfg (jsn_pkg::JsnCfgSmall)
  ) u_top (
    .*
  );

endmodule
