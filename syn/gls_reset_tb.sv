// ==========================================================================
// gls_reset_tb.sv : netlist reset from unknown state
// ==========================================================================

`timescale 1ns / 1ps

module gls_reset_tb;

  localparam real Period      = 15.625;
  localparam int  ResetCycles = 32;
  localparam int  RunCycles   = 200;

  // Buses are wider than any configuration, so the netlist's ports truncate
  localparam int  Wide = 4096;

  reg clk = 1'b0;
  reg por_n = 1'b0;
  reg rst_n = 1'b0;

  always #(Period / 2.0) clk = !clk;

  // Inputs idle
  wire [Wide-1:0] zeros = {Wide{1'b0}};

  // Control outputs
  wire       s_ingest_tready;
  wire       m_axi_awvalid;
  wire       m_axi_wvalid;
  wire       m_axi_bready;
  wire       m_axi_arvalid;
  wire       m_axi_rready;
  wire [1:0] m_egress_tvalid;
  wire [1:0] s_report_tready;
  wire       pready;
  wire       pslverr;
  wire       irq;

  // Data outputs, not checked
  wire [Wide-1:0] m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst;
  wire [Wide-1:0] m_axi_awcache, m_axi_awprot, m_axi_wdata, m_axi_wstrb, m_axi_wlast;
  wire [Wide-1:0] m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst;
  wire [Wide-1:0] m_axi_arcache, m_axi_arprot;
  wire [Wide-1:0] m_egress_tdata, m_egress_tkeep, m_egress_tlast, m_egress_tuser, prdata;

  jsn_top u_top (
    .clk             (clk),
    .por_n           (por_n),
    .rst_n           (rst_n),
    .s_ingest_tvalid (1'b0),
    .s_ingest_tready (s_ingest_tready),
    .s_ingest_tdata  (zeros),
    .s_ingest_tkeep  (zeros),
    .s_ingest_tlast  (1'b0),
    .s_ingest_tdest  (zeros),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awcache   (m_axi_awcache),
    .m_axi_awprot    (m_axi_awprot),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (1'b0),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (1'b0),
    .m_axi_bid       (zeros),
    .m_axi_bresp     (2'b00),
    .m_axi_bvalid    (1'b0),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_arcache   (m_axi_arcache),
    .m_axi_arprot    (m_axi_arprot),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (1'b0),
    .m_axi_rid       (zeros),
    .m_axi_rdata     (zeros),
    .m_axi_rresp     (2'b00),
    .m_axi_rlast     (1'b0),
    .m_axi_rvalid    (1'b0),
    .m_axi_rready    (m_axi_rready),
    .m_egress_tvalid (m_egress_tvalid),
    .m_egress_tready (2'b00),
    .m_egress_tdata  (m_egress_tdata),
    .m_egress_tkeep  (m_egress_tkeep),
    .m_egress_tlast  (m_egress_tlast),
    .m_egress_tuser  (m_egress_tuser),
    .s_report_tvalid (2'b00),
    .s_report_tready (s_report_tready),
    .s_report_tdata  (zeros),
    .s_report_tkeep  (zeros),
    .s_report_tlast  (2'b00),
    .s_report_tuser  (2'b00),
    .psel            (1'b0),
    .penable         (1'b0),
    .pwrite          (1'b0),
    .paddr           (zeros),
    .pwdata          (zeros),
    .pstrb           (4'b0000),
    .pprot           (3'b000),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .irq             (irq),
    .tod_ns          (zeros)
  );

  wire [12:0] control = {s_ingest_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                         m_axi_arvalid, m_axi_rready, m_egress_tvalid, s_report_tready,
                         pready, pslverr, irq};

  // Every control output known from the first edge after the reset release
  integer cycle;
  integer unknown_cycles = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #1 por_n = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < RunCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (^control === 1'bx) begin
        if (unknown_cycles == 0)
          $display("FIRST unknown control output %b at cycle %0d after reset", control, cycle);
        unknown_cycles = unknown_cycles + 1;
      end
    end
    if (unknown_cycles == 0)
      $display("PASS gls_reset: every control output known for %0d cycles after reset", RunCycles);
    else
      $display("FAIL gls_reset: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               RunCycles);
    $finish;
  end

endmodule
