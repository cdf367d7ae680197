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
  // rst_n resets the DUT asynchronously and is sampled by the bus models
  /* verilator lint_off SYNCASYNCNET */
  logic                   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic            [63:0] cycle;
  logic            [63:0] tod_ns;
  longint unsigned        tod_base;
  longint unsigned        tod_ps;
  int unsigned            cycles_since_release;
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

  // rst_n falls just after time 0, so asynchronous resets see an edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    cycle                = '0;
    tod_base             = 64'h0000_0005_0000_0000;
    tod_ps               = 0;
    tod_ns               = tod_base;
    cycles_since_release = 0;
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

  // Report ingress is idle except for single beats offered by a test
  initial begin
    s_report_tvalid = '0;
    s_report_tdata  = '0;
    s_report_tkeep  = '0;
    s_report_tlast  = '0;
    s_report_tuser  = '0;
  end

  jsn_top #(
`ifdef JSN_TB_FULL
      .Cfg(jsn_pkg::JsnCfgFull)
`else
      .Cfg(jsn_pkg::JsnCfgSmall)
`endif
  ) u_dut (
      .clk            (clk),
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
      .clk   (clk),
      .rst_n (rst_n),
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
      .clk    (clk),
      .rst_n  (rst_n),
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
      .rst_n  (rst_n),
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
        .clk   (clk),
        .rst_n (rst_n),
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

  aborted_t    aborted_frames[         $];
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

  // Ready outputs stay low in reset and for the two edges of the reset
  // synchronizer after rst_n rises.
  //
  // An asynchronous reset is modelled by its edge in Verilator, so a flop
  // whose reset net starts low from a random initial state is cleared only
  // at the first clock edge. pready, pslverr and irq are therefore not checked at
  // that one edge, where a chip's level-sensitive reset already holds them.
  initial begin
    bit first_edge;
    first_edge = 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n || cycles_since_release < 2) begin
        if (s_ingest_tready || m_axi_bready || m_axi_rready || s_report_tready != 0 ||
            m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_egress_tvalid != 0)
          tb_defer($sformatf(
                   "ready or valid output high %0d cycles after rst_n rose", cycles_since_release));
        if (!rst_n && !first_edge && (irq !== 1'b0 || pready !== 1'b1 || pslverr !== 1'b0))
          tb_defer($sformatf(
                   "in reset irq %b, pready %b, pslverr %b (expected 0, 1, 0)", irq, pready, pslverr
                   ));
      end
      if (!rst_n) cycles_since_release = 0;
      else if (cycles_since_release < 1000) cycles_since_release++;
      first_edge = 1'b0;
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle >= watchdog_limit) tb_fail($sformatf("watchdog expired at cycle %0d", cycle));
    end
  end

  // ========================================================================
  // Test helpers
  // ========================================================================

  // Asserts rst_n between edges and releases it after cycles. Returns after
  // the two synchronizer edges, at the start of the first cycle in which
  // every port may accept a transfer.
  task automatic reset_dut(input int cycles = 8);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    drain_monitors();
    model.reset();
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // Each pcap file gets an expected-content file beside it, one line per
  // frame (stream, sequence, payload length, payload CRC-32) and a last
  // line "end <frames>" once the test has passed.
  task automatic start_test(input string name);
    current_test = name;
    model        = new(NumStreams, NumPaths, NumContexts);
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
    error = model.check_all_written();
    if (error != "") tb_fail(error);
    if (u_mem.write_over_read != 0)
      tb_fail($sformatf(
              "%0d DRAM beats written while a read of them was in flight, first at 0x%0h",
              u_mem.write_over_read,
              u_mem.write_over_read_addr
              ));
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

  // Reads every counter before failing, so one report shows them all
  task automatic check_counters();
    string report;
    report = "";
    for (int i = 0; i < NumCounters; i++) begin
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
                              input int unsigned mode, input int session);
    reg_write(stream_reg(stream, StreamSegment), segment_units);
    reg_write(stream_reg(stream, StreamRingBaseLo), 32'(base));
    reg_write(stream_reg(stream, StreamRingBaseHi), 32'(base >> 32));
    reg_write(stream_reg(stream, StreamRingSlots), slots_log2);
    reg_write(stream_reg(stream, StreamRingStride), stride);
    reg_write(stream_reg(stream, StreamMode), mode);
    reg_write(stream_reg(stream, StreamCtrl), (session << 8) | CtrlCommit);
    reg_write(stream_reg(stream, StreamCtrl), (session << 8) | CtrlEnable);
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
          cycle - u_mem.last_activity > 64'(quiet))
        return;
    end
    tb_fail($sformatf("writes not complete after %0d cycles: %s", limit, error));
  endtask

  // ------------------------------------------------------------------------
  // DRAM image
  // ------------------------------------------------------------------------

  // The last packet allocated to each slot must be in memory
  task automatic check_dram_image();
    for (int s = 0; s < NumStreams; s++) begin
      tlm_packet packets[$];
      int        slots;
      packets = model.streams[s].packets;
      slots   = int'(model.streams[s].slot_count());
      for (int i = 0; i < packets.size(); i++) begin
        tlm_packet    packet;
        tlm_packet    successor;
        logic [511:0] beat;
        packet = packets[i];
        if (packet.blocked || packet.write_error) continue;
        if (i + slots < packets.size()) begin
          successor = packets[i+slots];
          if (!successor.blocked) continue;
        end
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
    aborts[0] = g_sink[0].u_sink.reset_aborts;
    aborts[1] = g_sink[1].u_sink.reset_aborts;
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
      input bit load_template = 1'b1, input int session = -1);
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
                 session < 0 ? 'hA0 + stream : session);
  endtask

  function automatic int unsigned frames_on(input int port);
    return port == 0 ? g_sink[0].u_sink.frame_count - g_sink[0].u_sink.reset_aborts :
                       g_sink[1].u_sink.frame_count - g_sink[1].u_sink.reset_aborts;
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
    int unsigned mode;
    int unsigned path_sequence;
    tlm_packet   packet;
    byte_queue_t expected;
    string       error;
    string       where;

    where = $sformatf("port %0d frame %0d (cycle %0d)", port, index, frame.first_cycle);
    app   = app_offset(frame.bytes);
    if (!frame.aborted) begin
      if (app < 0 || frame.bytes.size() < app + AppHeaderBytes)
        tb_fail($sformatf("%s: %0d bytes with no application header", where, frame.bytes.size()));
      stream = int'(frame.bytes[app+2]);
    end else begin
      if (frame.bytes.size() < 6)
        tb_fail($sformatf(
                "%s: aborted frame of %0d bytes names no stream", where, frame.bytes.size()));
      stream = int'(frame.bytes[5]);
    end
    if (stream >= NumStreams) tb_fail($sformatf("%s: stream %0d", where, stream));

    mode = mode_queue.exists(stream) ? mode_queue[stream][0] : model.streams[stream].mode_active;
    path = mode_path_a(mode);
    if (int'(model.path_regs[path][0] & 1) != port)
      tb_fail($sformatf("%s: stream %0d sent on the wrong port (path %0d)", where, stream, path));
    path_sequence = model.next_path_seq(path);

    if (frame.aborted) begin
      packet = model.grant(stream);
      if (packet == null) tb_fail($sformatf("%s: aborted frame with no packet to carry", where));
      aborted_frames.push_back('{stream: stream, seq: packet.seq});
      stream_frames[stream]++;
      return;
    end

    packet = model.grant_match(stream, get_bytes(frame.bytes, app + 20, 8), allow_skip, error);
    if (packet == null) tb_fail($sformatf("%s: %s", where, error));
    where = $sformatf("%s, stream %0d seq %0d", where, stream, packet.seq);
    model.data_frame(packet, mode, path_sequence, frame.departure_tod, expected);
    error = frame_diff(frame.bytes, expected, app);

    // one switch to the committed mode
    if (error != "" && mode_queue.exists(stream) && mode_queue[stream].size() > 1) begin
      string second;
      model.data_frame(packet, mode_queue[stream][1], path_sequence, frame.departure_tod, expected);
      second = frame_diff(frame.bytes, expected, app_offset(expected));
      if (second == "") begin
        void'(mode_queue[stream].pop_front());
        mode_switch[stream] = stream_frames[stream];
        error = "";
      end else begin
        error = $sformatf("%s in the old mode, %s in the new", error, second);
      end
    end
    if (error != "") tb_fail($sformatf("%s: %s", where, error));

    departures[stream].push_back('{start: frame.first_cycle, commit: packet.commit_cycle,
                                 committed: packet.committed, length: frame.bytes.size(),
                                 slot_addr: packet.slot_addr});
    stream_frames[stream]++;
    if (expect_file[port] != 0) begin
      $fdisplay(expect_file[port], "%0d %0d %0d %08h", stream, packet.seq, packet.length(),
                crc32_bytes(packet.payload, 0, packet.length()));
      expect_lines[port]++;
    end
  endtask

  // Checks the frames of a port captured since the last call
  task automatic check_new_frames(input int port, input bit allow_skip = 1'b0);
    egress_frame frames[$];
    frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
    for (int i = checked_frames[port]; i < frames.size(); i++)
      if (!frames[i].reset_abort) check_frame(port, i, frames[i], allow_skip);
    checked_frames[port] = frames.size();
  endtask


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
  // Returns the number of cycles it waited, or -1 when it was not taken.
  task automatic offer_report_beat(input int port, input int cycles, output int waited);
    bit accepted;
    #0.1;
    s_report_tvalid[port] = 1'b1;
    s_report_tdata[port]  = {8{32'hA5A5_0000 | 32'(port)}};
    s_report_tkeep[port]  = 32'h0000_FFFF;
    s_report_tlast[port]  = 1'b1;
    s_report_tuser[port]  = 1'b0;
    accepted              = 1'b0;
    waited                = -1;
    for (int c = 0; c < cycles && !accepted; c++) begin
      @(posedge clk);
      accepted = s_report_tready[port];
      if (accepted) waited = c;
    end
    #0.1;
    s_report_tvalid[port] = 1'b0;
    s_report_tlast[port]  = 1'b0;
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
      if (frames[i].aborted) continue;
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
`endif
  `include "tests/measure_pacing.svh"
  `include "tests/measure_throughput.svh"
  `include "tests/measure_throughput_64.svh"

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

    case (name)
`ifndef JSN_TB_FULL
      "ingest_basic":          test_ingest_basic();
      "ingest_multi":          test_ingest_multi();
      "ingest_disabled":       test_ingest_disabled();
      "ingest_protocol":       test_ingest_protocol();
      "write_error":           test_write_error();
      "overflow_drop_oldest":  test_overflow_drop_oldest();
      "overflow_backpressure": test_overflow_backpressure();
      "registers":             test_registers();
      "reset_mid_traffic":     test_reset_mid_traffic();
      "depart_basic":          test_depart_basic();
      "depart_read_error":     test_depart_read_error();
      "depart_reorder":        test_depart_reorder();
      "depart_modes":          test_depart_modes();
      "depart_backpressure":   test_depart_backpressure();
      "depart_overflow":       test_depart_overflow();
      "depart_write_error":    test_depart_write_error();
      "depart_mode_commit":    test_depart_mode_commit();
      "depart_reset":          test_depart_reset();
`endif
      "measure_pacing":        test_measure_pacing();
      "measure_throughput":    test_measure_throughput();
      "measure_throughput_64": test_measure_throughput_64();
      default:                 tb_fail("unknown test");
    endcase
    if (!test_done) tb_fail("test returned without a verdict");
  end

endmodule
