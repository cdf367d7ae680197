// ==========================================================================
// tb_retx.sv : retransmit scheduler unit testbench
// ==========================================================================

module tb_retx;

  import jsn_pkg::*;
  import jsn_retx_ref_pkg::*;

  localparam jsn_cfg_t Cfg = JsnCfgSmall;
  localparam int Streams = Cfg.num_streams;
  localparam int Paths = Cfg.num_paths;
  localparam int Ports = Cfg.num_ports;
  localparam int TickDiv = 8;
  localparam int BudgetSlack = 6;
  localparam int LatencyLimit = 16;
  localparam int PathSlack = 8;
  // Data frames of a stream granted and not departed, as the pacer's
  // fetch-ahead limit of one port allows
  localparam int unsigned FetchFrames = 8;

  // ========================================================================
  // Settings
  // ========================================================================

  string                               test_name;
  int unsigned                         seed;
  int unsigned                         cycles;
  int unsigned                         errors;

  // Random traffic knobs, zero in directed tests
  int                                  grant_percent;
  int                                  report_gap;
  int                                  loss_percent;
  int                                  left_percent;
  int                                  event_stall_percent;
  int                                  token_low_percent;
  int                                  ring_size;
  bit                                  traffic;

  // ========================================================================
  // Design under test
  // ========================================================================

  logic                                clk;
  logic                                rst_n;
  time_t                               time_now;
  logic                                cfg_wr_valid;
  cfg_write_t                          cfg_wr;
  logic         [SegUnitsW-1:0]        seg_bound           [Streams];
  logic                                mode_valid;
  mode_commit_t                        mode_commit;
  logic                                report_valid;
  logic                                report_ready;
  report_t                             report;
  logic                                grant_valid;
  grant_rsp_t                          grant;
  logic                                req_valid;
  logic                                req_ready;
  grant_req_t                          req;
  logic                                rsp_valid;
  grant_rsp_t                          rsp;
  logic                                ack_valid;
  logic                                ack_ready;
  ack_t                                ack;
  logic         [Ports-1:0]            depart_valid;
  depart_t                             depart              [Ports];
  logic         [Paths-1:0][PortW-1:0] path_port;
  logic         [Paths-1:0][ LenW-1:0] path_tokens;
  logic         [Paths-1:0][ LenW-1:0] retx_tokens;
  logic                                charge_valid;
  path_debit_t                         charge;
  logic                                claim_valid;
  path_debit_t                         claim;
  logic         [Ports-1:0]            release_port;
  bit                                  claim_open          [Ports];
  path_debit_t                         claim_held          [Ports];
  path_debit_t                         claim_last;
  int unsigned                         claims_released;
  logic                                sample_valid;
  rate_sample_t                        sample;
  logic                                unrec_valid;
  logic                                unrec_ready;
  event_t                              unrec;
  count_pulse_t                        counts;
  logic                                dut_active;
  logic                                dut_clk;

  // The unit runs on a clock gated by its own activity. TB_UNGATED gives
  // it the free clock. The gate is also held open while rst_n is low. The
  // simulator (Verilator 5.052) does not abort an assertion attempt whose
  // disable iff condition rises and falls between two edges of its clock,
  // so a reset with the gate closed would let an attempt started before it
  // fail after it.
`ifdef TB_UNGATED
  assign dut_clk = clk;
`else
  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (dut_active || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );
