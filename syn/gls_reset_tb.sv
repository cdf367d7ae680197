// ==========================================================================
// gls_reset_tb.sv : netlist reset from unknown state
// ==========================================================================

`timescale 1ns / 1ps

// The netlist's top module, jsn_top or the reduced configuration's wrapper
`ifndef JSN_GLS_TOP
`define JSN_GLS_TOP jsn_top
`endif

module gls_reset_tb;

  localparam real Period      = 15.625;
  localparam int  ResetCycles = 32;
  localparam int  RunCycles   = 200;
  localparam int  ApbTimeout  = 64;

  // The engine leaves reset on the third edge after rst_n rises
  localparam int  EngineReleaseEdges = 3;

  // ID register, from the register map
  localparam logic [31:0] IdValue = 32'h4A53_0100;

  // Buses are wider than any configuration, so the netlist's ports truncate
  localparam int  Wide = 4096;

  reg clk = 1'b0;
  reg por_n = 1'b0;
  reg rst_n = 1'b0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg [Wide-1:0] paddr = {Wide{1'b0}};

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

  // Data outputs, checked only for the ID read
  wire [Wide-1:0] m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst;
  wire [Wide-1:0] m_axi_awcache, m_axi_awprot, m_axi_wdata, m_axi_wstrb, m_axi_wlast;
  wire [Wide-1:0] m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst;
  wire [Wide-1:0] m_axi_arcache, m_axi_arprot;
  wire [Wide-1:0] m_egress_tdata, m_egress_tkeep, m_egress_tlast, m_egress_tuser, prdata;

  `JSN_GLS_TOP u_top (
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
    .psel            (psel),
    .penable         (penable),
    .pwrite          (1'b0),
    .paddr           (paddr),
    .pwdata          (zeros),
    .pstrb           (4'b0000),
    .pprot           (3'b000),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .irq             (irq),
    .tod_ns          (zeros)
  );

  // ========================================================================
  // Control outputs
  // ========================================================================

  localparam int Controls = 13;

  wire [Controls-1:0] control = {s_ingest_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                                 m_axi_arvalid, m_axi_rready, m_egress_tvalid, s_report_tready,
                                 pready, pslverr, irq};

  // Names in the order of control, most significant first
  function automatic string control_name(input integer index);
    case (index)
      12:      return "s_ingest_tready";
      11:      return "m_axi_awvalid";
      10:      return "m_axi_wvalid";
      9:       return "m_axi_bready";
      8:       return "m_axi_arvalid";
      7:       return "m_axi_rready";
      6:       return "m_egress_tvalid[1]";
      5:       return "m_egress_tvalid[0]";
      4:       return "s_report_tready[1]";
      3:       return "s_report_tready[0]";
      2:       return "pready";
      1:       return "pslverr";
      default: return "irq";
    endcase
  endfunction

  integer cycle;
  integer unknown_cycles = 0;
  integer first_unknown [Controls];
  integer unknown_count [Controls];
  integer failures = 0;
  integer index;

  task automatic sample(input integer cycle_index);
    if (^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (unknown_count[index] == 0) first_unknown[index] = cycle_index;
          unknown_count[index] = unknown_count[index] + 1;
        end
      end
    end
  endtask

  // ========================================================================
  // Reset from unknown state, then an ID read as the engine leaves reset
  // ========================================================================

  initial begin
    for (index = 0; index < Controls; index = index + 1) begin
      first_unknown[index] = -1;
      unknown_count[index] = 0;
    end

    repeat (ResetCycles) @(posedge clk);
    #1 por_n = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;

    // The engine is still in reset up to the third edge, with pready and
    // pslverr high
    for (cycle = 0; cycle < EngineReleaseEdges; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      sample(cycle);
      if (cycle < EngineReleaseEdges - 1 && (pready !== 1'b1 || pslverr !== 1'b1 || irq !== 1'b0)) begin
        $display("FIRST engine reset: pready %b pslverr %b irq %b, expected 1, 1 and 0", pready,
                 pslverr, irq);
        failures = failures + 1;
      end
    end

    psel = 1'b1;
    paddr = {Wide{1'b0}};
    @(posedge clk);
    #1;
    sample(cycle);
    cycle = cycle + 1;
    penable = 1'b1;
    #1;
    while (pready !== 1'b1 && cycle < ApbTimeout) begin
      @(posedge clk);
      #1;
      sample(cycle);
      cycle = cycle + 1;
    end
    if (pready !== 1'b1) begin
      $display("FIRST ID read: no pready within %0d cycles", ApbTimeout);
      failures = failures + 1;
    end else if (pslverr !== 1'b0 || prdata[31:0] !== IdValue) begin
      $display("FIRST ID read: prdata %h pslverr %b, expected %h and 0", prdata[31:0], pslverr,
               IdValue);
      failures = failures + 1;
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    for (; cycle < RunCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      sample(cycle);
    end

    for (index = Controls - 1; index >= 0; index = index - 1) begin
      if (unknown_count[index] != 0)
        $display("FIRST %s unknown from cycle %0d after reset, in %0d cycles",
                 control_name(index), first_unknown[index], unknown_count[index]);
    end
    if (unknown_cycles == 0 && failures == 0)
      $display("PASS gls_reset: every control output known for %0d cycles after reset, ID read",
               RunCycles);
    else if (unknown_cycles != 0)
      $display("FAIL gls_reset: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               RunCycles);
    else $display("FAIL gls_reset: ID read after reset");
    $finish;
  end

endmodule
