// ==========================================================================
// tb_report_rx.sv : unit testbench of the report parsers and report FIFO
// ==========================================================================

module tb_report_rx;
  import jsn_pkg::*;

  localparam jsn_cfg_t Cfg = JsnCfgSmall;
  localparam int NumPorts = Cfg.num_ports;
  localparam int NumStreams = Cfg.num_streams;
  localparam int FifoDepth = Cfg.report_fifo_depth;
  localparam int LaneCount = EgressKeepW;
  localparam int SwqBeats = Cfg.swq_bytes / LaneCount;
  localparam int SwqWords = 1024;
  localparam int ReportPortReset = 'h4A53;
  localparam int MinFrameBytes = 60;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int DrainLimit = 2000;

  // Layout index, {IPv6, 802.1Q}
  localparam int NumLayouts = 4;

  // ========================================================================
  // Frame and report records
  // ========================================================================

  class frame_c;
    byte unsigned data [$];
    bit           user;
  endclass

  // A report frame and the one defect it may carry
  class spec_c;
    int         layout;
    int         stream;
    int         session;
    int         path;
    bit [ 31:0] ack;
    bit [ 31:0] base;
    bit [ 31:0] echo;
    bit [ 15:0] loss;
    bit [255:0] map;
    int         report_type;
    int         dst_port;
    int         ether_type;
    int         protocol;
    int         ihl;
    int         udp_length_delta;
    int         ip_length_delta;
    int         report_delta;
    int         extra_bytes;
    int         cut_bytes;
    bit         bad_ip_csum;
    bit         bad_udp_csum;
    bit         zero_udp_csum;
    bit         more_fragments;
    bit         dont_fragment;
    int         fragment_offset;

    function new(int layout_value, int stream_value, int session_value, int port_value);
      layout = layout_value;
      stream = stream_value;
      session = session_value;
      path = int'($urandom % 256);
      ack = $urandom;
      base = $urandom;
      echo = $urandom;
      loss = 16'($urandom);
      for (int i = 0; i < 8; i++) map[32*i+:32] = $urandom;
      report_type = 'h30;
      dst_port = port_value;
      ether_type = -1;
      protocol = 17;
      ihl = 5;
      udp_length_delta = 0;
      ip_length_delta = 0;
      report_delta = 0;
      extra_bytes = 0;
      cut_bytes = 0;
      bad_ip_csum = 0;
      bad_udp_csum = 0;
      zero_udp_csum = 0;
      more_fragments = 0;
      dont_fragment = 0;
      fragment_offset = 0;
    endfunction
  endclass

  // ========================================================================
  // DUT
  // ========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           cfg_wr_valid;
  cfg_write_t                     cfg_wr;
  logic         [   NumPorts-1:0] s_tvalid;
  logic         [   NumPorts-1:0] s_tready;
  logic         [EgressDataW-1:0] s_tdata        [NumPorts];
  logic         [EgressKeepW-1:0] s_tkeep        [NumPorts];
  logic         [   NumPorts-1:0] s_tlast;
  logic         [   NumPorts-1:0] s_tuser;
  logic         [   NumPorts-1:0] report_valid;
  report_t                        report         [NumPorts];
  swq_status_t                    swq_status     [NumPorts];
  logic         [   NumPorts-1:0] swq_read;
  logic         [            9:0] swq_word       [NumPorts];
  logic         [   NumPorts-1:0] swq_data_valid;
  logic         [           31:0] swq_data       [NumPorts];
  logic         [   NumPorts-1:0] swq_pop;
  count_pulse_t                   counts         [NumPorts];
  logic                           fifo_valid;
  logic                           fifo_ready;
  report_t                        fifo_out;
  count_pulse_t                   fifo_count;
  logic         [   NumPorts-1:0] parser_active;
  logic         [   NumPorts-1:0] parser_clk;
  logic                           fifo_active;
  logic                           fifo_clk;

  // Every unit runs on its own gated clock, opened by its activity only.
  // TB_UNGATED keeps the gates open for comparison runs. The gates are also
  // held open while rst_n is low, because Verilator 5.052 evaluates a
  // disable iff only at clock edges, so an assertion attempt that a reset
  // should end would otherwise fail at the first edge after the reset.
`ifdef TB_UNGATED
  localparam bit KeepClocks = 1'b1;
`else
  localparam bit KeepClocks = 1'b0;
