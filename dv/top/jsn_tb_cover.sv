// ==========================================================================
// jsn_tb_cover.sv : test plan cover points bound into jsn_top
// ==========================================================================

// The signals inside the units are reached by upward names from the bound
// instance, so the module follows the instance names of jsn_top.
module jsn_tb_cover
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
  import jsn_retx_pkg::*;
(
    input logic                clk,
    input logic                por_n,
    input logic                rst_n,
    input logic                ingest_valid,
    input logic                aw_valid,
    input logic                ar_valid,
    input logic                w_valid,
    input logic                r_valid,
    input logic                b_valid,
    input logic [1:0]          egress_valid,
    input logic [1:0]          egress_ready,
    input logic [1:0]          egress_last,
    input logic [1:0]          report_valid,
    input logic                cfg_wr_valid,
    input logic [ApbAddrW-1:0] cfg_wr_addr,
    input logic                retx_rsp_valid,
    input grant_status_e       retx_status,
    input logic                mode_commit_valid,
    input logic                mode_commit_taken,
    input mode_commit_t        mode_commit
);

  // ========================================================================
  // Traffic and reset edges
  // ========================================================================

  // Flops start from random values, so nothing is counted in the first
  // microsecond, which holds the first reset of every test
  logic       started;
  logic [4:0] activity;
  logic       por_q;
  logic       rst_q;
  logic [1:0] frame_open;
  logic       busy;

  assign busy = ingest_valid || aw_valid || ar_valid || w_valid || r_valid || b_valid ||
      (egress_valid != '0) || (report_valid != '0);

  always_ff @(posedge clk) begin
    started  <= $time > 1000;
    activity <= busy ? 5'd31 : activity - 5'(activity != '0);
    por_q    <= por_n;
    rst_q    <= rst_n;
    for (int port = 0; port < 2; port++) begin
      if (!rst_n || !por_n) frame_open[port] <= 1'b0;
      else if (egress_valid[port] && egress_ready[port]) frame_open[port] <= !egress_last[port];
    end
  end

  cover_engine_reset_mid_traffic :
  cover property (@(posedge clk) started && rst_q && !rst_n && por_n && (activity != '0));

  cover_power_on_reset_mid_traffic :
  cover property (@(posedge clk) started && por_q && !por_n && (activity != '0));

  // ========================================================================
  // Retransmission
  // ========================================================================

  logic wrap_report;
  logic [SeqW:0] map_end;
  logic inflight_loss;

  assign map_end = {1'b0, u_retx.report_i.base} + (SeqW + 1)'(LossMapBits - 1);
  assign wrap_report = u_retx.report_valid_i && u_retx.report_ready_o && map_end[SeqW] &&
      (u_retx.report_i.loss_map != '0);

  // A loss bit applied to a packet whose retransmission has not yet been
  // given up on leaves the packet as it is
  always_comb begin
    code_t code;
    inflight_loss = 1'b0;
    for (int slot = 0; slot < WordPackets; slot++) begin
      code = u_retx.u_window.u_access.u_word.word_data_i[slot*CodeW+:CodeW];
      if (u_retx.u_window.u_access.u_word.apply_i[slot] &&
          u_retx.u_window.u_access.u_word.bits_i[slot] && (code >= CodeRecord) &&
          !u_retx.u_window.u_access.u_word.rearm_i[code-CodeRecord])
        inflight_loss = 1'b1;
    end
  end

  cover_loss_map_across_wrap :
  cover property (@(posedge clk) started && rst_n && wrap_report);

  cover_loss_of_retransmission_in_flight :
  cover property (@(posedge clk) started && rst_n && u_retx.u_window.u_access.u_word.apply_i != '0
      && inflight_loss);

  cover_report_of_overwritten_packet :
  cover property (@(posedge clk) started && rst_n && retx_rsp_valid &&
      (retx_status == GrantLeftRing));

  // ========================================================================
  // Parity groups, rates and overflow
  // ========================================================================

  logic rate_write;

  assign rate_write = cfg_wr_valid && (
      ((cfg_wr_addr >= RegStreamBase) && (cfg_wr_addr < RegTemplateBase) &&
       (cfg_wr_addr[5:0] == StrRate)) ||
      ((cfg_wr_addr >= RegPathBase) && (cfg_wr_addr < RegStreamBase) &&
       (cfg_wr_addr[6:0] == PathRate)));

  cover_group_closed_short_by_timeout :
  cover property (@(posedge clk) started && rst_n && u_bufmgr.u_group.s2_valid_i &&
      (u_bufmgr.u_group.s2_op_i.op == OpClose) && (u_bufmgr.u_group.close_now != '0));

  cover_rate_change_mid_packet :
  cover property (@(posedge clk) started && rst_n && rate_write && (frame_open != '0));

  cover_overflow_drop_oldest :
  cover property (@(posedge clk) started && rst_n && u_bufmgr.s2_valid_q &&
      (u_bufmgr.s2_q.op == OpAlloc) && u_bufmgr.result.event_valid &&
      (u_bufmgr.result.event_kind == EvDropOldest));

  cover_overflow_backpressure :
  cover property (@(posedge clk) started && rst_n && u_bufmgr.s2_valid_q &&
      (u_bufmgr.s2_q.op == OpAlloc) && !u_bufmgr.result.alloc_done &&
      u_bufmgr.u_ops.ring_full && !u_bufmgr.u_ops.retained &&
      (u_bufmgr.s2_word_q.pointers.mode.overflow == OvfBackpressure));

  // ========================================================================
  // Mode fields committed
  // ========================================================================

  // A field counts when a taken commit changes it from the stream's
  // previous active mode, which an engine reset clears
  mode_t                active [2**StreamW];
  logic [2**StreamW-1:0] known;
  mode_t                previous;
  logic                 commit;

  assign commit = mode_commit_valid && mode_commit_taken;
  assign previous = known[mode_commit.stream] ? active[mode_commit.stream] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !por_n) begin
      known <= '0;
    end else if (commit) begin
      known[mode_commit.stream]  <= 1'b1;
      active[mode_commit.stream] <= mode_commit.mode;
    end
  end

  cover_commit_ip_version :
  cover property (@(posedge clk) commit && (mode_commit.mode.ip_version != previous.ip_version));
  cover_commit_vlan :
  cover property (@(posedge clk) commit && (mode_commit.mode.vlan != previous.vlan));
  cover_commit_two_path :
  cover property (@(posedge clk) commit && (mode_commit.mode.two_path != previous.two_path));
  cover_commit_overflow :
  cover property (@(posedge clk) commit && (mode_commit.mode.overflow != previous.overflow));
  cover_commit_template :
  cover property (@(posedge clk) commit &&
      (mode_commit.mode.template_index != previous.template_index));
  cover_commit_path_a :
  cover property (@(posedge clk) commit && (mode_commit.mode.path_a != previous.path_a));
  cover_commit_path_b :
  cover property (@(posedge clk) commit && (mode_commit.mode.path_b != previous.path_b));
  cover_commit_k :
  cover property (@(posedge clk) commit && (mode_commit.mode.k != previous.k));
  cover_commit_r :
  cover property (@(posedge clk) commit && (mode_commit.mode.r != previous.r));
  cover_commit_context_a :
  cover property (@(posedge clk) commit && (mode_commit.mode.ctx_a != previous.ctx_a));
  cover_commit_context_b :
  cover property (@(posedge clk) commit && (mode_commit.mode.ctx_b != previous.ctx_b));

  // ========================================================================
  // Interrupt causes
  // ========================================================================

  logic [NumIntCauses-1:0] cause_q;
  logic [NumIntCauses-1:0] cause_set;

  always_ff @(posedge clk) cause_q <= u_regs.u_events.int_status;
  assign cause_set = started ? (u_regs.u_events.int_status & ~cause_q) : '0;

  cover_interrupt_event_level :
  cover property (@(posedge clk) cause_set[IntEventLevel]);
  cover_interrupt_event_lost :
  cover property (@(posedge clk) cause_set[IntEventLost]);
  cover_interrupt_dram_error :
  cover property (@(posedge clk) cause_set[IntDramError]);
  cover_interrupt_software_queue_0 :
  cover property (@(posedge clk) cause_set[IntSwq0]);
  cover_interrupt_software_queue_1 :
  cover property (@(posedge clk) cause_set[IntSwq1]);
  cover_interrupt_commit_refused :
  cover property (@(posedge clk) cause_set[IntCommitRefused]);
  cover_interrupt_ingest_error :
  cover property (@(posedge clk) cause_set[IntIngestError]);
  cover_interrupt_stray_response :
  cover property (@(posedge clk) cause_set[IntStrayResponse]);
  cover_interrupt_loss_counted :
  cover property (@(posedge clk) cause_set[IntLossCounted]);

endmodule

bind jsn_top jsn_tb_cover u_cover (
    .clk               (clk),
    .por_n             (por_n),
    .rst_n             (rst_n),
    .ingest_valid      (s_ingest_tvalid),
    .aw_valid          (m_axi_awvalid),
    .ar_valid          (m_axi_arvalid),
    .w_valid           (m_axi_wvalid),
    .r_valid           (m_axi_rvalid),
    .b_valid           (m_axi_bvalid),
    .egress_valid      (m_egress_tvalid),
    .egress_ready      (m_egress_tready),
    .egress_last       (m_egress_tlast),
    .report_valid      (s_report_tvalid),
    .cfg_wr_valid      (cfg_wr_valid),
    .cfg_wr_addr       (cfg_wr.addr),
    .retx_rsp_valid    (retx_rsp_valid),
    .retx_status       (retx_rsp.status),
    .mode_commit_valid (mode_commit_valid),
    .mode_commit_taken (mode_commit_taken),
    .mode_commit       (mode_commit)
);