`endif

  jsn_retx #(
      .Cfg(Cfg)
  ) dut (
      .clk                (dut_clk),
      .rst_n              (rst_n),
      .time_i             (time_now),
      .cfg_wr_valid_i     (cfg_wr_valid),
      .cfg_wr_i           (cfg_wr),
      .seg_bound_i        (seg_bound),
      .mode_commit_valid_i(mode_valid),
      .mode_commit_ready_i(1'b1),
      .mode_commit_i      (mode_commit),
      .report_valid_i     (report_valid),
      .report_ready_o     (report_ready),
      .report_i           (report),
      .grant_rsp_valid_i  (grant_valid),
      .grant_rsp_i        (grant),
      .retx_req_valid_o   (req_valid),
      .retx_req_ready_i   (req_ready),
      .retx_req_o         (req),
      .retx_rsp_valid_i   (rsp_valid),
      .retx_rsp_i         (rsp),
      .ack_valid_o        (ack_valid),
      .ack_ready_i        (ack_ready),
      .ack_o              (ack),
      .depart_valid_i     (depart_valid),
      .depart_i           (depart),
      .path_port_i        (path_port),
      .path_tokens_i      (path_tokens),
      .retx_tokens_i      (retx_tokens),
      .retx_charge_valid_o(charge_valid),
      .retx_charge_o      (charge),
      .retx_claim_valid_o (claim_valid),
      .retx_claim_o       (claim),
      .retx_release_o     (release_port),
      .rate_sample_valid_o(sample_valid),
      .rate_sample_o      (sample),
      .unrec_valid_o      (unrec_valid),
      .unrec_ready_i      (unrec_ready),
      .unrec_o            (unrec),
      .count_o            (counts),
      .active_o           (dut_active)
  );

  // Enables of every RAM of the unit
  logic ram_enable;

  assign ram_enable = dut.u_window.ram_enable_o;

  // ========================================================================
  // Environment state
  // ========================================================================

  typedef struct {
    longint     due;
    grant_rsp_t value;
  } timed_rsp_t;

  typedef struct {
    longint  due;
    depart_t value;
  } timed_depart_t;

  retx_model            model;
  longint               now;
  bit            [31:0] bm_tail           [Streams];
  bit            [31:0] bm_ack            [Streams];
  grant_status_e        bm_force          [Streams] [bit [31:0]];
  timed_rsp_t           answers           [      $];
  timed_depart_t        departures        [  Ports] [$];
  report_t              reports           [      $];
  path_debit_t          charges           [      $];
  rate_sample_t         samples           [      $];
  int unsigned          token_history     [  Paths] [$];
  bit                   port_busy         [  Ports];
  bit                   request_seen;
  longint               request_count;
  longint               probe_requests    [Streams];
  longint               last_activity     [Streams];
  longint               last_open         [Streams];
  longint               last_report_take;
  int unsigned          interval_ticks;
  bit            [63:0] shown_event;
  bit                   shown_valid;
  longint               dut_rejected;
  longint               dut_granted;
  longint               dut_unrecoverable;
  longint               dut_probes;
  bit            [63:0] last_ack          [Streams];
  bit                   ack_seen          [Streams];
  longint               event_passed;
  bit                   hold_unrec;
  bit                   hold_tokens;
  bit                   starve_path       [  Paths];
  bit            [ 4:0] path_before       [Streams];
  longint               path_changed      [Streams];
  bit                   unrec_hold_value;
  int unsigned          grant_queue       [      $];
  int                   depart_delay;
  int                   data_delay;
  int                   depart_fixed;
  int unsigned          data_flight       [Streams];
  longint               last_grant        [Streams];
  int                   answer_delay;
  bit                   req_always;
  longint               answer_cycle      [Streams] [bit [31:0]];
  longint               gate_cycles;
  longint               gate_open_cycles;

  function automatic void fail(string reason);
    errors++;
    if (errors <= 20) $display("FAIL %s: %s (cycle %0d)", test_name, reason, now);
  endfunction

  function automatic int unsigned urand(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // ========================================================================
  // Clock, time and reset
  // ========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    now <= now + 1;
    time_now.tod <= time_now.tod + 64'd16;
    time_now.cycle <= time_now.cycle + 1;
    time_now.tick <= ((now + 1) % TickDiv) == 0;
    if (((now + 1) % TickDiv) == 0) time_now.ticks <= time_now.ticks + 1;
  end

  function automatic void clear_environment();
    answers.delete();
    charges.delete();
    samples.delete();
    reports.delete();
    for (int port = 0; port < Ports; port++) begin
      departures[port].delete();
      port_busy[port] = 0;
    end
    for (int stream = 0; stream < Streams; stream++) begin
      bm_tail[stream] = 0;
      bm_ack[stream]  = 0;
      bm_force[stream].delete();
      last_activity[stream] = now;
      last_open[stream] = -1000000;
      data_flight[stream] = 0;
      last_grant[stream] = -1000000;
      ack_seen[stream] = 0;
    end
    request_seen = 0;
    shown_valid  = 0;
  endfunction

  // ========================================================================
  // Monitor and drivers
  // ========================================================================

  // Handshakes of the cycle that ends are applied to the model in the order
  // the scheduler serializes them, then the next inputs are driven
  // The drivers stop during a reset, so a departure they had presented is
  // dropped rather than held into the first cycle after it
  always @(posedge clk) begin
    if (rst_n) begin
      monitor();
      drive();
    end else begin
      depart_valid <= '0;
    end
  end

  task automatic monitor();
    stream_model stream;

    // Check request, checked when it appears
    if (req_valid && !request_seen) begin
      request_seen = 1;
      request_count++;
      check_request();
    end
    if (req_valid && req_ready) begin
      timed_rsp_t entry;
      request_seen = 0;
      entry.due = now + ((answer_delay != 0) ? answer_delay : urand(4, 5));
      if ((answers.size() != 0) && (answers[$].due >= entry.due)) entry.due = answers[$].due + 1;
      entry.value = bufmgr_answer(req);
      answers.push_back(entry);
    end

    // Report
    if (report_valid && report_ready) begin
      rate_sample_t expected;
      last_report_take = now;
      model.report(report);
      expected.path = report.path;
      expected.loss_fraction = report.loss_fraction;
      expected.rtt = time_now.tod[31:0] - report.echo_time;
      expected.take_time = time_now.tod[31:0];
      if (report.echo_time != '0) samples.push_back(expected);
      void'(reports.pop_front());
    end

    // Check answer
    if (rsp_valid && (rsp.frame.kind == KindRetx) &&
        !answer_cycle[rsp.frame.stream].exists(rsp.frame.seq))
      answer_cycle[rsp.frame.stream][rsp.frame.seq] = now;
    if (rsp_valid) begin
      model.answer(rsp.frame.stream, rsp.frame.seq, rsp.status, rsp.frame.kind == KindProbe);
      if (rsp.status == GrantOk) begin
        stream = model.streams[rsp.frame.stream];
        if (rsp.frame.kind == KindProbe) last_activity[rsp.frame.stream] = now;
        charges.push_back('{path: stream.check_path, bytes: stream.check_bytes});
        schedule_departure(rsp);
      end else begin
        port_busy[rsp.frame.port] = 0;
      end
    end

    // Departures
    for (int port = 0; port < Ports; port++) begin
      if (depart_valid[port]) begin
        if (depart[port].kind == KindRetx)
          model.depart(depart[port].stream, depart[port].seq, depart[port].time_low);
        // A departure held over a reset finds its count cleared
        if ((depart[port].kind == KindData) && (data_flight[depart[port].stream] != 0))
          data_flight[depart[port].stream]--;
        if (depart[port].kind != KindData) port_busy[port] = 0;
      end
    end

    // Data grant
    if (grant_valid) begin
      timed_depart_t entry;
      model.grant(grant.frame.stream, grant.frame.seq);
      last_activity[grant.frame.stream] = now;
      entry.due = now + ((data_delay != 0) ? data_delay : urand(6, 40));
      entry.value = '0;
      entry.value.port = path_port[model.streams[grant.frame.stream].path_a];
      entry.value.kind = KindData;
      entry.value.stream = grant.frame.stream;
      entry.value.seq = grant.frame.seq;
      departures[entry.value.port].push_back(entry);
    end

    // Event
    if (unrec_valid && !shown_valid) begin
      shown_valid = 1;
      shown_event = {25'(unrec.stream), unrec.number};
    end
    if (unrec_valid && unrec_ready) begin
      shown_valid = 0;
      if (unrec.kind != EvUnrecoverable) fail("event kind is not unrecoverable");
      if (!model.close(unrec.stream, unrec.number)) begin
        if (model.streams[unrec.stream].in_window(unrec.number))
          fail($sformatf(
               "event for stream %0d seq %0h that is not waiting", unrec.stream, unrec.number));
        else
          fail($sformatf(
               "event for stream %0d seq %0h that the base passed", unrec.stream, unrec.number));
        event_passed++;
      end
    end

    // ACK point and base
    if (ack_valid && ack_ready) check_ack();

    // Counters, charges and samples
    if (counts[CntAckRejected]) dut_rejected++;
    if (counts[CntRetxGranted]) dut_granted++;
    if (counts[CntUnrecoverable]) dut_unrecoverable++;
    if (counts[CntProbes]) dut_probes++;
    if ((counts & ~(count_pulse_t'(1) << CntAckRejected) & ~(count_pulse_t'(1) << CntRetxGranted) &
         ~(count_pulse_t'(1) << CntUnrecoverable) & ~(count_pulse_t'(1) << CntProbes)) != '0)
      fail("counter pulse outside the scheduler's counters");
    // Claims: one per port from the check to the departure or the release,
    // and every charge matches the claim of its port
    for (int port = 0; port < Ports; port++) begin
      if (release_port[port]) begin
        if (!claim_open[port]) fail($sformatf("release on port %0d without a claim", port));
        claim_open[port] = 1'b0;
        claims_released++;
      end
      if (depart_valid[port] && (depart[port].kind == KindRetx || depart[port].kind == KindProbe))
      begin
        if (!claim_open[port]) fail($sformatf("departure on port %0d without a claim", port));
        claim_open[port] = 1'b0;
      end
    end
    if (claim_valid) begin
      int port;
      port = int'(path_port[claim.path]);
      if (claim_open[port]) fail($sformatf("second claim on port %0d", port));
      claim_open[port] = 1'b1;
      claim_held[port] = claim;
      claim_last = claim;
    end
    if (charge_valid) begin
      if (!claim_open[int'(path_port[charge.path])] ||
          claim_held[int'(path_port[charge.path])] != charge)
        fail($sformatf("charge path %0d bytes %0d without its claim", charge.path, charge.bytes));
    end
    if (charge_valid) begin
      if (charges.size() == 0) fail("charge without a granted check");
      else if (charges.pop_front() != charge)
        fail($sformatf("charge path %0d bytes %0d differs", charge.path, charge.bytes));
    end
    if (sample_valid) begin
      if (samples.size() == 0) fail("rate sample without a report");
      else if (samples.pop_front() != sample) fail("rate sample differs");
    end

    for (int index = 0; index < Streams; index++) begin
      if (model.streams[index].ack != model.streams[index].next) last_open[index] = now;
    end
    for (int path = 0; path < Paths; path++) begin
      token_history[path].push_back(
          (path_tokens[path] < retx_tokens[path]) ? path_tokens[path] : retx_tokens[path]);
      if (token_history[path].size() > BudgetSlack) void'(token_history[path].pop_front());
    end
  endtask

  // Buffer manager check: retained window [tail, next), below-ACK first
  function automatic grant_rsp_t bufmgr_answer(grant_req_t value);
    grant_rsp_t answer;
    bit [31:0] next;
    answer = '0;
    answer.frame.port = value.port;
    answer.frame.kind = value.kind;
    answer.frame.stream = value.stream;
    answer.frame.seq = value.seq;
    next = model.streams[value.stream].next;
    if (value.kind == KindProbe) begin
      answer.status = (value.seq == next) ? GrantOk : GrantEmpty;
      answer.frame.seq = next;
    end else if (bm_force[value.stream].exists(value.seq)) begin
      answer.status = bm_force[value.stream][value.seq];
    end else if (!seq_before(value.seq, next) || seq_before(value.seq, bm_ack[value.stream])) begin
      answer.status = GrantBelowAck;
    end else if ((next - value.seq) <= (next - bm_tail[value.stream])) begin
      answer.status = GrantOk;
    end else begin
      answer.status = GrantLeftRing;
    end
    return answer;
  endfunction

  function automatic void schedule_departure(grant_rsp_t value);
    timed_depart_t entry;
    entry.due = now + (((depart_fixed != 0) && (value.frame.kind == KindRetx)) ? depart_fixed :
                       urand(6, depart_delay));
    entry.value.port = value.frame.port;
    entry.value.kind = value.frame.kind;
    entry.value.stream = value.frame.stream;
    entry.value.path = 0;
    entry.value.seq = value.frame.seq;
    entry.value.time_low = 0;
    entry.value.bytes = '0;
    departures[value.frame.port].push_back(entry);
  endfunction

  // Legality of a check against the model in the cycle it appears. A mode
  // commit in the last few cycles lets the check keep the path A of its
  // selection, whose budget it must have had.
  function automatic void check_request();
    stream_model stream;
    int unsigned budget;
    longint      oldest;
    stream = model.streams[req.stream];
    budget = 0;
    if ((req.path != stream.path_a) &&
        !((req.path == path_before[req.stream]) && ((now - path_changed[req.stream]) <= PathSlack)))
      fail($sformatf("check on path %0d, path A %0d", req.path, stream.path_a));
    foreach (token_history[req.path][index]) begin
      if (token_history[req.path][index] > budget) budget = token_history[req.path][index];
    end
    if (req.port != path_port[req.path]) fail("check on a port other than its path's");
    if (port_busy[req.port]) fail($sformatf("second check in flight on port %0d", req.port));
    if (stream.check_out) fail("second check in flight for a stream");
    if (req.deadline != 0) fail("check with a deadline");
    if (budget < stream.max_frame())
      fail($sformatf(
           "check of stream %0d without budget (%0d < %0d)", req.stream, budget, stream.max_frame()
           ));
    if (req.kind == KindRetx) begin
      oldest = stream.oldest_pending();
      if (stream.waiting()) fail($sformatf("check for stream %0d while it waits", req.stream));
      if (oldest != longint'(req.seq))
        fail($sformatf(
             "check of stream %0d seq %0h, oldest pending %0h", req.stream, req.seq, oldest));
      if (stream.retransmitted() >= Records) fail("check with every record in use");
    end else if (req.kind == KindProbe) begin
      probe_requests[req.stream]++;
      if ((now - last_open[req.stream]) > 4) fail("probe while the ACK point equals next");
      if ((data_flight[req.stream] != 0) && ((now - last_grant[req.stream]) > 3))
        fail($sformatf(
             "probe of stream %0d with %0d data frames in flight",
             req.stream,
             data_flight[req.stream]
             ));
      if ((now - last_activity[req.stream]) < longint'((interval_ticks - 1) * TickDiv))
        fail($sformatf(
             "probe of stream %0d %0d cycles after its last activity",
             req.stream,
             now - last_activity[req.stream]
             ));
      last_activity[req.stream] = now;
    end else begin
      fail("check of a data or parity kind");
    end
    port_busy[req.port] = 1;
    stream.check_out = 1;
    stream.check_path = req.path;
    stream.check_bytes = (req.kind == KindProbe) ? stream.header() : stream.max_frame();
  endfunction

  // Every update must be a pair the stream held, newer than the last one
  function automatic void check_ack();
    stream_model stream;
    int          position;
    stream   = model.streams[ack.stream];
    position = -1;
    foreach (stream.history[index])
    if (stream.history[index] == {ack.ack_point, ack.base}) position = index;
    if (position < 0) begin
      fail($sformatf(
           "ACK update stream %0d A %0h B %0h never held (model A %0h B %0h)",
           ack.stream,
           ack.ack_point,
           ack.base,
           stream.ack,
           stream.base
           ));
    end else begin
      for (int index = 0; index < position; index++) void'(stream.history.pop_front());
    end
    last_ack[ack.stream] = {ack.ack_point, ack.base};
    ack_seen[ack.stream] = 1;
    bm_ack[ack.stream]   = ack.ack_point;
    if (seq_before(bm_tail[ack.stream], ack.base)) bm_tail[ack.stream] = ack.base;
  endfunction

  // ========================================================================
  // Drivers
  // ========================================================================

  task automatic drive();
    // Answers in order
    rsp_valid <= 1'b0;
    if ((answers.size() != 0) && (answers[0].due <= now + 1)) begin
      rsp_valid <= 1'b1;
      rsp <= answers.pop_front().value;
    end

    // Framers: one frame at a time per port
    for (int port = 0; port < Ports; port++) begin
      depart_valid[port] <= 1'b0;
      if ((departures[port].size() != 0) && (departures[port][0].due <= now + 1)) begin
        depart_t value;
        value = departures[port].pop_front().value;
        value.time_low = time_now.tod[31:0] + 32'd16;
        depart_valid[port] <= 1'b1;
        depart[port] <= value;
      end
    end

    // Data grants and ring
    grant_valid <= 1'b0;
    if (grant_queue.size() != 0) begin
      if (data_flight[grant_queue[0]] < FetchFrames) issue_grant(grant_queue.pop_front());
    end else if (traffic && (($urandom % 100) < grant_percent)) begin
      int unsigned stream;
      stream = $urandom % Streams;
      if (((model.streams[stream].next - model.streams[stream].base) < 1500) &&
          (data_flight[stream] < FetchFrames))
        issue_grant(stream);
    end
    for (int stream = 0; stream < Streams; stream++) begin
      bit [31:0] next;
      next = model.streams[stream].next;
      if ((next - bm_tail[stream]) > ring_size) bm_tail[stream] = next - ring_size;
    end

    // Reports
    if (traffic && (reports.size() == 0) && ((now - last_report_take) >= report_gap)) begin
      random_report();
    end
    report_valid <= (reports.size() != 0);
    if (reports.size() != 0) report <= reports[0];

    // Ready and budget patterns
    req_ready <= req_always || (($urandom % 100) < 80);
    ack_ready <= ($urandom % 100) < 85;
    if (hold_unrec) unrec_ready <= unrec_hold_value;
    else if (now % 64 == 0) unrec_ready <= ($urandom % 100) >= event_stall_percent;
    if (hold_tokens) begin
      for (int path = 0; path < Paths; path++) begin
        path_tokens[path] <= starve_path[path] ? LenW'(0) : LenW'(16000);
        retx_tokens[path] <= starve_path[path] ? LenW'(0) : LenW'(16000);
      end
    end else if (now % 200 == 0) begin
      for (int path = 0; path < Paths; path++) begin
        path_tokens[path] <= (($urandom % 100) < token_low_percent) ? LenW'(urand(
            0, 2000
        )) : LenW'(16000);
        retx_tokens[path] <= (($urandom % 100) < token_low_percent) ? LenW'(urand(
            0, 2000
        )) : LenW'(16000);
      end
    end
  endtask

  task automatic issue_grant(int unsigned stream);
    grant_rsp_t value;
    value = '0;
    value.status = GrantOk;
    value.frame.kind = KindData;
    value.frame.stream = StreamW'(stream);
    value.frame.seq = model.streams[stream].next;
    grant_valid <= 1'b1;
    grant <= value;
    data_flight[stream]++;
    last_grant[stream] = now;
  endtask

  // A receiver that lost some packets, with occasional stale, early and
  // late reports
  task automatic random_report();
    report_t            value;
    stream_model        stream;
    int unsigned        index;
    bit          [31:0] span;
    index = $urandom % Streams;
    stream = model.streams[index];
    span = stream.next - stream.ack;
    value = '0;
    value.stream = StreamW'(index);
    value.path = (($urandom % 100) < 85) ? stream.path_a : 5'($urandom % Paths);
    value.loss_fraction = 16'($urandom);
    value.echo_time = time_now.tod[31:0] - urand(0, 3000);
    case ($urandom % 20)
      0: value.ack_point = stream.next + urand(1, 4);
      1, 2: value.ack_point = stream.ack - urand(0, 20);
      default: value.ack_point = stream.ack + ((span < 4) ? 0 : urand(0, span / 4));
    endcase
    if (($urandom % 100) < left_percent) begin
      bit [31:0] seq;
      seq = stream.base + urand(0, 40);
      bm_force[index][seq] = GrantLeftRing;
    end
    value.base = value.ack_point - urand(0, 80);
    if (($urandom % 4) == 0) value.base = value.ack_point + urand(0, (span > 1100) ? 1100 : span);
    for (int bit_index = 0; bit_index < LossMapBits; bit_index++) begin
      value.loss_map[bit_index] = (($urandom % 100) < loss_percent);
    end
    reports.push_back(value);
  endtask

  // ========================================================================
  // Directed helpers
  // ========================================================================

  task automatic wait_cycles(int unsigned number);
    repeat (number) @(posedge clk);
  endtask

  // Segment bound above SEGMENT, as the buffer manager gives it while the
  // ring holds packets written under a larger segment
  task automatic set_bound(int unsigned stream, int unsigned units);
    @(posedge clk);
    seg_bound[stream] <= SegUnitsW'(units);
    model.streams[stream].segment = units;
  endtask

  task automatic cfg_write_now(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    @(posedge clk);
    cfg_wr_valid <= 1'b1;
    cfg_wr <= '{addr: addr, data: data};
    @(posedge clk);
    cfg_wr_valid <= 1'b0;
    if (addr == RegProbeInterval) interval_ticks = data;
    for (int stream = 0; stream < Streams; stream++) begin
      // With an empty ring the buffer manager's bound follows SEGMENT
      if (addr == stream_reg(StreamW'(stream), StrSegment)) begin
        seg_bound[stream] <= data[SegUnitsW-1:0];
        model.streams[stream].segment = data;
      end
      if (addr == stream_reg(StreamW'(stream), StrNextSeq)) begin
        model.streams[stream].reset(data);
        bm_tail[stream] = data;
        bm_ack[stream]  = data;
      end
    end
  endtask

  task automatic set_mode(int unsigned stream, int unsigned path, bit ipv6, bit vlan);
    mode_commit_t value;
    value = '0;
    value.stream = StreamW'(stream);
    value.mode.path_a = PathW'(path);
    value.mode.ip_version = ip_version_e'(ipv6);
    value.mode.vlan = vlan;
    @(posedge clk);
    mode_valid  <= 1'b1;
    mode_commit <= value;
    @(posedge clk);
    mode_valid <= 1'b0;
    path_before[stream] = model.streams[stream].path_a;
    path_changed[stream] = now;
    model.streams[stream].path_a = 5'(path);
    model.streams[stream].ipv6   = ipv6;
    model.streams[stream].vlan   = vlan;
  endtask

  task automatic grants(int unsigned stream, int unsigned number);
    repeat (number) grant_queue.push_back(stream);
    while (grant_queue.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic send_report(int unsigned stream, bit [31:0] ack_point, bit [31:0] base,
                             bit [LossMapBits-1:0] map, int unsigned path, bit [31:0] echo);
    report_t value;
    value = '0;
    value.stream = StreamW'(stream);
    value.path = PathW'(path);
    value.ack_point = ack_point;
    value.base = base;
    value.loss_map = map;
    value.echo_time = echo;
    reports.push_back(value);
    while (reports.size() != 0) @(posedge clk);
  endtask

  // Waits for the model's stream to hold no pending packet
  task automatic settle(int unsigned limit);
    int unsigned quiet;
    int unsigned total;
    quiet = 0;
    total = 0;
    while ((quiet < limit) && (total < 20000)) begin
      bit busy;
      total++;
      @(posedge clk);
      busy = (answers.size() != 0) || req_valid;
      for (int port = 0; port < Ports; port++)
      busy |= port_busy[port] || (departures[port].size() != 0);
      for (int stream = 0; stream < Streams; stream++)
      busy |= (model.streams[stream].pending_count() != 0) &&
          !model.streams[stream].waiting() && (model.streams[stream].retransmitted() < Records);
      if (!busy) quiet++;
      else quiet = 0;
    end
  endtask

  function automatic bit [31:0] tod_low();
    return time_now.tod[31:0];
  endfunction

  function automatic void expect_state(int unsigned stream, bit [31:0] seq, pkt_state_e state,
                                       string what);
    if (model.streams[stream].state_of(seq) != state)
      fail($sformatf(
           "%s: stream %0d seq %0h is %s",
           what,
           stream,
           seq,
           model.streams[stream].state_of(
               seq
           ).name()
           ));
  endfunction

  task automatic apply_reset(int unsigned length);
    rst_n <= 1'b0;
    wait_cycles(length);
    for (int port = 0; port < Ports; port++) claim_open[port] = 1'b0;
    for (int stream = 0; stream < Streams; stream++) seg_bound[stream] <= SegUnitsW'(128);
    model.reset_all();
    model.ack_rejected = 0;
    model.retx_granted = 0;
    model.unrecoverable = 0;
    model.probes = 0;
    dut_rejected = 0;
    dut_granted = 0;
    dut_unrecoverable = 0;
    dut_probes = 0;
    clear_environment();
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  `include "tb_retx_tests.svh"

  // ========================================================================
  // Run
  // ========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    errors = 0;
    now = 0;
    model = new(Streams);
    traffic = 0;
    grant_percent = 0;
    report_gap = 16;
    loss_percent = 3;
    left_percent = 0;
    event_stall_percent = 0;
    token_low_percent = 0;
    ring_size = 4096;
    depart_delay = 40;
    data_delay = 0;
    depart_fixed = 0;
    answer_delay = 0;
    req_always = 0;
    interval_ticks = 1024;
    hold_unrec = 1;
    hold_tokens = 0;
    event_passed = 0;
    time_now = '0;
    cfg_wr_valid = 1'b0;
    cfg_wr = '0;
    for (int stream = 0; stream < Streams; stream++) seg_bound[stream] = SegUnitsW'(128);
    mode_valid = 1'b0;
    mode_commit = '0;
    report_valid = 1'b0;
    report = '0;
    grant_valid = 1'b0;
    grant = '0;
    req_ready = 1'b1;
    rsp_valid = 1'b0;
    rsp = '0;
    ack_ready = 1'b1;
    depart_valid = '0;
    for (int port = 0; port < Ports; port++) depart[port] = '0;
    for (int path = 0; path < Paths; path++) begin
      path_port[path]   = PortW'(path % Ports);
      starve_path[path] = 0;
    end
    for (int stream = 0; stream < Streams; stream++) begin
      path_before[stream]  = 0;
      path_changed[stream] = -1000;
    end
    unrec_hold_value = 1;
    claims_released = 0;
    for (int port = 0; port < Ports; port++) claim_open[port] = 1'b0;
    clear_environment();
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    run_test(test_name);
    finish_checks();
    $display("INFO %s: %0d budget claims released unused", test_name, claims_released);

    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

  // Activity, sampled on the free clock so that a closed gate is seen
  always @(posedge clk) begin
    if (rst_n) begin
      gate_cycles++;
      if (dut_active) gate_open_cycles++;
      if ((cfg_wr_valid || report_valid || (grant_valid && grant.status == GrantOk) ||
           rsp_valid || mode_valid || (req_valid && req_ready) ||
           (ack_valid && ack_ready) || (unrec_valid && unrec_ready)) && !dut_active)
        fail("input or handshake while the unit is inactive");
      if (ram_enable && !dut_active) fail("RAM enabled while the unit is inactive");
    end
  end

  // Cycle watchdog
  initial begin
    wait_cycles(2_000_000);
    fail("watchdog");
    $finish;
  end

  // With no traffic, no probe timer and no check owed, the gate must close
  // and stay closed across several ticks
  task automatic check_idle_gate();
    int unsigned waited;
    waited = 0;
    while (dut_active && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (dut_active) begin
      fail("gate still open 500 cycles after the traffic ended");
      return;
    end
    repeat (4 * TickDiv) begin
      @(posedge clk);
      if (dut_active) begin
        fail("gate opened with nothing to do");
        return;
      end
    end
    $display("INFO %s: gate closed %0d cycles after the traffic ended, open in %0d of %0d cycles",
             test_name, waited, gate_open_cycles, gate_cycles);
  endtask

  task automatic finish_checks();
    traffic = 0;
    hold_unrec = 1;
    unrec_hold_value = 1;
    hold_tokens = 1;
    if (interval_ticks != 0) cfg_write_now(RegProbeInterval, 0);
    wait_cycles(200);
    settle(300);
    check_idle_gate();
    for (int stream = 0; stream < Streams; stream++) begin
      stream_model state;
      state = model.streams[stream];
      if ((state.pending_count() != 0) && (state.retransmitted() < Records))
        fail($sformatf("stream %0d keeps %0d pending packets", stream, state.pending_count()));
      if (ack_seen[stream] && (last_ack[stream] != {state.ack, state.base}))
        fail($sformatf(
             "stream %0d last ACK update A %0h B %0h, model A %0h B %0h",
             stream,
             last_ack[stream][63:32],
             last_ack[stream][31:0],
             state.ack,
             state.base
             ));
      if (!ack_seen[stream] && ({state.ack, state.base} != 64'd0) && (state.history.size() > 1))
        fail($sformatf("stream %0d never sent its ACK point", stream));
    end
    if (dut_rejected != model.ack_rejected)
      fail($sformatf("ACK_REJECTED %0d, model %0d", dut_rejected, model.ack_rejected));
    if (dut_granted != model.retx_granted)
      fail($sformatf("RETX_GRANTED %0d, model %0d", dut_granted, model.retx_granted));
    if (dut_unrecoverable != model.unrecoverable)
      fail($sformatf("UNRECOVERABLE %0d, model %0d", dut_unrecoverable, model.unrecoverable));
    if (dut_probes != model.probes)
      fail($sformatf("PROBES %0d, model %0d", dut_probes, model.probes));
    if (charges.size() != 0) fail($sformatf("%0d charges missing", charges.size()));
    for (int stream = 0; stream < Streams; stream++) begin
      $display("INFO %s: stream %0d A %0h B %0h N %0h pending %0d retransmitted %0d", test_name,
               stream, model.streams[stream].ack, model.streams[stream].base,
               model.streams[stream].next, model.streams[stream].pending_count(),
               model.streams[stream].retransmitted());
    end
    $display("INFO %s: %0d checks, %0d granted, %0d events (%0d passed), %0d probes", test_name,
             request_count, dut_granted, dut_unrecoverable, event_passed, dut_probes);
  endtask

endmodule
