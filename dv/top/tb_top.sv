// ==========================================================================
// tb_top.sv : top-level testbench of jsn_top
// ==========================================================================

module tb_top;
  import jsn_tlm_pkg::*;

  // ========================================================================
  // Configuration
  // ========================================================================

`ifdef JSN_TB_FULL
  localparam int NumStreams = 128;
  localparam int NumPaths = 32;
  localparam int NumContexts = 32;
`else
  localparam int NumStreams = 8;
  localparam int NumPaths = 4;
  localparam int NumContexts = 4;
`endif

  // ========================================================================
  // Clock, reset and time of day
  // ========================================================================

  logic                   clk;
  // por_n resets the block and its neighbours, rst_n the engine alone. Both
  // are asynchronous in the DUT and sampled by the bus models.
  /* verilator lint_off SYNCASYNCNET */
  logic                   por_n;
  logic                   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                   apb_rst_n;
  bit                     engine_held;
  bit                     guard_idle;
  int unsigned            edges_since_rise;
  logic            [63:0] cycle;
  logic            [63:0] tod_ns;
  longint unsigned        tod_base;
  longint unsigned        tod_ps;
  longint unsigned        watchdog_limit;
  string                  pcap_dir;
  int                     seed;

  // 64 MHz, 15.625 ns split into whole picoseconds
  initial begin
    clk = 1'b0;
    forever begin
      #7.812 clk = 1'b1;
      #7.813 clk = 1'b0;
    end
  end

  // Both resets fall just after time 0, so asynchronous resets see an edge
  initial begin
    por_n = 1'b1;
    rst_n = 1'b1;
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
  end

  // The engine enters reset on the third edge after rst_n falls, and the
  // models and checks below follow engine_req_n. It falls at the next
  // falling edge, so processes that sample at a rising edge and those that
  // sample 1 ns after it see it at the same edge, as they saw rst_n. It
  // rises with rst_n.
  logic [2:0] rst_edges_n;
  logic       engine_req_q;
  logic       engine_req_n;

  always @(posedge clk) rst_edges_n <= {rst_edges_n[1:0], rst_n};
  always @(negedge clk) engine_req_q <= rst_edges_n[2];
  assign engine_req_n = rst_n || engine_req_q;

  // The APB reset levels apply to an engine reset alone
  assign apb_rst_n = engine_req_n || !por_n;

  initial begin
    cycle                = '0;
    tod_base             = 64'h0000_0005_0000_0000;
    tod_ps               = 0;
    tod_ns               = tod_base;
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      tod_ps = tod_ps + CyclePs;
      tod_ns <= tod_base + tod_ps / 1000;
    end
  end

  // ========================================================================
  // Device under test
  // ========================================================================

  logic                s_ingest_tvalid;
  logic                s_ingest_tready;
  logic [511:0]        s_ingest_tdata;
  logic [ 63:0]        s_ingest_tkeep;
  logic                s_ingest_tlast;
  logic [  6:0]        s_ingest_tdest;
  logic [  3:0]        m_axi_awid;
  logic [ 39:0]        m_axi_awaddr;
  logic [  7:0]        m_axi_awlen;
  logic [  2:0]        m_axi_awsize;
  logic [  1:0]        m_axi_awburst;
  logic [  3:0]        m_axi_awcache;
  logic [  2:0]        m_axi_awprot;
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic [511:0]        m_axi_wdata;
  logic [ 63:0]        m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic [  3:0]        m_axi_bid;
  logic [  1:0]        m_axi_bresp;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic [  3:0]        m_axi_arid;
  logic [ 39:0]        m_axi_araddr;
  logic [  7:0]        m_axi_arlen;
  logic [  2:0]        m_axi_arsize;
  logic [  1:0]        m_axi_arburst;
  logic [  3:0]        m_axi_arcache;
  logic [  2:0]        m_axi_arprot;
  logic                m_axi_arvalid;
  logic                m_axi_arready;
  logic [  3:0]        m_axi_rid;
  logic [511:0]        m_axi_rdata;
  logic [  1:0]        m_axi_rresp;
  logic                m_axi_rlast;
  logic                m_axi_rvalid;
  logic                m_axi_rready;
  logic [  1:0]        m_egress_tvalid;
  logic [  1:0]        m_egress_tready;
  logic [  1:0][255:0] m_egress_tdata;
  logic [  1:0][ 31:0] m_egress_tkeep;
  logic [  1:0]        m_egress_tlast;
  logic [  1:0]        m_egress_tuser;
  logic [  1:0]        s_report_tvalid;
  logic [  1:0]        s_report_tready;
  logic [  1:0][255:0] s_report_tdata;
  logic [  1:0][ 31:0] s_report_tkeep;
  logic [  1:0]        s_report_tlast;
  logic [  1:0]        s_report_tuser;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ 19:0]        paddr;
  logic [ 31:0]        pwdata;
  logic [  3:0]        pstrb;
  logic [  2:0]        pprot;
  logic                pready;
  logic [ 31:0]        prdata;
  logic                pslverr;
  logic                irq;

  // make gls-test builds the synthesized netlist behind a wrapper with the
  // same ports
`ifdef JSN_GLS
  jsn_gls_top u_dut (
`else
  jsn_top #(
`ifdef JSN_TB_FULL
      .Cfg(jsn_pkg::JsnCfgFull)
`else
      .Cfg(jsn_pkg::JsnCfgSmall)
`endif
  ) u_dut (
`endif
      .clk            (clk),
      .por_n          (por_n),
      .rst_n          (rst_n),
      .s_ingest_tvalid(s_ingest_tvalid),
      .s_ingest_tready(s_ingest_tready),
      .s_ingest_tdata (s_ingest_tdata),
      .s_ingest_tkeep (s_ingest_tkeep),
      .s_ingest_tlast (s_ingest_tlast),
      .s_ingest_tdest (s_ingest_tdest),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_egress_tvalid(m_egress_tvalid),
      .m_egress_tready(m_egress_tready),
      .m_egress_tdata (m_egress_tdata),
      .m_egress_tkeep (m_egress_tkeep),
      .m_egress_tlast (m_egress_tlast),
      .m_egress_tuser (m_egress_tuser),
      .s_report_tvalid(s_report_tvalid),
      .s_report_tready(s_report_tready),
      .s_report_tdata (s_report_tdata),
      .s_report_tkeep (s_report_tkeep),
      .s_report_tlast (s_report_tlast),
      .s_report_tuser (s_report_tuser),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .tod_ns         (tod_ns)
  );

  // ========================================================================
  // Bus-functional models
  // ========================================================================

  jsn_tb_axis_src u_src (
      .clk         (clk),
      .rst_n       (por_n),
      .engine_rst_n(engine_req_n),
      .tod_ns(tod_ns),
      .cycle (cycle),
      .tvalid(s_ingest_tvalid),
      .tready(s_ingest_tready),
      .tdata (s_ingest_tdata),
      .tkeep (s_ingest_tkeep),
      .tlast (s_ingest_tlast),
      .tdest (s_ingest_tdest)
  );

  jsn_tb_axi_mem u_mem (
      .clk         (clk),
      .rst_n       (por_n),
      .engine_rst_n(engine_req_n),
      .cycle  (cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  jsn_tb_apb_master u_apb (
      .clk    (clk),
      .rst_n  (apb_rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_sink
    jsn_tb_mac_sink #(
        .Port(p)
    ) u_sink (
        .clk         (clk),
        .rst_n       (por_n),
        .engine_rst_n(engine_req_n),
        .tod_ns(tod_ns),
        .cycle (cycle),
        .tvalid(m_egress_tvalid[p]),
        .tready(m_egress_tready[p]),
        .tdata (m_egress_tdata[p]),
        .tkeep (m_egress_tkeep[p]),
        .tlast (m_egress_tlast[p]),
        .tuser (m_egress_tuser[p])
    );
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_report
    jsn_tb_report_src #(
        .Port(p)
    ) u_report (
        .clk   (clk),
        .rst_n (por_n),
        .cycle (cycle),
        .tvalid(s_report_tvalid[p]),
        .tready(s_report_tready[p]),
        .tdata (s_report_tdata[p]),
        .tkeep (s_report_tkeep[p]),
        .tlast (s_report_tlast[p]),
        .tuser (s_report_tuser[p])
    );
  end


  jsn_tb_path_monitor #(
      .NumPaths(NumPaths)
  ) u_path_mon (
      .clk    (clk),
      .rst_n  (engine_req_n && por_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pready (pready),
      .pslverr(pslverr),
      .tvalid (m_egress_tvalid),
      .tready (m_egress_tready),
      .tdata  (m_egress_tdata),
      .tkeep  (m_egress_tkeep),
      .tlast  (m_egress_tlast),
      .tuser  (m_egress_tuser)
  );

  jsn_tb_read_trace u_read_trace (
      .clk    (clk),
      .rst_n  (por_n),
      .cycle  (cycle),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // ========================================================================
  // Protocol checkers
  // ========================================================================

  jsn_tb_axi_checker u_axi_check (
      .clk       (clk),
      .por_n     (por_n),
      .cycle     (cycle),
      .awid      (m_axi_awid),
      .awaddr    (m_axi_awaddr),
      .awlen     (m_axi_awlen),
      .awsize    (m_axi_awsize),
      .awburst   (m_axi_awburst),
      .awcache   (m_axi_awcache),
      .awprot    (m_axi_awprot),
      .awvalid   (m_axi_awvalid),
      .awready   (m_axi_awready),
      .wdata     (m_axi_wdata),
      .wstrb     (m_axi_wstrb),
      .wlast     (m_axi_wlast),
      .wvalid    (m_axi_wvalid),
      .wready    (m_axi_wready),
      .bid       (m_axi_bid),
      .bresp     (m_axi_bresp),
      .bvalid    (m_axi_bvalid),
      .bready    (m_axi_bready),
      .arid      (m_axi_arid),
      .araddr    (m_axi_araddr),
      .arlen     (m_axi_arlen),
      .arsize    (m_axi_arsize),
      .arburst   (m_axi_arburst),
      .arcache   (m_axi_arcache),
      .arprot    (m_axi_arprot),
      .arvalid   (m_axi_arvalid),
      .arready   (m_axi_arready),
      .rid       (m_axi_rid),
      .rdata     (m_axi_rdata),
      .rresp     (m_axi_rresp),
      .rlast     (m_axi_rlast),
      .rvalid    (m_axi_rvalid),
      .rready    (m_axi_rready),
      .b_injected(u_mem.b_injected),
      .r_injected(u_mem.r_injected)
  );

  jsn_tb_axis_checker #(
      .Name     ("ingest port"),
      .DataBytes(IngestBytes),
      .DestW    (7),
      .Master   (1'b0)
  ) u_ingest_check (
      .clk   (clk),
      .por_n (por_n),
      .rst_n (engine_req_n),
      .cycle (cycle),
      .tvalid(s_ingest_tvalid),
      .tready(s_ingest_tready),
      .tdata (s_ingest_tdata),
      .tkeep (s_ingest_tkeep),
      .tlast (s_ingest_tlast),
      .tuser (1'b0),
      .tdest (s_ingest_tdest)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    jsn_tb_axis_checker #(
        .Name     (p == 0 ? "egress port 0" : "egress port 1"),
        .DataBytes(EgressBytes),
        .Master   (1'b1)
    ) u_egress_check (
        .clk   (clk),
        .por_n (por_n),
        .rst_n (engine_req_n),
        .cycle (cycle),
        .tvalid(m_egress_tvalid[p]),
        .tready(m_egress_tready[p]),
        .tdata (m_egress_tdata[p]),
        .tkeep (m_egress_tkeep[p]),
        .tlast (m_egress_tlast[p]),
        .tuser (m_egress_tuser[p]),
        .tdest (1'b0)
    );

    jsn_tb_axis_checker #(
        .Name     (p == 0 ? "report port 0" : "report port 1"),
        .DataBytes(EgressBytes),
        .Master   (1'b0)
    ) u_report_check (
        .clk   (clk),
        .por_n (por_n),
        .rst_n (engine_req_n),
        .cycle (cycle),
        .tvalid(s_report_tvalid[p]),
        .tready(s_report_tready[p]),
        .tdata (s_report_tdata[p]),
        .tkeep (s_report_tkeep[p]),
        .tlast (s_report_tlast[p]),
        .tuser (s_report_tuser[p]),
        .tdest (1'b0)
    );
  end

  // ========================================================================
  // Model and scoreboard
  // ========================================================================

  tlm_model model;

  typedef struct {
    int          stream;
    int unsigned seq;
  } aborted_t;

  typedef struct {
    longint unsigned start;
    longint unsigned commit;
    bit              committed;
    int unsigned     length;
    longint unsigned slot_addr;
  } departure_t;

  typedef struct {
    int unsigned     seq;
    longint unsigned first_cycle;
    bit              dropped;
  } retx_seen_t;

  aborted_t    aborted_frames[         $];
  aborted_t    aborted_parity[         $];
  int unsigned parity_frames [NumStreams];
  int unsigned recovered_packets[NumStreams];
  int unsigned timeout_closes;
  retx_seen_t  retx_frames   [NumStreams] [$];
  int unsigned last_release_retx[NumStreams];
  departure_t  departures    [NumStreams] [$];
  int          checked_frames[  NumPorts];
  int          expect_file   [  NumPorts];
  int unsigned expect_lines  [  NumPorts];

  // A stream listed here may switch once from the first mode to the
  // second, between two of its frames. The frame index of the switch is kept.
  int unsigned mode_queue    [int]        [$];
  int          mode_switch   [int];
  int          stream_frames [NumStreams];

  // Variables shared with forked threads live here, because Verilator
  // fails on automatic variables of a task used inside its fork.
`ifndef JSN_TB_FULL
  int unsigned apb_data;
  bit          apb_error;
  bit          source_done;
`endif

  // Accepted ingest beats go to the model before the DRAM writes of the
  // same cycle are checked, so a write never runs ahead of its data.
  function automatic void drain_monitors();
    string error;
    while (u_src.accepted.size() != 0) model.ingest_beat(u_src.accepted.pop_front());
    while (u_mem.write_log.size() != 0) begin
      error = model.check_write_beat(u_mem.write_log.pop_front());
      if (error != "") tb_fail(error);
    end
    while (u_mem.response_log.size() != 0) begin
      handshake_t response;
      response = u_mem.response_log.pop_front();
      model.write_response(response.ordinal, response.cycle);
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (model != null) drain_monitors();
    end
  end

  // ========================================================================
  // Reset and watchdog checks
  // ========================================================================

  // While por_n is low every ready and valid output is low. During an
  // engine reset the port guard may only finish what was owed at its
  // start: the rest of a cut ingest or report transfer, and the AXI and
  // egress work that the bus models check at each handshake. Pending
  // responses must not be stalled.
  //
  // An asynchronous reset is modelled by its edge in Verilator, so a flop
  // whose reset net starts low from a random initial state is cleared only
  // at the first clock edge. The outputs are therefore not checked at that
  // one edge, where a chip's level-sensitive reset already holds them.
  function automatic bit guard_busy();
    return !u_mem.guard_done() || g_sink[0].u_sink.guard_owed || g_sink[1].u_sink.guard_owed;
  endfunction

  initial begin
    bit              first_edge;
    bit              held;
    bit              entry;
    bit              ingest_allowed;
    bit              report_open   [NumPorts];
    bit              report_cut    [NumPorts];
    int unsigned     cut_beats;
    logic            ingest_tready;
    logic            report_tready [NumPorts];
    logic            report_tvalid [NumPorts];
    logic            report_tlast  [NumPorts];
    first_edge       = 1'b1;
    engine_held      = 1'b1;
    guard_idle       = 1'b1;
    edges_since_rise = 0;
    cut_beats        = 0;
    foreach (report_open[p]) begin
      report_open[p] = 1'b0;
      report_cut[p]  = 1'b0;
    end
    forever begin
      @(posedge clk);
      held  = engine_held;
      entry = por_n && !engine_req_n && edges_since_rise != 0;
      if (!por_n) begin
        if (!first_edge && (s_ingest_tready || m_axi_bready || m_axi_rready || s_report_tready != 0 ||
            m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_egress_tvalid != 0))
          tb_defer("ready or valid output high while por_n is low");
      end else if (held) begin
        // An access phase in reset is refused with no wait state
        if (!first_edge && (irq !== 1'b0 || pready !== 1'b1 ||
                            (psel && penable && pslverr !== 1'b1)))
          tb_defer($sformatf(
                   "in engine reset irq %b, pready %b, pslverr %b in an access phase %b (expected 0, 1, 1)",
                   irq, pready, pslverr, psel && penable));
        if (!entry && m_axi_bvalid && !m_axi_bready)
          tb_defer("write response stalled in engine reset");
        if (!entry && m_axi_rvalid && !m_axi_rready)
          tb_defer("read data stalled in engine reset");
      end
      ingest_tready = s_ingest_tready;
      for (int p = 0; p < NumPorts; p++) begin
        report_tready[p] = s_report_tready[p];
        report_tvalid[p] = s_report_tvalid[p];
        report_tlast[p]  = s_report_tlast[p];
      end

      // after the bus models have taken this edge
      #1;

      // The edge that sees the reset is taken before held rises, so a report
      // transfer in progress is noted here. A beat offered but not yet taken
      // is no transfer in progress.
      for (int p = 0; p < NumPorts; p++) begin
        if (entry) report_cut[p] = report_open[p] || (report_tvalid[p] && report_tready[p]);
      end

      if (por_n && held) begin
        ingest_allowed = u_src.cut || u_src.cut_beats != cut_beats;
        if (ingest_tready && !ingest_allowed)
          tb_defer($sformatf("s_ingest_tready high in engine reset with no transfer to finish, cycle %0d",
                             cycle));
        for (int p = 0; p < NumPorts; p++) begin
          if (report_tready[p] && !report_cut[p])
            tb_defer($sformatf(
                     "report port %0d TREADY high in engine reset with no transfer to finish", p));
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (!por_n) begin
          report_open[p] = 1'b0;
          report_cut[p]  = 1'b0;
        end else if (report_tvalid[p] && report_tready[p]) begin
          report_open[p] = !report_tlast[p];
          if (report_tlast[p]) report_cut[p] = 1'b0;
        end
      end
      cut_beats = u_src.cut_beats;

      // The engine leaves reset on the third edge after rst_n rises, or on
      // the edge after the one that ends the guard's work
      if (!por_n || !engine_req_n) begin
        edges_since_rise = 0;
        engine_held      = 1'b1;
      end else begin
        if (edges_since_rise < 1000) edges_since_rise++;
        if (engine_held && edges_since_rise >= 3 && guard_idle) engine_held = 1'b0;
      end
      guard_idle = !guard_busy();
      first_edge = 1'b0;
    end
  end

  // The concurrent assertions of the block are off at the first edge for the
  // same reason. They are turned off after time 0, so the parameter checks
  // of the initial blocks still run.
  initial begin
    #1;
    $assertoff;
    @(posedge clk);
    #1;
    $asserton;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle >= watchdog_limit) tb_fail($sformatf("watchdog expired at cycle %0d", cycle));
    end
  end

  // Handshakes at the pins for the model of the port guard counters.
  // engine_held still holds its value from the edge before.
  initial begin
    guard_pins_t pins;
    forever begin
      @(posedge clk);
      pins.por_n        = por_n;
      pins.rst_n        = engine_req_n;
      pins.engine_held  = engine_held;
      pins.aw_valid     = m_axi_awvalid;
      pins.aw_ready     = m_axi_awready;
      pins.w_valid      = m_axi_wvalid;
      pins.w_ready      = m_axi_wready;
      pins.b_valid      = m_axi_bvalid;
      pins.b_ready      = m_axi_bready;
      pins.ar_valid     = m_axi_arvalid;
      pins.ar_ready     = m_axi_arready;
      pins.r_valid      = m_axi_rvalid;
      pins.r_ready      = m_axi_rready;
      pins.egress_valid = m_egress_tvalid;
      pins.egress_ready = m_egress_tready;
      pins.ingest_valid = s_ingest_tvalid;
      pins.ingest_ready = s_ingest_tready;
      pins.ingest_last  = s_ingest_tlast;
      pins.report_valid = s_report_tvalid;
      pins.report_ready = s_report_tready;
      pins.report_last  = s_report_tlast;
      if (model != null) model.guard_edge(pins);
    end
  end

  // ========================================================================
  // Test helpers
  // ========================================================================

  // Asserts rst_n between edges and releases it after cycles. At the start
  // of a test por_n is still low and is released with it.
  task automatic reset_dut(input int cycles = 8);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    release_reset();
  endtask

  // Releases the resets between edges and returns in the first cycle in
  // which the engine accepts a transfer, before its drive point ends
  task automatic release_reset();
    @(negedge clk);
    drain_monitors();
    model.reset();
    por_n = 1'b1;
    rst_n = 1'b1;
    wait_engine_out();
  endtask

  task automatic wait_engine_out(input int limit = 100_000);
    for (int c = 0; c < limit; c++) begin
      @(posedge clk);
      #1.5;
      if (!engine_held) return;
    end
    tb_fail($sformatf("engine still in reset %0d cycles after rst_n rose", limit));
  endtask

  // ------------------------------------------------------------------------
  // Beats waiting at an engine reset
  // ------------------------------------------------------------------------

  ready_mode_e     held_mode    [NumPorts];
  int unsigned     held_percent [NumPorts];
  bit              stalled_w;
  logic    [576:0] stalled_w_beat;
  bit              stalled_egress      [NumPorts];
  logic    [289:0] stalled_egress_beat [NumPorts];

  // Holds TREADY of a MAC sink low, or gives it back its pattern
  task automatic hold_egress(input int port, input bit hold);
    if (hold) begin
      held_mode[port]    = port == 0 ? g_sink[0].u_sink.ready_mode : g_sink[1].u_sink.ready_mode;
      held_percent[port] = port == 0 ? g_sink[0].u_sink.ready_percent : g_sink[1].u_sink.ready_percent;
    end
    if (port == 0) begin
      g_sink[0].u_sink.ready_mode    = hold ? ReadyRandom : held_mode[0];
      g_sink[0].u_sink.ready_percent = hold ? 0 : held_percent[0];
    end else begin
      g_sink[1].u_sink.ready_mode    = hold ? ReadyRandom : held_mode[1];
      g_sink[1].u_sink.ready_percent = hold ? 0 : held_percent[1];
    end
  endtask

  // Asserts rst_n between edges, notes the W and egress beats waiting at
  // that moment and returns after cycles edges. The test holds the READY
  // of those beats low before and gives it back after.
  task automatic stall_reset(input int cycles);
    stalled_w      = m_axi_wvalid && !m_axi_wready;
    stalled_w_beat = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    for (int p = 0; p < NumPorts; p++) begin
      stalled_egress[p] = m_egress_tvalid[p] && !m_egress_tready[p];
      stalled_egress_beat[p] = {
        m_egress_tdata[p], m_egress_tkeep[p], m_egress_tlast[p], m_egress_tuser[p]
      };
    end
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Each beat noted by stall_reset must be taken as it was, and its burst
  // or frame must then be finished by the port guard
  task automatic wait_stalled_taken(input int limit = 2000);
    for (int c = 0; c < limit && (stalled_w || stalled_egress[0] || stalled_egress[1]); c++) begin
      @(posedge clk);
      if (stalled_w && m_axi_wvalid && m_axi_wready) begin
        if ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} !== stalled_w_beat)
          tb_fail($sformatf(
                  "W beat waiting at the engine reset taken with WSTRB %h WLAST %b, was %h %b",
                  m_axi_wstrb, m_axi_wlast, stalled_w_beat[64:1], stalled_w_beat[0]));
        stalled_w = 1'b0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (stalled_egress[p] && m_egress_tvalid[p] && m_egress_tready[p]) begin
          if ({m_egress_tdata[p], m_egress_tkeep[p], m_egress_tlast[p], m_egress_tuser[p]} !==
              stalled_egress_beat[p])
            tb_fail($sformatf(
                    "egress port %0d beat waiting at the engine reset taken with TKEEP %h TLAST %b TUSER %b, was %h %b %b",
                    p, m_egress_tkeep[p], m_egress_tlast[p], m_egress_tuser[p],
                    stalled_egress_beat[p][33:2], stalled_egress_beat[p][1], stalled_egress_beat[p][0]));
          stalled_egress[p] = 1'b0;
        end
      end
    end
    if (stalled_w || stalled_egress[0] || stalled_egress[1])
      tb_fail($sformatf("beats waiting at the engine reset not taken in %0d cycles", limit));

    // the rest of the bursts and of each open frame
    for (int c = 0; c < limit && stalled_owed(); c++) @(posedge clk);
    if (stalled_owed())
      tb_fail($sformatf("W beats or egress ends still owed %0d cycles after the waiting beats were taken",
                        limit));
  endtask

  function automatic bit stalled_owed();
    return u_mem.guard_w_owed != 0 || g_sink[0].u_sink.guard_owed || g_sink[1].u_sink.guard_owed;
  endfunction

  // Each pcap file gets an expected-content file beside it, one line per
  // frame (stream, sequence, payload length, payload CRC-32) and a last
  // line "end <frames>" once the test has passed.
  task automatic start_test(input string name);
    current_test     = name;
    model            = new(NumStreams, NumPaths, NumContexts);
    counters_checked = CountProbes + 1;
    for (int p = 0; p < NumPorts; p++) begin
      string path;
      path = $sformatf("%s/%s_port%0d.pcap", pcap_dir, name, p);
      case (p)
        0: if (!g_sink[0].u_sink.pcap_open(path)) tb_fail({"cannot open ", path});
        default: if (!g_sink[1].u_sink.pcap_open(path)) tb_fail({"cannot open ", path});
      endcase
      path           = $sformatf("%s/%s_port%0d.expect", pcap_dir, name, p);
      expect_file[p] = $fopen(path, "w");
      if (expect_file[p] == 0) tb_fail({"cannot open ", path});
      expect_lines[p]   = 0;
      checked_frames[p] = 0;
    end
    reset_dut();
  endtask

  task automatic pass_test();
    string error;
    repeat (4) @(posedge clk);
    @(negedge clk);
    drain_monitors();
    if (u_mem.pending_writes() == 0 && u_mem.w_queue.size() == 0) model.close_rewinds();
    error = model.check_all_written();
    if (error != "") tb_fail(error);
    if (u_mem.write_over_read != 0)
      tb_fail($sformatf(
              "%0d DRAM beats written while a read of them was in flight, first at 0x%0h",
              u_mem.write_over_read,
              u_mem.write_over_read_addr
              ));
    if (u_mem.guard_errors != 0)
      tb_fail($sformatf("%0d AXI errors in engine reset, first: %s", u_mem.guard_errors,
                        u_mem.guard_first_error));
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned records;
      records = p == 0 ? g_sink[0].u_sink.pcap_records : g_sink[1].u_sink.pcap_records;
      if (records != expect_lines[p])
        tb_fail($sformatf(
                "port %0d: %0d frames in the pcap file, %0d checked against the model",
                p,
                records,
                expect_lines[p]
                ));
    end
    g_sink[0].u_sink.pcap_close();
    g_sink[1].u_sink.pcap_close();
    if (deferred_failure != "") tb_fail(deferred_failure);
    if (expect_lines[0] + expect_lines[1] != 0)
      $display(
          "NOTE %s: %0d and %0d frames checked on ports 0 and 1",
          current_test,
          expect_lines[0],
          expect_lines[1]
      );
    for (int p = 0; p < NumPorts; p++) begin
      $fdisplay(expect_file[p], "end %0d", expect_lines[p]);
      $fclose(expect_file[p]);
      expect_file[p] = 0;
    end
    tb_verdict("PASS");
  endtask

  task automatic not_run(input string reason);
    tb_verdict("NOTRUN", reason);
  endtask

  // ------------------------------------------------------------------------
  // Register access through the model
  // ------------------------------------------------------------------------

  typedef struct {
    int unsigned addr;
    int unsigned data;
  } access_t;

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    if (model.reg_write(addr, data, 4'hF))
      tb_fail($sformatf("test writes 0x%05h, which should fail", addr));
    u_apb.write(addr, data);
    model.reg_write_done(addr);
    if (addr >= StreamBase && addr < StreamBase + StreamSpacing * NumStreams &&
        (addr - StreamBase) % StreamSpacing == StreamCtrl && (data & CtrlCommit) != 0)
      model.commit_complete(int'((addr - StreamBase) / StreamSpacing), cycle);
  endtask

  task automatic reg_write_error(input int unsigned addr, input int unsigned data,
                                 input logic [3:0] strb = 4'hF);
    if (!model.reg_write(addr, data, strb))
      tb_fail($sformatf("test expects an error at 0x%05h", addr));
    u_apb.write_expect_error(addr, data, strb);
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    u_apb.read(addr, data);
    model.reg_read_done(addr);
  endtask

  task automatic reg_check(input int unsigned addr, input string what = "");
    int unsigned expected;
    int unsigned mask;
    int unsigned data;
    if (model.reg_read(addr, expected, mask)) begin
      u_apb.read_expect_error(addr);
      return;
    end
    u_apb.read(addr, data);
    model.reg_read_done(addr);
    if (((data ^ expected) & mask) != 0)
      tb_fail($sformatf(
              "register 0x%05h %s read 0x%08h, expected 0x%08h (mask 0x%08h)",
              addr,
              what,
              data,
              expected,
              mask
              ));
  endtask

  // Counters 22 to 25 came with parity and the path rate law. Tests of
  // other features read the counters below them only, so they also run on
  // a block built before those counters.
  int counters_checked;

  // Reads every counter before failing, so one report shows them all
  task automatic check_counters();
    string report;
    report = "";
    for (int i = 0; i < counters_checked; i++) begin
      int unsigned expected;
      int unsigned mask;
      int unsigned data;
      void'(model.reg_read(count_reg(count_e'(i)), expected, mask));
      reg_read(count_reg(count_e'(i)), data);
      if (((data ^ expected) & mask) != 0)
        report = {report, $sformatf(" COUNT[%0d] %0d (expected %0d)", i, data, expected)};
    end
    if (report != "") tb_fail({"counters:", report});
  endtask

  // Reads every port guard counter before failing
  task automatic check_guard_counters(input string what);
    string report;
    report = "";
    for (int i = 0; i < NumGuardCounters; i++) begin
      int unsigned expected;
      int unsigned mask;
      int unsigned data;
      void'(model.reg_read(guard_reg(guard_count_e'(i)), expected, mask));
      reg_read(guard_reg(guard_count_e'(i)), data);
      if (((data ^ expected) & mask) != 0)
        report = {report, $sformatf(" GUARD_COUNT[%0d] %0d (expected %0d)", i, data, expected)};
    end
    if (report != "") tb_fail({"port guard counters ", what, ":", report});
  endtask

  // Reads all three counters before failing, so one report shows them all
  task automatic check_stream_pointers(input int stream);
    string       report;
    string       names  [3] = '{"NEXT_SEQ", "SEND_SLOT", "TAIL_SLOT"};
    int unsigned offsets[3] = '{StreamNextSeq, StreamSendSlot, StreamTailSlot};
    report = "";
    foreach (offsets[i]) begin
      int unsigned expected;
      int unsigned mask;
      int unsigned data;
      void'(model.reg_read(stream_reg(stream, offsets[i]), expected, mask));
      reg_read(stream_reg(stream, offsets[i]), data);
      if (((data ^ expected) & mask) != 0)
        report = {report, $sformatf(" %s %0d (expected %0d)", names[i], data, expected)};
    end
    if (report != "") tb_fail($sformatf("stream %0d:%s", stream, report));
  endtask

  // Reads the event queue empty, comparing every entry with the model
  task automatic check_events();
    int unsigned level;
    int unsigned data;
    reg_check(RegEventStatus, "EVENT_STATUS");
    reg_read(RegEventStatus, level);
    level = level & 32'hFFFF;
    for (int unsigned i = 0; i < level; i++) begin
      reg_check(RegEventLo, $sformatf("EVENT_LO of event %0d", i));
      reg_check(RegEventHi, $sformatf("EVENT_HI of event %0d", i));
    end
    reg_read(RegEventHi, data);
    if ((data & EventValidBit) != 0) tb_fail("event queue not empty after reading its level");
  endtask

  // ------------------------------------------------------------------------
  // Stream set-up
  // ------------------------------------------------------------------------

  task automatic setup_stream(input int stream, input int segment_units,
                              input longint unsigned base, input int slots_log2, input int stride,
                              input int unsigned mode, input int session,
                              input bit enable = 1'b1);
    reg_write(stream_reg(stream, StreamSegment), segment_units);
    reg_write(stream_reg(stream, StreamRingBaseLo), 32'(base));
    reg_write(stream_reg(stream, StreamRingBaseHi), 32'(base >> 32));
    reg_write(stream_reg(stream, StreamRingSlots), slots_log2);
    reg_write(stream_reg(stream, StreamRingStride), stride);
    reg_write(stream_reg(stream, StreamMode), mode);
    reg_write(stream_reg(stream, StreamCtrl), (session << 8) | CtrlCommit);
    if (enable) reg_write(stream_reg(stream, StreamCtrl), (session << 8) | CtrlEnable);
  endtask

  task automatic set_enable(input int stream, input bit enable);
    reg_write(stream_reg(stream, StreamCtrl), (model.streams[stream].session << 8) | 32'(enable));
  endtask

  // ------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------

  function automatic byte_queue_t random_payload(input int length);
    byte_queue_t bytes;
    for (int i = 0; i < length; i++) bytes.push_back(8'($urandom));
    return bytes;
  endfunction

  task automatic send(input int stream, input int length, input ingest_fault_e fault = FaultNone,
                      input int fault_beat = 0, input bit fault_repeat = 1'b0);
    u_src.send(stream, random_payload(length), fault, fault_beat, fault_repeat);
  endtask

  // Waits until every ingested packet is written and the write channels
  // have been idle for quiet cycles
  task automatic wait_written(input int quiet = 64, input int limit = 100_000);
    string error;
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      drain_monitors();
      error = model.check_all_written();
      if (error == "" && u_mem.pending_writes() == 0 && u_mem.w_queue.size() == 0 &&
          cycle - u_mem.last_activity > 64'(quiet)) begin
        model.close_rewinds();
        return;
      end
    end
    tb_fail($sformatf("writes not complete after %0d cycles: %s", limit, error));
  endtask

  // ------------------------------------------------------------------------
  // DRAM image
  // ------------------------------------------------------------------------

  // The packet last placed in each slot of a ring must be in memory, unless
  // a write error dropped it
  task automatic check_dram_image();
    for (int s = 0; s < NumStreams; s++) begin
      tlm_stream       st;
      tlm_packet       latest[longint unsigned];
      longint unsigned latest_slot[longint unsigned];
      st = model.streams[s];
      foreach (st.slots[n]) begin
        longint unsigned index;
        index = n % st.slot_count();
        if (latest.exists(index) && latest_slot[index] > n) continue;
        latest[index]      = st.slots[n];
        latest_slot[index] = n;
      end
      foreach (latest[index]) begin
        tlm_packet    packet;
        logic [511:0] beat;
        packet = latest[index];
        if (packet.write_error) continue;
        beat = u_mem.peek_beat(packet.slot_addr);
        if (beat !== packet.descriptor())
          tb_fail($sformatf(
                  "DRAM descriptor of packet %0d (stream %0d) at 0x%0h",
                  packet.number,
                  s,
                  packet.slot_addr
                  ));
        foreach (packet.payload[j]) begin
          if (u_mem.peek_byte(packet.slot_addr + 64 + 64'(j)) != packet.payload[j])
            tb_fail($sformatf(
                    "DRAM payload byte %0d of packet %0d (stream %0d)", j, packet.number, s));
        end
      end
    end
  endtask

  // Without departures an egress port carries only its reset abort beat
  task automatic check_no_frames();
    int unsigned frames[NumPorts];
    int unsigned aborts[NumPorts];
    int unsigned bad[NumPorts];
    frames[0] = g_sink[0].u_sink.frame_count;
    frames[1] = g_sink[1].u_sink.frame_count;
    aborts[0] = g_sink[0].u_sink.reset_aborts + g_sink[0].u_sink.guard_ends;
    aborts[1] = g_sink[1].u_sink.reset_aborts + g_sink[1].u_sink.guard_ends;
    bad[0]    = g_sink[0].u_sink.first_beat_errors;
    bad[1]    = g_sink[1].u_sink.first_beat_errors;
    for (int p = 0; p < NumPorts; p++) begin
      if (bad[p] != 0)
        tb_fail($sformatf("egress port %0d first beat after reset is not an abort beat", p));
      if (frames[p] > aborts[p])
        tb_fail($sformatf(
                "egress port %0d sent %0d frames with every rate 0", p, frames[p] - aborts[p]));
    end
  endtask

  // ------------------------------------------------------------------------
  // Departures
  // ------------------------------------------------------------------------

  // Header template with 0xEE in every field the framer must replace
  function automatic void make_template(input bit ipv6, input bit vlan, input int stream,
                                        output byte unsigned entry[TemplateBytes]);
    int          ip;
    int          udp;
    byte_queue_t bytes;
    if (stream < 0 || stream > 255) tb_fail("stream number does not fit the template");
    bytes = '{
        8'h02,
        8'h00,
        8'h5E,
        8'h10,
        8'h00,
        8'(stream),
        8'h02,
        8'h4A,
        8'h53,
        8'h00,
        8'h00,
        8'h01
    };
    if (vlan) bytes = {bytes, 8'h81, 8'h00, 8'h20, 8'h64};
    bytes = {bytes, ipv6 ? 8'h86 : 8'h08, ipv6 ? 8'hDD : 8'h00};
    ip    = bytes.size();
    if (ipv6) begin
      bytes = {bytes, 8'h60, 8'h0A, 8'hBC, 8'hDE, 8'hEE, 8'hEE, 8'd17, 8'd64};
      bytes = {
        bytes,
        8'hFD,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01
      };
      bytes = {
        bytes,
        8'hFD,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'(stream)
      };
    end else begin
      bytes = {
        bytes, 8'h45, 8'h00, 8'hEE, 8'hEE, 8'h12, 8'h34, 8'h40, 8'h00, 8'd64, 8'd17, 8'hEE, 8'hEE
      };
      bytes = {bytes, 8'd10, 8'd0, 8'd0, 8'd1, 8'd10, 8'd0, 8'd1, 8'(stream)};
    end
    udp   = bytes.size();
    bytes = {bytes, 8'h4A, 8'(stream), 8'h12, 8'h34, 8'hEE, 8'hEE, 8'hEE, 8'hEE};
    if (udp != ip + (ipv6 ? 40 : 20) || bytes.size() != header_bytes(ipv6, vlan))
      tb_fail("template builder produced a wrong header length");
    for (int i = 0; i < TemplateBytes; i++) entry[i] = i < bytes.size() ? bytes[i] : 8'hCC;
  endfunction

  task automatic write_template(input int index, input byte unsigned entry[TemplateBytes]);
    for (int w = 0; w < TemplateBytes / 4; w++)
      reg_write(template_word(index, w), {entry[4*w+3], entry[4*w+2], entry[4*w+1], entry[4*w]});
  endtask

  task automatic setup_path(input int path, input int port, input int unsigned rate,
                            input int unsigned depth);
    reg_write(path_reg(path, PathPort), port);
    reg_write(path_reg(path, PathRate), rate);
    reg_write(path_reg(path, PathDepth), depth);
    reg_write(path_reg(path, PathRetxFraction), 32'h0000_2000);
  endtask

  function automatic int unsigned make_mode(input bit ipv6, input bit vlan,
                                            input int template_index, input int path,
                                            input bit backpressure = 1'b0);
    return 32'(ipv6) | (32'(vlan) << 1) | (32'(backpressure) << 3) | (32'(template_index) << 8) |
        (32'(path) << 16);
  endfunction

  // Stream paced on one path with its own template. The path gets 32 bytes
  // per cycle and a 64 KB bucket, so only the stream rate paces it.
  task automatic setup_departing_stream(
      input int stream, input int path, input int port, input bit ipv6, input bit vlan,
      input int template_index, input longint unsigned base, input int segment_units,
      input int unsigned rate, input int slots_log2 = 7, input bit backpressure = 1'b0,
      input bit load_template = 1'b1, input int session = -1, input bit enable = 1'b1);
    byte unsigned entry[TemplateBytes];
    model.departures = 1'b1;
    if (load_template) begin
      make_template(ipv6, vlan, stream, entry);
      write_template(template_index, entry);
    end
    setup_path(path, port, 32'h2000_0000, 32'd65536);
    reg_write(stream_reg(stream, StreamRate), rate);
    reg_write(stream_reg(stream, StreamRetention), 32'd1_000_000);
    setup_stream(stream, segment_units, base, slots_log2, 1 + segment_units, make_mode(
                 ipv6, vlan, template_index, path, backpressure),
                 session < 0 ? 'hA0 + stream : session, enable);
  endtask

  function automatic int unsigned frames_on(input int port);
    return port == 0 ?
        g_sink[0].u_sink.frame_count - g_sink[0].u_sink.reset_aborts - g_sink[0].u_sink.guard_ends :
        g_sink[1].u_sink.frame_count - g_sink[1].u_sink.reset_aborts - g_sink[1].u_sink.guard_ends;
  endfunction

  task automatic wait_frames(input int port, input int unsigned count, input int limit = 200_000);
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      drain_monitors();
      if (frames_on(port) >= count) return;
    end
    tb_fail($sformatf("port %0d sent %0d frames of %0d", port, frames_on(port), count));
  endtask

  // Waits until a port has sent nothing for quiet cycles
  task automatic wait_quiet(input int port, input int quiet, input int limit = 300_000);
    int unsigned     count;
    longint unsigned last;
    count = frames_on(port);
    last  = cycle;
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      drain_monitors();
      if (frames_on(port) != count) begin
        count = frames_on(port);
        last  = cycle;
      end
      if (cycle - last > 64'(quiet)) return;
    end
    tb_fail($sformatf("port %0d still sending after %0d cycles", port, limit));
  endtask

  // Waits until every committed packet of the streams has left
  task automatic wait_sent(input int streams[$], input int limit = 300_000);
    int unsigned expected;
    for (int c = 0; c < limit; c++) begin
      @(negedge clk);
      drain_monitors();
      expected = 0;
      foreach (streams[i]) expected += model.expected_frames(streams[i]);
      if (frames_on(0) + frames_on(1) >= expected) return;
    end
    tb_fail($sformatf(
            "%0d frames sent of %0d after %0d cycles", frames_on(0) + frames_on(1), expected, limit
            ));
  endtask

  // ------------------------------------------------------------------------
  // Frame checking
  // ------------------------------------------------------------------------

  function automatic string frame_diff(const ref byte_queue_t seen, const ref byte_queue_t expected,
                                       input int app);
    if (seen.size() != expected.size())
      return $sformatf("%0d bytes, expected %0d", seen.size(), expected.size());
    foreach (expected[j]) begin
      if (seen[j] != expected[j]) begin
        string field;
        if (j < app) field = "headers";
        else if (j < app + AppHeaderBytes) field = $sformatf("application header +%0d", j - app);
        else field = $sformatf("payload +%0d", j - app - AppHeaderBytes);
        return $sformatf("byte %0d (%s): seen %02h expected %02h", j, field, seen[j], expected[j]);
      end
    end
    return "";
  endfunction

  // Checks one frame against the model. The frame belongs to the stream in
  // its application header or, for an aborted frame, to the stream that
  // the test templates put in the last byte of the destination address.
  task automatic check_frame(input int port, input int index, input egress_frame frame,
                             input bit allow_skip);
    int          stream;
    int          app;
    int          path;
    int          slot;
    int          parity_index;
    int unsigned mode;
    int unsigned path_sequence;
    tlm_packet   packet;
    tlm_group    group;
    app_header_t fields;
    byte_queue_t expected;
    string       error;
    string       where;
    app_header_t header;
    frame_kind_e kind;
    tlm_stream   st;
    bit          seen;

    where  = $sformatf("port %0d frame %0d (cycle %0d)", port, index, frame.first_cycle);
    app    = app_offset(frame.bytes);
    header = '{default: 0};
    kind   = FrameData;
    seen   = 1'b0;
    group  = null;
    fields = '{default: 0};
    if (app >= 0 && frame.bytes.size() >= app + AppHeaderBytes) begin
      header = parse_app_header(frame.bytes, app);
      kind   = header_kind(header);
      seen   = kind != FrameOther;
    end
    if (!frame.aborted) begin
      if (app < 0 || frame.bytes.size() < app + AppHeaderBytes)
        tb_fail($sformatf("%s: %0d bytes with no application header", where, frame.bytes.size()));
      if (kind == FrameOther) tb_fail($sformatf("%s: frame type %0d", where, header.frame_type));
      stream = int'(header.stream);
    end else begin
      if (frame.bytes.size() < 6)
        tb_fail($sformatf(
                "%s: aborted frame of %0d bytes names no stream", where, frame.bytes.size()));
      stream = int'(frame.bytes[5]);

      // A read error can leave any bytes after the headers, so the groups
      // the model holds decide the kind first. The type is taken only
      // where a poisoned open group may close short.
      if (stream < NumStreams) begin
        case (model.owes_parity(stream, port))
          2: if (!seen || (kind != FrameRetx && kind != FrameProbe)) kind = FrameParity;
          1: if (!seen) kind = FrameParity;
          default: if (kind == FrameParity) kind = FrameData;
        endcase
        if (kind == FrameParity) seen = 1'b0;
      end
    end
    if (stream >= NumStreams) tb_fail($sformatf("%s: stream %0d", where, stream));
    st = model.streams[stream];

    // Data frames take path A, or path B of a two-path mode when the header
    // names it. Parity frames take the path of their group.
    mode = mode_queue.exists(stream) ? mode_queue[stream][0] : st.mode_active;
    path = mode_path_a(mode);
    slot = 0;
    if (seen && kind == FrameData && (mode & ModeTwoPath) != 0 &&
        int'(header.path) == mode_path_b(mode)) begin
      path = mode_path_b(mode);
      slot = 1;
    end
    if (kind == FrameParity) begin
      error = model.parity_owner(stream, port, seen ? int'(header.path) : -1, frame.first_cycle,
                                 group);
      if (error != "") tb_fail($sformatf("%s: %s", where, error));
      path = group.path;
    end
    if (model.path_port(path) != port)
      tb_fail($sformatf("%s: stream %0d sent on the wrong port (path %0d)", where, stream, path));
    path_sequence = model.next_path_seq(path);
    if (kind == FrameRetx) model.counts[CountRetxGranted]++;
    if (kind == FrameProbe) model.counts[CountProbes]++;
    if (kind == FrameParity) model.counts[CountParityFrames]++;

    if (frame.aborted) begin
      case (kind)
        FrameData: begin
          packet = model.grant(stream);
          if (packet == null) tb_fail($sformatf("%s: aborted frame with no packet to carry", where));
          error = model.join_group(stream, path, slot, packet, seen, header, frame.first_cycle,
                                   fields, group);
          if (error != "") tb_fail($sformatf("%s: %s", where, error));
          if (group != null && !group.poisoned) begin
            group.poisoned = 1'b1;
            model.counts[CountGroupsPoisoned]++;
          end
          aborted_frames.push_back('{stream: stream, seq: packet.seq});
          stream_frames[stream]++;
        end
        FrameParity: begin
          if (!group.poisoned)
            tb_fail($sformatf("%s: parity frame %0d of stream %0d group %0d aborted, no member was",
                              where, group.k + group.parity_sent, stream, group.number));
          check_timeout_close(group, frame.first_cycle, where);
          group.parity_sent++;
          parity_frames[stream]++;
          aborted_parity.push_back('{stream: stream, seq: group.number});
        end
        default: ;
      endcase
      return;
    end

    // The window base is known only without reports. With them it must lie
    // between the last one the stream's frames of this kind carried and the
    // frame's own sequence number. A parity frame carries the first
    // member's sequence number, so its bound is the next sequence number.
    if (model.release_loose && kind == FrameParity) begin
      if (serial_diff(header.release_point, st.last_release_parity) < 0 ||
          serial_diff(st.next_seq, header.release_point) < 0 ||
          serial_diff(header.release_point, st.first_seq) < 0)
        tb_fail($sformatf(
                "%s: parity frame of stream %0d release point %0d, expected %0d up to %0d",
                where, stream, header.release_point, st.last_release_parity, st.next_seq));
      st.last_release_parity = header.release_point;
    end else if (model.release_loose) begin
      int unsigned last;
      last = kind == FrameData ? st.last_release : last_release_retx[stream];
      if (serial_diff(header.release_point, last) < 0 ||
          serial_diff(header.seq, header.release_point) < 0 ||
          serial_diff(header.release_point, st.first_seq) < 0)
        tb_fail($sformatf(
                "%s: stream %0d seq %0d release point %0d, expected %0d up to the sequence number",
                where, stream, header.seq, header.release_point, last));
      if (kind == FrameData) st.last_release = header.release_point;
      else last_release_retx[stream] = header.release_point;
    end

    parity_index = 0;
    case (kind)
      FrameRetx: begin
        if (!st.by_seq.exists(header.seq))
          tb_fail($sformatf(
                  "%s: retransmission of stream %0d seq %0d, which was never sent",
                  where, stream, header.seq));
        packet = st.by_seq[header.seq];
        where  = $sformatf("%s, retransmission of stream %0d seq %0d", where, stream, packet.seq);
        model.data_frame(packet, mode, path_sequence, frame.departure_tod, expected, FrameRetx,
                         header.release_point);
      end
      FrameProbe: begin
        if (serial_diff(header.seq, st.next_seq) < 0 || serial_diff(header.seq, st.next_seq) > 2)
          tb_fail($sformatf(
                  "%s: probe of stream %0d with seq %0d, next sequence number %0d",
                  where, stream, header.seq, st.next_seq));
        where = $sformatf("%s, probe of stream %0d seq %0d", where, stream, header.seq);
        packet = null;
        model.data_frame(null, mode, path_sequence, frame.departure_tod, expected, FrameProbe,
                         header.release_point, stream, header.seq);
      end
      FrameParity: begin
        parity_index = group.parity_sent;
        where = $sformatf("%s, parity frame %0d of stream %0d group %0d", where,
                          group.k + parity_index, stream, group.number);
        if (group.poisoned) tb_fail($sformatf("%s: not aborted in a poisoned group", where));
        if (header.group != group.number || int'(header.index) != group.k + parity_index)
          tb_fail($sformatf("%s: group %0d index %0d seen", where, header.group, header.index));
        check_timeout_close(group, frame.first_cycle, where);
        packet = null;
        model.parity_frame(group, parity_index, path_sequence, frame.departure_tod,
                           header.release_point, expected);
        group.parity_sent++;
        parity_frames[stream]++;
      end
      default: begin
        packet = model.grant_match(stream, get_bytes(frame.bytes, app + 20, 8), allow_skip, error);
        if (packet == null) tb_fail($sformatf("%s: %s", where, error));
        where = $sformatf("%s, stream %0d seq %0d", where, stream, packet.seq);
        error = model.join_group(stream, path, slot, packet, seen, header, frame.first_cycle,
                                 fields, group);
        if (error != "") tb_fail($sformatf("%s: %s", where, error));
        if (header.group != fields.group || header.index != fields.index ||
            header.k != fields.k || header.r != fields.r || header.sent != 0 ||
            (header.flags & FlagLastOfGroup) != fields.flags)
          tb_fail($sformatf(
                  "%s: group %0d index %0d k %0d r %0d sent %0d flags %0h, expected group %0d index %0d k %0d r %0d sent 0 flags %0h",
                  where, header.group, header.index, header.k, header.r, header.sent,
                  header.flags, fields.group, fields.index, fields.k, fields.r, fields.flags));
        model.data_frame(packet, mode, path_sequence, frame.departure_tod, expected, FrameData,
                         header.release_point, -1, 0, fields.group, fields.index, fields.k,
                         fields.r, fields.flags, path);
      end
    endcase
    error = frame_diff(frame.bytes, expected, app);

    // one switch to the committed mode
    if (error != "" && kind != FrameParity && mode_queue.exists(stream) &&
        mode_queue[stream].size() > 1) begin
      string       second;
      int unsigned second_sequence;
      second_sequence = model.path_seq[mode_path_a(mode_queue[stream][1])];
      if (mode_path_a(mode_queue[stream][1]) == path) second_sequence = path_sequence;
      model.data_frame(packet, mode_queue[stream][1], second_sequence, frame.departure_tod, expected,
                       kind, header.release_point, stream, header.seq, fields.group, fields.index,
                       fields.k, fields.r, fields.flags);
      second = frame_diff(frame.bytes, expected, app_offset(expected));
      if (second == "") begin
        if (mode_path_a(mode_queue[stream][1]) != path) begin
          model.path_seq[path]--;
          void'(model.next_path_seq(mode_path_a(mode_queue[stream][1])));
        end
        void'(mode_queue[stream].pop_front());
        mode_switch[stream] = stream_frames[stream];
        error = "";
      end else begin
        error = $sformatf("%s in the old mode, %s in the new", error, second);
      end
    end
    if (error != "") tb_fail($sformatf("%s: %s", where, error));

    if (kind == FrameData) begin
      departures[stream].push_back('{start: frame.first_cycle, commit: packet.commit_cycle,
                                   committed: packet.committed, length: frame.bytes.size(),
                                   slot_addr: packet.slot_addr});
      stream_frames[stream]++;
    end
    if (kind == FrameRetx) retx_frames[stream].push_back(
        '{seq: header.seq, first_cycle: frame.first_cycle, dropped: frame.dropped});
    if (expect_file[port] != 0) begin
      if (kind == FrameProbe) $fdisplay(expect_file[port], "%0d %0d 0 00000000", stream, header.seq);
      else if (kind == FrameParity)
        $fdisplay(expect_file[port], "%0d %0d %0d %08h", stream, header.seq,
                  group.rows[parity_index].bytes.size(),
                  crc32_bytes(group.rows[parity_index].bytes, 0,
                              group.rows[parity_index].bytes.size()));
      else
        $fdisplay(expect_file[port], "%0d %0d %0d %08h", stream, packet.seq, packet.length(),
                  crc32_bytes(packet.payload, 0, packet.length()));
      expect_lines[port]++;
    end

    // what the receiver keeps
    if (receiver != null && !frame.dropped) begin
      rx_frame_t kept;
      kept.port   = port;
      kept.kind   = kind;
      kept.header = header;
      kept.cycle  = frame.last_cycle;
      for (int i = app + AppHeaderBytes; i < frame.bytes.size(); i++)
        kept.payload.push_back(frame.bytes[i]);
      receiver.now = cycle;
      if (receiver.receive(kept) && kind != FrameProbe && kind != FrameParity)
        note_delivery(stream, header.seq, where);
      take_recovered();
    end
  endtask

  // A group closed short with no commit since it opened was closed by the
  // timeout, which runs from the last member's grant. A grant follows the
  // packet's commit, and the timeout counts whole ticks.
  function automatic void check_timeout_close(input tlm_group group, input longint unsigned start,
                                              input string where);
    longint unsigned earliest;
    tlm_packet       last;
    if (group.full || group.parity_sent != 0) return;
    if (model.streams[group.stream].commits != group.commits_at_open) return;
    last     = group.members[group.members.size()-1];
    earliest = last.commit_cycle + 64'(model.group_timeout - 1) * 64'(model.tick_div);
    if (start < earliest)
      tb_fail($sformatf(
              "%s: group closed short by the timeout at cycle %0d, before cycle %0d (last member committed at %0d)",
              where, start, earliest, last.commit_cycle));
    timeout_closes++;
  endfunction

  // Members rebuilt by the receiver must equal the packets ingested
  function automatic void take_recovered();
    while (receiver.recovered.size() != 0) begin
      rx_recovered_t item;
      tlm_packet     packet;
      string         where;
      item  = receiver.recovered.pop_front();
      where = $sformatf("stream %0d seq %0d rebuilt from group %0d", item.stream, item.seq,
                        item.group);
      if (!model.streams[item.stream].by_seq.exists(item.seq))
        tb_fail($sformatf("%s: never sent", where));
      packet = model.streams[item.stream].by_seq[item.seq];
      if (item.sample_time != packet.sample_time)
        tb_fail($sformatf("%s: sample time 0x%0h, expected 0x%0h", where, item.sample_time,
                          packet.sample_time));
      if (item.payload.size() != packet.payload.size())
        tb_fail($sformatf("%s: %0d bytes, expected %0d", where, item.payload.size(),
                          packet.payload.size()));
      foreach (item.payload[i])
        if (item.payload[i] != packet.payload[i])
          tb_fail($sformatf("%s: payload byte %0d is %02h, expected %02h", where, i,
                            item.payload[i], packet.payload[i]));
      note_delivery(item.stream, item.seq, where);
      recovered_packets[item.stream]++;
    end
  endfunction

  // Checks the frames of a port captured since the last call. The checks
  // run in one thread, and callers hand it the port and wait in the same
  // time step. Verilator inlines a task at every call, and one copy of the
  // checker keeps the generated C++ small enough to compile in minutes.
  bit check_wanted[NumPorts];
  bit check_skip  [NumPorts];

  task automatic check_new_frames(input int port, input bit allow_skip = 1'b0);
    if (port < 0 || port >= NumPorts) tb_fail($sformatf("no egress port %0d", port));
    check_skip[port]   = allow_skip;
    check_wanted[port] = 1'b1;
    wait (!check_wanted[port]);
  endtask

  initial begin
    check_wanted = '{default: 1'b0};
    forever begin
      wait (check_wanted[0] || check_wanted[1]);
      for (int port = 0; port < NumPorts; port++) begin
        egress_frame frames[$];
        if (!check_wanted[port]) continue;
        frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
        for (int i = checked_frames[port]; i < frames.size(); i++)
          if (!frames[i].reset_abort) check_frame(port, i, frames[i], check_skip[port]);
        checked_frames[port] = frames.size();
        check_wanted[port]   = 1'b0;
      end
    end
  end


  // ------------------------------------------------------------------------
  // Pacing figures
  // ------------------------------------------------------------------------

  // Offsets of a stream's departures from the model's ideal times, and its
  // mean rate in bytes per cycle. The mean rate is the least-squares slope
  // of bytes sent against departure cycle, so the jitter of the first and
  // last departures does not bias it. Where a restarted schedule begins is
  // left open, up to one gap after the commit, so the phase that centres
  // the offsets within that gap is taken and returned.
  task automatic pacing_figures(input int stream, input int unsigned rate, output real mean_rate,
                                output real earliest, output real latest,
                                output int unsigned outside, output real phase);
    longint unsigned commit     [$];
    int unsigned     length     [$];
    real             ideal      [$];
    real             bytes;
    real             mean_bytes;
    real             mean_cycle;
    real             covariance;
    real             variance;
    real             gap;
    int              count;
    count = departures[stream].size();
    if (count < 2) tb_fail($sformatf("stream %0d has %0d departures to measure", stream, count));
    foreach (departures[stream][i]) begin
      if (!departures[stream][i].committed)
        tb_fail($sformatf(
                "no descriptor write response seen for departure %0d of stream %0d", i, stream));
      commit.push_back(departures[stream][i].commit);
      length.push_back(departures[stream][i].length);
    end
    ideal_times(commit, length, rate, ideal);

    earliest = 0.0;
    latest   = 0.0;
    foreach (departures[stream][i]) begin
      real offset;
      offset = real'(departures[stream][i].start) - ideal[i];
      if (i == 0 || offset < earliest) earliest = offset;
      if (i == 0 || offset > latest) latest = offset;
    end
    gap   = real'(length[0]) * 16777216.0 / real'(rate);
    phase = (earliest + latest) / 2.0;
    if (phase < 0.0) phase = 0.0;
    if (phase > gap) phase = gap;
    earliest = earliest - phase;
    latest   = latest - phase;
    outside  = 0;
    foreach (departures[stream][i]) begin
      real offset;
      offset = real'(departures[stream][i].start) - ideal[i] - phase;
      if (offset > 260.0 || offset < -260.0) outside++;
    end

    bytes      = 0.0;
    mean_bytes = 0.0;
    mean_cycle = 0.0;
    foreach (departures[stream][i]) begin
      mean_bytes += bytes;
      mean_cycle += real'(departures[stream][i].start);
      bytes += real'(length[i]);
    end
    mean_bytes = mean_bytes / real'(count);
    mean_cycle = mean_cycle / real'(count);
    bytes      = 0.0;
    covariance = 0.0;
    variance   = 0.0;
    foreach (departures[stream][i]) begin
      covariance += (bytes - mean_bytes) * (real'(departures[stream][i].start) - mean_cycle);
      variance += (bytes - mean_bytes) * (bytes - mean_bytes);
      bytes += real'(length[i]);
    end
    mean_rate = variance / covariance;
  endtask

  function automatic string target_text(input bit missed);
    string text;
    if (missed) text = "MISSED";
    else text = "met";
    return text;
  endfunction

  // ------------------------------------------------------------------------
  // Report ingress
  // ------------------------------------------------------------------------

  // Offers one report beat (a lone short frame) for up to cycles cycles.
  // Returns the number of cycles it waited, or -1 when it was not taken. The
  // frame is not a report, so it goes to the port's software queue.
  task automatic offer_report_beat(input int port, input int cycles, output int waited);
    logic [255:0] data;
    byte_queue_t  bytes;
    data = {8{32'hA5A5_0000 | 32'(port)}};
    if (port == 0) g_report[0].u_report.offer_beat(data, 32'h0000_FFFF, cycles, waited);
    else g_report[1].u_report.offer_beat(data, 32'h0000_FFFF, cycles, waited);
    if (waited < 0) return;
    for (int i = 0; i < 16; i++) bytes.push_back(data[8*i+:8]);
    model.swq_offer(port, bytes, 1'b0);
  endtask

  // ------------------------------------------------------------------------
  // Retransmission: receiver, reports, events
  // ------------------------------------------------------------------------

  typedef struct {
    int              port;
    int              layout;
    report_t         report;
    longint unsigned due;
    longint unsigned queued;
    bit              sent;
    int              source_index;
    bit              shadow;
  } report_entry_t;

  typedef struct {
    int          kind;
    int          stream;
    int unsigned number;
    int unsigned count;
  } event_seen_t;

  tlm_receiver     receiver;
  report_entry_t   report_log       [$];
  int              report_waiting   [$];
  int unsigned     delivered        [NumStreams] [int unsigned];
  int unsigned     unrecoverable    [NumStreams] [int unsigned];
  event_seen_t     other_events     [$];
  bit              threads_running;
  bit              reports_automatic;
  int unsigned     report_delay;
  int unsigned     report_spacing;
  int              report_layout;
  int              report_port;
  int unsigned     event_gap;
  int unsigned     event_batch;
  longint unsigned last_report_sent;
  int unsigned     reports_built;
  int              shadow_path;
  int unsigned     shadow_delay;
  int unsigned     shadow_extra [$];

  function automatic void note_delivery(input int stream, input int unsigned seq,
                                        input string where);
    if (stream >= NumStreams) tb_fail($sformatf("%s: stream %0d", where, stream));
    if (unrecoverable[stream].exists(seq))
      tb_fail($sformatf("%s: delivered after its unrecoverable event", where));
    if (delivered[stream].exists(seq))
      tb_fail($sformatf("%s: delivered a second time", where));
    delivered[stream][seq] = 1;
  endfunction

  function automatic void note_unrecoverable(input int stream, input int unsigned seq);
    model.counts[CountUnrecoverable]++;
    if (stream >= NumStreams) tb_fail($sformatf("unrecoverable event for stream %0d", stream));
    if (unrecoverable[stream].exists(seq))
      tb_fail($sformatf("second unrecoverable event for stream %0d seq %0d", stream, seq));
    if (delivered[stream].exists(seq))
      tb_fail($sformatf("unrecoverable event for stream %0d seq %0d, which was delivered", stream,
                        seq));
    unrecoverable[stream][seq] = 1;
  endfunction

  // Queues one report frame on a report port. Returns its index in the log.
  function automatic int queue_report(input int port, input report_t report, input int layout,
                                      input longint unsigned due);
    report_entry_t entry;
    entry.port         = port;
    entry.layout       = layout;
    entry.report       = report;
    entry.due          = due;
    entry.queued       = 0;
    entry.sent         = 1'b0;
    entry.source_index = -1;
    entry.shadow       = 1'b0;
    report_log.push_back(entry);
    begin
      int position;
      position = report_waiting.size();
      while (position > 0 && report_log[report_waiting[position-1]].due > due) position--;
      report_waiting.insert(position, report_log.size() - 1);
    end
    return report_log.size() - 1;
  endfunction

  // Hands a report to its port now. A report lost at the source is not
  // counted as accepted.
  function automatic void launch_report(input int index);
    byte_queue_t bytes;
    int          layout;
    int          port;
    bit          taken;
    layout = report_log[index].layout;
    port   = report_log[index].port;

    // a copy on a second path carries that path's echo when it leaves
    if (report_log[index].shadow)
      report_log[index].report.echo = receiver.paths[report_log[index].report.path].echo;
    report_frame((layout & 2) != 0, (layout & 1) != 0, model.report_port, report_log[index].report,
                 bytes);
    taken = port == 0 ? g_report[0].u_report.queue_frame(bytes, 1'b0, 1'b1, index) :
                        g_report[1].u_report.queue_frame(bytes, 1'b0, 1'b1, index);
    report_log[index].queued = cycle;
    if (!taken) return;
    report_log[index].sent = 1'b1;
    model.counts[port == 0 ? CountReportsAccepted0 : CountReportsAccepted1]++;
  endfunction

  // Cycle of the last beat of a report, or 0 while it has not left
  function automatic longint unsigned report_end(input int index);
    report_src_frame_t sent[$];
    sent = report_log[index].port == 0 ? g_report[0].u_report.sent : g_report[1].u_report.sent;
    foreach (sent[i]) if (sent[i].tag == index && sent[i].report) return sent[i].last_cycle;
    return 0;
  endfunction

  // Reports of the receiver model: every report_every frames of a stream,
  // and on the timer while a stream has something new or missing
  task automatic report_scheduler();
    while (threads_running) begin
      @(negedge clk);
      receiver.now = cycle;
      if (reports_automatic) begin
        for (int s = 0; s < NumStreams; s++) begin
          rx_stream_state st;
          report_t        reports[$];
          st = receiver.streams[s];
          if (!st.active) continue;
          if (st.frames_since_report < receiver.report_every &&
              !(cycle - st.last_report >= receiver.report_timer &&
                (st.frames_since_report != 0 || receiver.missing(s))))
            continue;
          receiver.make_reports(s, reports);
          st.last_report = cycle;
          foreach (reports[i]) begin
            int port;
            int layout;
            port   = report_port >= 0 ? report_port :
                     (receiver.alternate_ports ? int'(reports_built % 2) : st.port);
            layout = report_layout >= 0 ? report_layout : int'(reports_built % 4);
            void'(queue_report(port, reports[i], layout, cycle + 64'(report_delay)));
            reports_built++;

            // late copies naming another path, as a second path would carry
            // them, one for each delay
            if (shadow_path >= 0) begin
              int unsigned delays[$];
              delays = shadow_extra;
              delays.push_front(shadow_delay);
              foreach (delays[d]) begin
                report_t copy;
                copy      = reports[i];
                copy.path = shadow_path;
                copy.echo = receiver.paths[shadow_path].echo;
                report_log[queue_report(1 - port, copy, layout, cycle + 64'(delays[d]))].shadow = 1'b1;
              end
            end
          end
        end
      end

      // Reports leave no closer than report_spacing apart over both ports,
      // below the rate of one every 16 cycles that the block sustains.
      if (report_waiting.size() != 0 && report_log[report_waiting[0]].due <= cycle &&
          cycle - last_report_sent >= 64'(report_spacing)) begin
        launch_report(report_waiting.pop_front());
        last_report_sent = cycle;
      end
    end
  endtask

  // Software reads the event queue every event_gap cycles, at most
  // event_batch events at a time
  // A read refused in the engine reset ends the batch, and any other
  // pslverr fails the test. The queue is empty after the reset.
  task automatic event_read(input int unsigned addr, output int unsigned data, output bit done);
    bit error;
    u_apb.access(1'b0, addr, 0, 4'h0, data, error);
    done = !error;
    if (error && !engine_held && rst_n)
      tb_fail($sformatf("APB read of 0x%05h got PSLVERR", addr));
  endtask

  task automatic event_reader();
    int unsigned level;
    int unsigned number;
    int unsigned high;
    bit          done;
    while (threads_running) begin
      repeat (event_gap) @(posedge clk);
      if (!threads_running) break;
      event_read(RegEventStatus, level, done);
      level = done ? level & 32'hFFFF : 0;
      if (level > event_batch) level = event_batch;
      for (int unsigned i = 0; i < level; i++) begin
        event_read(RegEventLo, number, done);
        if (done) event_read(RegEventHi, high, done);
        if (!done) break;
        if ((high & EventValidBit) == 0) tb_fail("EVENT_HI not valid below the queue level");
        if (((high >> 16) & 7) == EventUnrecoverable) note_unrecoverable(int'(high & 32'h7F), number);
        else
          other_events.push_back('{kind: int'((high >> 16) & 7), stream: int'(high & 32'h7F),
                                   number: number, count: (high >> 19) & 32'hFFF});
      end
    end
  endtask

  task automatic frame_checker();
    while (threads_running) begin
      @(negedge clk);
      drain_monitors();
      check_new_frames(0);
      check_new_frames(1);
    end
  endtask

  // Sets up the receiver and starts the checker, report and event threads
  task automatic start_retx(input int unsigned probe_ticks = 16,
                            input int unsigned first_event_gap = 200);
    model.release_loose = 1'b1;
    receiver            = new(NumStreams, NumPaths);
    reports_automatic   = 1'b1;
    report_delay        = 200;
    report_spacing      = 16;
    report_layout       = -1;
    report_port         = -1;
    event_gap           = first_event_gap;
    event_batch         = 64;
    last_report_sent    = 0;
    reports_built       = 0;
    shadow_path         = -1;
    shadow_delay        = 0;
    shadow_extra.delete();
    threads_running     = 1'b1;
    reg_write(RegProbeInterval, probe_ticks);
    foreach (last_release_retx[s]) last_release_retx[s] = model.streams[s].first_seq;
    fork
      frame_checker();
      report_scheduler();
      event_reader();
    join_none
  endtask

  function automatic bit stream_settled(input int stream);
    rx_stream_state st;
    st = receiver.streams[stream];
    return stream_frames[stream] == int'(model.expected_frames(stream)) && st.active &&
        st.ack == model.streams[stream].next_seq;
  endfunction

  // Waits until the receiver holds or has given up every sequence number of
  // the streams, then reads the remaining events
  task automatic wait_settled(input int streams[$], input int limit = 150_000);
    int c;
    for (c = 0; c < limit; c++) begin
      bit done;
      @(negedge clk);
      done = report_waiting.size() == 0;
      foreach (streams[i]) if (!stream_settled(streams[i])) done = 1'b0;
      if (done) break;
    end
    if (c == limit) begin
      string text;
      text = "";
      foreach (streams[i]) begin
        rx_stream_state st;
        st   = receiver.streams[streams[i]];
        text = {text, $sformatf(
                " stream %0d: %0d of %0d frames, receiver ACK %0d, next seq %0d, %0d retransmissions;",
                streams[i], stream_frames[streams[i]], model.expected_frames(streams[i]), st.ack,
                model.streams[streams[i]].next_seq, retx_frames[streams[i]].size())};
      end
      tb_fail({"not settled:", text});
    end
    repeat (2 * event_gap + 400) @(posedge clk);
  endtask

  // Stops the threads and checks every sequence number of the streams:
  // delivered or reported unrecoverable, exactly once
  task automatic finish_retx(input int streams[$], input bit allow_drop_events = 1'b0);
    int unsigned level;

    // Probes are turned off first, so that none is granted between the
    // last frame check and the counter reads
    reg_write(RegProbeInterval, 0);
    repeat (1000) @(posedge clk);
    threads_running = 1'b0;
    repeat (event_gap + 50) @(posedge clk);
    u_apb.read(RegEventStatus, level);
    while ((level & 32'hFFFF) != 0) begin
      int unsigned number;
      int unsigned high;
      u_apb.read(RegEventLo, number);
      u_apb.read(RegEventHi, high);
      if (((high >> 16) & 7) == EventUnrecoverable) note_unrecoverable(int'(high & 32'h7F), number);
      else
        other_events.push_back('{kind: int'((high >> 16) & 7), stream: int'(high & 32'h7F),
                                 number: number, count: (high >> 19) & 32'hFFF});
      u_apb.read(RegEventStatus, level);
    end
    drain_monitors();
    check_new_frames(0);
    check_new_frames(1);
    if (receiver.errors.size() != 0)
      tb_fail($sformatf("receiver: %s (%0d errors)", receiver.errors[0], receiver.errors.size()));
    if (!allow_drop_events && other_events.size() != 0)
      tb_fail($sformatf("%0d drop events, first kind %0d stream %0d number %0d",
                        other_events.size(), other_events[0].kind, other_events[0].stream,
                        other_events[0].number));
    foreach (streams[i]) begin
      int          s;
      int unsigned first;
      int unsigned count;
      int unsigned lost;
      s     = streams[i];
      first = model.streams[s].first_seq;
      count = model.streams[s].next_seq - first;
      lost  = 0;
      for (int unsigned n = 0; n < count; n++) begin
        int unsigned seq;
        seq = first + n;
        if (!delivered[s].exists(seq) && !unrecoverable[s].exists(seq))
          tb_fail($sformatf("stream %0d seq %0d neither delivered nor reported unrecoverable", s,
                            seq));
        if (unrecoverable[s].exists(seq)) lost++;
      end
      foreach (receiver.streams[s].released_seq[j])
        if (!unrecoverable[s].exists(receiver.streams[s].released_seq[j]))
          tb_fail($sformatf("stream %0d seq %0d fell below a release point without an event", s,
                            receiver.streams[s].released_seq[j]));
      $display("NOTE %s: stream %0d, %0d sequence numbers, %0d retransmissions, %0d unrecoverable",
               current_test, s, count, retx_frames[s].size(), lost);
    end
    $display("NOTE %s: %0d reports built, %0d and %0d sent, %0d and %0d lost at the source",
             current_test, report_log.size(), g_report[0].u_report.sent_reports,
             g_report[1].u_report.sent_reports, g_report[0].u_report.dropped_reports,
             g_report[1].u_report.dropped_reports);
  endtask

  // Counters against the model with EARLY_RECLAIM left out, because an ACK
  // point that releases a slot first makes the reclaim unnecessary
  task automatic check_retx_counters();
    string report;
    report = "";
    for (int i = 0; i < counters_checked; i++) begin
      int unsigned expected;
      int unsigned mask;
      int unsigned data;
      if (i == CountEarlyReclaim) continue;
      void'(model.reg_read(count_reg(count_e'(i)), expected, mask));
      reg_read(count_reg(count_e'(i)), data);
      if (((data ^ expected) & mask) != 0)
        report = {report, $sformatf(" COUNT[%0d] %0d (expected %0d)", i, data, expected)};
    end
    if (report != "") tb_fail({"counters:", report});
  endtask

  task automatic check_next_seq(input int stream);
    int unsigned data;
    reg_read(stream_reg(stream, StreamNextSeq), data);
    if (data != model.streams[stream].next_seq)
      tb_fail($sformatf("stream %0d NEXT_SEQ %0d, expected %0d", stream, data,
                        model.streams[stream].next_seq));
  endtask

  // Retransmission stream: one path per stream, retransmit share of half
  // the path rate
  task automatic setup_retx_stream(input int stream, input int path, input int port,
                                   input bit ipv6, input bit vlan, input int template_index,
                                   input longint unsigned base, input int segment_units,
                                   input int unsigned rate, input int slots_log2 = 7,
                                   input bit backpressure = 1'b1,
                                   input int unsigned first_seq = 0, input bit set_seq = 1'b0);
    setup_departing_stream(stream, path, port, ipv6, vlan, template_index, base, segment_units,
                           rate, slots_log2, backpressure, 1'b1, -1, 1'b0);
    reg_write(path_reg(path, PathRetxFraction), 32'h0000_8000);
    if (set_seq) reg_write(stream_reg(stream, StreamNextSeq), first_seq);
    set_enable(stream, 1'b1);
  endtask


  // With threads running, a stream is kept at most backlog packets ahead
  // of its departures, so that its ring holds sent packets to resend
  // rather than packets waiting for their first departure.
  task automatic send_packets(input int streams[$], input int packets, input int bytes,
                              input int backlog = 16);
    for (int i = 0; i < packets; i++) begin
      foreach (streams[j]) begin
        while (threads_running &&
               int'(model.allocated_packets(streams[j])) - stream_frames[streams[j]] >= backlog)
          @(posedge clk);
        send(streams[j], bytes);
      end
    end
  endtask

  // Common end of a retransmission test
  task automatic end_retx_test(input int streams[$], input bit allow_drop_events = 1'b0,
                               input int limit = 150_000);
    wait_written();
    wait_settled(streams, limit);
    finish_retx(streams, allow_drop_events);
    check_retx_counters();
    foreach (streams[i]) check_next_seq(streams[i]);
    check_pcap(0);
    check_pcap(1);
    pass_test();
  endtask

  // Latency of each first retransmission of a stream, from the last beat
  // of the earliest report that marked its sequence number to its first
  // beat. free is set when the port had no frame on the wire at the
  // report's end and started none before the retransmission.
  task automatic retx_latencies(input int stream, output int latency[$], output bit free[$]);
    bit done[int unsigned];
    latency.delete();
    free.delete();
    foreach (retx_frames[stream][i]) begin
      int unsigned     seq;
      longint unsigned start;
      longint unsigned marked;
      int              port;
      egress_frame     frames[$];
      bit              idle;
      seq   = retx_frames[stream][i].seq;
      start = retx_frames[stream][i].first_cycle;
      if (done.exists(seq)) continue;
      done[seq] = 1'b1;
      marked    = 0;
      foreach (report_log[r]) begin
        longint unsigned ended;
        int              offset;
        if (!report_log[r].sent || report_log[r].report.stream != stream) continue;
        offset = serial_diff(seq, report_log[r].report.base);
        if (offset < 0 || offset >= LossMapBits || !report_log[r].report.map[offset]) continue;
        ended = report_end(r);
        if (ended == 0 || ended >= start) continue;
        if (marked == 0 || ended < marked) marked = ended;
      end
      if (marked == 0) continue;
      port   = int'(model.path_regs[mode_path_a(model.streams[stream].mode_active)][0] & 1);
      frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
      idle   = 1'b1;
      foreach (frames[f]) begin
        if (frames[f].reset_abort || frames[f].first_cycle == start) continue;
        if (frames[f].first_cycle <= marked && frames[f].last_cycle >= marked) idle = 1'b0;
        if (frames[f].first_cycle > marked && frames[f].first_cycle < start) idle = 1'b0;
      end
      latency.push_back(int'(start - marked));
      free.push_back(idle);
    end
  endtask

  // ------------------------------------------------------------------------
  // Software receive queues
  // ------------------------------------------------------------------------

  // Sends a frame that is not an accepted report and lets it settle
  task automatic swq_send(input int port, input byte_queue_t bytes, input bit error);
    if (port == 0) begin
      void'(g_report[0].u_report.queue_frame(bytes, error, 1'b0));
      do @(posedge clk); while (!g_report[0].u_report.idle());
    end else begin
      void'(g_report[1].u_report.queue_frame(bytes, error, 1'b0));
      do @(posedge clk); while (!g_report[1].u_report.idle());
    end
    repeat (40) @(posedge clk);
    model.swq_offer(port, bytes, error);
  endtask

  task automatic swq_check_status();
    int unsigned data;
    int unsigned expected;
    reg_check(RegSwqStatus0, "SWQ_STATUS0");
    reg_check(RegSwqStatus1, "SWQ_STATUS1");
    reg_read(RegIntStatus, data);
    expected = (model.swq[0].size() != 0 ? 32'h8 : 0) | (model.swq[1].size() != 0 ? 32'h10 : 0);
    if ((data & 32'h18) != expected)
      tb_fail($sformatf("INT_STATUS 0x%0h, expected bits 4:3 of 0x%0h", data, expected));
  endtask

  // Reads the oldest frame of a queue through its window and pops it
  task automatic swq_read_pop(input int port);
    int unsigned words;
    reg_check(port == 0 ? RegSwqStatus0 : RegSwqStatus1, "SWQ_STATUS");
    words = (model.swq[port][0].bytes.size() + 3) / 4;
    for (int unsigned w = 0; w < words; w++)
      reg_check(SwqDataBase + SwqWindowBytes * port + 4 * w, $sformatf("SWQ_DATA%0d", port));
    reg_write(port == 0 ? RegSwqPop0 : RegSwqPop1, 1);
  endtask

  // A report with one header byte changed and its checksums made good
  task automatic reject_v4(input byte_queue_t frame, input int offset, input byte unsigned value,
                           input bit fix);
    frame[offset] = value;
    if (fix) set_checksums(frame, 14, 1'b0);
    swq_send(0, frame, 1'b0);
  endtask

  task automatic reject_v6(input byte_queue_t frame, input int offset, input byte unsigned value);
    frame[offset] = value;
    set_checksums(frame, 18, 1'b1);
    swq_send(1, frame, 1'b0);
  endtask

  task automatic reject_field(input report_t report, input int offset, input byte unsigned value);
    byte_queue_t frame;
    report_frame(1'b0, 1'b0, model.report_port, report, frame);
    frame[42+offset] = value;
    set_checksums(frame, 14, 1'b0);
    swq_send(0, frame, 1'b0);
  endtask

  // Checks the latency of every first retransmission of a stream whose
  // port was free against bound cycles
  task automatic retx_figures(input int stream, input int bound);
    int latency[$];
    bit free[$];
    int worst;
    int counted;
    retx_latencies(stream, latency, free);
    worst   = 0;
    counted = 0;
    foreach (latency[i]) begin
      if (!free[i]) continue;
      counted++;
      if (latency[i] > worst) worst = latency[i];
    end
    $display("NOTE %s: stream %0d, %0d retransmissions with the port free, worst %0d cycles from the report's end, %0d others",
             current_test, stream, counted, worst, latency.size() - counted);
    if (counted == 0) tb_fail($sformatf("no retransmission of stream %0d with the port free", stream));
    if (worst > bound)
      tb_fail($sformatf("retransmission of stream %0d left %0d cycles after its report, bound %0d",
                        stream, worst, bound));
  endtask

  // Reads a port's pcap file back and compares it with the captured frames
  task automatic check_pcap(input int port);
    string       path;
    int          file;
    egress_frame frames  [$];
    int unsigned header  [6];
    int          records;
    path   = $sformatf("%s/%s_port%0d.pcap", pcap_dir, current_test, port);
    frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    if (port == 0) g_sink[0].u_sink.pcap_close();
    else g_sink[1].u_sink.pcap_close();
    file = $fopen(path, "rb");
    if (file == 0) tb_fail({"cannot read ", path});
    foreach (header[i]) header[i] = read_le(file, 4);
    if (header[0] != 32'hA1B2_C3D4 || header[1] != 32'h0004_0002 || header[5] != 1)
      tb_fail({"bad pcap header in ", path});
    records = 0;
    foreach (frames[i]) begin
      int unsigned length;
      if (frames[i].aborted || frames[i].reset_abort) continue;
      void'(read_le(file, 4));
      void'(read_le(file, 4));
      length = read_le(file, 4);
      void'(read_le(file, 4));
      if (length != frames[i].bytes.size())
        tb_fail($sformatf("pcap record %0d of port %0d length", records, port));
      foreach (frames[i].bytes[j]) begin
        if ($fgetc(file) != int'(frames[i].bytes[j]))
          tb_fail($sformatf("pcap record %0d of port %0d byte %0d", records, port, j));
      end
      records++;
    end
    if ($fgetc(file) != -1)
      tb_fail($sformatf("pcap of port %0d holds more records than frames", port));
    $fclose(file);
  endtask

  function automatic int unsigned read_le(input int file, input int bytes);
    int unsigned value;
    value = 0;
    for (int i = 0; i < bytes; i++) begin
      int c;
      c = $fgetc(file);
      if (c < 0) tb_fail("pcap file ends early");
      value = value | (32'(c) << (8 * i));
    end
    return value;
  endfunction

  // ------------------------------------------------------------------------
  // Parity
  // ------------------------------------------------------------------------

  function automatic int unsigned make_parity(input int k, input int r, input int context_a,
                                              input int context_b = 0);
    return 32'(k) | (32'(r) << 8) | (32'(context_a) << 16) | (32'(context_b) << 24);
  endfunction

  // Frame checker thread for tests without the receiver
  task automatic start_checker();
    threads_running = 1'b1;
    fork
      frame_checker();
    join_none
  endtask

  function automatic bit groups_done(input int streams[$]);
    foreach (model.all_groups[i])
      foreach (streams[j])
        if (model.all_groups[i].stream == streams[j] && !model.all_groups[i].finished())
          return 1'b0;
    return 1'b1;
  endfunction

  // Waits until every committed packet of the streams has left and every
  // group has sent its parity frames
  task automatic wait_parity_done(input int streams[$], input int limit = 300_000);
    string text;
    for (int c = 0; c < limit; c++) begin
      bit done;
      @(negedge clk);
      if (!threads_running) begin
        drain_monitors();
        check_new_frames(0);
        check_new_frames(1);
      end
      done = groups_done(streams);
      foreach (streams[i])
        if (stream_frames[streams[i]] != int'(model.expected_frames(streams[i]))) done = 1'b0;
      if (done) return;
    end
    text = "";
    foreach (model.all_groups[i]) begin
      tlm_group group;
      group = model.all_groups[i];
      if (!group.finished())
        text = {text, $sformatf(" stream %0d group %0d: %0d members of %0d, %0d of %0d parity frames;",
                                group.stream, group.number, group.members.size(), group.k,
                                group.parity_sent, group.r)};
    end
    tb_fail({"parity groups not done:", text});
  endtask

  // Groups the model formed for a stream, by how they closed
  task automatic note_groups(input int stream);
    int full;
    int closed_short;
    int poisoned;
    int still_open;
    full     = 0;
    closed_short = 0;
    poisoned = 0;
    still_open = 0;
    foreach (model.all_groups[i]) begin
      tlm_group group;
      group = model.all_groups[i];
      if (group.stream != stream) continue;
      if (!group.closed) still_open++;
      else if (group.full) full++;
      else closed_short++;
      if (group.poisoned) poisoned++;
    end
    $display("NOTE %s: stream %0d, %0d groups closed at k, %0d short, %0d open, %0d poisoned, %0d parity frames, %0d members rebuilt",
             current_test, stream, full, closed_short, still_open, poisoned, parity_frames[stream],
             recovered_packets[stream]);
  endtask

  // Sends packets of random length, at most backlog ahead of departures
  task automatic send_random(input int stream, input int packets, input int shortest,
                             input int longest, input int backlog = 16);
    for (int i = 0; i < packets; i++) begin
      while (int'(model.allocated_packets(stream)) - stream_frames[stream] >= backlog)
        @(posedge clk);
      send(stream, shortest + int'($urandom % (longest - shortest + 1)));
    end
  endtask

  // End of a parity test with the frame checker and no receiver
  task automatic end_parity_test(input int streams[$], input int limit = 300_000);
    string error;
    wait_written();
    wait_parity_done(streams, limit);
    repeat (200) @(posedge clk);
    threads_running = 1'b0;
    @(negedge clk);
    drain_monitors();
    check_new_frames(0);
    check_new_frames(1);
    foreach (streams[i]) begin
      error = model.resolve_releases(streams[i]);
      if (error != "") tb_fail(error);
      error = model.check_accounted(streams[i]);
      if (error != "") tb_fail(error);
      note_groups(streams[i]);
    end
    check_counters();
    foreach (streams[i]) check_stream_pointers(streams[i]);
    check_pcap(0);
    check_pcap(1);
  endtask

  // End of a parity test with the receiver, up to the verdict
  task automatic end_parity_retx(input int streams[$], input int limit = 150_000);
    wait_written();
    wait_parity_done(streams, limit);
    wait_settled(streams, limit);
    finish_retx(streams);
    check_retx_counters();
    foreach (streams[i]) begin
      check_next_seq(streams[i]);
      note_groups(streams[i]);
    end
    check_pcap(0);
    check_pcap(1);
  endtask

  function automatic bit was_resent(input int stream, input int unsigned seq);
    if (stream < 0 || stream >= NumStreams) return 1'b0;
    foreach (retx_frames[stream][i]) if (retx_frames[stream][i].seq == seq) return 1'b1;
    return 1'b0;
  endfunction

  // Reports of a stream that left with the loss bit of seq set, by the end
  // cycle of their last beat. A path of -1 takes every path.
  function automatic void marking_reports(input int stream, input int unsigned seq, input int path,
                                          output longint unsigned ends[$], output int index[$]);
    ends.delete();
    index.delete();
    foreach (report_log[r]) begin
      int              offset;
      longint unsigned ended;
      if (!report_log[r].sent || report_log[r].report.stream != stream) continue;
      if (path >= 0 && report_log[r].report.path != path) continue;
      offset = serial_diff(seq, report_log[r].report.base);
      if (offset < 0 || offset >= LossMapBits || !report_log[r].report.map[offset]) continue;
      ended = report_end(r);
      if (ended == 0) continue;
      ends.push_back(ended);
      index.push_back(r);
    end
  endfunction

  // First and last beat and departure time of the first retransmission of
  // seq, all 0 if none
  function automatic void first_retx(input int stream, input int port, input int unsigned seq,
                                     output longint unsigned first, output longint unsigned last,
                                     output int unsigned departure);
    egress_frame frames[$];
    first     = 0;
    last      = 0;
    departure = 0;
    if (stream < 0 || stream >= NumStreams) return;
    foreach (retx_frames[stream][i])
      if (retx_frames[stream][i].seq == seq) begin
        first = retx_frames[stream][i].first_cycle;
        break;
      end
    if (first == 0) return;
    frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    foreach (frames[f])
      if (frames[f].first_cycle == first) begin
        last      = frames[f].last_cycle;
        departure = 32'(frames[f].departure_tod);
      end
  endfunction

  // ========================================================================
  // Retransmit latency breakdown
  // ========================================================================

  // +LATMON prints one line per retransmission when the test ends, from the
  // pins and the ring of the model. The report is the earliest one that
  // marked the packet and ended after any earlier retransmission of it.
  // The lead is the descriptor and up to 32 payload beats (2 KB), and it
  // is back once each of its beats has returned on R from a burst issued
  // after the report. The slot is back with the last beat of those bursts.
  // The port is free once the last frame that was on the wire at the
  // report's end, or started after it, has ended. The last column is the
  // return of the last read of any retransmission over 2 KB that started
  // on either port before this one and was still reading at its report.
  typedef struct {
    int              port;
    int              stream;
    int unsigned     seq;
    longint unsigned first;
    longint unsigned last;
  } latmon_frame_t;

  typedef struct {
    int              latency;
    int              port;
    int              stream;
    int unsigned     seq;
    int unsigned     lead;
    int unsigned     needed;
    longint unsigned report;
    longint unsigned lead_back;
    longint unsigned slot_back;
    longint unsigned first;
    int unsigned     others_open;
    string           text;
  } latmon_line_t;

  function automatic string latmon_offset(input longint unsigned at, input longint unsigned from);
    return at == 0 ? "-" : $sformatf("+%0d", longint'(at) - longint'(from));
  endfunction

  // Earliest end of a report that marked seq in (since, start), 0 if none
  function automatic longint unsigned latmon_report(input int stream, input int unsigned seq,
                                                    input longint unsigned since,
                                                    input longint unsigned start);
    longint unsigned marked;
    marked = 0;
    foreach (report_log[r]) begin
      longint unsigned ended;
      int              offset;
      if (!report_log[r].sent || report_log[r].report.stream != stream) continue;
      offset = serial_diff(seq, report_log[r].report.base);
      if (offset < 0 || offset >= LossMapBits || !report_log[r].report.map[offset]) continue;
      ended = report_end(r);
      if (ended == 0 || ended <= since || ended >= start) continue;
      if (marked == 0 || ended < marked) marked = ended;
    end
    return marked;
  endfunction

  function automatic latmon_line_t latmon_breakdown(input latmon_frame_t retx,
                                                    input longint unsigned after);
    latmon_line_t    line;
    tlm_packet       packet;
    egress_frame     frames     [$];
    bit              owned      [int];
    bit              seen       [longint unsigned];
    longint unsigned marked;
    longint unsigned slot;
    longint unsigned slot_end;
    longint unsigned lead_end;
    longint unsigned first_read;
    longint unsigned lead_back;
    longint unsigned slot_back;
    longint unsigned free_at;
    int unsigned     needed;
    int unsigned     lead;
    int unsigned     lead_seen;
    int unsigned     bursts;
    int unsigned     slot_beats;
    int unsigned     other_beats;
    int unsigned     ahead;
    int unsigned     others_open;
    longint unsigned others_done;
    bit              busy;

    line.port   = retx.port;
    line.stream = retx.stream;
    line.seq    = retx.seq;
    line.latency = -1;
    line.report  = 0;
    line.lead_back = 0;
    line.slot_back = 0;
    line.first     = retx.first;
    line.others_open = 0;
    line.text   = $sformatf("port %0d stream %0d seq %0d", retx.port, retx.stream, retx.seq);
    if (retx.stream >= NumStreams || !model.streams[retx.stream].by_seq.exists(retx.seq)) begin
      line.text = {line.text, ": not a packet of the model"};
      return line;
    end
    marked = latmon_report(retx.stream, retx.seq, after, retx.first);
    if (marked == 0) begin
      line.text = {line.text, $sformatf(": no report marked it before cycle %0d", retx.first)};
      return line;
    end
    line.report  = marked;
    line.latency = int'(retx.first - marked);

    // Slot of the model's ring
    packet   = model.streams[retx.stream].by_seq[retx.seq];
    slot     = packet.slot_addr;
    slot_end = slot + model.streams[retx.stream].slot_bytes();
    needed   = 1 + (packet.length() + 63) / 64;
    lead     = needed < 33 ? needed : 33;
    lead_end = slot + 64 * longint'(lead);

    // Bursts into the slot from the report to the frame's end
    first_read = 0;
    bursts     = 0;
    slot_beats = 0;
    foreach (u_read_trace.bursts[b]) begin
      if (u_read_trace.bursts[b].cycle <= marked) continue;
      if (u_read_trace.bursts[b].cycle > retx.last) break;
      if (u_read_trace.bursts[b].addr < slot || u_read_trace.bursts[b].addr >= slot_end) continue;
      if (first_read == 0) first_read = u_read_trace.bursts[b].cycle;
      owned[b] = 1'b1;
      bursts++;
      slot_beats += u_read_trace.bursts[b].beats;
    end

    // Their beats on R, and the beats of other bursts ahead of the lead
    lead_back   = 0;
    slot_back   = 0;
    lead_seen   = 0;
    other_beats = 0;
    if (first_read != 0) begin
      foreach (u_read_trace.beats[i]) begin
        longint unsigned addr;
        if (u_read_trace.beats[i].cycle <= first_read) continue;
        if (!owned.exists(u_read_trace.beats[i].burst)) begin
          if (lead_back == 0) other_beats++;
          continue;
        end
        addr      = u_read_trace.beats[i].addr;
        slot_back = u_read_trace.beats[i].cycle;
        if (addr < lead_end && !seen.exists(addr)) begin
          seen[addr] = 1'b1;
          lead_seen++;
          if (lead_seen == lead) lead_back = u_read_trace.beats[i].cycle;
        end
      end
    end

    // Bursts of other frames still open when the lead was back
    others_open = 0;
    others_done = 0;
    if (lead_back != 0) begin
      foreach (u_read_trace.bursts[b]) begin
        if (u_read_trace.bursts[b].cycle > lead_back) break;
        if (owned.exists(b)) continue;
        if (u_read_trace.bursts[b].done != 0 && u_read_trace.bursts[b].done <= lead_back) continue;
        others_open++;
        if (u_read_trace.bursts[b].done > others_done) others_done = u_read_trace.bursts[b].done;
      end
    end
    line.lead        = lead;
    line.needed      = needed;
    line.lead_back   = lead_back;
    line.slot_back   = slot_back;
    line.first       = retx.first;
    line.others_open = others_open;

    // The port at the report's end
    frames  = retx.port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    busy    = 1'b0;
    free_at = marked;
    ahead   = 0;
    foreach (frames[f]) begin
      if (frames[f].reset_abort || frames[f].first_cycle >= retx.first) continue;
      if (frames[f].last_cycle < marked) continue;
      if (frames[f].first_cycle <= marked) busy = 1'b1;
      else ahead++;
      if (frames[f].last_cycle > free_at) free_at = frames[f].last_cycle;
    end

    line.text = {line.text, $sformatf(
                 ", %0d bytes (lead %0d of %0d beats): report end %0d, first AR %s, lead back %s, slot back %s (%0d bursts, %0d beats), port %s, first beat %s (cycle %0d), %0d other beats on R from the first AR to the lead, %0d other bursts open at the lead, back %s",
                 packet.length(), lead, needed, marked, latmon_offset(first_read, marked),
                 latmon_offset(lead_back, marked), latmon_offset(slot_back, marked), bursts,
                 slot_beats,
                 !busy && ahead == 0 ? "free" :
                 $sformatf("%s, free %s after %0d frames started later", busy ? "busy" : "idle",
                           latmon_offset(free_at, marked), ahead),
                 latmon_offset(retx.first, marked), retx.first, other_beats, others_open,
                 latmon_offset(others_done, marked))};
    return line;
  endfunction

  // One breakdown per retransmission of either port, by first beat
  function automatic void latmon_lines(output latmon_line_t lines[$]);
    latmon_frame_t   retx[$];
    longint unsigned after;

    lines.delete();
    for (int p = 0; p < NumPorts; p++) begin
      egress_frame frames[$];
      frames = p == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
      foreach (frames[f]) begin
        app_header_t header;
        int          app;
        if (frames[f].reset_abort || frames[f].aborted) continue;
        app = app_offset(frames[f].bytes);
        if (app < 0 || frames[f].bytes.size() < app + AppHeaderBytes) continue;
        header = parse_app_header(frames[f].bytes, app);
        if (header_kind(header) != FrameRetx) continue;
        retx.push_back('{port: p, stream: int'(header.stream), seq: header.seq,
                         first: frames[f].first_cycle, last: frames[f].last_cycle});
      end
    end
    retx.sort() with (item.first);

    foreach (retx[i]) begin
      after = 0;
      for (int j = 0; j < i; j++)
        if (retx[j].stream == retx[i].stream && retx[j].seq == retx[i].seq) after = retx[j].first;
      lines.push_back(latmon_breakdown(retx[i], after));
    end

    // Last read back of a longer retransmission that started earlier
    foreach (lines[i]) begin
      longint unsigned back;
      if (lines[i].latency < 0) continue;
      back = 0;
      foreach (lines[j]) begin
        if (j == i || lines[j].latency < 0 || lines[j].lead >= lines[j].needed) continue;
        if (lines[j].first >= lines[i].first || lines[j].slot_back <= lines[i].report) continue;
        if (lines[j].slot_back > back) back = lines[j].slot_back;
      end
      lines[i].text = {lines[i].text, ", reads of an earlier retransmission over 2 KB back ",
                       latmon_offset(back, lines[i].report)};
    end
  endfunction

  function automatic void latmon_print();
    latmon_line_t lines[$];
    latmon_line_t worst;
    int           missing;

    latmon_lines(lines);
    worst.latency = -1;
    missing       = 0;
    foreach (lines[i]) begin
      $display("LATMON %s: %s", current_test, lines[i].text);
      if (lines[i].latency < 0) missing++;
      else if (lines[i].latency > worst.latency) worst = lines[i];
    end
    if (worst.latency >= 0)
      $display("LATMON %s: %0d retransmissions, worst %0d cycles (port %0d stream %0d seq %0d), %0d with no marking report",
               current_test, lines.size(), worst.latency, worst.port, worst.stream, worst.seq,
               missing);
    else $display("LATMON %s: %0d retransmissions, none measured", current_test, lines.size());
  endfunction

  final begin
    if (u_read_trace.enable && model != null) latmon_print();
  end

  // ========================================================================
  // Test cases
  // ========================================================================

  // The full-size build carries the measurements only, because the
  // functional tests size their stimulus for the reduced configuration.
`ifndef JSN_TB_FULL
  `include "tests/ingest_basic.svh"
  `include "tests/ingest_multi.svh"
  `include "tests/ingest_disabled.svh"
  `include "tests/ingest_protocol.svh"
  `include "tests/write_error.svh"
  `include "tests/overflow_drop_oldest.svh"
  `include "tests/overflow_backpressure.svh"
  `include "tests/registers.svh"
  `include "tests/reset_mid_traffic.svh"
  `include "tests/depart_basic.svh"
  `include "tests/depart_read_error.svh"
  `include "tests/depart_reorder.svh"
  `include "tests/depart_modes.svh"
  `include "tests/depart_backpressure.svh"
  `include "tests/depart_overflow.svh"
  `include "tests/depart_write_error.svh"
  `include "tests/depart_mode_commit.svh"
  `include "tests/depart_reset.svh"
  `include "tests/reset_engine_alone.svh"
  `include "tests/retx_basic.svh"
  `include "tests/retx_loss_map_wrap.svh"
  `include "tests/retx_inflight_one_path.svh"
  `include "tests/retx_inflight_two_paths.svh"
  `include "tests/retx_overwritten.svh"
  `include "tests/retx_lost_retransmission.svh"
  `include "tests/retx_event_queue_full.svh"
  `include "tests/retx_tail_loss.svh"
  `include "tests/retx_8k_read90.svh"
  `include "tests/retx_path_change.svh"
  `include "tests/report_software_queue.svh"
  `include "tests/report_reject.svh"
  `include "tests/dr_unrecoverable_then_losses.svh"
  `include "tests/dr_ack_reorder_two_paths.svh"
  `include "tests/dr_reset_receiver_not_reset.svh"
  `include "tests/dr_fetched_ahead_waiting.svh"
  `include "tests/dr_other_port_refill.svh"
  `include "tests/dr_page_end_latency.svh"
  `include "tests/release_point_outage.svh"
  `include "tests/measure_retx_latency.svh"
  `include "tests/rate_common.svh"
  `include "tests/rate_decrease_loss.svh"
  `include "tests/rate_decrease_rtt.svh"
  `include "tests/rate_floor_ceiling.svh"
  `include "tests/rate_holdoff.svh"
  `include "tests/rate_change_mid_frame.svh"
  `include "tests/twopath_split.svh"
  `include "tests/twopath_retx_path_a.svh"
  `include "tests/parity_basic.svh"
  `include "tests/parity_timeout_short.svh"
  `include "tests/parity_close_at_k_contention.svh"
  `include "tests/parity_r4_8k_adjacent.svh"
  `include "tests/parity_read_error.svh"
  `include "tests/parity_commit_refused.svh"
  `include "tests/parity_mode_change.svh"
  `include "tests/parity_two_path_groups.svh"
`endif
  `include "tests/suite_registers.svh"
  `include "tests/suite_counters.svh"
  `include "tests/suite_modes.svh"
  `include "tests/suite_faults.svh"
  `include "tests/suite_retx.svh"
  `include "tests/suite_limits.svh"
  `include "tests/suite_order.svh"
  `include "tests/suite_gaps.svh"
  `include "tests/suite_latency.svh"
  `include "tests/suite_sampling.svh"
  `include "tests/measure_pacing.svh"
  `include "tests/measure_throughput.svh"
  `include "tests/measure_throughput_64.svh"

  // ========================================================================
  // Test processes
  // ========================================================================

  bit dispatch_go  = 1'b0;
  bit test_claimed = 1'b0;

  `define JSN_TEST(name) \
  initial begin \
    wait (dispatch_go); \
    if (current_test == `"name`") begin \
      test_claimed = 1'b1; \
      test_``name(); \
      if (!test_done) tb_fail("test returned without a verdict"); \
    end \
  end

  // A suite answers only when its test has ended, so the selection waits
  // for every suite to decline a name before it calls the name unknown.
  int suites_declined = 0;

  `define JSN_SUITE(suite) \
  initial begin \
    bit known; \
    wait (dispatch_go); \
    run_suite_``suite(current_test, known); \
    if (known) begin \
      test_claimed = 1'b1; \
      if (!test_done) tb_fail("test returned without a verdict"); \
    end else begin \
      suites_declined++; \
    end \
  end

`ifndef JSN_TB_FULL
  `JSN_TEST(ingest_basic)
  `JSN_TEST(ingest_multi)
  `JSN_TEST(ingest_disabled)
  `JSN_TEST(ingest_protocol)
  `JSN_TEST(write_error)
  `JSN_TEST(overflow_drop_oldest)
  `JSN_TEST(overflow_backpressure)
  `JSN_TEST(registers)
  `JSN_TEST(reset_mid_traffic)
  `JSN_TEST(depart_basic)
  `JSN_TEST(depart_read_error)
  `JSN_TEST(depart_reorder)
  `JSN_TEST(depart_modes)
  `JSN_TEST(depart_backpressure)
  `JSN_TEST(depart_overflow)
  `JSN_TEST(depart_write_error)
  `JSN_TEST(depart_mode_commit)
  `JSN_TEST(depart_reset)
  `JSN_TEST(reset_engine_alone)
  `JSN_TEST(retx_basic)
  `JSN_TEST(retx_loss_map_wrap)
  `JSN_TEST(retx_inflight_one_path)
  `JSN_TEST(retx_inflight_two_paths)
  `JSN_TEST(retx_overwritten)
  `JSN_TEST(retx_lost_retransmission)
  `JSN_TEST(retx_event_queue_full)
  `JSN_TEST(retx_tail_loss)
  `JSN_TEST(retx_8k_read90)
  `JSN_TEST(retx_path_change)
  `JSN_TEST(report_software_queue)
  `JSN_TEST(report_reject)
  `JSN_TEST(dr_unrecoverable_then_losses)
  `JSN_TEST(dr_ack_reorder_two_paths)
  `JSN_TEST(dr_reset_receiver_not_reset)
  `JSN_TEST(dr_fetched_ahead_waiting)
  `JSN_TEST(dr_other_port_refill)
  `JSN_TEST(dr_page_end_latency)
  `JSN_TEST(release_point_outage)
  `JSN_TEST(measure_retx_latency)
  `JSN_TEST(rate_decrease_loss)
  `JSN_TEST(rate_decrease_rtt)
  `JSN_TEST(rate_floor_ceiling)
  `JSN_TEST(rate_holdoff)
  `JSN_TEST(rate_change_mid_frame)
  `JSN_TEST(twopath_split)
  `JSN_TEST(twopath_retx_path_a)
  `JSN_TEST(parity_basic)
  `JSN_TEST(parity_timeout_short)
  `JSN_TEST(parity_close_at_k_contention)
  `JSN_TEST(parity_r4_8k_adjacent)
  `JSN_TEST(parity_read_error)
  `JSN_TEST(parity_commit_refused)
  `JSN_TEST(parity_mode_change)
  `JSN_TEST(parity_two_path_groups)
`endif
  `JSN_TEST(measure_pacing)
  `JSN_TEST(measure_throughput)
  `JSN_TEST(measure_throughput_64)
  localparam int NumSuites = 10;

  `JSN_SUITE(registers)
  `JSN_SUITE(counters)
  `JSN_SUITE(modes)
  `JSN_SUITE(faults)
  `JSN_SUITE(retx)
  `JSN_SUITE(limits)
  `JSN_SUITE(order)
  `JSN_SUITE(gaps)
  `JSN_SUITE(latency)
  `JSN_SUITE(sampling)

  // ========================================================================
  // Retransmission trace
  // ========================================================================

  // +ACK_TRACE prints the last beat of every report at the pins, its pulse,
  // its take by the scheduler, every cycle in which an ACK point waits for
  // the buffer manager with the operation issued instead, and every ACK
  // point taken, which releases its slots four cycles later
  initial begin
    if ($test$plusargs("ACK_TRACE")) begin
      forever begin
        @(posedge clk);
        for (int port = 0; port < 2; port++) begin
          if (s_report_tvalid[port] && s_report_tready[port] && s_report_tlast[port])
            $display("TRACE ack %0d report end port %0d", cycle, port);
          if (u_dut.report_valid[port])
            $display("TRACE ack %0d report accepted port %0d stream %0d point %0d", cycle, port,
                     u_dut.report[port].stream, u_dut.report[port].ack_point);
        end
        if (u_dut.report_fifo_valid && u_dut.report_fifo_ready)
          $display("TRACE ack %0d report taken stream %0d point %0d", cycle,
                   u_dut.report_fifo.stream, u_dut.report_fifo.ack_point);
        if (u_dut.ack_valid)
          $display("TRACE ack %0d offered stream %0d point %0d issue %0d op %0d stream %0d",
                   cycle, u_dut.ack.stream, u_dut.ack.ack_point, u_dut.u_bufmgr.issue_valid,
                   u_dut.u_bufmgr.issue_op, u_dut.u_bufmgr.issue_stream);
        if (u_dut.ack_valid && u_dut.ack_ready)
          $display("TRACE ack %0d taken stream %0d point %0d", cycle, u_dut.ack.stream,
                   u_dut.ack.ack_point);
      end
    end
  end

  // ========================================================================
  // ACK release bound
  // ========================================================================

  // The slots of every report that moves its stream's ACK point must be
  // released within 70 + 16 m + 4 w + 12 x + 40 b cycles of its last beat at
  // the pins, for m reports, w walk words, x other scheduler operations and
  // b ACK points of other streams that the buffer manager takes first. The
  // terms are counted at the handshakes of the scheduler and the buffer
  // manager, because their order is the design's choice, so the check tests
  // the bound and not the counts.
  typedef struct {
    longint unsigned reports;
    longint unsigned walks;
    longint unsigned others;
    longint unsigned acks;
  } ack_terms_t;

  typedef struct {
    longint unsigned last_beat;
    int unsigned     stream;
    int unsigned     point;
    ack_terms_t      start;
  } ack_report_t;

  ack_terms_t      ack_terms;
  ack_terms_t      ack_terms_history[4];
  longint unsigned ack_last_beat    [2] [$];
  ack_report_t     ack_fifo         [$];
  ack_report_t     ack_open         [$];
  ack_report_t     ack_taken;
  bit              ack_taken_valid;
  int unsigned     ack_checked;
  longint unsigned ack_worst;
  bit              ack_trace;

  initial begin
    ack_terms       = '{default: 0};
    ack_taken_valid = 1'b0;
    ack_checked     = 0;
    ack_worst       = 0;
    ack_trace       = $test$plusargs("ACK_TRACE");
    forever begin
      @(posedge clk);

      // An operation that runs at the last beat counts as a report
      ack_terms_history[cycle[1:0]] = ack_terms;
      if (u_dut.u_retx.u_window.state_q != 0) ack_terms_history[cycle[1:0]].reports--;
      if (!u_dut.rst_sync_n) begin
        ack_last_beat[0].delete();
        ack_last_beat[1].delete();
        ack_fifo.delete();
        ack_open.delete();
        ack_taken_valid = 1'b0;
        continue;
      end

      // Terms of this cycle
      if (u_dut.report_fifo_valid && u_dut.report_fifo_ready) ack_terms.reports++;
      if (u_dut.u_retx.u_window.state_q == 4) ack_terms.walks++;
      if (u_dut.u_retx.u_window.select_take) ack_terms.others++;
      if (u_dut.u_retx.u_window.answer_take) ack_terms.others++;
      if (u_dut.u_retx.u_window.close_take) ack_terms.others++;
      if (u_dut.u_retx.u_window.seqset_take) ack_terms.others++;
      for (int port = 0; port < 2; port++) if (u_dut.u_retx.stamp_valid[port]) ack_terms.others++;
      if (u_dut.ack_valid && u_dut.ack_ready) ack_terms.acks++;

      // A report pulse follows its last beat at the pins by three cycles
      for (int port = 0; port < 2; port++) begin
        if (s_report_tvalid[port] && s_report_tready[port] && s_report_tlast[port])
          ack_last_beat[port].push_back(cycle);
        if (u_dut.report_valid[port]) begin
          ack_report_t entry;
          while (ack_last_beat[port].size() > 0 && ack_last_beat[port][0] + 3 < cycle)
            void'(ack_last_beat[port].pop_front());
          if (ack_last_beat[port].size() == 0 || ack_last_beat[port][0] + 3 != cycle) begin
            tb_defer($sformatf(
                     "report pulse of port %0d at cycle %0d is not three cycles after a last beat",
                     port, cycle));
            continue;
          end
          entry.last_beat = ack_last_beat[port].pop_front();
          entry.stream    = int'(u_dut.report[port].stream);
          entry.point     = u_dut.report[port].ack_point;
          entry.start     = ack_terms_history[2'(cycle-3)];
          ack_fifo.push_back(entry);
        end
      end

      // The ACK point moves in the step after the take
      if (ack_taken_valid && u_dut.u_retx.u_window.upd_ack) ack_open.push_back(ack_taken);
      ack_taken_valid = 1'b0;
      if (u_dut.report_fifo_valid && u_dut.report_fifo_ready) begin
        while (ack_fifo.size() > 0 &&
               ((ack_fifo[0].stream != int'(u_dut.report_fifo.stream)) ||
                (ack_fifo[0].point != u_dut.report_fifo.ack_point)))
          void'(ack_fifo.pop_front());
        if (ack_fifo.size() > 0) begin
          ack_taken       = ack_fifo.pop_front();
          ack_taken_valid = 1'b1;
        end
      end

      // NEXT_SEQ sets the ACK point anew
      if (u_dut.u_retx.u_window.seqset_valid_i) begin
        for (int index = ack_open.size() - 1; index >= 0; index--)
          if (ack_open[index].stream == int'(u_dut.u_retx.u_window.seqset_stream_i))
            ack_open.delete(index);
      end

      // Release in the write stage, four cycles after the issue
      if (u_dut.ack_valid && u_dut.ack_ready) begin
        for (int index = ack_open.size() - 1; index >= 0; index--) begin
          ack_report_t entry;
          longint unsigned release_time;
          longint unsigned bound;
          entry = ack_open[index];
          if (entry.stream != int'(u_dut.ack.stream)) continue;
          if (u_dut.ack.ack_point - entry.point >= 32'h8000_0000) continue;
          release_time = cycle + 4 - entry.last_beat;
          bound = 70 + 16 * (ack_terms.reports - entry.start.reports - 1) +
              4 * (ack_terms.walks - entry.start.walks) +
              12 * (ack_terms.others - entry.start.others) +
              40 * (ack_terms.acks - entry.start.acks - 1);
          ack_checked++;
          if (release_time > ack_worst) ack_worst = release_time;
          if (ack_trace)
            $display("TRACE ack %0d release stream %0d point %0d after %0d bound %0d", cycle,
                     entry.stream, entry.point, release_time, bound);
          if (release_time > bound)
            tb_defer($sformatf(
                     "stream %0d ACK point %0d released %0d cycles after its report, bound %0d",
                     entry.stream, entry.point, release_time, bound));
          ack_open.delete(index);
        end
      end
    end
  end

  final begin
    if (ack_checked != 0)
      $display("NOTE %s: %0d ACK releases checked against their bound, longest %0d cycles",
               current_test, ack_checked, ack_worst);
  end

  // +RETX_TRACE prints the steps of every retransmission and probe at the
  // retransmit scheduler's ports, and why a stream with a pending packet
  // waits for its check.
  string retx_wait_reason[int];

  initial begin
    if ($test$plusargs("RETX_TRACE")) begin
      forever begin
        @(posedge clk);
        if (engine_req_n) retx_trace_step();
      end
    end
  end

  task automatic retx_trace_step();
    begin
      if (u_dut.u_retx.report_valid_i && u_dut.u_retx.report_ready_o)
        $display("TRACE retx %0d report stream %0d base %0d ack %0d", cycle,
                 u_dut.u_retx.report_i.stream, u_dut.u_retx.report_i.base,
                 u_dut.u_retx.report_i.ack_point);
      if (u_dut.u_retx.retx_req_valid_o && u_dut.u_retx.retx_req_ready_i)
        $display("TRACE retx %0d check stream %0d seq %0d kind %0d port %0d", cycle,
                 u_dut.u_retx.retx_req_o.stream, u_dut.u_retx.retx_req_o.seq,
                 u_dut.u_retx.retx_req_o.kind, u_dut.u_retx.retx_req_o.port);
      if (u_dut.u_retx.retx_rsp_valid_i)
        $display("TRACE retx %0d answer stream %0d seq %0d status %0d", cycle,
                 u_dut.u_retx.retx_rsp_i.frame.stream, u_dut.u_retx.retx_rsp_i.frame.seq,
                 u_dut.u_retx.retx_rsp_i.status);
      for (int port = 0; port < 2; port++) begin
        if (u_dut.u_retx.depart_valid_i[port])
          $display("TRACE retx %0d depart port %0d stream %0d seq %0d kind %0d", cycle, port,
                   u_dut.u_retx.depart_i[port].stream, u_dut.u_retx.depart_i[port].seq,
                   u_dut.u_retx.depart_i[port].kind);
      end
      for (int stream = 0; stream < 8; stream++) begin
        string reason;
        int    path;
        int    port;
        path = int'(u_dut.u_retx.path_a_q[stream]);
        port = int'(u_dut.u_retx.path_port_i[path]);
        reason = "";
        if (u_dut.u_retx.pending[stream] && !u_dut.u_retx.stream_busy_q[stream]) begin
          if (u_dut.u_retx.waiting[stream]) reason = "event";
          else if (u_dut.u_retx.record_full[stream]) reason = "records";
          else if (u_dut.u_retx.flight_q[port].busy)
            reason = $sformatf("port %0d holds stream %0d seq %0d", port,
                               u_dut.u_retx.flight_q[port].stream,
                               u_dut.u_retx.flight_q[port].seq);
          else if (u_dut.u_retx.path_tokens_i[path] < u_dut.u_retx.candidate_frame_q ||
                   u_dut.u_retx.retx_tokens_i[path] < u_dut.u_retx.candidate_frame_q)
            reason = $sformatf("budget path %0d tokens %0d share %0d", path,
                               u_dut.u_retx.path_tokens_i[path],
                               u_dut.u_retx.retx_tokens_i[path]);
          else reason = "selection";
        end
        if (!retx_wait_reason.exists(stream)) retx_wait_reason[stream] = "";
        if (reason != retx_wait_reason[stream]) begin
          if (!(reason.len() > 0 && reason.substr(0, 5) == "budget" &&
                retx_wait_reason[stream].len() > 0 &&
                retx_wait_reason[stream].substr(0, 5) == "budget"))
            $display("TRACE retx %0d wait stream %0d: %s", cycle, stream,
                     reason.len() > 0 ? reason : "none");
          retx_wait_reason[stream] = reason;
        end
      end
    end
  endtask

  // ========================================================================
  // Test selection
  // ========================================================================

  initial begin
    string name;
    longint unsigned limit;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("PCAP_DIR=%s", pcap_dir)) pcap_dir = ".";
    watchdog_limit = 400_000;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    u_apb.trace = $test$plusargs("APB_TRACE");
    if (!$value$plusargs("TEST=%s", name)) begin
      current_test = "none";
      tb_fail("no +TEST=<name> given");
    end
    current_test = name;
    dispatch_go = 1'b1;

    // Every test runs in its own process, so that the generated C++ stays in
    // functions that the compiler can build in bounded memory.
    #1;
    wait (test_claimed || suites_declined == NumSuites);
    if (!test_claimed) tb_fail("unknown test");
  end


endmodule