`endif

  for (genvar port = 0; port < NumPorts; port++) begin : g_gate
    jsn_clock_gate u_gate (
        .clk_i    (clk),
        .en_i     (parser_active[port]),
        .test_en_i(KeepClocks || !rst_n),
        .clk_o    (parser_clk[port])
    );
  end

  jsn_clock_gate u_fifo_gate (
      .clk_i    (clk),
      .en_i     (fifo_active),
      .test_en_i(KeepClocks || !rst_n),
      .clk_o    (fifo_clk)
  );

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    jsn_report_rx #(
        .Cfg      (Cfg),
        .PortIndex(port)
    ) u_dut (
        .clk             (parser_clk[port]),
        .rst_n           (rst_n),
        .cfg_wr_valid_i  (cfg_wr_valid),
        .cfg_wr_i        (cfg_wr),
        .s_tvalid_i      (s_tvalid[port]),
        .s_tready_o      (s_tready[port]),
        .s_tdata_i       (s_tdata[port]),
        .s_tkeep_i       (s_tkeep[port]),
        .s_tlast_i       (s_tlast[port]),
        .s_tuser_i       (s_tuser[port]),
        .report_valid_o  (report_valid[port]),
        .report_o        (report[port]),
        .swq_status_o    (swq_status[port]),
        .swq_read_i      (swq_read[port]),
        .swq_word_i      (swq_word[port]),
        .swq_data_valid_o(swq_data_valid[port]),
        .swq_data_o      (swq_data[port]),
        .swq_pop_i       (swq_pop[port]),
        .count_o         (counts[port]),
        .active_o        (parser_active[port])
    );
  end

  jsn_report_fifo #(
      .Cfg(Cfg)
  ) u_fifo (
      .clk        (fifo_clk),
      .rst_n      (rst_n),
      .in_valid_i (report_valid),
      .in_i       (report),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_ready),
      .out_o      (fifo_out),
      .count_o    (fifo_count),
      .active_o   (fifo_active)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ========================================================================
  // Reference state
  // ========================================================================

  bit             model_enable       [NumStreams];
  int             model_session      [NumStreams];
  int             model_report_port;
  report_t        exp_report         [  NumPorts] [$];
  frame_c         exp_swq            [  NumPorts] [$];
  int             model_used         [  NumPorts];
  report_t        exp_fifo           [         $];
  logic    [31:0] exp_read_value     [  NumPorts] [$];
  longint         read_issue_cycle   [  NumPorts] [$];

  int             model_accepted     [  NumPorts];
  int             model_sw_frames    [  NumPorts];
  int             model_sw_drops     [  NumPorts];
  int             model_rejected     [  NumPorts];
  int             model_fifo_drops;
  int             dut_accepted       [  NumPorts];
  int             dut_sw_frames      [  NumPorts];
  int             dut_sw_drops       [  NumPorts];
  int             dut_rejected       [  NumPorts];
  longint         gated_cycles       [NumPorts+1];
  int             dut_fifo_drops;
  int             same_cycle_reports;
  longint         release_cycle;
  longint         first_beat_cycle;

  int             fifo_ready_percent;
  longint         cycle;
  int             errors;
  int             errors_at_start;
  int             tests_passed;
  int             tests_failed;
  string          test_name;

  // ========================================================================
  // Helpers
  // ========================================================================

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void tb_error(string message);
    errors++;
    if (errors - errors_at_start <= 10) $display("ERROR [%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic int be16(const ref byte unsigned data[$], input int index);
    return (int'(data[index]) << 8) | int'(data[index+1]);
  endfunction

  function automatic void put16(ref byte unsigned data[$], input int index, input int value);
    data[index]   = 8'(value >> 8);
    data[index+1] = 8'(value);
  endfunction

  // Ones' complement sum, the last odd byte padded with zero
  function automatic longint unsigned add_bytes(const ref byte unsigned data[$], input int start,
                                                input int length, input longint unsigned sum);
    for (int i = 0; i < length; i += 2) begin
      sum += (longint'(data[start+i]) << 8) | ((i + 1 < length) ? longint'(data[start+i+1]) : 0);
    end
    return sum;
  endfunction

  function automatic int fold(longint unsigned sum);
    while ((sum >> 16) != 0) sum = (sum & 'hFFFF) + (sum >> 16);
    return int'(sum);
  endfunction

  function automatic int frame_beats(frame_c frame);
    return (frame.data.size() == 0) ? 1 : (frame.data.size() + LaneCount - 1) / LaneCount;
  endfunction

  // ========================================================================
  // Frame builder
  // ========================================================================

  function automatic frame_c build_report(spec_c spec);
    frame_c          frame;
    bit              ipv6;
    int              ip;
    int              udp;
    int              report_bytes;
    int              udp_length;
    int              ip_header;
    int              csum;
    longint unsigned sum;
    byte unsigned    d            [$];

    frame = new();
    ipv6 = spec.layout >= 2;
    ip_header = ipv6 ? 40 : 4 * spec.ihl;
    report_bytes = 64 + spec.report_delta;
    udp_length = 8 + report_bytes + spec.udp_length_delta;

    // Ethernet and tag
    for (int i = 0; i < 12; i++) d.push_back(8'(i == 0 ? 'h02 : $urandom));
    if (spec.layout % 2 == 1) begin
      d.push_back(8'h81);
      d.push_back(8'h00);
      d.push_back(8'($urandom % 16));
      d.push_back(8'($urandom));
    end
    if (spec.ether_type >= 0) begin
      d.push_back(8'(spec.ether_type >> 8));
      d.push_back(8'(spec.ether_type));
    end else begin
      d.push_back(ipv6 ? 8'h86 : 8'h08);
      d.push_back(ipv6 ? 8'hDD : 8'h00);
    end

    // IP header
    ip = d.size();
    if (ipv6) begin
      d.push_back(8'h60 | 8'($urandom % 16));
      repeat (3) d.push_back(8'($urandom));
      d.push_back(8'h00);
      d.push_back(8'h00);
      d.push_back(8'(spec.protocol));
      d.push_back(8'd64);
      repeat (32) d.push_back(8'($urandom));
      put16(d, ip + 4, 8 + report_bytes + spec.ip_length_delta);
    end else begin
      d.push_back(8'h40 | 8'(spec.ihl));
      d.push_back(8'($urandom));
      d.push_back(8'h00);
      d.push_back(8'h00);
      d.push_back(8'($urandom));
      d.push_back(8'($urandom));
      d.push_back(8'h00);
      d.push_back(8'h00);
      d.push_back(8'd64);
      d.push_back(8'(spec.protocol));
      d.push_back(8'h00);
      d.push_back(8'h00);
      repeat (8) d.push_back(8'($urandom));
      repeat (ip_header - 20) d.push_back(8'h01);
      put16(d, ip + 2, ip_header + 8 + report_bytes + spec.ip_length_delta);
      put16(d, ip + 6,
            (spec.dont_fragment ? 'h4000 : 0) | (spec.more_fragments ? 'h2000 : 0) |
            spec.fragment_offset);
    end

    // UDP header
    udp = d.size();
    d.push_back(8'($urandom));
    d.push_back(8'($urandom));
    d.push_back(8'(spec.dst_port >> 8));
    d.push_back(8'(spec.dst_port));
    d.push_back(8'(udp_length >> 8));
    d.push_back(8'(udp_length));
    d.push_back(8'h00);
    d.push_back(8'h00);

    // Report
    for (int i = 0; i < report_bytes; i++) d.push_back(8'h00);
    d[udp+8] = 8'(spec.report_type);
    if (report_bytes > 3) begin
      d[udp+9]  = 8'(spec.session);
      d[udp+10] = 8'(spec.stream);
      d[udp+11] = 8'(spec.path);
    end
    for (int i = 0; i < 4 && report_bytes >= 20; i++) begin
      d[udp+12+i] = spec.ack[8*(3-i)+:8];
      d[udp+16+i] = spec.base[8*(3-i)+:8];
      d[udp+24+i] = spec.echo[8*(3-i)+:8];
    end
    if (report_bytes >= 20) begin
      d[udp+20] = spec.loss[15:8];
      d[udp+21] = spec.loss[7:0];
    end
    for (int i = 0; i < 32 && 32 + i < report_bytes; i++) d[udp+8+32+i] = spec.map[8*i+:8];

    // Checksums from the finished headers
    if (!ipv6) begin
      csum = 'hFFFF ^ fold(add_bytes(d, ip, ip_header, 0));
      if (spec.bad_ip_csum) csum = csum ^ 'h0001;
      put16(d, ip + 10, csum);
    end
    sum = add_bytes(d, ipv6 ? ip + 8 : ip + 12, ipv6 ? 32 : 8, 0);
    sum += 64'(17) + 64'(udp_length);
    sum  = add_bytes(d, udp, 8 + report_bytes, sum);
    csum = 'hFFFF ^ fold(sum);
    if (csum == 0) csum = 'hFFFF;
    if (spec.bad_udp_csum) csum = (csum == 'h0101) ? 'h0202 : csum ^ 'h0101;
    if (spec.zero_udp_csum) csum = 0;
    put16(d, udp + 6, csum);

    repeat (spec.extra_bytes) d.push_back(8'($urandom));
    repeat (spec.cut_bytes) void'(d.pop_back());
    frame.data = d;
    frame.user = 1'b0;
    return frame;
  endfunction

  function automatic frame_c random_frame(int min_bytes, int max_bytes);
    frame_c frame;
    int     length;
    frame  = new();
    length = pick(min_bytes, max_bytes);
    for (int i = 0; i < length; i++) frame.data.push_back(8'($urandom));
    frame.user = chance(5);
    return frame;
  endfunction

  // ========================================================================
  // Reference classifier, byte by byte from the acceptance rules
  // ========================================================================

  function automatic bit model_accepts(int port, frame_c frame, output report_t result);
    byte unsigned    d          [$];
    int              n;
    int              ip;
    int              udp;
    int              ip_end;
    int              ether_type;
    int              udp_length;
    int              body;
    int              stream;
    bit              ipv6;
    longint unsigned sum;

    result = '0;
    d = frame.data;
    n = d.size();
    if (frame.user || n < 14) return 0;
    ip = 14;
    ether_type = be16(d, 12);
    if (ether_type == 'h8100) begin
      if (n < 18) return 0;
      ether_type = be16(d, 16);
      ip = 18;
    end

    if (ether_type == 'h0800) begin
      ipv6 = 0;
      if (n < ip + 20) return 0;
      if (d[ip] != 8'h45) return 0;
      if ((be16(d, ip + 6) & 'h3FFF) != 0) return 0;
      if (d[ip+9] != 8'd17) return 0;
      if (fold(add_bytes(d, ip, 20, 0)) != 'hFFFF) return 0;
      ip_end = ip + be16(d, ip + 2);
      udp = ip + 20;
      // Ethernet padding only fills a frame up to the minimum size
      if (!(n == ip_end || (ip_end < MinFrameBytes && n == MinFrameBytes))) return 0;
    end else if (ether_type == 'h86DD) begin
      ipv6 = 1;
      if (n < ip + 40) return 0;
      if ((d[ip] >> 4) != 6) return 0;
      if (d[ip+6] != 8'd17) return 0;
      ip_end = ip + 40 + be16(d, ip + 4);
      udp = ip + 40;
      if (n != ip_end) return 0;
    end else begin
      return 0;
    end

    if (ip_end < udp + 8) return 0;
    udp_length = be16(d, udp + 4);
    if (udp_length != 72 || udp + udp_length != ip_end) return 0;
    if (be16(d, udp + 2) != model_report_port) return 0;
    if (be16(d, udp + 6) == 0) begin
      if (ipv6) return 0;
    end else begin
      sum = add_bytes(d, ipv6 ? ip + 8 : ip + 12, ipv6 ? 32 : 8, 0);
      sum += 64'(17) + 64'(udp_length);
      sum = add_bytes(d, udp, udp_length, sum);
      if (fold(sum) != 'hFFFF) return 0;
    end

    body   = udp + 8;
    stream = int'(d[body+2]);
    if (d[body] != 8'h30) return 0;
    if (stream >= NumStreams) return 0;
    if (!model_enable[stream] || model_session[stream] != int'(d[body+1])) return 0;

    result.port = PortW'(port);
    result.stream = StreamW'(stream);
    result.path = PathW'(d[body+3]);
    result.ack_point = {d[body+4], d[body+5], d[body+6], d[body+7]};
    result.base = {d[body+8], d[body+9], d[body+10], d[body+11]};
    result.loss_fraction = {d[body+12], d[body+13]};
    result.echo_time = {d[body+16], d[body+17], d[body+18], d[body+19]};
    for (int i = 0; i < 32; i++) result.loss_map[8*i+:8] = d[body+32+i];
    return 1;
  endfunction

  // UDP destination port of any frame that carries a UDP header: IPv4 with
  // any header length and fragment offset 0, or IPv6 with next header 17
  function automatic bit model_to_report_port(frame_c frame);
    byte unsigned d          [$];
    int           n;
    int           ip;
    int           udp;
    int           ether_type;
    d = frame.data;
    n = d.size();
    if (n < 14) return 0;
    ip = 14;
    ether_type = be16(d, 12);
    if (ether_type == 'h8100) begin
      if (n < 18) return 0;
      ether_type = be16(d, 16);
      ip = 18;
    end
    if (ether_type == 'h0800) begin
      if (n < ip + 20) return 0;
      if (d[ip][7:4] != 4'h4 || d[ip][3:0] < 4'h5) return 0;
      if ((be16(d, ip + 6) & 'h1FFF) != 0) return 0;
      if (d[ip+9] != 8'd17) return 0;
      udp = ip + 4 * int'(d[ip][3:0]);
    end else if (ether_type == 'h86DD) begin
      if (n < ip + 40) return 0;
      if ((d[ip] >> 4) != 6 || d[ip+6] != 8'd17) return 0;
      udp = ip + 40;
    end else begin
      return 0;
    end
    if (n < udp + 4) return 0;
    return be16(d, udp + 2) == model_report_port;
  endfunction

  // A frame that is not a report takes its length rounded up to whole
  // 32-byte beats, and at least one beat
  function automatic void model_frame_end(int port, frame_c frame);
    report_t result;
    int      beats;
    if (model_accepts(port, frame, result)) begin
      exp_report[port].push_back(result);
      model_accepted[port]++;
      return;
    end
    if (model_to_report_port(frame)) model_rejected[port]++;
    beats = frame_beats(frame);
    if (beats <= SwqBeats - model_used[port]) begin
      exp_swq[port].push_back(frame);
      model_used[port] += beats;
      model_sw_frames[port]++;
    end else begin
      model_sw_drops[port]++;
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumStreams; s++) begin
      model_enable[s]  = 0;
      model_session[s] = 0;
    end
    model_report_port = ReportPortReset;
    for (int port = 0; port < NumPorts; port++) begin
      exp_report[port].delete();
      exp_swq[port].delete();
      exp_read_value[port].delete();
      read_issue_cycle[port].delete();
      model_used[port] = 0;
    end
    exp_fifo.delete();
  endfunction

  // ========================================================================
  // Monitors
  // ========================================================================

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("FAIL watchdog: %0d cycles in %s", cycle, test_name);
        $finish;
      end
    end
  end

  always @(posedge clk) begin
    fifo_ready <= chance(fifo_ready_percent);
  end

  always @(posedge clk) begin
    report_t expected;
    for (int port = 0; port < NumPorts; port++) begin
      if (s_tready[port] !== rst_n)
        tb_error($sformatf("port %0d tready %b with rst_n %b", port, s_tready[port], rst_n));
    end
    if (!rst_n) begin
      release_cycle    = cycle;
      first_beat_cycle = -1;
    end else if (s_tvalid[0] && first_beat_cycle < 0) begin
      first_beat_cycle = cycle;
    end
    if (rst_n) begin
      if (&report_valid) same_cycle_reports++;

      // Parser outputs, then the FIFO arrivals in port order
      for (int port = 0; port < NumPorts; port++) begin
        if (report_valid[port]) begin
          if (exp_report[port].size() == 0) begin
            tb_error($sformatf(
                     "port %0d: unexpected report for stream %0d", port, report[port].stream));
          end else begin
            expected = exp_report[port].pop_front();
            if (report[port] !== expected) begin
              tb_error($sformatf("port %0d: report %p, expected %p", port, report[port], expected));
            end
          end
          if (exp_fifo.size() < FifoDepth) exp_fifo.push_back(report[port]);
          else model_fifo_drops++;
        end
      end

      if (fifo_valid && fifo_ready) begin
        if (exp_fifo.size() == 0) tb_error("report FIFO output with none expected");
        else begin
          expected = exp_fifo.pop_front();
          if (fifo_out !== expected) begin
            tb_error($sformatf(
                     "report FIFO: port %0d stream %0d, expected port %0d stream %0d",
                     fifo_out.port,
                     fifo_out.stream,
                     expected.port,
                     expected.stream
                     ));
          end
        end
      end

      // Counters
      for (int port = 0; port < NumPorts; port++) begin
        count_pulse_t own;
        own = '0;
        own[int'(CntReportsAccepted0)+port] = 1'b1;
        own[int'(CntSwFrames0)+port] = 1'b1;
        own[int'(CntSwDrops0)+port] = 1'b1;
        own[int'(CntReportsRejected0)+port] = 1'b1;
        if ((counts[port] & ~own) != '0)
          tb_error($sformatf("port %0d: foreign counter pulse", port));
        dut_accepted[port] += int'(counts[port][int'(CntReportsAccepted0)+port]);
        dut_sw_frames[port] += int'(counts[port][int'(CntSwFrames0)+port]);
        dut_sw_drops[port] += int'(counts[port][int'(CntSwDrops0)+port]);
        dut_rejected[port] += int'(counts[port][int'(CntReportsRejected0)+port]);
        gated_cycles[port] += longint'(!parser_active[port]);
      end
      gated_cycles[NumPorts] += longint'(!fifo_active);
      if ((fifo_count & ~(count_pulse_t'(1) << CntReportFifoDrops)) != '0) begin
        tb_error("report FIFO: foreign counter pulse");
      end
      dut_fifo_drops += int'(fifo_count[CntReportFifoDrops]);

      // Software queue reads answer two cycles after the request
      for (int port = 0; port < NumPorts; port++) begin
        if (swq_data_valid[port]) begin
          if (exp_read_value[port].size() == 0)
            tb_error($sformatf("port %0d: stray read data", port));
          else begin
            logic   [31:0] value;
            longint        issued;
            value  = exp_read_value[port].pop_front();
            issued = read_issue_cycle[port].pop_front();
            if (cycle != issued + 2) begin
              tb_error($sformatf("port %0d: read answered after %0d cycles", port, cycle - issued));
            end
            if (swq_data[port] !== value) begin
              tb_error($sformatf("port %0d: read data %h, expected %h", port, swq_data[port], value
                       ));
            end
          end
        end
        if (swq_read[port]) read_issue_cycle[port].push_back(cycle);
      end
    end else if (report_valid != '0 || fifo_valid) begin
      tb_error("output valid in reset");
    end
  end

  // ========================================================================
  // Drivers
  // ========================================================================

  // Tasks hand beats to the driver and return on a rising edge, and every
  // input changes on a falling edge, so no two processes race on an input.
  typedef struct packed {
    logic                   valid;
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    logic                   last;
    logic                   user;
  } beat_t;

  beat_t beat_queue[NumPorts][$];

  always @(negedge clk) begin
    beat_t beat;
    for (int port = 0; port < NumPorts; port++) begin
      if (beat_queue[port].size() != 0) begin
        beat = beat_queue[port].pop_front();
      end else begin
        beat = '{
            valid: 1'b0,
            data: {8{$urandom}},
            keep: EgressKeepW'($urandom),
            last: 1'(chance(50)),
            user: 1'(chance(50))
        };
      end
      s_tvalid[port] = beat.valid;
      s_tdata[port]  = beat.data;
      s_tkeep[port]  = beat.keep;
      s_tlast[port]  = beat.last;
      s_tuser[port]  = beat.user;
    end
  end

  // Sends one frame, with idle cycles before beats at the given rate. Lanes
  // beyond the frame carry random bytes. A frame cut at a beat ends there
  // without tlast and without a model entry.
  task automatic send(int port, frame_c frame, int gap_percent = 0, int cut_beat = -1);
    int beats;
    beats = frame_beats(frame);
    for (int beat = 0; beat < beats && beat != cut_beat; beat++) begin
      beat_t item;
      while (chance(
          gap_percent
      )) begin
        item = '{valid: 1'b0, data: {8{$urandom}}, keep: '0, last: 1'b0, user: 1'b0};
        beat_queue[port].push_back(item);
      end
      for (int lane = 0; lane < LaneCount; lane++) begin
        int index;
        index = beat * LaneCount + lane;
        item.keep[lane] = index < frame.data.size();
        item.data[8*lane+:8] = item.keep[lane] ? frame.data[index] : 8'($urandom);
      end
      item.valid = 1'b1;
      item.last  = (beat == beats - 1);
      item.user  = (beat == beats - 1) ? frame.user : 1'(chance(50));
      beat_queue[port].push_back(item);
    end
    do @(posedge clk); while (beat_queue[port].size() != 0);
    if (cut_beat < 0) model_frame_end(port, frame);
  endtask

  // Sends a frame that the reference must classify as intended
  task automatic send_checked(int port, frame_c frame, bit expect_report, int gap_percent = 0);
    report_t unused;
    if (model_accepts(port, frame, unused) != expect_report) begin
      tb_error($sformatf(
               "test frame of %0d bytes not built as %s",
               frame.data.size(),
               expect_report ? "a report" : "a rejected frame"
               ));
    end
    send(port, frame, gap_percent);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic cfg_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    int stream;
    @(negedge clk);
    cfg_wr_valid = 1'b1;
    cfg_wr.addr  = addr;
    cfg_wr.data  = data;
    @(negedge clk);
    cfg_wr_valid = 1'b0;
    @(posedge clk);
    if (addr == RegReportPort) model_report_port = int'(data[15:0]);
    stream = (int'(addr) - int'(RegStreamBase)) / StreamBlockBytes;
    if (addr >= RegStreamBase && stream < NumStreams && addr == stream_reg(
            StreamW'(stream), StrCtrl
        )) begin
      model_enable[stream]  = data[0];
      model_session[stream] = int'(data[15:8]);
    end
  endtask

  task automatic stream_ctrl(int stream, bit enable, int session);
    cfg_write(stream_reg(StreamW'(stream), StrCtrl), {16'h0, 8'(session), 7'h0, enable});
  endtask

  task automatic enable_all_streams();
    for (int s = 0; s < NumStreams; s++) stream_ctrl(s, 1'b1, pick(0, 255));
  endtask

  // An enabled stream, if there is one
  function automatic spec_c good_spec(int layout);
    spec_c spec;
    int    stream;
    stream = pick(0, NumStreams - 1);
    for (int attempt = 0; attempt < 4 * NumStreams && !model_enable[stream]; attempt++) begin
      stream = pick(0, NumStreams - 1);
    end
    spec = new(layout, stream, model_session[stream], model_report_port);
    return spec;
  endfunction

  // Asserted between edges, released on a falling edge
  task automatic apply_reset(int cycles);
    #3 rst_n = 1'b0;
    wait_cycles(cycles);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // ========================================================================
  // Software queue access
  // ========================================================================

  function automatic logic [31:0] expected_word(int port, int word);
    logic [31:0] value;
    value = '0;
    if (exp_swq[port].size() == 0) return value;
    for (int i = 0; i < 4; i++) begin
      if (4 * word + i < exp_swq[port][0].data.size())
        value[8*i+:8] = exp_swq[port][0].data[4*word+i];
    end
    return value;
  endfunction

  task automatic read_words(int port, int first, int last);
    for (int word = first; word <= last && word < SwqWords; word++) begin
      @(negedge clk);
      swq_read[port] = 1'b1;
      swq_word[port] = 10'(word);
      exp_read_value[port].push_back(expected_word(port, word));
    end
    @(negedge clk);
    swq_read[port] = 1'b0;
    wait_cycles(3);
  endtask

  task automatic check_status(int port);
    int length;
    bit user;
    length = (exp_swq[port].size() == 0) ? 0 : exp_swq[port][0].data.size();
    user   = (exp_swq[port].size() != 0) && exp_swq[port][0].user;
    if (int'(swq_status[port].frames) != exp_swq[port].size() ||
        int'(swq_status[port].head_length) != length || swq_status[port].head_error != user) begin
      tb_error($sformatf(
               "port %0d: status %0d frames, length %0d, error %b, expected %0d, %0d, %b",
               port,
               swq_status[port].frames,
               swq_status[port].head_length,
               swq_status[port].head_error,
               exp_swq[port].size(),
               length,
               user
               ));
    end
  endtask

  task automatic pop_frame(int port);
    @(negedge clk);
    swq_pop[port] = 1'b1;
    @(negedge clk);
    swq_pop[port] = 1'b0;
    if (exp_swq[port].size() != 0) begin
      model_used[port] -= frame_beats(exp_swq[port][0]);
      void'(exp_swq[port].pop_front());
    end
    wait_cycles(1);
  endtask

  // Reads every frame whole, two words beyond it and the last word of the
  // window, then pops it
  task automatic drain_swq(int port);
    while (exp_swq[port].size() != 0) begin
      int words;
      check_status(port);
      words = (exp_swq[port][0].data.size() + 3) / 4;
      read_words(port, 0, words + 1);
      read_words(port, SwqWords - 1, SwqWords - 1);
      pop_frame(port);
    end
    check_status(port);
    read_words(port, 0, 1);
  endtask

  task automatic wait_outputs();
    int waited;
    waited = 0;
    while (waited < DrainLimit &&
           (exp_report[0].size() != 0 || exp_report[1].size() != 0 || exp_fifo.size() != 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainLimit) tb_error("reports still expected after the drain limit");
  endtask

  // ========================================================================
  // Test bookkeeping
  // ========================================================================

  int accepted_at_start;
  int queued_at_start;
  int dropped_at_start;
  int fifo_drops_at_start;

  task automatic begin_test(string name);
    test_name = name;
    errors_at_start = errors;
    fifo_ready_percent = 100;
    accepted_at_start = model_accepted[0] + model_accepted[1];
    queued_at_start = model_sw_frames[0] + model_sw_frames[1];
    dropped_at_start = model_sw_drops[0] + model_sw_drops[1];
    fifo_drops_at_start = model_fifo_drops;
  endtask

  task automatic end_test();
    fifo_ready_percent = 100;
    wait_cycles(6);
    wait_outputs();
    for (int port = 0; port < NumPorts; port++) begin
      if (dut_rejected[port] != model_rejected[port]) begin
        tb_error($sformatf(
                 "port %0d rejected reports %0d, expected %0d",
                 port,
                 dut_rejected[port],
                 model_rejected[port]
                 ));
      end
      if (dut_accepted[port] != model_accepted[port] || dut_sw_frames[port] != model_sw_frames[port] ||
          dut_sw_drops[port] != model_sw_drops[port]) begin
        tb_error($sformatf(
                 "port %0d counters accepted %0d, frames %0d, drops %0d, expected %0d, %0d, %0d",
                 port,
                 dut_accepted[port],
                 dut_sw_frames[port],
                 dut_sw_drops[port],
                 model_accepted[port],
                 model_sw_frames[port],
                 model_sw_drops[port]
                 ));
      end
    end
    if (dut_fifo_drops != model_fifo_drops) begin
      tb_error($sformatf("report FIFO drops %0d, expected %0d", dut_fifo_drops, model_fifo_drops));
    end
    for (int port = 0; port < NumPorts; port++) drain_swq(port);

    // With no input and everything drained, every gate is closed
    wait_cycles(2);
    if (parser_active != '0 || fifo_active) begin
      tb_error($sformatf("units active while idle: parsers %b, FIFO %b", parser_active, fifo_active
               ));
    end
    $display("  %s: %0d reports, %0d frames queued, %0d dropped, %0d FIFO drops", test_name,
             model_accepted[0] + model_accepted[1] - accepted_at_start,
             model_sw_frames[0] + model_sw_frames[1] - queued_at_start,
             model_sw_drops[0] + model_sw_drops[1] - dropped_at_start,
             model_fifo_drops - fifo_drops_at_start);
    if (errors == errors_at_start) begin
      $display("PASS %s", test_name);
      tests_passed++;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors - errors_at_start);
      tests_failed++;
    end
  endtask

  // Sends each frame on alternating ports and a good report after it
  task automatic reject_frame(int index, frame_c frame);
    int port;
    port = index % NumPorts;
    send_checked(port, frame, 1'b0);
    send_checked(port, build_report(good_spec(pick(0, NumLayouts - 1))), 1'b1);
  endtask

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic test_accept_layouts();
    spec_c spec;
    begin_test("report_rx_accept_layouts");
    enable_all_streams();
    for (int layout = 0; layout < NumLayouts; layout++) begin
      for (int port = 0; port < NumPorts; port++) begin
        send_checked(port, build_report(good_spec(layout)), 1'b1);
        wait_cycles(pick(0, 3));
      end
    end
    for (int layout = 0; layout < 2; layout++) begin
      spec = good_spec(layout);
      spec.zero_udp_csum = 1;
      send_checked(layout % NumPorts, build_report(spec), 1'b1);
      spec = good_spec(layout);
      spec.dont_fragment = 1;
      send_checked(layout % NumPorts, build_report(spec), 1'b1);
    end
    end_test();
  endtask

  task automatic test_reject_ip_csum();
    spec_c spec;
    begin_test("report_rx_reject_ip_csum");
    for (int layout = 0; layout < 2; layout++) begin
      spec = good_spec(layout);
      spec.bad_ip_csum = 1;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_udp_csum();
    spec_c spec;
    begin_test("report_rx_reject_udp_csum");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.bad_udp_csum = 1;
      reject_frame(layout, build_report(spec));
    end
    for (int layout = 2; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.zero_udp_csum = 1;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_port();
    spec_c spec;
    int    new_port;
    begin_test("report_rx_reject_port");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.dst_port = model_report_port ^ (1 << pick(0, 15));
      reject_frame(layout, build_report(spec));
    end
    new_port = pick(1024, 65535);
    spec = good_spec(pick(0, NumLayouts - 1));
    cfg_write(RegReportPort, 32'(new_port));
    wait_cycles(2);
    send_checked(0, build_report(spec), 1'b0);
    send_checked(1, build_report(good_spec(pick(0, NumLayouts - 1))), 1'b1);
    cfg_write(RegReportPort, ReportPortReset);
    end_test();
  endtask

  task automatic test_reject_type();
    spec_c spec;
    int    types[4] = '{'h31, 'h20, 'h10, 'h3F};
    begin_test("report_rx_reject_type");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.report_type = types[layout];
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_length();
    spec_c spec;
    begin_test("report_rx_reject_length");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.udp_length_delta = 2;
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.ip_length_delta = 1;
      reject_frame(layout + 1, build_report(spec));
      spec = good_spec(layout);
      spec.extra_bytes = (layout == 0) ? 1 : pick(1, 40);
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.report_delta = -2;
      reject_frame(layout + 1, build_report(spec));
      spec = good_spec(layout);
      spec.report_delta = 2;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_session();
    spec_c spec;
    begin_test("report_rx_reject_session");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.session = (spec.session + pick(1, 255)) % 256;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_disabled();
    spec_c spec;
    int    stream;
    begin_test("report_rx_reject_disabled");
    stream = pick(0, NumStreams - 1);
    stream_ctrl(stream, 1'b0, model_session[stream]);
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.stream = stream;
      spec.session = model_session[stream];
      reject_frame(layout, build_report(spec));
    end
    stream_ctrl(stream, 1'b1, model_session[stream]);
    spec = good_spec(0);
    spec.stream = stream;
    spec.session = model_session[stream];
    send_checked(0, build_report(spec), 1'b1);
    end_test();
  endtask

  task automatic test_reject_stream_range();
    spec_c spec;
    int    streams[4] = '{NumStreams, NumStreams + 1, 128, 255};
    begin_test("report_rx_reject_stream_range");
    // The copy of an unmapped stream's CTRL must not appear
    stream_ctrl(NumStreams, 1'b1, 7);
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.stream = streams[layout];
      spec.session = 7;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_tuser();
    frame_c frame;
    begin_test("report_rx_reject_tuser");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      frame = build_report(good_spec(layout));
      frame.user = 1'b1;
      reject_frame(layout, frame);
    end
    end_test();
  endtask

  task automatic test_reject_fragment();
    spec_c spec;
    begin_test("report_rx_reject_fragment");
    for (int layout = 0; layout < 2; layout++) begin
      spec = good_spec(layout);
      spec.more_fragments = 1;
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.fragment_offset = (layout == 0) ? 1 : 'h1000;
      reject_frame(layout + 1, build_report(spec));
      spec = good_spec(layout);
      spec.ihl = 6;
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.protocol = 6;
      reject_frame(layout + 1, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_next_header();
    spec_c spec;
    int    headers[3] = '{0, 6, 44};
    begin_test("report_rx_reject_next_header");
    for (int layout = 2; layout < NumLayouts; layout++) begin
      for (int i = 0; i < 3; i++) begin
        spec = good_spec(layout);
        spec.protocol = headers[i];
        reject_frame(layout + i, build_report(spec));
      end
    end
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.ether_type = (layout % 2 == 0) ? 'h0806 : 'h88A8;
      reject_frame(layout, build_report(spec));
    end
    end_test();
  endtask

  task automatic test_reject_truncated();
    spec_c spec;
    int    cuts[4] = '{1, 2, 31, 64};
    begin_test("report_rx_reject_truncated");
    for (int layout = 0; layout < NumLayouts; layout++) begin
      for (int i = 0; i < 4; i++) begin
        spec = good_spec(layout);
        spec.cut_bytes = cuts[i];
        reject_frame(layout + i, build_report(spec));
      end
    end
    end_test();
  endtask

  // A mix of reports, defective reports and other frames on both ports,
  // in rounds that end with the software queues read and emptied
  task automatic random_traffic(int rounds, int frames, int gap_percent);
    fifo_ready_percent = 90;
    for (int round = 0; round < rounds; round++) begin
      fork
        begin
          for (int i = 0; i < frames; i++) send(0, mixed_frame(0), gap_percent);
        end
        begin
          for (int i = 0; i < frames; i++) send(1, mixed_frame(1), gap_percent);
        end
      join
      wait_cycles(6);
      wait_outputs();
      for (int port = 0; port < NumPorts; port++) drain_swq(port);
    end
  endtask

  function automatic frame_c mixed_frame(int port);
    spec_c  spec;
    frame_c frame;
    int     kind;
    kind = pick(0, 9);
    if (kind < 4) return build_report(good_spec(pick(0, NumLayouts - 1)));
    if (kind < 7) begin
      spec = good_spec(pick(0, NumLayouts - 1));
      case (pick(
          0, 7
      ))
        0: spec.bad_udp_csum = 1;
        1: spec.bad_ip_csum = 1;
        2: spec.cut_bytes = pick(1, 40);
        3: spec.extra_bytes = pick(1, 40);
        4: spec.session = (spec.session + 1) % 256;
        5: spec.stream = pick(NumStreams, 255);
        6: spec.dst_port = spec.dst_port ^ 1;
        default: spec.report_type = 'h31;
      endcase
      frame = build_report(spec);
      frame.user = chance(10);
      return frame;
    end
    if (kind < 9) return random_frame(1, 200);
    return random_frame(200, 1600 + 1000 * port);
  endfunction

  task automatic test_back_to_back();
    begin_test("report_rx_back_to_back");
    enable_all_streams();
    random_traffic(6, 40, 0);
    if (same_cycle_reports == 0) $display("  note: no two reports ended in one cycle");
    end_test();
  endtask

  task automatic test_random_gaps();
    begin_test("report_rx_random_gaps");
    random_traffic(6, 40, 30);
    end_test();
  endtask

  task automatic test_swq_fill_drop();
    frame_c big;
    begin_test("report_rx_swq_fill_drop");
    // Four 1,000-byte frames take 128 beats, so the fifth and a short one drop
    for (int i = 0; i < 5; i++) send_checked(0, random_frame(1000, 1000), 1'b0);
    send_checked(0, random_frame(1, 30), 1'b0);
    wait_cycles(4);
    if (model_sw_drops[0] - dut_sw_drops[0] != 0) tb_error("drops not counted at a full queue");
    check_status(0);
    read_words(0, 0, 3);
    pop_frame(0);
    check_status(0);
    send_checked(0, random_frame(993, 1024), 1'b0);
    send_checked(0, random_frame(1, 30), 1'b0);
    wait_cycles(4);
    drain_swq(0);
    // Exactly 4,096 bytes fit an empty queue, and anything longer never does
    big = random_frame(4096, 4096);
    big.user = 1'b0;
    send_checked(1, big, 1'b0);
    wait_cycles(4);
    check_status(1);
    drain_swq(1);
    send_checked(1, random_frame(4097, 4097), 1'b0);
    send_checked(1, random_frame(5000, 9000), 1'b0);
    send_checked(1, random_frame(100, 100), 1'b0);
    end_test();
  endtask

  task automatic test_swq_read_beyond();
    int lengths[6] = '{1, 2, 3, 5, 33, 64};
    begin_test("report_rx_swq_read_beyond");
    for (int i = 0; i < 6; i++) send_checked(1, random_frame(lengths[i], lengths[i]), 1'b0);
    wait_cycles(4);
    for (int i = 0; i < 6; i++) begin
      check_status(1);
      read_words(1, 0, 20);
      read_words(1, 500, 502);
      read_words(1, SwqWords - 1, SwqWords - 1);
      pop_frame(1);
    end
    check_status(1);
    read_words(1, 0, 8);
    read_words(1, SwqWords - 2, SwqWords - 1);
    end_test();
  endtask

  // The 32-byte beat rounding lets at most 128 frames fit, so the limit of
  // 255 frames is not reached. The count field is checked at 128.
  task automatic test_swq_frame_limit();
    frame_c frame;
    begin_test("report_rx_swq_frame_limit");
    for (int i = 0; i < SwqBeats + 3; i++) begin
      frame = random_frame(1, LaneCount);
      if (i == 5) frame.data.delete();
      send_checked(0, frame, 1'b0);
    end
    wait_cycles(4);
    if (int'(swq_status[0].frames) != SwqBeats) begin
      tb_error($sformatf("%0d frames queued, expected %0d", swq_status[0].frames, SwqBeats));
    end
    check_status(0);
    end_test();
  endtask

  task automatic test_swq_pop_empty();
    begin_test("report_rx_swq_pop_empty");
    @(negedge clk);
    swq_pop = 2'b01;
    @(negedge clk);
    swq_pop = 2'b11;
    @(negedge clk);
    swq_pop = 2'b10;
    @(negedge clk);
    swq_pop = 2'b00;
    wait_cycles(2);
    check_status(0);
    check_status(1);
    for (int i = 0; i < 3; i++) send_checked(i % 2, random_frame(40, 300), 1'b0);
    wait_cycles(4);
    end_test();
  endtask

  // A pop near the end of an arriving frame, with room either way
  task automatic test_pop_during_arrival();
    frame_c frame;
    begin_test("report_rx_pop_during_arrival");
    for (int offset = -2; offset <= 3; offset++) begin
      send_checked(0, random_frame(50, 200), 1'b0);
      send_checked(0, random_frame(50, 200), 1'b0);
      wait_cycles(4);
      frame = random_frame(100, 300);
      frame.user = 1'b0;
      fork
        send_checked(0, frame, 1'b0);
        begin
          wait_cycles(frame_beats(frame) + offset);
          pop_frame(0);
        end
      join
      wait_cycles(4);
      drain_swq(0);
    end
    end_test();
  endtask

  task automatic test_fifo_same_cycle();
    int layout;
    begin_test("report_rx_fifo_same_cycle");
    same_cycle_reports = 0;
    fifo_ready_percent = 50;
    for (int i = 0; i < 12; i++) begin
      layout = pick(0, NumLayouts - 1);
      fork
        send_checked(0, build_report(good_spec(layout)), 1'b1);
        send_checked(1, build_report(good_spec(layout)), 1'b1);
      join
      if (i % 3 == 2) wait_outputs();
    end
    wait_cycles(4);
    if (same_cycle_reports != 12) begin
      tb_error($sformatf("%0d of 12 report pairs ended in one cycle", same_cycle_reports));
    end
    end_test();
  endtask

  task automatic test_fifo_full_drop();
    int drops_before;
    begin_test("report_rx_fifo_full_drop");
    fifo_ready_percent = 0;
    wait_cycles(2);
    drops_before = model_fifo_drops;
    for (int i = 0; i < 9; i++) begin
      fork
        send_checked(0, build_report(good_spec(pick(0, 1))), 1'b1);
        send_checked(1, build_report(good_spec(pick(2, 3))), 1'b1);
      join
    end
    send_checked(0, build_report(good_spec(0)), 1'b1);
    send_checked(1, build_report(good_spec(3)), 1'b1);
    wait_cycles(6);
    if (model_fifo_drops - drops_before != 20 - FifoDepth) begin
      tb_error(
          $sformatf(
          "reference dropped %0d, expected %0d", model_fifo_drops - drops_before, 20 - FifoDepth));
    end
    if (!fifo_valid) tb_error("report FIFO empty after 20 reports");
    end_test();
  endtask

  task automatic test_reset_mid_frame();
    begin_test("report_rx_reset_mid_frame");
    enable_all_streams();
    fifo_ready_percent = 0;
    for (int i = 0; i < 3; i++) send_checked(i % 2, random_frame(40, 400), 1'b0);
    send_checked(0, build_report(good_spec(1)), 1'b1);
    fork
      send(0, build_report(good_spec(2)), 0, 2);
      send(1, random_frame(300, 300), 0, 5);
    join
    apply_reset(3);
    // Everything before the reset is gone
    wait_cycles(2);
    for (int port = 0; port < NumPorts; port++) begin
      if (swq_status[port] != '0) tb_error($sformatf("port %0d queue not empty after reset", port));
    end
    if (fifo_valid) tb_error("report FIFO not empty after reset");
    enable_all_streams();
    for (int layout = 0; layout < NumLayouts; layout++) begin
      send_checked(layout % 2, build_report(good_spec(layout)), 1'b1);
    end
    end_test();
  endtask

  // Streams are disabled after reset, so the first frame goes to the queue
  task automatic test_first_cycle_after_reset();
    spec_c spec;
    begin_test("report_rx_first_cycle_after_reset");
    #3 rst_n = 1'b0;
    wait_cycles(2);
    model_reset();
    spec = new(0, 0, 0, ReportPortReset);
    fork
      send_checked(0, build_report(spec), 1'b0);
      send_checked(1, random_frame(20, 200), 1'b0);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (first_beat_cycle != release_cycle + 1) begin
      tb_error($sformatf(
               "first beat at cycle %0d, reset released before cycle %0d",
               first_beat_cycle,
               release_cycle + 1
               ));
    end
    enable_all_streams();
    send_checked(0, build_report(good_spec(3)), 1'b1);
    send_checked(1, build_report(good_spec(0)), 1'b1);
    end_test();
  endtask

  // Frames sent to REPORT_PORT and not accepted are counted once each,
  // other UDP ports, other protocols and later fragments not at all
  task automatic test_rejected_count();
    spec_c  spec;
    frame_c frame;
    int     counted;
    int     rejected_at_start;
    int     udp;
    int     new_port;
    begin_test("report_rx_rejected_count");
    rejected_at_start = model_rejected[0] + model_rejected[1];
    counted = 0;

    // Defects of each layout
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.bad_udp_csum = 1;
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.report_type = 'h31;
      reject_frame(layout + 1, build_report(spec));
      frame = build_report(good_spec(layout));
      frame.user = 1'b1;
      reject_frame(layout, frame);
      spec = good_spec(layout);
      spec.udp_length_delta = 2;
      reject_frame(layout + 1, build_report(spec));
      counted += 4;
    end

    // IPv4 options move the port, up to beat 2
    for (int ihl = 6; ihl <= 15; ihl++) begin
      spec = good_spec(ihl % 2);
      spec.ihl = ihl;
      reject_frame(ihl, build_report(spec));
      counted++;
    end

    // A first fragment carries the UDP header, a later one does not
    spec = good_spec(0);
    spec.more_fragments = 1;
    reject_frame(0, build_report(spec));
    spec = good_spec(1);
    spec.fragment_offset = 'h20;
    reject_frame(1, build_report(spec));
    counted++;

    // Other ports and protocols
    for (int layout = 0; layout < NumLayouts; layout++) begin
      spec = good_spec(layout);
      spec.dst_port = model_report_port ^ (1 << pick(0, 15));
      reject_frame(layout, build_report(spec));
      spec = good_spec(layout);
      spec.protocol = 6;
      reject_frame(layout + 1, build_report(spec));
      spec = good_spec(layout);
      spec.ether_type = 'h0806;
      reject_frame(layout, build_report(spec));
    end

    // Frames that end inside the port field and just after it
    for (int layout = 0; layout < NumLayouts; layout++) begin
      udp   = ((layout % 2 == 1) ? 18 : 14) + ((layout >= 2) ? 40 : 20);
      frame = build_report(good_spec(layout));
      while (frame.data.size() > udp + 3) void'(frame.data.pop_back());
      reject_frame(layout, frame);
      frame = build_report(good_spec(layout));
      while (frame.data.size() > udp + 4) void'(frame.data.pop_back());
      reject_frame(layout + 1, frame);
      counted++;
    end

    // A new REPORT_PORT applies to the count as well
    new_port = pick(1024, 65535);
    if (new_port == ReportPortReset) new_port++;
    cfg_write(RegReportPort, 32'(new_port));
    wait_cycles(2);
    spec = good_spec(2);
    spec.dst_port = ReportPortReset;
    reject_frame(0, build_report(spec));
    spec = good_spec(3);
    spec.bad_udp_csum = 1;
    reject_frame(1, build_report(spec));
    counted++;
    cfg_write(RegReportPort, ReportPortReset);

    // Random frames, back to back
    for (int index = 0; index < 40; index++) begin
      send_checked(index % NumPorts, random_frame(20, 300), 1'b0);
    end

    if (model_rejected[0] + model_rejected[1] - rejected_at_start < counted) begin
      tb_error($sformatf(
               "reference counted %0d rejected reports, the directed frames alone are %0d",
               model_rejected[0] + model_rejected[1] - rejected_at_start,
               counted
               ));
    end
    end_test();
  endtask

  // ========================================================================
  // Sequence
  // ========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    same_cycle_reports = 0;
    model_fifo_drops = 0;
    dut_fifo_drops = 0;
    for (int unit = 0; unit <= NumPorts; unit++) gated_cycles[unit] = 0;
    for (int port = 0; port < NumPorts; port++) begin
      model_accepted[port]  = 0;
      model_sw_frames[port] = 0;
      model_sw_drops[port]  = 0;
      model_rejected[port]  = 0;
      dut_rejected[port]    = 0;
      dut_accepted[port]    = 0;
      dut_sw_frames[port]   = 0;
      dut_sw_drops[port]    = 0;
      swq_word[port]        = '0;
      s_tdata[port]         = '0;
      s_tkeep[port]         = '0;
    end
    s_tvalid = '0;
    s_tlast = '0;
    s_tuser = '0;
    swq_read = '0;
    swq_pop = '0;
    cfg_wr_valid = 1'b0;
    cfg_wr = '0;
    fifo_ready_percent = 100;
    test_name = "reset";

    // A falling edge of rst_n, because a gated unit sees no clock edge in
    // reset and its flops are reset by the edge alone
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    wait_cycles(3);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    test_accept_layouts();
    test_reject_ip_csum();
    test_reject_udp_csum();
    test_reject_port();
    test_reject_type();
    test_reject_length();
    test_reject_session();
    test_reject_disabled();
    test_reject_stream_range();
    test_reject_tuser();
    test_reject_fragment();
    test_reject_next_header();
    test_reject_truncated();
    test_back_to_back();
    test_random_gaps();
    test_swq_fill_drop();
    test_swq_read_beyond();
    test_swq_frame_limit();
    test_swq_pop_empty();
    test_pop_during_arrival();
    test_fifo_same_cycle();
    test_fifo_full_drop();
    test_reset_mid_frame();
    test_first_cycle_after_reset();
    test_rejected_count();

    for (int unit = 0; unit <= NumPorts; unit++) begin
      $display("  %s clock gate closed in %0d of %0d cycles",
               (unit == NumPorts) ? "report FIFO" : $sformatf("parser %0d", unit),
               gated_cycles[unit], cycle);
    end
    $display("tb_report_rx: %0d passed, %0d failed, seed %0d", tests_passed, tests_failed, seed);
    $finish;
  end

endmodule
