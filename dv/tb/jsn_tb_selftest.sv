// ==========================================================================
// jsn_tb_selftest.sv : self-test of the memory model and MAC sink
// ==========================================================================

module jsn_tb_selftest;
  import jsn_tlm_pkg::*;

  localparam realtime DriveDelay = 0.1;
  localparam int NumReads = 12;

  logic         clk;
  logic         rst_n;
  logic [ 63:0] cycle;
  logic [ 63:0] tod_ns;

  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [ 31:0] tkeep;
  logic         tlast;
  logic         tuser;

  // ========================================================================
  // Clock and models
  // ========================================================================

  initial begin
    clk = 1'b0;
    forever begin
      #7.812 clk = 1'b1;
      #7.813 clk = 1'b0;
    end
  end

  initial begin
    cycle  = '0;
    tod_ns = 64'h0000_0001_0000_0000;
    forever begin
      @(posedge clk);
      cycle  <= cycle + 1;
      tod_ns <= tod_ns + 16;
    end
  end

  jsn_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n       (rst_n),
      .engine_rst_n(rst_n),
      .cycle  (cycle),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd6),
      .awburst(2'b01),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd6),
      .arburst(2'b01),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  jsn_tb_mac_sink #(
      .Port(1)
  ) u_sink (
      .clk   (clk),
      .rst_n       (rst_n),
      .engine_rst_n(rst_n),
      .tod_ns(tod_ns),
      .cycle (cycle),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser)
  );

  jsn_tb_axi_checker u_axi_check (
      .clk       (clk),
      .por_n     (rst_n),
      .cycle     (cycle),
      .awid      (awid),
      .awaddr    (awaddr),
      .awlen     (awlen),
      .awsize    (3'd6),
      .awburst   (2'b01),
      .awcache   (4'b0011),
      .awprot    (3'd0),
      .awvalid   (awvalid),
      .awready   (awready),
      .wdata     (wdata),
      .wstrb     (wstrb),
      .wlast     (wlast),
      .wvalid    (wvalid),
      .wready    (wready),
      .bid       (bid),
      .bresp     (bresp),
      .bvalid    (bvalid),
      .bready    (bready),
      .arid      (arid),
      .araddr    (araddr),
      .arlen     (arlen),
      .arsize    (3'd6),
      .arburst   (2'b01),
      .arcache   (4'b0011),
      .arprot    (3'd0),
      .arvalid   (arvalid),
      .arready   (arready),
      .rid       (rid),
      .rdata     (rdata),
      .rresp     (rresp),
      .rlast     (rlast),
      .rvalid    (rvalid),
      .rready    (rready),
      .b_injected(u_mem.b_injected),
      .r_injected(u_mem.r_injected)
  );

  jsn_tb_axis_checker #(
      .Name     ("sink"),
      .DataBytes(EgressBytes),
      .Master   (1'b1)
  ) u_sink_check (
      .clk   (clk),
      .por_n (rst_n),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser),
      .tdest (1'b0)
  );

  // ========================================================================
  // AXI master tasks
  // ========================================================================

  function automatic logic [511:0] pattern(int unsigned addr);
    logic [511:0] beat;
    for (int i = 0; i < 16; i++) beat[32*i+:32] = addr ^ (32'h9E37_79B9 * (i + 1));
    return beat;
  endfunction

  task automatic write_burst(input int unsigned addr, input int beats, output logic [1:0] resp);
    #(DriveDelay);
    awvalid = 1'b1;
    awaddr  = 40'(addr);
    awlen   = 8'(beats - 1);
    awid    = '0;
    do begin
      @(posedge clk);
    end while (!awready);
    #(DriveDelay);
    awvalid = 1'b0;
    for (int b = 0; b < beats; b++) begin
      wvalid = 1'b1;
      wdata  = pattern(addr + 64 * b);
      wstrb  = '1;
      wlast  = (b == beats - 1);
      do begin
        @(posedge clk);
      end while (!wready);
      #(DriveDelay);
    end
    wvalid = 1'b0;
    bready = 1'b1;
    do begin
      @(posedge clk);
    end while (!bvalid);
    resp = bresp;
    if (bid != 0) tb_fail($sformatf("BID %0d for a write on ID 0", bid));
    #(DriveDelay);
    bready = 1'b0;
  endtask

  // ========================================================================
  // Egress frame driver
  // ========================================================================

  task automatic send_frame(input byte_queue_t bytes, input bit abort);
    int beats;
    beats = (bytes.size() + EgressBytes - 1) / EgressBytes;
    for (int b = 0; b < beats; b++) begin
      int count;
      count = bytes.size() - b * EgressBytes;
      if (count > EgressBytes) count = EgressBytes;
      #(DriveDelay);
      tvalid = 1'b1;
      tdata  = '0;
      tkeep  = '0;
      for (int i = 0; i < count; i++) begin
        tdata[8*i+:8] = bytes[b*EgressBytes+i];
        tkeep[i]      = 1'b1;
      end
      tlast = (b == beats - 1);
      tuser = abort && tlast;
      do begin
        @(posedge clk);
      end while (!tready);
    end
    #(DriveDelay);
    tvalid = 1'b0;
  endtask

  // ========================================================================
  // Receiver model and report builder
  // ========================================================================

  function automatic rx_frame_t rx_frame(int unsigned seq, frame_kind_e kind,
                                         int unsigned release_point, int unsigned path_seq);
    rx_frame_t frame;
    frame.port                  = 0;
    frame.kind                  = kind;
    frame.cycle                 = 0;
    frame.header                = '{default: 0};
    frame.header.frame_type     = TypeData;
    frame.header.session        = 32'h5A;
    frame.header.stream         = 3;
    frame.header.path           = 1;
    frame.header.seq            = seq;
    frame.header.release_point  = release_point;
    frame.header.path_seq       = path_seq;
    frame.header.departure_time = 64'(1000 + seq);
    return frame;
  endfunction

  function automatic void check_receiver();
    tlm_receiver receiver;
    report_t     reports[$];
    byte_queue_t bytes;
    int unsigned path_seq;

    // 0 to 9 with 3 and 7 lost: ACK 3, bits 0 and 4, loss 2 of 10 on path 1
    receiver = new(8, 4);
    path_seq = 0;
    for (int unsigned n = 0; n < 10; n++) begin
      if (n != 3 && n != 7) void'(receiver.receive(rx_frame(n, FrameData, 0, path_seq)));
      path_seq++;
    end
    receiver.make_reports(3, reports);
    if (reports.size() != 1 || reports[0].ack != 3 || reports[0].base != 3 ||
        reports[0].map[15:0] != 16'h0011 || reports[0].echo != 1009 ||
        reports[0].loss_fraction != 13107)
      tb_fail($sformatf("receiver: ack %0d map %h loss %0d", reports[0].ack, reports[0].map[15:0],
                        reports[0].loss_fraction));

    // a probe at 12 shows that 10 and 11 exist, a release point of 5 passes 3
    void'(receiver.receive(rx_frame(12, FrameProbe, 5, path_seq)));
    reports.delete();
    receiver.make_reports(3, reports);
    if (reports[0].ack != 7 || reports[0].map[15:0] != 16'h0019 ||
        receiver.streams[3].released_seq.size() != 1 || receiver.streams[3].released_seq[0] != 3)
      tb_fail($sformatf("receiver after a probe: ack %0d map %h", reports[0].ack,
                        reports[0].map[15:0]));

    // 600 missing across the 32-bit wrap need three maps
    receiver = new(8, 4);
    void'(receiver.receive(rx_frame(32'hFFFF_FF00, FrameData, 32'hFFFF_FF00, 0)));
    void'(receiver.receive(rx_frame(32'hFFFF_FF00 + 601, FrameData, 32'hFFFF_FF00, 1)));
    reports.delete();
    receiver.make_reports(3, reports);
    if (reports.size() != 3 || reports[0].ack != 32'hFFFF_FF01 || reports[2].base != 32'h0000_0101 ||
        reports[2].map[87:0] != '1 || reports[2].map[88] != 1'b0 || reports[1].map != '1)
      tb_fail($sformatf("receiver across the wrap: %0d reports", reports.size()));
    void'(receiver.receive(rx_frame(32'hFFFF_FF00 + 2, FrameData, 32'hFFFF_FF00, 2)));
    void'(receiver.receive(rx_frame(32'hFFFF_FF00 + 2, FrameRetx, 32'hFFFF_FF00, 3)));
    if (receiver.errors.size() != 1) tb_fail("receiver missed a duplicate");

    // report frames: IPv4 header checksum and UDP checksum verify to 0xFFFF
    for (int layout = 0; layout < 4; layout++) begin
      int          ip;
      int unsigned sum;
      report_frame(layout[1], layout[0], 32'h4A53, reports[0], bytes);
      ip = layout[0] ? 18 : 14;
      if (bytes.size() != ip + (layout[1] ? 40 : 20) + 8 + ReportBytes)
        tb_fail($sformatf("report layout %0d: %0d bytes", layout, bytes.size()));
      if (!layout[1] && csum_bytes(bytes, ip, 20, 0) != 32'hFFFF)
        tb_fail("report IPv4 header checksum");
      if (layout[1]) begin
        sum = csum_bytes(bytes, ip + 8, 32, 0);
        sum = csum_add(sum, 8 + ReportBytes);
        sum = csum_add(sum, 17);
      end else begin
        sum = csum_bytes(bytes, ip + 12, 8, 0);
        sum = csum_add(sum, 17);
        sum = csum_add(sum, 8 + ReportBytes);
      end
      sum = csum_bytes(bytes, ip + (layout[1] ? 40 : 20), 8 + ReportBytes, sum);
      if (sum != 32'hFFFF) tb_fail($sformatf("report layout %0d UDP checksum", layout));
      if (get_bytes(bytes, bytes.size() - 64 + 4, 4) != 64'(reports[0].ack))
        tb_fail("report ACK point field");
    end
  endfunction

  // ========================================================================
  // Reed-Solomon encoder and erasure decoder
  // ========================================================================

  // One column per message. The expected parity symbols are those of
  // reedsolo 1.7 (rs_encode_msg, prim 0x11d, fcr 0) for the same messages.
  typedef struct {
    int           k;
    int           r;
    byte unsigned message[$];
    byte unsigned parity[$];
  } vector_t;

  function automatic void check_rs_vectors();
    vector_t      vectors[$];
    byte unsigned gen    [$];
    byte unsigned long_message[$];
    for (int i = 0; i < 32; i++) long_message.push_back(8'((7 * i + 3) & 255));
    vectors.push_back('{5, 4, '{1, 2, 3, 4, 5}, '{8'h49, 8'h7A, 8'h63, 8'h51}});
    vectors.push_back('{4, 2, '{8'h80, 8'h00, 8'hFF, 8'h1D}, '{8'hDB, 8'hB9}});
    vectors.push_back('{32, 4, long_message, '{8'h28, 8'hA2, 8'h2C, 8'hA6}});
    vectors.push_back('{3, 1, '{9}, '{8'h09}});
    vectors.push_back('{6, 3, '{8'h11, 8'h22, 8'h33}, '{8'hCD, 8'h7E, 8'hB3}});

    rs_generator(4, gen);
    if (gen != '{8'h01, 8'h0F, 8'h36, 8'h78, 8'h40}) tb_fail("generator polynomial of r = 4");
    foreach (vectors[v]) begin
      parity_block blocks[$];
      parity_block rows  [$];
      foreach (vectors[v].message[i]) begin
        parity_block block;
        block = new();
        block.bytes.push_back(vectors[v].message[i]);
        blocks.push_back(block);
      end
      rs_encode_columns(vectors[v].k, vectors[v].r, 1, blocks, rows);
      foreach (vectors[v].parity[p])
        if (rows[p].bytes[0] != vectors[v].parity[p])
          tb_fail($sformatf("parity symbol %0d of vector %0d: %02h, reedsolo gives %02h", p, v,
                            rows[p].bytes[0], vectors[v].parity[p]));
    end
  endfunction

  function automatic rx_frame_t group_frame(frame_kind_e kind, int unsigned seq, int unsigned index,
                                            int k, int r, int sent, const ref byte_queue_t payload,
                                            input longint unsigned sample_time);
    rx_frame_t frame;
    frame                    = rx_frame(seq, kind, 0, 0);
    frame.header.frame_type  = kind == FrameParity ? TypeParity : TypeData;
    frame.header.group       = 9;
    frame.header.index       = index;
    frame.header.k           = k;
    frame.header.r           = r;
    frame.header.sent        = kind == FrameParity ? sent : 0;
    frame.header.length      = payload.size();
    frame.header.sample_time = sample_time;
    frame.header.flags       = (kind == FrameData && int'(index) == k - 1) ||
        (kind == FrameParity && int'(index) == k + r - 1) ? FlagLastOfGroup : 0;
    frame.payload            = payload;
    return frame;
  endfunction

  // Encodes a group with the model, loses members and parity rows, and
  // checks the members the receiver rebuilds
  function automatic void check_rs_erasures(int k, int r, int sent, int lost_members[$],
                                            int lost_parity[$]);
    tlm_receiver receiver;
    tlm_group    group;
    int          lengths[$];
    int unsigned longest;
    group   = new();
    group.k = k;
    group.r = r;
    longest = 0;
    for (int i = 0; i < sent; i++) begin
      tlm_packet packet;
      packet = new(3, 64'h5_0000_1000 + 64'(977 * i), 1024);
      packet.seq = 32'h100 + 32'(i);
      for (int j = 0; j < 40 + 97 * i % 200; j++) packet.payload.push_back(8'($urandom));
      group.members.push_back(packet);
      group.member_flags.push_back(i == k - 1 ? FlagLastOfGroup : 0);
      if (packet.length() > longest) longest = packet.length();
    end
    group.encode();

    receiver = new(8, 4);
    for (int i = 0; i < sent; i++) begin
      if (i inside {lost_members}) continue;
      void'(receiver.receive(group_frame(FrameData, group.members[i].seq, i, k, r, sent,
                                         group.members[i].payload,
                                         group.members[i].sample_time)));
    end
    for (int p = 0; p < r; p++) begin
      if (p inside {lost_parity}) continue;
      if (group.rows[p].bytes.size() != MetadataBytes + longest) tb_fail("parity row length");
      void'(receiver.receive(group_frame(FrameParity, group.members[0].seq, k + p, k, r, sent,
                                         group.rows[p].bytes, 0)));
    end
    if (receiver.recovered.size() != lost_members.size() || receiver.errors.size() != 0)
      tb_fail($sformatf("k %0d r %0d: %0d members rebuilt of %0d lost", k, r,
                        receiver.recovered.size(), lost_members.size()));
    foreach (receiver.recovered[m]) begin
      tlm_packet packet;
      packet = group.members[receiver.recovered[m].index];
      if (receiver.recovered[m].seq != packet.seq ||
          receiver.recovered[m].sample_time != packet.sample_time ||
          receiver.recovered[m].payload != packet.payload)
        tb_fail($sformatf("k %0d r %0d: member %0d rebuilt wrong", k, r,
                          receiver.recovered[m].index));
    end
  endfunction

  // ========================================================================
  // Checks
  // ========================================================================

  initial begin
    logic        [1:0] resp;
    int                order [$];
    int                file;
    int                value;
    byte_queue_t       frame;

    current_test = "bfm_selftest";
    rst_n = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    tvalid = 1'b0;
    tlast = 1'b0;
    tuser = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(DriveDelay);
    rst_n = 1'b1;
    @(posedge clk);

    // writes, one of them refused
    u_mem.aw_ready_percent = 60;
    u_mem.w_ready_percent  = 60;
    u_mem.write_error_addr.push_back(64'h8000 + 64 * 3);
    for (int n = 0; n < NumReads; n++) begin
      write_burst(32'h1000 + 32'h400 * n, 4, resp);
      if (resp != RespOkay) tb_fail($sformatf("write burst %0d answered %0d", n, resp));
    end
    write_burst(32'h8000, 8, resp);
    if (resp != RespSlvErr) tb_fail("injected write error not answered with SLVERR");
    if (u_mem.write_log.size() != NumReads * 4 + 8)
      tb_fail("write log holds the wrong number of beats");
    if (u_mem.last_activity == 0) tb_fail("memory model saw no activity");

    // reads on distinct IDs come back whole, in another order
    u_mem.read_latency     = 20;
    u_mem.reorder          = 1'b1;
    u_mem.ar_ready_percent = 100;
    u_mem.r_valid_percent  = 80;
    fork
      for (int n = 0; n < NumReads; n++) begin
        #(DriveDelay);
        arvalid = 1'b1;
        arid    = 4'(n);
        araddr  = 40'(32'h1000 + 32'h400 * n);
        arlen   = 8'd3;
        do begin
          @(posedge clk);
        end while (!arready);
        #(DriveDelay);
        arvalid = 1'b0;
      end
      begin
        int beats[16];
        foreach (beats[i]) beats[i] = 0;
        rready = 1'b1;
        for (int received = 0; received < NumReads * 4;) begin
          @(posedge clk);
          if (rvalid && rready) begin
            if (rdata !== pattern(32'h1000 + 32'h400 * rid + 64 * beats[rid]))
              tb_fail($sformatf("read data of ID %0d beat %0d", rid, beats[rid]));
            if (rlast != (beats[rid] == 3)) tb_fail($sformatf("RLAST of ID %0d", rid));
            if (rresp != RespOkay) tb_fail($sformatf("RRESP %0d of ID %0d", rresp, rid));
            if (rlast) order.push_back(int'(rid));
            beats[rid]++;
            received++;
          end
        end
      end
    join
    if (order.size() != NumReads) tb_fail("a read burst did not end");
    begin
      bit in_order;
      in_order = 1'b1;
      foreach (order[i]) if (order[i] != i) in_order = 1'b0;
      if (in_order) tb_fail("reordering enabled, but every burst returned in order");
    end

    // stray responses ahead of a queued write response
    u_mem.write_latency = 50;
    fork
      write_burst(32'h3000, 2, resp);
    join_none
    while (u_mem.b_queue.size() == 0) @(posedge clk);
    u_mem.inject_stray(1, 2);
    wait fork;
    #(DriveDelay);
    bready = 1'b1;
    rready = 1'b1;
    repeat (80) @(posedge clk);
    #(DriveDelay);
    bready = 1'b0;
    rready = 1'b0;
    if (u_mem.b_queue.size() != 0) tb_fail("write response left behind a stray response");
    if (u_mem.stray_b_sent != 1 || u_mem.stray_r_sent != 2)
      tb_fail($sformatf(
              "stray responses %0d B and %0d R, expected 1 and 2",
              u_mem.stray_b_sent,
              u_mem.stray_r_sent
              ));

    // sink: frames, an abort and a chosen drop, then the pcap file read back
    u_sink.ready_mode    = ReadyRandom;
    u_sink.ready_percent = 50;
    u_sink.drop_mode     = DropSequence;
    u_sink.seq_offset    = 4;
    u_sink.drop_seqs.push_back(32'h1419_1E23);
    if (!u_sink.pcap_open("bfm_selftest.pcap")) tb_fail("cannot open the pcap file");
    for (int f = 0; f < 3; f++) begin
      frame.delete();
      for (int i = 0; i < 60 + 37 * f; i++) frame.push_back(8'(i * (f + 3)));
      send_frame(frame, f == 1);
    end
    repeat (4) @(posedge clk);
    u_sink.pcap_close();
    if (u_sink.frames.size() != 3 || u_sink.aborted_count != 1 || !u_sink.frames[1].aborted)
      tb_fail("sink captured the wrong frames");
    if (u_sink.dropped_count != 1 || !u_sink.frames[2].dropped)
      tb_fail("chosen sequence number not dropped");

    file = $fopen("bfm_selftest.pcap", "rb");
    if (file == 0) tb_fail("cannot read the pcap file back");
    for (int i = 0; i < 24; i++) void'($fgetc(file));
    foreach (u_sink.frames[f]) begin
      int length;
      if (u_sink.frames[f].aborted) continue;
      for (int i = 0; i < 8; i++) void'($fgetc(file));
      length = 0;
      for (int i = 0; i < 4; i++) length = length | ($fgetc(file) << (8 * i));
      for (int i = 0; i < 4; i++) void'($fgetc(file));
      if (length != u_sink.frames[f].bytes.size())
        tb_fail($sformatf("pcap record length %0d", length));
      foreach (u_sink.frames[f].bytes[i]) begin
        value = $fgetc(file);
        if (value != int'(u_sink.frames[f].bytes[i])) tb_fail("pcap record bytes");
      end
    end
    if ($fgetc(file) != -1) tb_fail("pcap file longer than its records");
    $fclose(file);

    check_receiver();
    check_rs_vectors();
    check_rs_erasures(5, 4, 5, '{0, 1, 2, 3}, '{});
    check_rs_erasures(5, 4, 5, '{1, 4}, '{0, 2});
    check_rs_erasures(8, 2, 3, '{2}, '{1});
    check_rs_erasures(32, 4, 32, '{0, 15, 30, 31}, '{});
    if (u_mem.guard_errors != 0) tb_fail(u_mem.guard_first_error);
    tb_verdict("PASS");
  end

  initial begin
    #1ms;
    tb_fail("watchdog expired");
  end

endmodule
