// ==========================================================================
// tb_bufmgr.sv : buffer manager unit testbench
// ==========================================================================

module tb_bufmgr;

  import jsn_pkg::*;
  import jsn_bufmgr_pkg::OpScan;
  import jsn_bufmgr_pkg::OpCommit;
  import jsn_bufmgr_pkg::OpClose;
  import jsn_bufmgr_ref_pkg::*;

  // TB_STREAMS builds the small configuration with more streams
  function automatic jsn_cfg_t tb_cfg();
    jsn_cfg_t cfg;
    cfg = JsnCfgSmall;
`ifdef TB_STREAMS
    cfg.num_streams = `TB_STREAMS;
`endif
    return cfg;
  endfunction

  localparam jsn_cfg_t Cfg = tb_cfg();
  localparam int Streams = Cfg.num_streams;
  localparam int Reads = Cfg.num_reads_tracked;
  localparam int Ports = Cfg.num_ports;
  localparam int Paths = Cfg.num_paths;
  localparam int Contexts = Cfg.num_parity_ctx;
  localparam int Stall = 200;
  localparam int RegisterBound = 32;
  localparam int AckBound = 40;
  localparam int CommitBound = 64;

  // ========================================================================
  // Settings
  // ========================================================================

  string                        test_name;
  int unsigned                  seed;
  int unsigned                  cycles;
  int unsigned                  tick_div;
  int unsigned                  retention;
  int unsigned                  resets;
  int unsigned                  error_percent;
  int unsigned                  load;
  int unsigned                  idle_streams;
  int unsigned                  idle_ring_log2;
  bit                           check_late;
  bit                           parity;
  int unsigned                  group_timeout;
  bit                           strict;
  int unsigned                  burst_streams;
  int unsigned                  ring_all;
  int unsigned                  packets_min;
  int unsigned                  alloc_rate;

  int unsigned                  ring_pattern      [8] = '{1, 2, 3, 1, 2, 3, 2, 3};
  int unsigned                  ring_log2         [Streams];

  // ========================================================================
  // Design under test
  // ========================================================================

  logic                         clk;
  logic                         rst_n;
  time_t                        time_now;
  logic                         cfg_wr_valid;
  cfg_write_t                   cfg_wr;
  logic                         alloc_req_valid;
  logic                         alloc_req_ready;
  alloc_req_t                   alloc_req;
  logic                         alloc_rsp_valid;
  alloc_rsp_t                   alloc_rsp;
  logic         [SegUnitsW-1:0] seg_bound          [Streams];
  logic                         commit_valid;
  logic                         commit_ready;
  commit_req_t                  commit_req;
  logic                         commit_rsp_valid;
  commit_rsp_t                  commit_rsp;
  logic                         grant_req_valid;
  logic                         grant_req_ready;
  grant_req_t                   grant_req;
  logic                         grant_rsp_valid;
  grant_rsp_t                   grant_rsp;
  logic                         retx_req_valid;
  logic                         retx_req_ready;
  grant_req_t                   retx_req;
  logic                         retx_rsp_valid;
  grant_rsp_t                   retx_rsp;
  logic                         read_req_valid;
  frame_req_t                   read_req;
  logic                         read_done_valid;
  read_done_t                   read_done;
  logic                         ack_valid;
  logic                         ack_ready;
  ack_t                         ack_req;
  logic                         mode_commit_valid;
  logic                         mode_commit_ready;
  logic                         mode_commit_refused;
  mode_commit_t                 mode_commit;
  logic           [Paths-1:0][PortW-1:0] path_port;
  logic                         group_close_valid;
  group_close_t                 group_close;
  logic           [Ports-1:0]   parity_done_valid;
  parity_done_t                 parity_done          [Ports];
  logic           [Ports-1:0]   depart_valid;
  depart_t                      depart               [Ports];
  logic                         status_req_valid;
  logic                         status_req_ready;
  logic           [StreamW-1:0] status_req_stream;
  logic                         status_rsp_valid;
  stream_state_t                status_rsp;
  logic                         sendable_valid;
  sendable_note_t               sendable;
  logic                         event_valid;
  event_t                       event_data;
  count_pulse_t                 count;
  logic                         dut_active;
  logic                         dut_clk;
  logic                         stat_reclaim_valid;
  stat_stream_t                 stat_reclaim;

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

  jsn_bufmgr #(
      .Cfg(Cfg)
  ) dut (
      .clk                (dut_clk),
      .rst_n              (rst_n),
      .time_i             (time_now),
      .cfg_wr_valid_i     (cfg_wr_valid),
      .cfg_wr_i           (cfg_wr),
      .alloc_req_valid_i  (alloc_req_valid),
      .alloc_req_ready_o  (alloc_req_ready),
      .alloc_req_i        (alloc_req),
      .alloc_rsp_valid_o  (alloc_rsp_valid),
      .alloc_rsp_o        (alloc_rsp),
      .commit_valid_i     (commit_valid),
      .commit_ready_o     (commit_ready),
      .commit_i           (commit_req),
      .commit_rsp_valid_o (commit_rsp_valid),
      .commit_rsp_o       (commit_rsp),
      .grant_req_valid_i  (grant_req_valid),
      .grant_req_ready_o  (grant_req_ready),
      .grant_req_i        (grant_req),
      .grant_rsp_valid_o  (grant_rsp_valid),
      .grant_rsp_o        (grant_rsp),
      .retx_req_valid_i   (retx_req_valid),
      .retx_req_ready_o   (retx_req_ready),
      .retx_req_i         (retx_req),
      .retx_rsp_valid_o   (retx_rsp_valid),
      .retx_rsp_o         (retx_rsp),
      .read_req_valid_o   (read_req_valid),
      .read_req_o         (read_req),
      .read_done_valid_i  (read_done_valid),
      .read_done_i        (read_done),
      .ack_valid_i        (ack_valid),
      .ack_ready_o        (ack_ready),
      .ack_i              (ack_req),
      .mode_commit_valid_i(mode_commit_valid),
      .mode_commit_ready_o(mode_commit_ready),
      .mode_commit_refused_o(mode_commit_refused),
      .mode_commit_i      (mode_commit),
      .path_port_i        (path_port),
      .group_close_valid_o(group_close_valid),
      .group_close_o      (group_close),
      .parity_done_valid_i(parity_done_valid),
      .parity_done_i      (parity_done),
      .depart_valid_i     (depart_valid),
      .depart_i           (depart),
      .status_req_valid_i (status_req_valid),
      .status_req_ready_o (status_req_ready),
      .status_req_stream_i(status_req_stream),
      .status_rsp_valid_o (status_rsp_valid),
      .status_rsp_o       (status_rsp),
      .sendable_valid_o   (sendable_valid),
      .sendable_o         (sendable),
      .event_valid_o      (event_valid),
      .event_o            (event_data),
      .count_o            (count),
      .active_o           (dut_active),
      .stat_reclaim_valid_o(stat_reclaim_valid),
      .stat_reclaim_o     (stat_reclaim),
      .seg_bound_o        (seg_bound)
  );

  // RAM enables of the pointer table, the configuration store, the group
  // RAM and the group tick RAM
  logic ram_enable;

  assign ram_enable = dut.s0_valid_q || dut.table_write || dut.u_cfg.write ||
      dut.u_group.group_read_en || (dut.u_group.s3_valid_q && dut.u_group.s3_write_q) ||
      dut.u_group.tick_write || dut.u_group.walk_read;

  // ========================================================================
  // Clock, reset and time
  // ========================================================================

  bufmgr_model model;
  int unsigned cycle;
  int unsigned tick_count;
  bit [31:0] ticks_before[3];
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Registered like the time base: the pulse comes with the new tick value
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tick_count + 1 >= tick_div) begin
      tick_count     <= 0;
      time_now.tick  <= 1'b1;
      time_now.ticks <= time_now.ticks + 1;
    end else begin
      tick_count    <= tick_count + 1;
      time_now.tick <= 1'b0;
    end
    time_now.cycle <= time_now.cycle + 1;
    time_now.tod   <= time_now.tod + 64'd16;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ========================================================================
  // Request queues and drivers
  // ========================================================================

  typedef struct {
    int unsigned stream;
    bit [31:0]   slot;
    bit          write_error;
    int unsigned due;
  } commit_item_t;

  typedef struct {
    int unsigned tag;
    int unsigned stream;
    bit [31:0]   slot;
    int unsigned due;
  } pending_read_t;

  int unsigned   alloc_queue  [$];
  commit_item_t  commit_queue [$];
  grant_req_t    grant_queue  [$];
  grant_req_t    retx_queue   [$];
  ack_t          ack_queue    [$];
  mode_commit_t  mode_queue   [$];
  int unsigned   status_queue [$];
  cfg_write_t    cfg_queue    [$];
  int unsigned   tb_segment   [Streams];
  pending_read_t pending_reads[$];
  bit            read_hold;
  int unsigned   read_release;
  bit            commit_hold;
  int unsigned   register_gap;
  localparam int unsigned RegisterGap = 8;

  // Each driver keeps its request until the handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_req_valid   <= 1'b0;
      commit_valid      <= 1'b0;
      grant_req_valid   <= 1'b0;
      retx_req_valid    <= 1'b0;
      ack_valid         <= 1'b0;
      mode_commit_valid <= 1'b0;
      status_req_valid  <= 1'b0;
      cfg_wr_valid      <= 1'b0;
      read_done_valid   <= 1'b0;
      register_gap      <= 0;
    end else begin
      if (alloc_req_valid && alloc_req_ready) alloc_req_valid <= 1'b0;
      if ((!alloc_req_valid || alloc_req_ready) && alloc_queue.size() > 0) begin
        int unsigned stream;
        stream = alloc_queue.pop_front();
        alloc_req_valid   <= 1'b1;
        alloc_req.stream  <= StreamW'(stream);
        alloc_req.segment <= SegUnitsW'(tb_segment[stream]);
      end

      if (commit_valid && commit_ready) commit_valid <= 1'b0;
      if ((!commit_valid || commit_ready) && commit_queue.size() > 0 && !commit_hold &&
          commit_queue[0].due <= cycle) begin
        commit_item_t item;
        item = commit_queue.pop_front();
        commit_valid           <= 1'b1;
        commit_req.stream      <= StreamW'(item.stream);
        commit_req.slot        <= item.slot;
        commit_req.write_error <= item.write_error;
      end

      if (grant_req_valid && grant_req_ready) grant_req_valid <= 1'b0;
      if ((!grant_req_valid || grant_req_ready) && grant_queue.size() > 0) begin
        grant_req_valid <= 1'b1;
        grant_req       <= grant_queue.pop_front();
      end

      if (retx_req_valid && retx_req_ready) retx_req_valid <= 1'b0;
      if ((!retx_req_valid || retx_req_ready) && retx_queue.size() > 0) begin
        retx_req_valid <= 1'b1;
        retx_req       <= retx_queue.pop_front();
      end

      if (ack_valid && ack_ready) ack_valid <= 1'b0;
      if ((!ack_valid || ack_ready) && ack_queue.size() > 0) begin
        ack_valid <= 1'b1;
        ack_req   <= ack_queue.pop_front();
      end

      // Register requests come one at a time from APB, which takes several
      // cycles between the end of one access and the next request
      if ((mode_commit_valid && mode_commit_ready) || (status_req_valid && status_req_ready))
        register_gap <= RegisterGap;
      else if (register_gap > 0) register_gap <= register_gap - 1;

      if (mode_commit_valid && mode_commit_ready) mode_commit_valid <= 1'b0;
      if ((!mode_commit_valid || mode_commit_ready) && mode_queue.size() > 0 &&
          register_gap == 0 && !(status_req_valid && !status_req_ready) &&
          !(mode_commit_valid || status_req_valid)) begin
        mode_commit_valid <= 1'b1;
        mode_commit       <= mode_queue.pop_front();
      end

      if (status_req_valid && status_req_ready) status_req_valid <= 1'b0;
      if (!status_req_valid && !mode_commit_valid && status_queue.size() > 0 &&
          register_gap == 0 && mode_queue.size() == 0) begin
        status_req_valid  <= 1'b1;
        status_req_stream <= StreamW'(status_queue.pop_front());
      end

      // Configuration writes come at most every other cycle, as from APB
      cfg_wr_valid <= 1'b0;
      if (!cfg_wr_valid && cfg_queue.size() > 0) begin
        cfg_wr_valid <= 1'b1;
        cfg_wr       <= cfg_queue.pop_front();
      end

      // One read done per cycle, the earliest due first
      read_done_valid <= 1'b0;
      if (!read_hold || read_release > 0) begin
        int pick;
        pick = -1;
        foreach (pending_reads[i]) begin
          if (pending_reads[i].due <= cycle &&
              (pick < 0 || pending_reads[i].due < pending_reads[pick].due))
            pick = i;
        end
        if (pick >= 0) begin
          read_done_valid    <= 1'b1;
          read_done.read_tag <= ReadTagW'(pending_reads[pick].tag);
          read_done.error    <= 1'b0;
          pending_reads.delete(pick);
          if (read_hold) read_release--;
        end
      end
    end
  end

  // Release the read of one slot now, for directed cases
  task automatic release_read(int unsigned stream, bit [31:0] slot);
    foreach (pending_reads[i]) begin
      if (pending_reads[i].stream == stream && pending_reads[i].slot == slot) begin
        pending_reads[i].due = 0;
        read_release++;
        while (read_release > 0) @(posedge clk);
        return;
      end
    end
    fail($sformatf("no read of stream %0d slot %0d to release", stream, slot));
  endtask

  // ========================================================================
  // Monitor and checks
  // ========================================================================

  grant_rsp_t     expect_grant      [$];
  grant_rsp_t     expect_retx       [$];
  frame_req_t     expect_read       [$];
  stream_state_t  expect_status     [$];
  sendable_note_t expect_note       [$];
  event_t         expect_event      [$];
  commit_item_t   accepted_commits  [$];
  int unsigned    alloc_pending     [$];
  longint         seen_granted;
  longint         seen_drop;
  longint         seen_early;
  longint         seen_reclaimed;
  longint         reclaim_pulses;
  longint         reclaim_multi;
  int unsigned    reclaim_seen      [Streams][$];
  longint         gate_cycles;
  longint         gate_open_cycles;
  int unsigned    stall_alloc;
  int unsigned    stall_commit;
  int unsigned    stall_grant;
  int unsigned    stall_retx;
  int unsigned    stall_ack;
  int unsigned    stall_mode;
  int unsigned    stall_status;
  longint         wait_in_flight;
  longint         wait_backpressure;
  longint         commit_holds;
  longint         seen_write_error;
  longint         event_count_total;
  longint         commit_wait_run;
  longint         commit_wait_longest;
  longint         commits_done;
  longint         alloc_done_count;
  grant_rsp_t     last_grant;
  grant_rsp_t     last_retx;

  // Sendable notes, write drop events and stops of each stream
  longint     notes_seen      [Streams];
  longint     write_drops_seen[Streams];
  longint     stops_seen      [Streams];

  function automatic void compare_frame(string what, frame_req_t actual, frame_req_t expected);
    frame_req_t masked;
    masked          = actual;
    masked.read_tag = expected.read_tag;
    if (masked !== expected) fail($sformatf("%s frame %p, expected %p", what, actual, expected));
  endfunction

  typedef struct {
    bit               alloc;
    bit [StreamW-1:0] alloc_stream;
    bit               commit;
    commit_req_t      commit_req;
    bit               ack;
    ack_t             ack_req;
    bit               grant;
    grant_req_t       grant_req;
    bit               retx;
    grant_req_t       retx_req;
    bit               mode;
    mode_commit_t     mode_req;
    bit               mode_refused;
    longint           mode_cycle;
    bit               status;
    bit [StreamW-1:0] status_stream;
  } handshakes_t;

  handshakes_t last;

  // Parity groups as the pacer and the framers see them
  typedef struct {
    frame_req_t  frame;
    int unsigned due;
  } egress_t;

  typedef struct {
    parity_done_t done;
    int unsigned  due;
  } done_item_t;

  egress_t     egress_queue    [Ports][$];
  done_item_t  done_queue      [Ports][$];
  bit          framer_hold;
  bit          done_hold;
  bit          auto_parity;
  int unsigned owed_count      [Streams][2];
  int unsigned owed_path       [Streams][2];
  longint      last_grant_issue[Streams];
  longint      closes_seen     [Streams];
  longint      seen_refused;
  longint      timeout_longest;
  bit          last_refused;
  longint      refused_seen_count;
  longint      parity_done_count;
  localparam int unsigned CloseLatency = 12;

  always @(posedge clk) begin
    string message;
    if (rst_n) begin
      model.cycle_now = longint'(cycle);

      // Departures and parity frames done reach the model before the
      // handshakes of the cycle before, as in the design's flops
      for (int port = 0; port < Ports; port++) begin
        if (depart_valid[port] && depart[port].in_group) begin
          message = model.depart(int'(depart[port].stream), int'(depart[port].slot));
          if (message != "") fail(message);
        end
        if (parity_done_valid[port]) begin
          parity_done_count++;
          message = model.parity_done(port, int'(parity_done[port].stream),
                                      int'(parity_done[port].slot), int'(parity_done[port].ctx),
                                      longint'(cycle));
          if (message != "") fail(message);
        end
      end

      // Timeout close, observed at its decision in stage 2
      if (dut.s2_valid_q && dut.s2_q.op == OpClose) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (dut.u_group.close_now[slot]) begin
            message = model.timeout_close(int'(dut.s2_q.stream), slot, time_now.ticks);
            if (message != "") fail(message);
          end
        end
      end

      // Group closes, matched by stream and slot
      if (group_close_valid) begin
        message = model.match_close(group_close);
        if (message != "") fail(message);
        closes_seen[int'(group_close.stream)]++;
        owed_count[int'(group_close.stream)][int'(group_close.slot)] += int'(group_close.count);
        owed_path[int'(group_close.stream)][int'(group_close.slot)] = int'(group_close.path);
      end
      foreach (model.expect_close[i]) begin
        if (longint'(cycle) - model.expect_close[i].due > longint'(CloseLatency)) begin
          fail($sformatf("close of stream %0d slot %0d not sent", model.expect_close[i].stream,
                         model.expect_close[i].slot));
          model.expect_close.delete(i);
          break;
        end
      end

      // Read done
      if (read_done_valid) begin
        message = model.read_done(int'(read_done.read_tag));
        if (message != "") fail(message);
      end

      // Release by age, observed at the scan decision in stage 2
      if (dut.s2_valid_q && dut.s2_q.op == OpScan && dut.result.age_release) begin
        if (dut.s2_q.now != ticks_before[2])
          fail($sformatf(
               "scan used tick %0d, the tick at its issue was %0d", dut.s2_q.now, ticks_before[2]));
        message = model.age_release(int'(dut.s2_q.stream), dut.pointers_next.tail, dut.s2_q.now,
                                    check_late);
        if (message != "") fail(message);
      end

      // A commit never waits in the holding register
      if (dut.s2_valid_q && dut.s2_q.op == OpCommit && !dut.result.commit_done) begin
        commit_holds++;
        fail($sformatf("commit of stream %0d held in the commit register", dut.s2_q.stream));
      end

      // Alloc completion
      if (alloc_rsp_valid) begin
        alloc_rsp_t expected;
        bit         drop;
        event_t     drop_event;
        if (alloc_pending.size() == 0) begin
          fail("alloc response without a request");
        end else begin
          int unsigned stream;
          stream  = alloc_pending.pop_front();
          message = model.alloc_complete(stream, expected, drop, drop_event);
          if (message != "") fail(message);
          else if (alloc_rsp !== expected)
            fail($sformatf("alloc response %p, expected %p", alloc_rsp, expected));
          if (drop) begin
            expect_event.push_back(drop_event);
            expect_note.push_back('{stream: StreamW'(stream), dropped: 1'b1});
          end
          alloc_done_count++;
          stall_alloc = 0;
          commit_queue.push_back('{stream: stream, slot: alloc_rsp.slot,
                                 write_error: pick_write_error(stream) ||
                                              bad_slot(stream, alloc_rsp.slot),
                                 due: cycle + $urandom_range(1, 30)});
        end
      end

      // Commit responses, in commit order
      if (commit_rsp_valid) begin
        if (accepted_commits.size() == 0) begin
          fail("commit response without a request");
        end else begin
          commit_item_t item;
          commit_rsp_t  expected;
          bit           note;
          bit           drop_valid;
          event_t       drop_event;
          item = accepted_commits.pop_front();
          stall_commit = 0;
          commits_done++;
          message = model.commit_complete(item.stream, item.slot, item.write_error, note,
                                          expected, drop_valid, drop_event);
          if (message != "") fail(message);
          else if (commit_rsp !== expected)
            fail($sformatf("commit response %p, expected %p", commit_rsp, expected));
          if (note) expect_note.push_back('{stream: StreamW'(item.stream), dropped: 1'b0});
          if (drop_valid) expect_event.push_back(drop_event);
          if (commit_rsp.dropped) seen_write_error++;
          if (commit_rsp.stopped) stops_seen[int'(commit_rsp.stream)]++;
        end
      end

      // Handshakes of the cycle before. An alloc or commit answers five
      // cycles after its issue, and the next operation on its stream may
      // issue one cycle earlier, so the model takes handshakes one cycle
      // late to keep the design's order.
      if (last.alloc) alloc_pending.push_back(int'(last.alloc_stream));
      if (last.commit)
        accepted_commits.push_back('{stream: int'(last.commit_req.stream),
                                   slot: last.commit_req.slot,
                                   write_error: last.commit_req.write_error, due: cycle});
      if (last.ack) model.ack(int'(last.ack_req.stream), last.ack_req.ack_point, last.ack_req.base);
      if (last.grant) begin
        grant_rsp_t rsp;
        if (model.reads_count() >= Reads) fail("grant accepted with every read tag in use");
        if (last.grant_req.kind == KindParity)
          rsp = model.parity_grant(int'(last.grant_req.stream), int'(last.grant_req.slot),
                                   last.grant_req.port, last.grant_req.deadline);
        else
          rsp = model.grant(
            int'(last.grant_req.stream),
            last.grant_req.port,
            last.grant_req.path,
            last.grant_req.deadline,
            ticks_before[0],
            int'(last.grant_req.slot)
          );
        expect_grant.push_back(rsp);
        if (rsp.status == GrantOk) expect_read.push_back(rsp.frame);
      end
      if (last.retx) begin
        grant_rsp_t rsp;
        if (model.reads_count() >= Reads) fail("retransmit check accepted with every tag in use");
        if (last.retx_req.kind == KindProbe)
          rsp = model.probe(int'(last.retx_req.stream), last.retx_req.port, last.retx_req.path,
                            last.retx_req.seq);
        else
          rsp = model.retx(int'(last.retx_req.stream), last.retx_req.port, last.retx_req.seq,
                           last.retx_req.path);
        expect_retx.push_back(rsp);
        if (rsp.status == GrantOk) expect_read.push_back(rsp.frame);
      end
      if (last.mode) begin
        bit refused;
        refused = model.mode_commit(int'(last.mode_req.stream), last.mode_req.mode,
                                    last.mode_cycle);
        if (refused != last.mode_refused)
          fail($sformatf(
               "mode commit of stream %0d refused %0d, expected %0d",
               last.mode_req.stream,
               last.mode_refused,
               refused
               ));
        last_refused = last.mode_refused;
        if (last.mode_refused) refused_seen_count++;
      end
      if (last.status) expect_status.push_back(model.status(int'(last.status_stream)));

      // Responses
      if (grant_rsp_valid) begin
        if (expect_grant.size() == 0) fail("grant response without a request");
        else begin
          grant_rsp_t expected;
          expected = expect_grant.pop_front();
          if (grant_rsp.status != expected.status)
            fail($sformatf(
                 "grant status %s, expected %s", grant_rsp.status.name(), expected.status.name()));
          if (expected.status == GrantOk) begin
            compare_frame("grant", grant_rsp.frame, expected.frame);
            if (!read_req_valid || read_req !== grant_rsp.frame)
              fail("grant response and read request differ");
          end else if (grant_rsp.frame !== expected.frame) begin
            fail($sformatf("grant frame %p, expected %p", grant_rsp.frame, expected.frame));
          end
          last_grant = grant_rsp;
        end
      end
      if (retx_rsp_valid) begin
        if (expect_retx.size() == 0) fail("retransmit response without a request");
        else begin
          grant_rsp_t expected;
          expected = expect_retx.pop_front();
          if (retx_rsp.status != expected.status)
            fail($sformatf(
                 "retransmit status %s, expected %s", retx_rsp.status.name(), expected.status.name()
                 ));
          if (expected.status == GrantOk) begin
            compare_frame("retransmit", retx_rsp.frame, expected.frame);
            if (!read_req_valid || read_req !== retx_rsp.frame)
              fail("retransmit response and read request differ");
          end else if (retx_rsp.frame !== expected.frame) begin
            fail($sformatf("retransmit frame %p, expected %p", retx_rsp.frame, expected.frame));
          end
          last_retx = retx_rsp;
        end
      end
      if (read_req_valid) begin
        if (expect_read.size() == 0) fail("read request without a grant");
        else begin
          frame_req_t expected;
          expected = expect_read.pop_front();
          compare_frame("read request", read_req, expected);
          egress_queue[model.port_of(read_req.path)].push_back('{frame: read_req,
                                                                 due: cycle + $urandom_range(2, 40)});
          if (read_req.kind != KindProbe && read_req.kind != KindParity) begin
            message = model.bind_tag(int'(read_req.stream), read_req.slot, int'(read_req.read_tag));
            if (message != "") fail(message);
            pending_reads.push_back('{tag: 32'(read_req.read_tag), stream: 32'(read_req.stream),
                                    slot: read_req.slot,
                                    due:
                                    cycle
                                    + (
                                    (
                                    $urandom_range(9) == 0
                                    ) ?
                                    $urandom_range(100, 300)
                                    : $urandom_range(
                                        1, 60
                                    )
                                    )
                                    });
          end
        end
      end
      if (status_rsp_valid) begin
        if (expect_status.size() == 0) fail("status response without a request");
        else begin
          stream_state_t expected;
          expected = expect_status.pop_front();
          if (status_rsp !== expected)
            fail($sformatf("status %p, expected %p", status_rsp, expected));
        end
      end
      if (sendable_valid) begin
        if (expect_note.size() == 0) fail("sendable note not expected");
        else begin
          sendable_note_t expected;
          expected = expect_note.pop_front();
          if (sendable !== expected) fail($sformatf("note %p, expected %p", sendable, expected));
          if (!sendable.dropped) notes_seen[int'(sendable.stream)]++;
        end
      end
      if (event_valid) begin
        if (expect_event.size() == 0) fail($sformatf("event %p not expected", event_data));
        else begin
          event_t expected;
          expected = expect_event.pop_front();
          if (event_data !== expected)
            fail($sformatf("event %p, expected %p", event_data, expected));
          if (event_data.kind == EvDropWrite || event_data.kind == EvDropWriteStop) begin
            write_drops_seen[int'(event_data.stream)]++;
            event_count_total += longint'(event_data.count);
          end
        end
      end

      // Counters never run ahead of the model
      seen_granted += longint'(count[CntPacketsGranted]);
      seen_drop += longint'(count[CntDropOldest]);
      seen_early += longint'(count[CntEarlyReclaim]);

      // Early releases per operation, matched per stream against the model
      if (stat_reclaim_valid) begin
        if (32'(stat_reclaim.stream) >= Streams || stat_reclaim.amount == '0)
          fail($sformatf("reclaim statistic of stream %0d amount %0d", stat_reclaim.stream,
                         stat_reclaim.amount));
        else reclaim_seen[int'(stat_reclaim.stream)].push_back(int'(stat_reclaim.amount));
        seen_reclaimed += longint'(stat_reclaim.amount);
        reclaim_pulses++;
        if (stat_reclaim.amount > 1) reclaim_multi++;
      end
      for (int stream = 0; stream < Streams; stream++) begin
        while (reclaim_seen[stream].size() != 0 && model.early_amounts[stream].size() != 0) begin
          int unsigned actual;
          int unsigned expected;
          actual   = reclaim_seen[stream].pop_front();
          expected = model.early_amounts[stream].pop_front();
          if (actual != expected)
            fail($sformatf("stream %0d released %0d packets early in one operation, expected %0d",
                           stream, actual, expected));
        end
        if (reclaim_seen[stream].size() > 1)
          fail($sformatf("stream %0d reclaim statistic ahead of the model", stream));
      end
      if (seen_early > seen_reclaimed)
        fail($sformatf("EARLY_RECLAIM %0d ahead of the reclaim statistics %0d", seen_early,
                       seen_reclaimed));
      seen_refused += longint'(count[CntCommitRefused]);
      if (seen_refused > model.count_refused)
        fail($sformatf("%0d refused commits counted, %0d expected", seen_refused,
                       model.count_refused));
      if (seen_granted > model.count_granted || seen_drop > model.count_drop ||
          seen_early > model.count_early)
        fail($sformatf(
             "counters granted %0d drop %0d early %0d ahead of %0d %0d %0d",
             seen_granted,
             seen_drop,
             seen_early,
             model.count_granted,
             model.count_drop,
             model.count_early
             ));
      if ((count & ~((1 << CntPacketsGranted) | (1 << CntDropOldest) | (1 << CntEarlyReclaim) |
                     (1 << CntCommitRefused))) != '0)
        fail("counter pulse on a counter of another unit");

      // Invariants and release by age
      message = model.invariants();
      if (message != "") fail(message);
      if (check_late) begin
        message = model.age_overdue(time_now.ticks);
        if (message != "") fail(message);
      end
      message = model.timeout_overdue(time_now.ticks, longint'(cycle),
                                      longint'(2 * Streams) + longint'(tick_div),
                                      timeout_longest);
      if (message != "") fail(message);

      // Progress
      if (alloc_pending.size() > 0) begin
        alloc_action_e action;
        stream_model   st;
        action = model.alloc_action(alloc_pending[0]);
        st     = model.streams[alloc_pending[0]];
        if (action != AllocWait) stall_alloc++;
        else begin
          stall_alloc = 0;
          if (model.in_flight(alloc_pending[0], st.head - st.slots())) wait_in_flight++;
          else if (st.mode.overflow == OvfBackpressure) wait_backpressure++;
        end
      end else begin
        stall_alloc = 0;
      end
      if (accepted_commits.size() > 0) stall_commit++;
      else stall_commit = 0;

      // Each waiting request has its own bound
      stall_grant  = (grant_req_valid && !grant_req_ready && model.reads_count() < Reads) ?
                     stall_grant + 1 : 0;
      stall_retx   = (retx_req_valid && !retx_req_ready && model.reads_count() < Reads) ?
                     stall_retx + 1 : 0;
      stall_ack = (ack_valid && !ack_ready) ? stall_ack + 1 : 0;
      stall_mode = (mode_commit_valid && !mode_commit_ready) ? stall_mode + 1 : 0;
      stall_status = (status_req_valid && !status_req_ready) ? stall_status + 1 : 0;
      if (stall_mode >= RegisterBound || stall_status >= RegisterBound)
        fail($sformatf(
             "register request waited: mode %0d status %0d cycles", stall_mode, stall_status));
      if (stall_alloc > Stall) fail("alloc not completed although the ring has room");

      // Every commit on the port is taken within CommitBound cycles, and in
      // the strict runs every release keeps the retention rule
      if (commit_valid && !commit_ready) begin
        commit_wait_run++;
        if (commit_wait_run > commit_wait_longest) commit_wait_longest = commit_wait_run;
        if (commit_wait_run == longint'(CommitBound) + 1)
          fail($sformatf("commit of stream %0d waited more than %0d cycles on the port",
                         commit_req.stream, CommitBound));
      end else begin
        commit_wait_run = 0;
      end
      if (model.retention_breach != "") begin
        fail(model.retention_breach);
        model.retention_breach = "";
      end
      if (stall_commit > Stall) fail("commit not completed");
      if (stall_grant > Stall || stall_retx > Stall || stall_ack > Stall || stall_mode > Stall ||
          stall_status > Stall)
        fail($sformatf(
             "request not accepted: grant %0d retx %0d ack %0d mode %0d status %0d",
             stall_grant,
             stall_retx,
             stall_ack,
             stall_mode,
             stall_status
             ));
    end
    ticks_before[2]    = ticks_before[1];
    ticks_before[1]    = ticks_before[0];
    ticks_before[0]    = time_now.ticks;
    last.alloc         = rst_n && alloc_req_valid && alloc_req_ready;
    last.alloc_stream  = alloc_req.stream;
    last.commit        = rst_n && commit_valid && commit_ready;
    last.commit_req    = commit_req;
    last.ack           = rst_n && ack_valid && ack_ready;
    last.ack_req       = ack_req;
    last.grant         = rst_n && grant_req_valid && grant_req_ready;
    last.grant_req     = grant_req;
    if (last.grant) last_grant_issue[int'(grant_req.stream)] = longint'(cycle);
    last.retx          = rst_n && retx_req_valid && retx_req_ready;
    last.retx_req      = retx_req;
    last.mode          = rst_n && mode_commit_valid && mode_commit_ready;
    last.mode_req      = mode_commit;
    last.mode_refused  = mode_commit_refused;
    last.mode_cycle    = longint'(cycle);
    last.status        = rst_n && status_req_valid && status_req_ready;
    last.status_stream = status_req_stream;
  end

  // ========================================================================
  // Framers and pacer for parity groups
  // ========================================================================

  // Each port sends its granted frames in grant order. A member's first
  // beat is its departure, and the last parity frame of a group is
  // followed by its parity done. A parity done is held while a grant of
  // its stream was issued in the last four cycles, because the model takes
  // a grant at its issue and the design checks the slot three cycles later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depart_valid      <= '0;
      parity_done_valid <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        depart_valid[port]      <= 1'b0;
        parity_done_valid[port] <= 1'b0;
        if (!framer_hold && egress_queue[port].size() > 0 &&
            egress_queue[port][0].due <= cycle && $urandom_range(3) == 0) begin
          frame_req_t frame;
          frame = egress_queue[port].pop_front().frame;
          depart_valid[port] <= 1'b1;
          depart[port] <= '{port: PortW'(port), kind: frame.kind, stream: frame.stream,
                            path: frame.path,
                            in_group: frame.kind == KindData && frame.group_r != '0,
                            slot: frame.group_slot, seq: frame.seq, time_low: cycle,
                            bytes: '0};
          if (frame.kind == KindParity && frame.group_last)
            done_queue[port].push_back('{done: '{stream: frame.stream, slot: frame.group_slot,
                                                 ctx: frame.group_ctx, count: frame.group_r,
                                                 length: LenW'(200)},
                                         due: cycle + $urandom_range(1, 20)});
        end
        if (!done_hold && done_queue[port].size() > 0 && done_queue[port][0].due <= cycle &&
            longint'(cycle) - last_grant_issue[int'(done_queue[port][0].done.stream)] > 4) begin
          parity_done_valid[port] <= 1'b1;
          parity_done[port]       <= done_queue[port].pop_front().done;
        end
      end
    end
  end

  // The pacer sends the owed parity frames of a slot first, and now and
  // then one that nothing is owed for
  always @(posedge clk) begin
    if (rst_n && auto_parity && grant_queue.size() == 0) begin
      int picked;
      picked = -1;
      for (int item = 0; item < 2 * Streams; item++) begin
        if (picked < 0 && owed_count[item/2][item%2] > 0) picked = item;
      end
      if (picked >= 0 && $urandom_range(3) == 0) begin
        owed_count[picked/2][picked%2]--;
        parity_grant(picked / 2, picked % 2, owed_path[picked/2][picked%2]);
      end else if (random_on && $urandom_range(199) == 0) begin
        int unsigned s;
        s = pick_stream();
        parity_grant(s, 0, int'(model.streams[s].mode.path_a));
      end
    end
  end

  // ========================================================================
  // Stimulus helpers
  // ========================================================================

  function automatic mode_t make_mode(int unsigned stream, bit backpressure,
                                      int unsigned path_shift = 0);
    mode_t mode;
    mode                = '0;
    mode.ip_version     = ip_version_e'(stream % 2);
    mode.overflow       = backpressure ? OvfBackpressure : OvfDropOldest;
    mode.template_index = TemplateW'(stream * 3);
    mode.path_a         = PathW'((stream + path_shift) % Cfg.num_paths);
    mode.path_b         = PathW'((stream + 1) % Cfg.num_paths);
    mode.k              = KW'(stream + 2);
    mode.r              = '0;
    if (parity) begin
      mode.k     = KW'(1 + stream % 5);
      mode.r     = RW'(1 + stream % 3);
      mode.ctx_a = CtxW'(stream / Ports);
    end
    return mode;
  endfunction

  // A random parity mode, which may name a context of another stream,
  // equal paths or one context twice, and is then refused
  function automatic mode_t random_parity_mode(int unsigned stream, bit backpressure);
    mode_t mode;
    mode          = make_mode(stream, backpressure);
    mode.two_path = 1'($urandom_range(1));
    mode.path_a   = PathW'($urandom_range(Paths - 1));
    mode.path_b   = ($urandom_range(7) == 0) ? mode.path_a : PathW'($urandom_range(Paths - 1));
    mode.k        = KW'($urandom_range(1, 5));
    mode.r        = ($urandom_range(3) == 0) ? '0 : RW'($urandom_range(1, 3));
    mode.ctx_a    = CtxW'($urandom_range(Contexts - 1));
    mode.ctx_b    = CtxW'($urandom_range(Contexts - 1));
    return mode;
  endfunction

  task automatic configure(int unsigned stream, int unsigned slots_log2,
                           int unsigned retention_ticks);
    bit [39:0] base;
    base = 40'h10_0000 * 40'(stream + 1) + 40'h40 * 40'(stream);
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRingBaseLo), data: base[31:0]});
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRingBaseHi),
                        data: 32'(base[39:32] + 8'(stream))});
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRingSlots), data: slots_log2});
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRingStride), data: 3 + stream * 17
                        });
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRetention), data: retention_ticks
                        });
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrCtrl), data: 1});
    mode_queue.push_back('{stream: StreamW'(stream),
                         mode: make_mode(stream, stream >= 4 && stream >= int'(idle_streams))});
  endtask

  // Directed cases keep packets retained except on the stream of the age case
  task automatic configure_all();
    if (parity) cfg_queue.push_back('{addr: RegGroupTimeout, data: group_timeout});
    for (int stream = 0; stream < Streams; stream++)
      configure(stream, (stream < int'(idle_streams)) ? idle_ring_log2 : ring_log2[stream],
                ((test_name == "directed" || test_name == "segment_bound") && stream != 6) ?
                4000 : retention + stream * 3);
    while (cfg_queue.size() > 0 || cfg_wr_valid || mode_queue.size() > 0 || mode_commit_valid)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ========================================================================
  // Segment bound
  // ========================================================================

  // The ingest samples SEGMENT at a packet's first beat, which here is the
  // cycle the alloc request is driven. Every packet that a grant or a
  // retransmit check reads must be covered by the bound in the cycle its
  // read request leaves.
  int unsigned segment_sent [$];
  int unsigned slot_segment [bit [63:0]];

  function automatic void check_bound(string what, frame_req_t frame);
    bit [63:0] key;
    int unsigned bound;
    key = {32'(frame.stream), frame.slot};
    bound = int'(seg_bound[32'(frame.stream) % Streams]);
    if (!slot_segment.exists(key)) begin
      fail($sformatf("%s of stream %0d slot %0d with no alloc seen", what, frame.stream,
                     frame.slot));
    end else if (bound < slot_segment[key]) begin
      fail($sformatf("%s of stream %0d slot %0d: bound %0d below its segment %0d", what,
                     frame.stream, frame.slot, bound, slot_segment[key]));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_sent.delete();
      slot_segment.delete();
      for (int stream = 0; stream < Streams; stream++) tb_segment[stream] = 128;
    end else begin
      if (alloc_req_valid && alloc_req_ready) segment_sent.push_back(int'(alloc_req.segment));
      if (alloc_rsp_valid && segment_sent.size() > 0) begin
        slot_segment[{32'(alloc_rsp.stream), alloc_rsp.slot}] = segment_sent.pop_front();
      end
      if (grant_rsp_valid && grant_rsp.status == GrantOk && grant_rsp.frame.kind == KindData)
        check_bound("grant", grant_rsp.frame);
      if (retx_rsp_valid && retx_rsp.status == GrantOk && retx_rsp.frame.kind == KindRetx)
        check_bound("retransmit check", retx_rsp.frame);
      for (int stream = 0; stream < Streams; stream++) begin
        if (int'(seg_bound[stream]) < tb_segment[stream])
          fail($sformatf("stream %0d bound %0d below SEGMENT %0d", stream, seg_bound[stream],
                         tb_segment[stream]));
      end
      if (cfg_wr_valid && (cfg_wr.addr[5:0] == StrSegment) && (cfg_wr.addr >= RegStreamBase) &&
          (((32'(cfg_wr.addr) - 32'(RegStreamBase)) >> 6) < Streams)) begin
        tb_segment[(32'(cfg_wr.addr) - 32'(RegStreamBase)) >> 6] = int'(cfg_wr.data[7:0]);
      end
    end
  end

  task automatic write_segment(int unsigned stream, int unsigned units);
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrSegment), data: units});
    while (cfg_queue.size() > 0 || cfg_wr_valid) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_bound(int unsigned stream, int unsigned units, string what);
    if (int'(seg_bound[stream]) != units)
      fail($sformatf("%s: stream %0d bound %0d, expected %0d", what, stream, seg_bound[stream],
                     units));
  endtask

  // Configuration writes reach the model in the cycle they are sent
  always @(posedge clk) begin
    if (rst_n && cfg_wr_valid) begin
      model.cfg_write(cfg_wr.addr, cfg_wr.data);
      if (cfg_wr.addr[5:0] == StrNextSeq && cfg_wr.addr >= RegStreamBase &&
          cfg_wr.addr < stream_reg(
              StreamW'(Streams - 1), StrNextSeq
          ) + 1) begin
        string message;
        message = model.next_seq_write((32'(cfg_wr.addr) - 32'(RegStreamBase)) >> 6, cfg_wr.data);
        if (message != "") fail(message);
      end
    end
  end

  function automatic bit handshake_pending();
    return last.alloc || last.commit || last.ack || last.grant || last.retx || last.mode ||
        last.status;
  endfunction

  task automatic wait_idle(int unsigned limit = 4000);
    int unsigned waited;
    waited = 0;
    while ((alloc_queue.size() > 0 || alloc_req_valid || alloc_pending.size() > 0 ||
            commit_queue.size() > 0 || commit_valid || accepted_commits.size() > 0 ||
            grant_queue.size() > 0 || grant_req_valid || retx_queue.size() > 0 ||
            retx_req_valid || ack_queue.size() > 0 || ack_valid || mode_queue.size() > 0 ||
            mode_commit_valid || status_queue.size() > 0 || status_req_valid ||
            expect_grant.size() > 0 || expect_retx.size() > 0 || expect_status.size() > 0 ||
            expect_read.size() > 0 || model.expect_close.size() > 0 || handshake_pending()) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_reads(int unsigned limit = 4000);
    int unsigned waited;
    waited = 0;
    while ((pending_reads.size() > 0 || model.reads_count() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("reads did not finish");
  endtask

  // The path is that of the slot in the model's mode unless one is given
  task automatic grant(int unsigned stream, int path = -1, int unsigned slot = 0);
    bit [PathW-1:0] request_path;
    request_path = (path < 0) ? model.streams[stream].slot_path(slot) : PathW'(path);
    grant_queue.push_back('{stream: StreamW'(stream), port: PortW'(stream % 2), kind: KindData,
                          path: request_path, slot: 1'(slot), seq: '0, deadline: $urandom()});
  endtask

  task automatic parity_grant(int unsigned stream, int unsigned slot, int unsigned path);
    grant_queue.push_back('{stream: StreamW'(stream), port: PortW'(path_port[path]),
                          kind: KindParity, path: PathW'(path), slot: 1'(slot), seq: '0,
                          deadline: $urandom()});
  endtask

  task automatic probe(int unsigned stream);
    retx_queue.push_back('{stream: StreamW'(stream), port: PortW'(stream % 2), kind: KindProbe,
                         path: PathW'(model.streams[stream].mode.path_a), slot: 1'b0,
                         seq: model.streams[stream].next_seq, deadline: '0});
  endtask

  // Window base of a report, usually at or above the ACK point, sometimes
  // behind the stored base or beyond next_seq
  function automatic bit [31:0] pick_base(stream_model st, bit [31:0] point);
    case ($urandom_range(
        7
    ))
      0: return st.next_seq + 32'($urandom_range(1, 3));
      1: return st.window_base - 32'($urandom_range(0, 2));
      default: return point + 32'($urandom_range(st.next_seq - point));
    endcase
  endfunction

  task automatic retx(int unsigned stream, bit [31:0] seq);
    retx_queue.push_back('{stream: StreamW'(stream), port: PortW'(stream % 2), kind: KindRetx,
                         path: PathW'(model.streams[stream].mode.path_a), slot: 1'b0, seq: seq, deadline: '0});
  endtask

  // Allocates and commits packets of one stream without errors
  task automatic fill(int unsigned stream, int unsigned packets);
    int saved;
    saved         = error_percent;
    error_percent = 0;
    repeat (packets) alloc_queue.push_back(stream);
    wait_idle();
    error_percent = saved;
  endtask

  typedef struct {
    int unsigned stream;
    bit          write_error;
  } packet_plan_t;

  // Allocates the packets of the plan and commits them in order, with the
  // write errors of the plan; commits are released once every alloc is done
  task automatic ingest_plan(packet_plan_t plan[$]);
    int unsigned first;
    int unsigned waited;
    commit_hold = 1'b1;
    first       = commit_queue.size();
    foreach (plan[i]) alloc_queue.push_back(plan[i].stream);
    waited = 0;
    while (commit_queue.size() < first + plan.size() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 4000) fail("allocs of a plan did not complete");
    foreach (plan[i]) begin
      if (first + i < commit_queue.size()) begin
        if (commit_queue[first+i].stream != plan[i].stream)
          fail("alloc responses out of request order");
        commit_queue[first+i].write_error = plan[i].write_error ||
            bad_slot(plan[i].stream, commit_queue[first+i].slot);
      end
    end
    commit_hold = 1'b0;
  endtask

  task automatic ingest(int unsigned stream, int unsigned packets, int unsigned error_packets[$]);
    packet_plan_t plan[$];
    for (int unsigned packet = 0; packet < packets; packet++) begin
      plan.push_back('{stream: stream, write_error: 1'b0});
    end
    foreach (error_packets[i]) plan[error_packets[i]].write_error = 1'b1;
    ingest_plan(plan);
  endtask

  // Every queued commit must complete; none may be held. The status reads
  // compare every stream's pointers with the model.
  task automatic wait_commits(string what, int unsigned limit = 400);
    int unsigned waited;
    waited = 0;
    while ((commit_queue.size() > 0 || commit_valid || accepted_commits.size() > 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: commit held for %0d cycles", what, limit));
    for (int stream = 0; stream < Streams; stream++) status_queue.push_back(stream);
    wait_idle();
  endtask

  // Grants the stream until the answer is GrantEmpty
  task automatic grant_all(int unsigned stream);
    int unsigned granted;
    granted = 0;
    do begin
      grant(stream);
      wait_idle();
      granted++;
    end while (last_grant.status == GrantOk && granted < 64);
    status_queue.push_back(stream);
    wait_idle();
    if (last_grant.status != GrantEmpty)
      fail($sformatf("stream %0d never answered GrantEmpty", stream));
  endtask

  // Early reclaims are counted one per cycle, so the totals may lag
  task automatic check_counters(string what, int unsigned limit = 500);
    int unsigned waited;
    waited = 0;
    while ((seen_granted != model.count_granted || seen_drop != model.count_drop ||
            seen_early != model.count_early) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (seen_reclaimed != seen_early)
      fail($sformatf("%s: reclaim statistics sum to %0d, EARLY_RECLAIM %0d", what,
                     seen_reclaimed, seen_early));
    if (seen_write_error != model.count_write_error || event_count_total != seen_write_error)
      fail($sformatf("%s: %0d commits dropped, %0d expected, drop events count %0d", what,
                     seen_write_error, model.count_write_error, event_count_total));
    for (int stream = 0; stream < Streams; stream++) begin
      if (reclaim_seen[stream].size() != 0 || model.early_amounts[stream].size() != 0)
        fail($sformatf("%s: stream %0d reclaim statistics %0d unmatched, %0d missing", what,
                       stream, reclaim_seen[stream].size(), model.early_amounts[stream].size()));
    end
    if (waited >= limit)
      fail($sformatf(
           "%s: counters granted %0d drop %0d early %0d, expected %0d %0d %0d",
           what,
           seen_granted,
           seen_drop,
           seen_early,
           model.count_granted,
           model.count_drop,
           model.count_early
           ));
  endtask

  task automatic set_ring(int unsigned stream, int unsigned slots_log2);
    cfg_queue.push_back('{addr: stream_reg(StreamW'(stream), StrRingSlots), data: slots_log2});
    while (cfg_queue.size() > 0 || cfg_wr_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ========================================================================
  // Random traffic
  // ========================================================================

  bit random_on;

  // The first idle_streams streams are not granted in every other period
  // of IdlePeriod cycles, like streams at rate 0. Their rings are larger
  // and drop the oldest packet, so write errors meet drop-oldest as well
  // as grants.
  localparam int unsigned IdlePeriod = 3000;

  function automatic bit stream_idle(int unsigned stream);
    return stream < idle_streams && ((cycle / IdlePeriod) % 2) == 0;
  endfunction

  function automatic int unsigned pick_stream();
    return $urandom_range(Streams - 1);
  endfunction

  // The last two streams get few packets and no ACK points, so their
  // packets are mostly released by age
  localparam int AgeStreams = 2;

  function automatic int unsigned pick_busy_stream();
    int unsigned stream;
    stream = $urandom_range(Streams - 1);
    if (stream >= Streams - AgeStreams && $urandom_range(15) != 0)
      stream = $urandom_range(Streams - AgeStreams - 1);
    return stream;
  endfunction

  // Write error bursts: every packet of the chosen streams allocated in a
  // window of 50 to 300 cycles fails, with 1,000 to 4,000 cycles between
  // windows
  bit          burst_on    [Streams];
  int unsigned burst_end;
  int unsigned burst_next;
  longint      bursts_seen;
  longint      burst_errors;

  // Every write to slot index bad_index of stream bad_stream fails
  int          bad_stream;
  bit [31:0]   bad_index;

  function automatic bit bad_slot(int unsigned stream, bit [31:0] slot);
    return int'(stream) == bad_stream &&
        (slot & (model.streams[stream].slots() - 1)) == bad_index;
  endfunction

  function automatic bit pick_write_error(int unsigned stream);
    if (burst_on[stream]) begin
      burst_errors++;
      return 1'b1;
    end
    return $urandom_range(99) < error_percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !random_on || burst_streams == 0) begin
      burst_on = '{default: 0};
    end else if (cycle >= burst_end && burst_on.or() != 0) begin
      burst_on   = '{default: 0};
      burst_next = cycle + $urandom_range(1000, 4000);
    end else if (cycle >= burst_next && burst_on.or() == 0) begin
      int unsigned order[$];
      int unsigned pool;
      pool = (burst_streams < Streams - AgeStreams) ? Streams - AgeStreams : Streams;
      for (int stream = 0; stream < int'(pool); stream++) order.push_back(stream);
      order.shuffle();
      for (int i = 0; i < int'(burst_streams) && i < int'(pool); i++) burst_on[order[i]] = 1'b1;
      burst_end  = cycle + $urandom_range(50, 300);
      burst_next = 32'hFFFF_FFFF;
      bursts_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && random_on) begin
      if (alloc_queue.size() == 0 && $urandom_range(99) < alloc_rate)
        alloc_queue.push_back(pick_busy_stream());
      if (grant_queue.size() == 0 && (load != 0 || $urandom_range(99) < 25)) begin
        int unsigned s;
        s = pick_stream();
        if (!stream_idle(s)) begin
          int unsigned slot;
          slot = 0;
          if (parity && (model.streams[s].mode.two_path ? 1'($urandom_range(1)) :
                         ($urandom_range(31) == 0)))
            slot = 1;
          grant(s, ($urandom_range(15) == 0) ? int'($urandom_range(Cfg.num_paths - 1)) : -1, slot);
        end
      end
      if (retx_queue.size() == 0 && (load != 0 || $urandom_range(99) < 8)) begin
        int unsigned s;
        stream_model st;
        s  = pick_stream();
        st = model.streams[s];
        if ($urandom_range(15) == 0) probe(s);
        else retx(s, st.next_seq - 32'($urandom_range(12)) + 32'($urandom_range(2)));
      end
      if (ack_queue.size() == 0 && $urandom_range(99) < 4) begin
        int unsigned s;
        stream_model st;
        bit [31:0] point;
        s  = $urandom_range(Streams - AgeStreams - 1);
        st = model.streams[s];
        case ($urandom_range(
            9
        ))
          0: point = st.next_seq + 32'($urandom_range(1, 3));
          1: point = st.ack_point - 32'($urandom_range(1, 3));
          default: point = st.ack_point + 32'($urandom_range(st.next_seq - st.ack_point));
        endcase
        ack_queue.push_back('{stream: StreamW'(s), ack_point: point, base: pick_base(st, point)
                            });
      end
      if (mode_queue.size() == 0 && $urandom_range(999) < (parity ? 8 : 3)) begin
        int unsigned s;
        s = pick_stream();
        if (parity)
          mode_queue.push_back('{stream: StreamW'(s),
                               mode: random_parity_mode(s, s >= idle_streams && 1'($urandom_range(1)))});
        else
          mode_queue.push_back(
              '{stream: StreamW'(s),
              mode: make_mode(s, s >= idle_streams && 1'($urandom_range(1)), $urandom_range(1))});
      end
      if (status_queue.size() == 0 && (load != 0 || $urandom_range(99) < 3))
        status_queue.push_back(pick_stream());
    end
  end

  task automatic reset_pulse();
    random_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    alloc_queue.delete();
    commit_queue.delete();
    grant_queue.delete();
    retx_queue.delete();
    ack_queue.delete();
    mode_queue.delete();
    status_queue.delete();
    cfg_queue.delete();
    pending_reads.delete();
    expect_grant.delete();
    expect_retx.delete();
    expect_read.delete();
    expect_status.delete();
    expect_note.delete();
    expect_event.delete();
    accepted_commits.delete();
    alloc_pending.delete();
    read_release = 0;
    for (int port = 0; port < Ports; port++) begin
      egress_queue[port].delete();
      done_queue[port].delete();
    end
    owed_count = '{default: 0};
    model.reset();
    seen_granted = 0;
    seen_drop    = 0;
    seen_early   = 0;
    seen_refused = 0;
    seen_reclaimed = 0;
    seen_write_error = 0;
    event_count_total = 0;
    for (int stream = 0; stream < Streams; stream++) begin
      notes_seen[stream] = 0;
      write_drops_seen[stream] = 0;
      stops_seen[stream] = 0;
      reclaim_seen[stream].delete();
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic restart();
    reset_pulse();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    configure_all();
  endtask

  // The first cycle after reset offers an alloc, a grant and a status read
  // Requests are set just after the edge that ends reset, when the drivers
  // have left their reset branch
  task automatic release_reset_with_requests();
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    alloc_req_valid   = 1'b1;
    alloc_req.stream  = StreamW'(2);
    grant_req_valid   = 1'b1;
    grant_req         = '{stream: StreamW'(0), kind: KindData, default: '0};
    status_req_valid  = 1'b1;
    status_req_stream = StreamW'(1);
    @(posedge clk);
    if (!alloc_req_ready) fail("alloc not accepted in the first cycle after reset");
    if (!status_req_ready) fail("status read not accepted in the first cycle after reset");

    // The grant ranks below the status read and follows within a few cycles
    for (int wait_cycles = 0; wait_cycles < 4 && !grant_req_ready; wait_cycles++) @(posedge clk);
    if (!grant_req_ready) fail("grant not accepted after reset");
    wait_idle();
  endtask

  task automatic run_random(int unsigned length);
    int unsigned reset_at[$];
    for (int i = 0; i < int'(resets); i++) reset_at.push_back((i + 1) * length / (resets + 1));
    random_on = 1'b1;
    for (int unsigned step = 0; step < length; step++) begin
      @(posedge clk);
      // SEGMENT changes with packets in the ring, drawn from the step count
      // so that the random traffic stays the same
      if ((step % 997) == 996) begin
        cfg_queue.push_back('{addr: stream_reg(StreamW'((step / 997) % Streams), StrSegment),
                              data: 1 + ((step * 2654435761) >> 9) % 128});
      end
      if (reset_at.size() > 0 && step == reset_at[0]) begin
        void'(reset_at.pop_front());
        reset_pulse();
        release_reset_with_requests();
        configure_all();
        random_on = 1'b1;
      end
    end
    random_on = 1'b0;
  endtask

  // ========================================================================
  // Directed cases
  // ========================================================================

  task automatic expect_last_grant(grant_status_e status, string what);
    wait_idle();
    if (last_grant.status != status)
      fail($sformatf("%s: grant %s, expected %s", what, last_grant.status.name(), status.name()));
  endtask

  task automatic expect_last_retx(grant_status_e status, string what);
    wait_idle();
    if (last_retx.status != status)
      fail($sformatf(
           "%s: retransmit check %s, expected %s", what, last_retx.status.name(), status.name()));
  endtask

  // Grant and alloc of one stream offered together, in both orders
  task automatic directed_same_cycle();
    int unsigned s;
    longint      drops_before;
    s = 0;
    fill(s, 2);
    read_hold = 1'b1;
    grant(s);
    alloc_queue.push_back(s);
    repeat (40) @(posedge clk);
    if (alloc_pending.size() == 0) fail("same cycle: alloc completed over the slot being read");
    read_hold = 1'b0;
    wait_idle();
    wait_reads();
    if (model.seen_alloc[AllocReclaim] == 0) fail("same cycle: no early reclaim");

    // Alloc one cycle ahead of the grant: drop-oldest takes the oldest
    // unsent packet, the grant then takes the next one
    fill(s, 1);
    drops_before = model.seen_alloc[AllocDrop];
    alloc_queue.push_back(s);
    repeat (3) @(posedge clk);
    grant(s);
    wait_idle();
    if (model.seen_alloc[AllocDrop] == drops_before) fail("same cycle: alloc did not go first");
    wait_reads();
  endtask

  // The oldest retained slot is reclaimed only once its read has returned
  task automatic directed_reclaim_waits();
    int unsigned s;
    stream_model st;
    longint      done_before;
    s  = 1;
    st = model.streams[s];
    fill(s, 4 - (st.head - st.tail));
    read_hold = 1'b1;
    repeat (4) grant(s);
    repeat (20) @(posedge clk);
    done_before = alloc_done_count;
    alloc_queue.push_back(s);
    repeat (60) @(posedge clk);
    if (alloc_done_count != done_before) fail("reclaim did not wait for the read of its slot");
    release_read(s, st.tail);
    repeat (20) @(posedge clk);
    if (alloc_done_count == done_before) fail("reclaim did not resume after the read returned");
    read_hold = 1'b0;
    wait_idle();
    wait_reads();
  endtask

  // A retransmit check of the oldest retained slot meets its reclaim
  task automatic directed_retx_reclaim();
    int unsigned s;
    stream_model st;
    bit [31:0] oldest;
    s  = 2;
    st = model.streams[s];
    fill(s, 8 - (st.head - st.tail));
    repeat (8) grant(s);
    wait_idle();
    wait_reads();

    // Check first: the read registers, the reclaim waits for it
    oldest = st.next_seq - (st.send - st.tail);
    read_hold = 1'b1;
    retx(s, oldest);
    alloc_queue.push_back(s);
    repeat (40) @(posedge clk);
    if (last_retx.status != GrantOk) fail("retransmit ahead of reclaim not retained");
    if (alloc_pending.size() == 0) fail("reclaim did not wait for the retransmit read");
    read_hold = 1'b0;
    wait_idle();
    wait_reads();

    // Reclaim first: the check then finds the packet gone
    fill(s, 1);
    repeat (2) grant(s);
    wait_idle();
    wait_reads();
    oldest = st.next_seq - (st.send - st.tail);
    alloc_queue.push_back(s);
    repeat (2) @(posedge clk);
    retx(s, oldest);
    expect_last_retx(GrantLeftRing, "retransmit after reclaim");
    wait_reads();
  endtask

  // ACK points beyond next_seq and moving back are ignored
  task automatic directed_ack();
    int unsigned s;
    stream_model st;
    bit [31:0] base;
    s  = 3;
    st = model.streams[s];
    repeat (3) begin
      fill(s, 1);
      grant(s);
      wait_idle();
    end
    wait_reads();
    base = st.ack_point;
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq + 5, base: st.window_base
                        });
    wait_idle();
    if (st.ack_point != base) fail("ACK point beyond next_seq was taken");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq - 1, base: st.window_base
                        });
    wait_idle();
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq - 2, base: st.window_base
                        });
    wait_idle();
    if (st.ack_point != st.next_seq - 1) fail("ACK point moved back");
    status_queue.push_back(s);
    retx(s, st.next_seq - 2);
    expect_last_retx(GrantBelowAck, "retransmit below the ACK point");
    retx(s, st.next_seq);
    expect_last_retx(GrantBelowAck, "retransmit at next_seq");
    retx(s, st.next_seq - 1);
    expect_last_retx(GrantOk, "retransmit at the ACK point");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.window_base});
    wait_idle();
    if (st.tail != st.send) fail("ACK at next_seq did not release every packet");
    wait_reads();
  endtask

  // Commits of one stream as fast as its holding register takes them, with
  // status reads of the stream queued behind each other. Its ACK point must
  // be taken within AckBound cycles.
  task automatic directed_ack_commits();
    int unsigned s;
    int unsigned planned;
    int unsigned waited;
    int          saved;
    stream_model st;
    begin_case();
    s             = 5;
    st            = model.streams[s];
    saved         = error_percent;
    error_percent = 0;
    fill(s, 2);
    repeat (2) grant(s);
    wait_idle();
    wait_reads();

    commit_hold = 1'b1;
    planned     = (1 << ring_log2[s]) - 2;
    repeat (planned) alloc_queue.push_back(s);
    waited = 0;
    while (commit_queue.size() < planned && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 4000) fail("ack commits: allocs did not complete");

    repeat (20) status_queue.push_back(s);
    commit_hold = 1'b0;
    while (commit_queue.size() + 2 > planned) @(posedge clk);
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.window_base});

    while (!ack_valid) @(posedge clk);
    waited = 0;
    while (!(ack_valid && ack_ready) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    $display("ack-commits: ACK point taken after %0d cycles, %0d of %0d commits left",
             waited, commit_queue.size(), planned);
    if (waited >= AckBound)
      fail($sformatf("ACK point of stream %0d waited %0d cycles, bound %0d", s, waited, AckBound));
    wait_idle();
    if (st.tail != st.send) fail("ack commits: ACK point did not release the stream");
    error_percent = saved;
    wait_reads();
    end_case("ack-commits");
  endtask

  // Runs one directed case and prints its result line
  int unsigned case_errors;

  // Every stream granted, then acknowledged up to next_seq: the checkpoint
  // queues empty at once, so the gate closes long before R and stays closed
  // across ticks
  task automatic directed_idle_after_ack();
    int unsigned waited;
    begin_case();
    for (int unsigned s = 0; s < Streams; s++) begin
      fill(s, 1);
      grant(s);
      wait_idle();
    end
    wait_reads();
    for (int unsigned s = 0; s < Streams; s++) begin
      ack_queue.push_back('{stream: StreamW'(s), ack_point: model.streams[s].next_seq,
                          base: model.streams[s].window_base});
    end
    wait_idle();
    for (int unsigned s = 0; s < Streams; s++) begin
      if (model.streams[s].tail != model.streams[s].send)
        fail($sformatf("stream %0d keeps retained packets after its ACK point", s));
    end
    waited = 0;
    while (dut_active && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (dut_active) fail("gate still open 100 cycles after the last ACK point");
    repeat (3 * tick_div) begin
      @(posedge clk);
      if (dut_active) begin
        fail("gate opened at a tick with every stream acknowledged");
        break;
      end
    end
    end_case("idle-after-ack");
  endtask

  task automatic begin_case();
    case_errors = errors;
  endtask

  task automatic end_case(string name);
    if (errors == case_errors) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors - case_errors);
  endtask

  // Checks every retained sequence number of a stream
  task automatic check_retained(int unsigned s, string what);
    stream_model st;
    bit [31:0] first;
    bit [31:0] seq;
    longint    ok_before;
    int unsigned packets;
    st        = model.streams[s];
    ok_before = model.seen_retx_ok;
    packets   = st.send - st.tail;
    first     = st.next_seq - packets;
    for (seq = first; seq != st.next_seq; seq++) begin
      if (!seq_before(seq, st.ack_point)) retx(s, seq);
    end
    wait_idle();
    wait_reads();
    if (seq_before(first, st.ack_point)) first = st.ack_point;
    if (model.seen_retx_ok - ok_before != longint'(32'(st.next_seq - first)))
      fail($sformatf("%s: %0d of the retained packets found", what, model.seen_retx_ok - ok_before
           ));
  endtask

  // A write error behind a retained and an unsent packet sets head back to
  // the failed slot, the packet behind it is discarded, and the next
  // packet takes the failed slot with a number of its own
  task automatic directed_rewind();
    int unsigned s;
    stream_model st;
    longint      early_before;
    bit [31:0]   failed;
    bit [31:0]   number_before;
    longint      events_before;
    longint      dropped_before;
    begin_case();
    s  = 4;
    st = model.streams[s];
    fill(s, 1);
    grant(s);
    wait_idle();
    wait_reads();
    early_before  = model.count_early;
    failed        = st.head + 1;
    number_before = st.number;
    events_before = write_drops_seen[s];
    dropped_before = model.count_write_error;
    ingest(s, 3, '{1, 2});
    wait_commits("two write errors behind an unsent packet");
    if (st.head != failed || st.commit != failed) fail("head not set back to the failed slot");
    if (write_drops_seen[s] - events_before != 1)
      fail("two consecutive write errors did not send exactly one event");
    if (model.count_write_error - dropped_before != 2) fail("write error did not drop both packets");
    fill(s, 1);
    if (st.commit != failed + 1) fail("packet after a rewind not in the failed slot");
    if (st.number != number_before + 4) fail("packet number moved back");
    if (st.watch) fail("commit in the failed slot did not end the watch");
    grant_all(s);
    check_retained(s, "after a rewind");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.next_seq});
    wait_idle();
    wait_reads();
    if (model.count_early != early_before) fail("a write error released retained packets");
    check_counters("rewind");
    end_case("rewind-behind-unsent");
  endtask

  // Two and three consecutive write errors of one stream, a failed slot
  // that fails again and stops the stream, and a commit that ends the watch
  task automatic directed_rewind_consecutive();
    int unsigned s;
    stream_model st;
    bit [31:0]   failed;
    longint      events_before;
    begin_case();
    s  = 3;
    st = model.streams[s];
    set_ring(s, 4);

    // Two in a row with a packet behind them, then three in a row starting
    // at the failed slot, which stops the stream
    failed        = st.head;
    events_before = write_drops_seen[s];
    ingest(s, 3, '{0, 1});
    wait_commits("two consecutive write errors");
    if (st.head != failed || st.discard != 0) fail("two consecutive errors not one rewind");
    if (write_drops_seen[s] - events_before != 1) fail("two consecutive errors, not one event");
    ingest(s, 4, '{0, 1, 2});
    wait_commits("failed slot written again and failing");
    if (stops_seen[s] != 1) fail("second failure of the slot did not stop the stream");
    if (st.head != failed) fail("stop did not set head back to the failed slot");
    ingest(s, 4, '{1, 2});
    wait_commits("write errors after a commit in the watched slot");
    if (st.watch != 1 || st.commit != failed + 1) fail("errors after a good commit not one rewind");
    if (stops_seen[s] != 1) fail("failure of a new slot stopped the stream");
    if (write_drops_seen[s] - events_before != 3) fail("consecutive errors sent extra events");
    fill(s, 2);
    if (st.watch) fail("commit in the failed slot did not end the watch");
    grant_all(s);
    check_retained(s, "after consecutive write errors");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.next_seq});
    wait_idle();
    wait_reads();
    check_counters("consecutive write errors");
    end_case("rewind-consecutive");
  endtask

  // Write errors on every stream at once, interleaved, with nothing
  // granted on six of them; no commit waits and nothing is released
  task automatic directed_rewind_streams();
    packet_plan_t plan        [$];
    longint       notes_before[Streams];
    longint       early_before;
    begin_case();
    for (int stream = 0; stream < Streams; stream++) begin
      set_ring(stream, 5);
      notes_before[stream] = notes_seen[stream];
    end
    early_before = model.count_early;
    plan.delete();
    for (int packet = 0; packet < 6; packet++) begin
      for (int stream = 0; stream < Streams; stream++) begin
        if (stream < 6)
          plan.push_back('{stream: stream, write_error: packet == 1 || packet == 4});
        else plan.push_back('{stream: stream, write_error: 1'b1});
      end
    end
    ingest_plan(plan);
    wait_commits("write errors on every stream");
    for (int stream = 0; stream < 6; stream++) begin
      if (notes_seen[stream] - notes_before[stream] != 1)
        fail($sformatf("stream %0d: %0d packets became sendable, expected 1", stream,
                       notes_seen[stream] - notes_before[stream]));
    end
    for (int stream = 0; stream < 6; stream += 2) grant_all(stream);
    for (int stream = 0; stream < 6; stream += 2) check_retained(stream, "grants after rewinds");
    for (int stream = 1; stream < 6; stream += 2) grant_all(stream);
    plan.delete();
    for (int packet = 0; packet < 3; packet++) begin
      for (int stream = 0; stream < Streams; stream++) plan.push_back('{stream: stream, write_error: 1'b0});
    end
    ingest_plan(plan);
    wait_commits("packets in the failed slots");
    for (int stream = 0; stream < Streams; stream++) grant_all(stream);
    for (int stream = 0; stream < Streams; stream++) check_retained(stream, "after the rewinds");
    if (model.count_early != early_before) fail("write errors released retained packets");
    check_counters("write errors on many streams");
    for (int stream = 0; stream < Streams; stream++) begin
      ack_queue.push_back('{stream: StreamW'(stream), ack_point: model.streams[stream].next_seq,
                          base: model.streams[stream].next_seq});
    end
    wait_idle();
    wait_reads();
    end_case("rewind-many-streams");
  endtask

  // A full ring of packets still being written with drop-oldest: the
  // waiting alloc takes the slot that a write error of the oldest frees,
  // and nothing is counted as drop-oldest
  task automatic directed_rewind_drop_oldest();
    int unsigned s;
    stream_model st;
    longint      done_before;
    longint      drops_before;
    bit [31:0]   failed;
    begin_case();
    s  = 7;
    st = model.streams[s];
    set_ring(s, 2);
    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b0)});
    wait_idle();
    commit_hold = 1'b1;
    failed = st.head;
    repeat (st.slots()) alloc_queue.push_back(s);
    while (alloc_queue.size() > 0 || alloc_pending.size() > 0 || alloc_req_valid) @(posedge clk);
    done_before  = alloc_done_count;
    drops_before = model.count_drop;
    alloc_queue.push_back(s);
    repeat (50) @(posedge clk);
    if (alloc_done_count != done_before) fail("drop-oldest took a packet still being written");
    foreach (commit_queue[i]) if (commit_queue[i].slot == failed) commit_queue[i].write_error = 1'b1;
    commit_hold = 1'b0;
    wait_commits("write error under a waiting drop-oldest alloc");
    if (alloc_done_count == done_before) fail("waiting alloc did not take the freed slot");
    if (model.count_drop != drops_before) fail("failed packet counted as drop-oldest");
    if (st.commit != failed + 1) fail("waiting alloc did not reuse the failed slot");
    grant_all(s);
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.next_seq});
    wait_idle();
    wait_reads();
    check_counters("write error under drop-oldest");
    end_case("rewind-drop-oldest");
  endtask

  // Every write to one slot of a stream fails. The stream stops at the
  // second failure and, as the ingest would, takes no more packets, while
  // the other streams carry on
  task automatic directed_slot_fails();
    int unsigned s;
    stream_model st;
    packet_plan_t plan [$];
    longint      events_before;
    longint      notes_before;
    begin_case();
    s  = 2;
    st = model.streams[s];
    set_ring(s, 2);
    bad_stream    = s;
    bad_index     = (st.head + 1) & (st.slots() - 1);
    events_before = write_drops_seen[s];
    notes_before  = notes_seen[1];
    for (int packet = 0; packet < 12 && stops_seen[s] == 0; packet++) begin
      plan.delete();
      plan.push_back('{stream: s, write_error: 1'b0});
      plan.push_back('{stream: s, write_error: 1'b0});
      plan.push_back('{stream: 1, write_error: 1'b0});
      ingest_plan(plan);
      wait_commits("packets on a slot that always fails");
    end
    if (stops_seen[s] != 1) fail("slot that always fails did not stop the stream");
    if (write_drops_seen[s] - events_before != 2)
      fail($sformatf("%0d events for a slot that always fails, expected 2",
                     write_drops_seen[s] - events_before));
    if (notes_seen[1] == notes_before) fail("other stream did not commit");
    bad_stream = -1;
    grant_all(s);
    grant_all(1);
    for (int stream = 1; stream <= 2; stream++) begin
      ack_queue.push_back('{stream: StreamW'(stream), ack_point: model.streams[stream].next_seq,
                          base: model.streams[stream].next_seq});
    end
    wait_idle();
    wait_reads();
    check_counters("slot that always fails");
    end_case("slot-always-fails");
  endtask

  // Release point from the window base on grants, checks and probes, and
  // probe answers
  task automatic directed_release_point();
    int unsigned s;
    stream_model st;
    stream_state_t state_before;
    longint granted_before;
    begin_case();
    s  = 3;
    st = model.streams[s];
    fill(s, 2);
    grant(s);
    wait_idle();
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.ack_point, base: st.next_seq - 2});
    wait_idle();
    if (st.window_base != st.next_seq - 2) fail("window base not taken");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.ack_point, base: st.next_seq + 1});
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.ack_point, base: st.next_seq - 3});
    wait_idle();
    if (st.window_base != st.next_seq - 2) fail("window base beyond next_seq or behind taken");
    grant(s);
    expect_last_grant(GrantOk, "grant after a window base");
    if (last_grant.frame.release_point != st.window_base || last_grant.frame.kind != KindData)
      fail("grant without the window base");
    retx(s, st.next_seq - 1);
    expect_last_retx(GrantOk, "check after a window base");
    if (last_retx.frame.release_point != st.window_base) fail("check without the window base");

    // A probe moves nothing and counts nothing
    state_before   = model.status(s);
    granted_before = model.count_granted;
    probe(s);
    expect_last_retx(GrantOk, "probe");
    if (last_retx.frame.kind != KindProbe || last_retx.frame.seq != st.next_seq ||
        last_retx.frame.release_point != st.window_base || last_retx.frame.slot != 0)
      fail($sformatf("probe answer %p", last_retx.frame));
    status_queue.push_back(s);
    wait_idle();
    if (model.status(s) != state_before || model.count_granted != granted_before)
      fail("probe moved a pointer");
    wait_reads();
    check_counters("probe");
    end_case("release-point-and-probe");
  endtask

  // NEXT_SEQ sets the next sequence number, ACK point and window base
  task automatic directed_next_seq();
    int unsigned s;
    stream_model st;
    begin_case();
    s  = 5;
    st = model.streams[s];
    grant_all(s);
    wait_reads();
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.next_seq});
    wait_idle();
    if (st.head != st.tail) fail("ring not empty before the NEXT_SEQ write");
    cfg_queue.push_back('{addr: stream_reg(StreamW'(s), StrNextSeq), data: 32'hFFFF_FFFE});
    while (cfg_queue.size() > 0 || cfg_wr_valid) @(posedge clk);
    repeat (8) @(posedge clk);
    status_queue.push_back(s);
    wait_idle();
    fill(s, 3);
    repeat (3) grant(s);
    wait_idle();
    if (last_grant.frame.seq != 32'h0000_0000 || last_grant.frame.release_point != 32'hFFFF_FFFE)
      fail($sformatf(
           "grants after NEXT_SEQ ended at %h with release point %h",
           last_grant.frame.seq,
           last_grant.frame.release_point
           ));
    retx(s, 32'hFFFF_FFFE);
    expect_last_retx(GrantOk, "check of the first packet after NEXT_SEQ");
    retx(s, 32'hFFFF_FFFD);
    expect_last_retx(GrantBelowAck, "check below the initial sequence number");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.next_seq});
    wait_idle();
    wait_reads();
    end_case("next-seq");
  endtask

  // Drop-oldest, waiting for a commit, backpressure and a mode change
  task automatic directed_overflow();
    int unsigned s;
    stream_model st;
    longint      done_before;

    // A full ring of unsent packets drops the oldest
    s  = 5;
    st = model.streams[s];
    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b0)});
    wait_idle();
    fill(s, st.slots() - (st.head - st.tail));
    fill(s, 2);
    if (model.seen_alloc[AllocDrop] == 0) fail("full ring did not drop the oldest packet");

    // Backpressure waits until a grant makes room
    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b1)});
    wait_idle();
    done_before = alloc_done_count;
    alloc_queue.push_back(s);
    repeat (50) @(posedge clk);
    if (alloc_done_count != done_before) fail("backpressure alloc did not wait");
    grant(s);
    wait_idle();
    wait_reads();

    // The oldest unsent packet still being written makes drop-oldest wait
    s  = 7;
    st = model.streams[s];
    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b0)});
    wait_idle();
    commit_hold = 1'b1;
    repeat (8) alloc_queue.push_back(s);
    while (alloc_queue.size() > 0 || alloc_pending.size() > 0 || alloc_req_valid) @(posedge clk);
    done_before = alloc_done_count;
    alloc_queue.push_back(s);
    repeat (50) @(posedge clk);
    if (alloc_done_count != done_before) fail("drop-oldest took a packet still being written");
    commit_hold = 1'b0;
    wait_idle();
    if (alloc_done_count == done_before) fail("drop-oldest did not resume after the commit");
  endtask

  // Release by age and a retransmit check after it
  task automatic directed_age();
    int unsigned s;
    stream_model st;
    bit [31:0] first;
    s = 6;
    st = model.streams[s];
    first = st.next_seq;
    repeat (3) begin
      fill(s, 1);
      grant(s);
      wait_idle();
      repeat (tick_div * 2) @(posedge clk);
    end
    wait_reads();
    repeat (tick_div * (32'(st.retention) + 32'(st.retention) / 4 + 4)) @(posedge clk);
    if (st.tail != st.send) fail("packets not released by age");
    retx(s, first);
    expect_last_retx(GrantLeftRing, "retransmit after release by age");
    wait_reads();
  endtask

  // Grants for a path other than path A, before and after a mode commit
  // that moves path A, after a rewind
  task automatic directed_stale();
    int unsigned             s;
    stream_model             st;
    bit          [PathW-1:0] first_path;
    bit          [PathW-1:0] second_path;
    bit          [     31:0] send_before;
    bit          [     31:0] next_before;
    frame_req_t              stale_frame;
    begin_case();
    s           = 1;
    st          = model.streams[s];
    first_path  = st.mode.path_a;
    second_path = PathW'((int'(first_path) + 1) % Cfg.num_paths);

    fill(s, 2);
    ingest(s, 2, '{0});
    wait_commits("stale grant setup");
    send_before = st.send;
    next_before = st.next_seq;
    grant(s, int'(second_path));
    expect_last_grant(GrantStale, "grant for a path other than path A");
    stale_frame        = '0;
    stale_frame.port   = PortW'(s % 2);
    stale_frame.kind   = KindData;
    stale_frame.stream = StreamW'(s);
    if (last_grant.frame !== stale_frame) fail($sformatf("stale grant frame %p", last_grant.frame));
    if (st.send != send_before || st.next_seq != next_before) fail("stale grant moved send");
    grant(s);
    expect_last_grant(GrantOk, "grant for path A");

    // The second packet waits at send, which a stale grant must not pass
    send_before = st.send;
    grant(s, int'(second_path));
    expect_last_grant(GrantStale, "grant for another path after a rewind");
    status_queue.push_back(s);
    wait_idle();
    if (st.send != send_before) fail("stale grant moved send");

    // The commit moves path A, so the old path is now stale
    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b0, 1)});
    wait_idle();
    if (st.mode.path_a != second_path) fail("mode commit did not move path A");
    grant(s, int'(first_path));
    expect_last_grant(GrantStale, "grant for the replaced path A");
    status_queue.push_back(s);
    wait_idle();
    if (st.send != send_before) fail("grant for the replaced path moved send");
    grant(s);
    expect_last_grant(GrantOk, "grant for the new path A");
    grant(s);
    expect_last_grant(GrantEmpty, "grant after the last packet");
    check_counters("stale grants");
    wait_reads();

    mode_queue.push_back('{stream: StreamW'(s), mode: make_mode(s, 1'b0)});
    wait_idle();
    end_case("stale-grant");
  endtask

  // ------------------------------------------------------------------------
  // Parity groups
  // ------------------------------------------------------------------------

  function automatic mode_t parity_mode(int unsigned stream, int unsigned path_a, int unsigned k,
                                        int unsigned r, int unsigned ctx_a, bit two_path = 1'b0,
                                        int unsigned path_b = 0, int unsigned ctx_b = 0);
    mode_t mode;
    mode          = make_mode(stream, 1'b0);
    mode.path_a   = PathW'(path_a);
    mode.path_b   = PathW'(path_b);
    mode.two_path = two_path;
    mode.k        = KW'(k);
    mode.r        = RW'(r);
    mode.ctx_a    = CtxW'(ctx_a);
    mode.ctx_b    = CtxW'(ctx_b);
    return mode;
  endfunction

  task automatic expect_commit(int unsigned s, mode_t mode, bit refused, string what);
    mode_queue.push_back('{stream: StreamW'(s), mode: mode});
    wait_idle();
    if (last_refused != refused)
      fail($sformatf("%s: commit refused %0d, expected %0d", what, last_refused, refused));
  endtask

  task automatic expect_group(string what, int unsigned index, bit is_last, int unsigned k,
                              int unsigned r, int unsigned ctx, int unsigned sent);
    frame_req_t frame;
    frame = last_grant.frame;
    if (last_grant.status != GrantOk || 32'(frame.group_index) != index ||
        frame.group_last != is_last || 32'(frame.group_k) != k || 32'(frame.group_r) != r ||
        32'(frame.group_ctx) != ctx || 32'(frame.group_sent) != sent)
      fail($sformatf(
           "%s: %s index %0d last %0d k %0d r %0d ctx %0d sent %0d, expected %0d %0d %0d %0d %0d %0d",
           what,
           last_grant.status.name(),
           frame.group_index,
           frame.group_last,
           frame.group_k,
           frame.group_r,
           frame.group_ctx,
           frame.group_sent,
           index,
           is_last,
           k,
           r,
           ctx,
           sent
           ));
  endtask

  task automatic wait_parity_done(int unsigned s, string what, int unsigned limit = 3000);
    int unsigned waited;
    waited = 0;
    while ((model.streams[s].groups[0].waiting || model.streams[s].groups[1].waiting) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: parity done never came", what));
  endtask

  // Sends the parity frames owed by a stream, and waits for them to leave
  task automatic grant_owed(int unsigned s, string what);
    wait_idle();
    for (int slot = 0; slot < 2; slot++) begin
      while (owed_count[s][slot] > 0) begin
        owed_count[s][slot]--;
        parity_grant(s, slot, owed_path[s][slot]);
        expect_last_grant(GrantOk, what);
      end
    end
  endtask

  task automatic send_owed(int unsigned s, string what);
    grant_owed(s, what);
    wait_parity_done(s, what);
  endtask

  // A commit without parity closes the stream's groups and ends its bindings
  task automatic leave_parity(int unsigned s);
    expect_commit(s, make_mode(s, 1'b0), 1'b0, "commit without parity");
    send_owed(s, "parity frames at the end of a case");
    wait_reads();
  endtask

  // Membership, close at k, parity grants and GrantWait
  task automatic directed_parity_group();
    int unsigned s;
    stream_model st;
    bit [31:0] first;
    bit [15:0] number;
    longint closes_before;
    begin_case();
    s  = 2;
    st = model.streams[s];
    expect_commit(s, parity_mode(s, 2, 3, 2, 1), 1'b0, "parity mode");
    fill(s, 6);
    framer_hold   = 1'b1;
    first         = st.next_seq;
    closes_before = closes_seen[s];
    for (int index = 0; index < 3; index++) begin
      grant(s);
      wait_idle();
      expect_group("member", index, index == 2, 3, 2, 1, 0);
    end
    number = last_grant.frame.group;
    if (closes_seen[s] != closes_before + 1) fail("no close at the k-th member");
    grant(s);
    expect_last_grant(GrantWait, "data grant after the close");
    for (int index = 0; index < 2; index++) begin
      parity_grant(s, 0, 2);
      wait_idle();
      expect_group("parity frame", 3 + index, index == 1, 3, 2, 1, 3);
      if (last_grant.frame.kind != KindParity || last_grant.frame.seq != first ||
          last_grant.frame.group != number || last_grant.frame.slot != 0 ||
          last_grant.frame.addr != 0 || last_grant.frame.read_tag != 0 ||
          last_grant.frame.path != 2)
        fail($sformatf("parity frame %p", last_grant.frame));
    end
    owed_count[s][0] = 0;
    parity_grant(s, 0, 2);
    expect_last_grant(GrantEmpty, "parity grant with nothing owed");
    grant(s);
    expect_last_grant(GrantWait, "data grant before parity done");
    framer_hold = 1'b0;
    wait_parity_done(s, "first group");
    grant(s);
    wait_idle();
    expect_group("first member of the next group", 0, 1'b0, 3, 2, 1, 0);
    if (last_grant.frame.group != number + 1) fail("group number did not advance");
    leave_parity(s);
    end_case("parity-group");
  endtask

  // A commit closes the open groups of both slots short
  task automatic directed_parity_commit();
    int unsigned s;
    longint closes_before;
    begin_case();
    s = 3;
    expect_commit(s, parity_mode(s, 3, 4, 1, 2, 1'b1, 0, 2), 1'b0, "two-path parity mode");
    fill(s, 6);
    framer_hold = 1'b1;
    grant(s, -1, 0);
    grant(s, -1, 0);
    wait_idle();
    expect_group("slot A member", 1, 1'b0, 4, 1, 2, 0);
    grant(s, -1, 1);
    wait_idle();
    expect_group("slot B member", 0, 1'b0, 4, 1, 2, 0);
    if (last_grant.frame.path != 0 || last_grant.frame.group_slot != 1)
      fail("slot B member not on path B");
    closes_before = closes_seen[s];
    expect_commit(s, parity_mode(s, 3, 5, 3, 3, 1'b1, 0, 2), 1'b0, "commit of new parity");
    if (closes_seen[s] != closes_before + 2) fail("commit did not close both slots");
    grant(s, -1, 0);
    expect_last_grant(GrantWait, "slot A after the commit close");
    grant(s, -1, 1);
    expect_last_grant(GrantWait, "slot B after the commit close");
    owed_count[s] = '{0, 0};
    parity_grant(s, 0, 3);
    wait_idle();
    expect_group("slot A parity keeps the old k and r", 4, 1'b1, 4, 1, 2, 2);
    parity_grant(s, 1, 0);
    wait_idle();
    expect_group("slot B parity keeps the old k and r", 4, 1'b1, 4, 1, 2, 1);
    framer_hold = 1'b0;
    wait_parity_done(s, "short groups");
    grant(s, -1, 0);
    wait_idle();
    expect_group("slot A after parity done", 0, 1'b0, 5, 3, 3, 0);
    leave_parity(s);
    end_case("parity-commit");
  endtask

  // Timeout close, held while a member has not departed
  task automatic directed_parity_timeout();
    int unsigned s;
    longint closes_before;
    begin_case();
    s = 4;
    cfg_queue.push_back('{addr: RegGroupTimeout, data: 3});
    expect_commit(s, parity_mode(s, 0, 8, 1, 0), 1'b0, "parity mode for the timeout");
    fill(s, 4);
    framer_hold   = 1'b1;
    closes_before = closes_seen[s];
    grant(s);
    expect_last_grant(GrantOk, "member before the timeout");
    repeat (tick_div * 8) @(posedge clk);
    if (closes_seen[s] != closes_before) fail("timeout closed a group with a member in flight");
    framer_hold = 1'b0;
    repeat (tick_div * 5) @(posedge clk);
    if (closes_seen[s] != closes_before + 1) fail("timeout did not close the group");
    send_owed(s, "parity frame after the timeout");

    // Members that leave at once, the close must wait for the timeout
    closes_before = closes_seen[s];
    grant(s);
    grant(s);
    wait_idle();
    expect_group("second member", 1, 1'b0, 8, 1, 0, 0);
    repeat (tick_div * 6) @(posedge clk);
    if (closes_seen[s] != closes_before + 1) fail("timeout did not close the second group");
    send_owed(s, "parity frame after the second timeout");
    cfg_queue.push_back('{addr: RegGroupTimeout, data: 0});
    leave_parity(s);
    end_case("parity-timeout");
  endtask

  // Refused commits, which change nothing
  task automatic directed_parity_refusal();
    mode_t       mode_before;
    longint      closes_before;
    longint      refused_before;
    bit   [15:0] number;
    begin_case();
    expect_commit(2, parity_mode(2, 2, 4, 1, 1), 1'b0, "owner of context 1 on port 0");
    fill(2, 3);
    grant(2);
    wait_idle();
    number = last_grant.frame.group;
    expect_commit(5, parity_mode(5, 1, 2, 1, 0), 1'b0, "parity mode of stream 5");
    mode_before    = model.streams[5].mode;
    refused_before = model.count_refused;
    expect_commit(5, parity_mode(5, 0, 2, 1, 1), 1'b1, "context of another stream");
    expect_commit(5, parity_mode(5, 1, 2, 0, 0, 1'b1, 1, 0), 1'b1, "two paths that are equal");
    expect_commit(5, parity_mode(5, 1, 2, 1, 2, 1'b1, 3, 2), 1'b1, "one context twice on a port");
    if (model.streams[5].mode != mode_before) fail("refused commits changed the mode");
    fill(5, 1);
    grant(5);
    expect_last_grant(GrantOk, "grant on the mode before the refusals");
    expect_commit(5, parity_mode(5, 1, 2, 1, 2, 1'b1, 0, 2), 1'b0,
                  "one context number on two ports");

    // A refused commit of a stream with an open group keeps the group
    closes_before = closes_seen[2];
    expect_commit(2, parity_mode(2, 2, 4, 1, 1, 1'b1, 2, 0), 1'b1, "equal paths with a group open");
    grant(2);
    wait_idle();
    expect_group("member after the refused commit", 1, 1'b0, 4, 1, 1, 0);
    if (closes_seen[2] != closes_before || last_grant.frame.group != number)
      fail("refused commit closed the open group");
    check_counters("refusals");
    repeat (4) @(posedge clk);
    if (model.count_refused - refused_before != 4 || seen_refused != model.count_refused)
      fail($sformatf("%0d refusals counted, %0d expected", seen_refused, model.count_refused));
    leave_parity(5);
    end_case("parity-refusal");
  endtask

  // A binding ends only after the parity done of its last group
  task automatic directed_parity_binding();
    begin_case();
    framer_hold = 1'b1;
    grant(2);
    expect_last_grant(GrantOk, "third member of stream 2");
    expect_commit(2, parity_mode(2, 2, 4, 1, 3), 1'b0, "stream 2 moves to context 3");
    expect_commit(6, parity_mode(6, 0, 3, 2, 1), 1'b1, "context 1 still held");
    grant_owed(2, "parity frame of the group closed by the commit");
    expect_commit(6, parity_mode(6, 0, 3, 2, 1), 1'b1, "context 1 held until parity done");
    framer_hold = 1'b0;
    wait_parity_done(2, "group of the released context");
    repeat (4) @(posedge clk);
    expect_commit(6, parity_mode(6, 0, 3, 2, 1), 1'b0, "context 1 after parity done");
    leave_parity(6);
    leave_parity(2);
    end_case("parity-binding");
  endtask

  // SEGMENT lowered while the ring holds packets of the larger segment. The
  // bound stays at the larger segment until those packets have been
  // released, then follows SEGMENT.
  task automatic directed_segment_bound();
    int unsigned s;
    stream_model st;
    s  = 3;
    st = model.streams[s];
    begin_case();
    expect_bound(s, 128, "after reset");
    fill(s, 3);
    write_segment(s, 8);
    expect_bound(s, 128, "SEGMENT 8 with three packets of 128 units");
    fill(s, 2);
    expect_bound(s, 128, "two packets of 8 units behind them");
    repeat (5) begin
      grant(s);
      wait_idle();
    end
    wait_reads();
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq - 2, base: st.window_base});
    wait_idle();
    expect_bound(s, 8, "packets of 128 units released");
    write_segment(s, 20);
    expect_bound(s, 20, "SEGMENT raised to 20");
    write_segment(s, 4);
    expect_bound(s, 8, "SEGMENT 4 with two packets of 8 units");
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.window_base});
    wait_idle();
    expect_bound(s, 4, "ring empty");
    write_segment(s, 64);
    fill(s, 1);
    write_segment(s, 2);
    expect_bound(s, 64, "SEGMENT 2 with one unsent packet of 64 units");
    grant(s);
    wait_idle();
    wait_reads();
    ack_queue.push_back('{stream: StreamW'(s), ack_point: st.next_seq, base: st.window_base});
    wait_idle();
    expect_bound(s, 2, "last packet released");
    end_case("segment-bound");
  endtask

  task automatic run_directed();
    directed_same_cycle();
    directed_reclaim_waits();
    directed_retx_reclaim();
    directed_ack();
    directed_idle_after_ack();
    directed_rewind();
    directed_release_point();
    directed_next_seq();
    directed_overflow();
    directed_age();
    restart();
    directed_rewind_streams();
    directed_rewind_consecutive();
    directed_rewind_drop_oldest();
    directed_slot_fails();
    directed_stale();
    directed_parity_group();
    directed_parity_commit();
    directed_parity_timeout();
    directed_parity_refusal();
    directed_parity_binding();
    random_on = 1'b1;
    repeat (600) @(posedge clk);
    random_on = 1'b0;
    reset_pulse();
    release_reset_with_requests();
    configure_all();
  endtask

  // ========================================================================
  // Test sequence
  // ========================================================================

  // Grants free the rings that hold a backpressure alloc or a write error
  task automatic drain();
    int unsigned waited;
    random_on = 1'b0;
    waited    = 0;
    while ((alloc_pending.size() > 0 || accepted_commits.size() > 0 || alloc_queue.size() > 0 ||
            commit_queue.size() > 0) && waited < 20000) begin
      if (grant_queue.size() == 0 && !grant_req_valid) begin
        if (alloc_pending.size() > 0) grant(alloc_pending[0]);
        else if (accepted_commits.size() > 0) grant(accepted_commits[0].stream);
      end
      @(posedge clk);
      waited++;
    end
    wait_idle(20000);
    wait_reads(20000);
    repeat (tick_div * (retention + Streams * 3) * 2) @(posedge clk);
    repeat (8) @(posedge clk);
    if (seen_granted != model.count_granted || seen_drop != model.count_drop ||
        seen_early != model.count_early)
      fail($sformatf(
           "counters granted %0d drop %0d early %0d, expected %0d %0d %0d",
           seen_granted,
           seen_drop,
           seen_early,
           model.count_granted,
           model.count_drop,
           model.count_early
           ));
    for (int stream = 0; stream < Streams; stream++) status_queue.push_back(stream);
    wait_idle();
    if (seen_write_error != model.count_write_error || event_count_total != seen_write_error)
      fail($sformatf("%0d commits dropped, %0d expected, drop events count %0d",
                     seen_write_error, model.count_write_error, event_count_total));
    if (expect_note.size() > 0 || expect_event.size() > 0)
      fail($sformatf("%0d notes and %0d events never came", expect_note.size(), expect_event.size()
           ));
  endtask

  // After the drain every packet has been released by age and every group
  // closed and sent, so the gate must close and stay closed across ticks
  task automatic check_idle_gate();
    int unsigned waited;
    waited = 0;
    while (dut_active && waited < 2 * tick_div + 200) begin
      @(posedge clk);
      waited++;
    end
    if (dut_active) begin
      fail($sformatf("gate still open %0d cycles after the drain", waited));
      return;
    end
    repeat (3 * tick_div) begin
      @(posedge clk);
      if (dut_active) begin
        fail("gate opened in an idle block");
        return;
      end
    end
    $display("%s: gate closed %0d cycles after the drain", test_name, waited);
  endtask

  // Only streams 4 and up outside the idle group use backpressure, and the
  // age streams get too few packets to fill their rings
  function automatic bit backpressure_traffic();
    return idle_streams < Streams - AgeStreams;
  endfunction

  task automatic report_coverage(bit require);
    $display("coverage: alloc plain %0d reclaim %0d drop %0d", model.seen_alloc[AllocPlain],
             model.seen_alloc[AllocReclaim], model.seen_alloc[AllocDrop]);
    $display("coverage: rewinds %0d (with packets behind %0d, retained below %0d, full ring %0d)",
             model.seen_rewind, model.seen_rewind_behind, model.seen_rewind_retained,
             model.seen_rewind_full);
    $display("coverage: discarded %0d (failed %0d), stops %0d, watches ended %0d",
             model.seen_discard, model.seen_discard_error, model.seen_stop,
             model.seen_watch_cleared);
    $display("write errors: bursts %0d (%0d errors), packets dropped %0d, most in one event %0d",
             bursts_seen, burst_errors, seen_write_error, model.rewind_count_most);
    $display("commit port: %0d commits, longest wait %0d cycles", commits_done,
             commit_wait_longest);
    $display("coverage: reclaim statistics %0d", reclaim_pulses);
    if (reclaim_multi != 0) fail("reclaim statistic of more than one packet");
    $display("coverage: alloc waits on reads %0d on backpressure %0d", wait_in_flight,
             wait_backpressure);
    $display("coverage: grant empty %0d stale %0d, retransmit ok %0d below %0d left %0d",
             model.seen_grant_empty, model.seen_grant_stale, model.seen_retx_ok,
             model.seen_retx_below, model.seen_retx_left);
    $display("coverage: ack taken %0d ignored %0d releasing %0d, age releases %0d (%0d packets)",
             model.seen_ack_taken, model.seen_ack_ignored, model.seen_ack_release,
             model.seen_age_release, model.seen_age_packets);
    $display("counters: granted %0d drop %0d early reclaim %0d commit refused %0d", seen_granted,
             seen_drop, seen_early, seen_refused);
    $display("coverage: members %0d (slot B %0d), closes at k %0d at commit %0d by timeout %0d",
             model.seen_member, model.seen_two_path_member, model.seen_close_k,
             model.seen_close_commit, model.seen_close_timeout);
    $display("coverage: grant wait %0d (context handover %0d), parity ok %0d empty %0d, done %0d",
             model.seen_grant_wait, model.seen_ctx_handover_wait, model.seen_parity_ok,
             model.seen_parity_empty, parity_done_count);
    $display("coverage: refused for a foreign context %0d (binding held %0d), equal paths %0d, one context twice %0d",
             model.seen_refused_foreign, model.seen_binding_held, model.seen_refused_paths,
             model.seen_refused_twice);
    $display("groups: longest time due for a timeout close %0d cycles", timeout_longest);
    if (require && !backpressure_traffic())
      $display(
          "coverage: backpressure waits not required, every backpressure stream is an age stream"
      );
    if (require) begin
      string missing;
      missing = "";
      if (!strict && model.seen_alloc[AllocReclaim] == 0) missing = {missing, " reclaim"};
      if (!strict && model.seen_alloc[AllocDrop] == 0) missing = {missing, " drop-oldest"};
      if (burst_streams > 0 && bursts_seen == 0) missing = {missing, " burst"};
      if (error_percent + burst_streams > 0) begin
        if (model.seen_rewind == 0) missing = {missing, " rewind"};
        if (model.seen_rewind_behind == 0) missing = {missing, " rewind-behind"};
        if (model.seen_discard == 0) missing = {missing, " discard"};
        if (model.seen_watch_cleared == 0) missing = {missing, " watch-cleared"};
      end
      if (error_percent >= 25 && model.seen_stop == 0) missing = {missing, " stop"};
      if (error_percent >= 25 && model.seen_discard_error == 0) missing = {missing, " discard-error"};
      if (!strict && wait_in_flight == 0) missing = {missing, " wait-in-flight"};
      if (!strict && wait_backpressure == 0 && backpressure_traffic())
        missing = {missing, " wait-backpressure"};
      if (model.seen_grant_empty == 0) missing = {missing, " grant-empty"};
      if (model.seen_grant_stale == 0) missing = {missing, " grant-stale"};
      if (model.seen_retx_ok == 0) missing = {missing, " retx-ok"};
      if (model.seen_retx_below == 0) missing = {missing, " retx-below"};
      if (!strict && model.seen_retx_left == 0) missing = {missing, " retx-left"};
      if (model.seen_ack_release == 0) missing = {missing, " ack-release"};
      if (model.seen_ack_ignored == 0) missing = {missing, " ack-ignored"};
      if (model.seen_age_release == 0) missing = {missing, " age-release"};
      if (parity) begin
        if (model.seen_member == 0) missing = {missing, " member"};
        if (model.seen_two_path_member == 0) missing = {missing, " slot-b-member"};
        if (model.seen_close_k == 0) missing = {missing, " close-at-k"};
        if (model.seen_close_commit == 0) missing = {missing, " close-at-commit"};
        if (model.seen_close_timeout == 0) missing = {missing, " close-by-timeout"};
        if (model.seen_grant_wait == 0) missing = {missing, " grant-wait"};
        if (model.seen_parity_ok == 0) missing = {missing, " parity-ok"};
        if (model.seen_parity_empty == 0) missing = {missing, " parity-empty"};
        if (model.seen_refused_foreign == 0) missing = {missing, " refused-foreign"};
        if (model.seen_refused_paths == 0) missing = {missing, " refused-paths"};
        if (model.seen_refused_twice == 0) missing = {missing, " refused-twice"};
        if (parity_done_count == 0) missing = {missing, " parity-done"};
      end
      if (missing != "") fail({"cases of the random traffic never reached:", missing});
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("TICKDIV=%d", tick_div)) tick_div = 64;
    if (!$value$plusargs("RETENTION=%d", retention)) retention = 16;
    if (!$value$plusargs("RESETS=%d", resets)) resets = 0;
    if (!$value$plusargs("ERRORS=%d", error_percent)) error_percent = 4;
    if (!$value$plusargs("LOAD=%d", load)) load = 0;
    if (!$value$plusargs("IDLE=%d", idle_streams)) idle_streams = 0;
    if (!$value$plusargs("IDLERING=%d", idle_ring_log2)) idle_ring_log2 = 4;
    if (!$value$plusargs("PARITY=%d", parity)) parity = 1'b0;
    if (!$value$plusargs("TIMEOUT=%d", group_timeout)) group_timeout = 3;
    if (!$value$plusargs("STRICT=%d", strict)) strict = 1'b0;
    if (!$value$plusargs("BURST=%d", burst_streams)) burst_streams = 0;
    if (!$value$plusargs("RING=%d", ring_all)) ring_all = 0;
    if (!$value$plusargs("PACKETS=%d", packets_min)) packets_min = 0;
    if (!$value$plusargs("ALLOCS=%d", alloc_rate)) alloc_rate = 30;
    foreach (ring_log2[stream]) ring_log2[stream] = (ring_all != 0) ? ring_all : ring_pattern[stream % 8];
    check_late = 1'b1;
    void'($urandom(seed));

    model             = new(Streams, Reads);
    model.retention_strict = strict;
    burst_end         = 0;
    burst_next        = 2000;
    bursts_seen       = 0;
    burst_errors      = 0;
    commit_wait_run   = 0;
    commit_wait_longest = 0;
    commits_done      = 0;
    begin
      int unsigned port_of_path[];
      port_of_path = new[Paths];
      foreach (port_of_path[path]) begin
        port_of_path[path] = path % Ports;
        path_port[path]    = PortW'(path % Ports);
      end
      model.set_ports(Ports, Contexts, port_of_path);
    end
    framer_hold        = 1'b0;
    done_hold          = 1'b0;
    auto_parity        = parity;
    owed_count         = '{default: 0};
    last_grant_issue   = '{default: -100};
    closes_seen        = '{default: 0};
    seen_refused       = 0;
    timeout_longest    = 0;
    refused_seen_count = 0;
    parity_done_count  = 0;
    errors            = 0;
    commit_holds      = 0;
    bad_stream        = -1;
    bad_index         = 0;
    seen_write_error  = 0;
    event_count_total = 0;
    notes_seen        = '{default: 0};
    write_drops_seen  = '{default: 0};
    stops_seen        = '{default: 0};
    cycle             = 0;
    tick_count        = 0;
    read_hold         = 1'b0;
    read_release      = 0;
    commit_hold       = 1'b0;
    random_on         = 1'b0;
    time_now          = '0;
    time_now.ticks    = 32'hFFFF_FF00 - 32'(seed * 7);
    ticks_before      = '{time_now.ticks, time_now.ticks, time_now.ticks};
    cfg_wr            = '0;
    alloc_req         = '0;
    commit_req        = '0;
    grant_req         = '0;
    retx_req          = '0;
    ack_req           = '0;
    mode_commit       = '0;
    status_req_stream = '0;
    read_done         = '0;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    configure_all();

    $display("%s: seed %0d, %0d cycles, tick every %0d cycles, R from %0d ticks, %0d resets",
             test_name, seed, cycles, tick_div, retention, resets);
    if (idle_streams > 0)
      $display(
          "%s: %0d idle streams of %0d slots, %0d%% write errors",
          test_name,
          idle_streams,
          1 << idle_ring_log2,
          error_percent
      );
    if (strict || burst_streams > 0)
      $display("%s: %0d streams, %0d%% write errors, bursts on %0d streams, retention checked %0d",
               test_name, Streams, error_percent, burst_streams, strict);
    if (test_name == "directed") run_directed();
    else if (test_name == "ack_commits") directed_ack_commits();
    else if (test_name == "segment_bound") directed_segment_bound();
    else run_random(cycles);
    drain();
    if (commits_done < longint'(packets_min))
      fail($sformatf("%0d packets committed, %0d asked for", commits_done, packets_min));
    if (test_name == "random") check_idle_gate();
    report_coverage(test_name == "random");

    $display("%s: gate open in %0d of %0d cycles", test_name, gate_open_cycles, gate_cycles);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Activity, sampled on the free clock so that a closed gate is seen
  always @(posedge clk) begin
    if (rst_n) begin
      gate_cycles++;
      if (dut_active) gate_open_cycles++;
      if ((cfg_wr_valid || (alloc_req_valid && alloc_req_ready) || (commit_valid && commit_ready) ||
           grant_req_valid || retx_req_valid || ack_valid || mode_commit_valid ||
           status_req_valid || read_done_valid || (parity_done_valid != '0) ||
           (depart_valid != '0)) && !dut_active)
        fail("input valid while the unit is inactive");
      if (ram_enable && !dut_active) fail("RAM enabled while the unit is inactive");
    end
  end

  // Cycle watchdog
  initial begin
    #(64'd10 * 64'd4_000_000);
    $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
